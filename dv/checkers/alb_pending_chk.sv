// Pending buffer checker

module alb_pending_chk #(
    parameter int NCLI = 16,
    parameter int PEND_N = 64,
    parameter int PEND_W = 6,
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int CTXID_W = 16,
    parameter int CRED_W = 4,
    parameter int RSP_CRED_MAX = 15,
    parameter int SK_N = 4,
    parameter int CLI_W = 4,
    parameter int TAG_W = 8,
    parameter int FAULT_W = 4,
    parameter int PPN_W = 44,
    parameter int SIZE_W = 3,
    parameter int PERM_W = 8,
    parameter int ACC_W = 2,
    parameter logic [ACC_W-1:0] ACC_WRITE = 2'd1,
    parameter logic [2:0] ST_LOOKUP = 3'd2,
    parameter logic [2:0] ST_CTXQ = 3'd3,
    parameter logic [2:0] ST_DONE = 3'd6,
    parameter logic [2:0] ST_RETURN = 3'd7,
    parameter logic [FAULT_W-1:0] FAULT_GUEST_PAGE = 4'd2
) (
    input logic clk,
    input logic rst_n,
    input logic in_pb_valid,
    input logic [PEND_W-1:0] alloc_entry,
    input logic pb_in_full,
    input logic [PEND_W:0] free_count,
    input logic [PEND_W:0] dq_count,
    input logic [2:0] sk_count,
    input logic pb_cc_lk_valid,
    input logic cc_pb_lk_ready,
    input logic [CTXID_W-1:0] pb_cc_lk_ctxid,
    input logic [PEND_W-1:0] pb_cc_lk_entry,
    input logic lk2_valid,
    input logic [PEND_W-1:0] lk2_entry,
    input logic cc_pb_lk_rsp_valid,
    input logic [PEND_W-1:0] cc_pb_lk_rsp_entry,
    input logic [WALK_N-1:0] we_pb_free,
    input logic pb_we_start_valid,
    input logic [WALK_W-1:0] pb_we_start_walk,
    input logic pb_we_join_valid,
    input logic [2:0] lk2_state,
    input logic c_valid,
    input logic [2:0] c_state,
    input logic [2:0] state[PEND_N],
    input logic rp_pick_valid,
    input logic [PEND_W-1:0] rp_pick_entry,
    input logic [NCLI*CRED_W-1:0] rp_credit_count,
    input logic [NCLI-1:0] cl_rsp_valid,
    input logic [NCLI-1:0] cl_rsp_credit,
    input logic [NCLI-1:0] pb_in_rsp_sent,
    input logic cq_inv_valid,
    input logic [2:0] cq_inv_scope,
    input logic [2:0] pb_state[PEND_N],
    input logic [CLI_W-1:0] in_pb_client,
    input logic [TAG_W-1:0] in_pb_tag,
    input logic [NCLI*TAG_W-1:0] cl_rsp_tag,
    input logic [NCLI*FAULT_W-1:0] cl_rsp_fault,
    input logic [NCLI*PPN_W-1:0] cl_rsp_ppn,
    input logic [NCLI*SIZE_W-1:0] cl_rsp_size,
    input logic [NCLI*SIZE_W-1:0] cl_rsp_span,
    input logic [PEND_W-1:0] c_entry,
    input logic [WALK_W-1:0] pb_we_join_walk,
    input logic we_pb_join_ok,
    input logic we_pb_res_valid,
    input logic [WALK_W-1:0] we_pb_res_walk,
    input logic we_pb_res_kind,
    input logic [FAULT_W-1:0] we_pb_res_fault,
    input logic [PPN_W-1:0] we_pb_res_ppn,
    input logic [SIZE_W-1:0] we_pb_res_size,
    input logic [SIZE_W-1:0] we_pb_res_span,
    input logic [PERM_W-1:0] we_pb_res_perm,
    input logic [PERM_W-1:0] we_pb_res_perm2,
    input logic we_pb_res_write_only,
    input logic [ACC_W-1:0] in_pb_acc
);

  logic [PEND_N-1:0] chk_used;
  int chk_credit[NCLI];

  // Track entries in use and credits held, from the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_used <= '0;
      for (int c = 0; c < NCLI; c++) chk_credit[c] <= 0;
    end else begin
      logic [PEND_N-1:0] used;
      used = chk_used;
      if (rp_pick_valid) used[rp_pick_entry] = 1'b0;
      if (in_pb_valid) used[alloc_entry] = 1'b1;
      chk_used <= used;
      // Drop a credit pulse that would raise the count above the maximum
      for (int c = 0; c < NCLI; c++) begin
        int next;
        next = chk_credit[c] + int'(cl_rsp_credit[c]) - int'(cl_rsp_valid[c]);
        chk_credit[c] <= (next > RSP_CRED_MAX) ? RSP_CRED_MAX : next;
      end
    end
  end

  // An allocation always finds a free entry
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_pb_valid |-> !chk_used[alloc_entry])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_pb_valid |-> free_count != 0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // An entry is freed exactly once
  a_free_used :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pick_valid |-> chk_used[rp_pick_entry])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_count_used :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(chk_used) == PEND_N - free_count)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Responses never exceed credits
  for (genvar c = 0; c < NCLI; c++) begin : g_client
    a_rsp_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rsp_valid[c] |-> chk_credit[c] > 0)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n) chk_credit[c] <= RSP_CRED_MAX)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_counter_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        rp_credit_count[c*CRED_W+:CRED_W] <= RSP_CRED_MAX)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_counter_model :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(rp_credit_count[c*CRED_W+:CRED_W]) + int'(cl_rsp_valid[c]) == chk_credit[c])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  a_rsp_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cl_rsp_valid))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_rsp_sent :
  assert property (@(posedge clk) disable iff (!rst_n) pb_in_rsp_sent == cl_rsp_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Queues stay within their sizes
  a_dq_size :
  assert property (@(posedge clk) disable iff (!rst_n) dq_count <= PEND_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_sk_size :
  assert property (@(posedge clk) disable iff (!rst_n) sk_count <= SK_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Lookup handshake holds until accepted
  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pb_cc_lk_valid && !cc_pb_lk_ready |=> pb_cc_lk_valid && $stable(
      pb_cc_lk_ctxid
  ) && $stable(
      pb_cc_lk_entry
  ))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Every lookup is answered two cycles later for the same entry
  a_lk_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk2_valid |-> cc_pb_lk_rsp_valid && (cc_pb_lk_rsp_entry == lk2_entry))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Answers and the context buffer only carry live entries
  a_lk_live :
  assert property (@(posedge clk) disable iff (!rst_n) lk2_valid |-> lk2_state == ST_LOOKUP)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_c_live :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid |-> c_state == ST_CTXQ)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Every entry waiting for dispatch holds a slot of the context buffer, also one passed by a fill
  logic [PEND_N-1:0] chk_ctxq;

  always_comb begin
    for (int e = 0; e < PEND_N; e++) chk_ctxq[e] = state[e] == ST_CTXQ;
  end

  a_ctxq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(chk_ctxq) == int'(sk_count))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A walk starts only in a free context, never twice in a row
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pb_we_start_valid |-> we_pb_free[pb_we_start_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_start_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      pb_we_start_valid ##1 pb_we_start_valid |-> pb_we_start_walk != $past(
      pb_we_start_walk
  ))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_start_join :
  assert property (@(posedge clk) disable iff (!rst_n) !(pb_we_start_valid && pb_we_join_valid))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end


  // Done entries that an INVAL turns back, by scope
  logic [PEND_N-1:0] done_now;
  logic [PEND_N-1:0] done_q;
  logic [PEND_N-1:0] return_now;
  logic inv_q;
  logic [2:0] inv_scope_q;
  logic inv_done_back;

  always_comb begin
    for (int e = 0; e < PEND_N; e++) begin
      done_now[e] = pb_state[e] == ST_DONE;
      return_now[e] = pb_state[e] == ST_RETURN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      inv_q <= 1'b0;
      inv_scope_q <= 3'd0;
    end else begin
      done_q <= done_now;
      inv_q <= cq_inv_valid;
      inv_scope_q <= cq_inv_scope;
    end
  end

  assign inv_done_back = inv_q && ((done_q & return_now) != '0);

  c_inval_va_done :
  cover property (@(posedge clk) disable iff (!rst_n) inv_done_back && inv_scope_q == 3'd0);
  c_inval_asid_done :
  cover property (@(posedge clk) disable iff (!rst_n) inv_done_back && inv_scope_q == 3'd1);
  c_inval_vmid_done :
  cover property (@(posedge clk) disable iff (!rst_n) inv_done_back && inv_scope_q == 3'd2);
  c_inval_ctx_done :
  cover property (@(posedge clk) disable iff (!rst_n) inv_done_back && inv_scope_q == 3'd3);
  c_inval_all_done :
  cover property (@(posedge clk) disable iff (!rst_n) inv_done_back && inv_scope_q == 3'd4);


  // Answer every request once, on its own client's port with its tag, and a joined request with
  // the result of the walk that it joined
  logic [CLI_W-1:0] req_client[PEND_N];
  logic [TAG_W-1:0] req_tag[PEND_N];
  logic [ACC_W-1:0] req_acc[PEND_N];
  logic [PEND_N-1:0] req_back;
  logic [PEND_N-1:0] req_joined;
  logic [PEND_N-1:0] req_res;
  logic [WALK_W-1:0] req_walk[PEND_N];
  logic [FAULT_W-1:0] req_fault[PEND_N];
  logic [PPN_W-1:0] req_ppn[PEND_N];
  logic [SIZE_W-1:0] req_size[PEND_N];
  logic [SIZE_W-1:0] req_span[PEND_N];
  logic [PEND_N-1:0] req_leaf;
  logic [PEND_N-1:0] req_leaf2;
  logic rsp_due;
  logic [CLI_W-1:0] rsp_client;
  logic [TAG_W-1:0] rsp_tag;
  logic rsp_joined;
  logic [FAULT_W-1:0] rsp_fault;
  logic [PPN_W-1:0] rsp_ppn;
  logic [SIZE_W-1:0] rsp_size;
  logic [SIZE_W-1:0] rsp_span;
  logic rsp_leaf;
  logic rsp_leaf2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_joined <= '0;
      req_res <= '0;
      req_back <= '0;
      rsp_due <= 1'b0;
      rsp_joined <= 1'b0;
    end else begin
      for (int e = 0; e < PEND_N; e++) begin
        req_back[e] <= req_joined[e] && !req_res[e] && we_pb_res_valid && we_pb_res_walk == req_walk[e] &&
            we_pb_res_write_only && req_acc[e] != ACC_WRITE && pb_state[e] != ST_RETURN;
        if (in_pb_valid && alloc_entry == e) begin
          req_client[e] <= in_pb_client;
          req_tag[e] <= in_pb_tag;
          req_acc[e] <= in_pb_acc;
          req_joined[e] <= 1'b0;
        end else if (c_valid && c_entry == e && pb_state[e] == ST_CTXQ) begin
          req_joined[e] <= pb_we_join_valid && we_pb_join_ok;
          req_walk[e] <= pb_we_join_walk;
          req_res[e] <= 1'b0;
        end else if (pb_state[e] == ST_RETURN) begin
          req_joined[e] <= 1'b0;
        end else if (req_joined[e] && !req_res[e] && we_pb_res_valid && we_pb_res_walk == req_walk[e]) begin
          // A fault for the writes only sends the other requests back to dispatch
          if (we_pb_res_kind || cq_inv_valid || (we_pb_res_write_only && req_acc[e] != ACC_WRITE)) begin
            req_joined[e] <= 1'b0;
          end else begin
            req_res[e] <= 1'b1;
            req_fault[e] <= we_pb_res_fault;
            req_ppn[e] <= we_pb_res_ppn;
            req_size[e] <= we_pb_res_size;
            req_span[e] <= we_pb_res_span;
            req_leaf[e] <= we_pb_res_perm[0];
            // A fault that carries a refusing final second-stage leaf (bits 1 to 4 are R, W, X
            // and U) gives the guest-page fault to the requests that the leaf refuses
            req_leaf2[e] <= we_pb_res_perm2[0] && !(&we_pb_res_perm2[4:1]);
          end
        end
      end
      rsp_due <= rp_pick_valid;
      if (rp_pick_valid) begin
        rsp_client <= req_client[rp_pick_entry];
        rsp_tag <= req_tag[rp_pick_entry];
        rsp_joined <= req_joined[rp_pick_entry];
        rsp_fault <= req_fault[rp_pick_entry];
        rsp_ppn <= req_ppn[rp_pick_entry];
        rsp_size <= req_size[rp_pick_entry];
        rsp_span <= req_span[rp_pick_entry];
        rsp_leaf <= req_leaf[rp_pick_entry];
        rsp_leaf2 <= req_leaf2[rp_pick_entry];
      end
    end
  end

  a_rsp_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_due |-> cl_rsp_valid == (NCLI'(1) << rsp_client) &&
      cl_rsp_tag[rsp_client*TAG_W+:TAG_W] == rsp_tag)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_join_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_pick_valid && req_joined[rp_pick_entry] |-> req_res[rp_pick_entry])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_join_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_due && rsp_joined |->
      (cl_rsp_fault[rsp_client*FAULT_W+:FAULT_W] != '0 ||
       (cl_rsp_ppn[rsp_client*PPN_W+:PPN_W] == rsp_ppn &&
        cl_rsp_size[rsp_client*SIZE_W+:SIZE_W] == rsp_size &&
        cl_rsp_span[rsp_client*SIZE_W+:SIZE_W] == rsp_span)) &&
      (rsp_fault == '0 || cl_rsp_fault[rsp_client*FAULT_W+:FAULT_W] != '0) &&
      (rsp_fault == '0 || rsp_leaf || cl_rsp_fault[rsp_client*FAULT_W+:FAULT_W] == rsp_fault ||
       (rsp_leaf2 && cl_rsp_fault[rsp_client*FAULT_W+:FAULT_W] == FAULT_GUEST_PAGE)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Check that a fault for the writes only sends every other attached request back
  for (genvar e = 0; e < PEND_N; e++) begin : gen_back
    a_write_only_back :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_back[e] |-> pb_state[e] == ST_RETURN)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
