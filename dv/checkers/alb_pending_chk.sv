// Pending buffer checker

module alb_pending_chk #(
    parameter int NCLI = 16,
    parameter int PEND_N = 64,
    parameter int PEND_W = 6,
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int CTXID_W = 16,
    parameter int VPN_W = 52,
    parameter int CRED_W = 4,
    parameter int RSP_CRED_MAX = 15,
    parameter int SK_N = 4,
    parameter int SK_W = 2,
    parameter int CLI_W = 4,
    parameter int TAG_W = 8,
    parameter int FAULT_W = 4,
    parameter int PPN_W = 44,
    parameter int SIZE_W = 3,
    parameter int PERM_W = 8,
    parameter int ACC_W = 2,
    parameter logic [ACC_W-1:0] ACC_WRITE = 2'd1,
    parameter int ST_W = 4,
    parameter logic [ST_W-1:0] ST_LOOKUP = 4'd2,
    parameter logic [ST_W-1:0] ST_CTXQ = 4'd3,
    parameter logic [ST_W-1:0] ST_DONE = 4'd6,
    parameter logic [ST_W-1:0] ST_RETURN = 4'd7,
    parameter logic [ST_W-1:0] ST_STALLED = 4'd8,
    parameter logic [FAULT_W-1:0] FAULT_GUEST_PAGE = 4'd2,
    parameter logic [FAULT_W-1:0] FAULT_NONE = 4'd0,
    parameter int GEN_W = 8,
    parameter int STAG_W = 14,
    parameter int LIMIT_W = 7,
    parameter logic [1:0] REL_RETRY = 2'd0,
    parameter logic [1:0] REL_ABORT = 2'd1,
    parameter logic [1:0] REL_TERM = 2'd2,
    parameter logic [ST_W-1:0] ST_QUEUED = 4'd1,
    parameter logic [ST_W-1:0] ST_PARKED = 4'd4,
    parameter int STARVE_CYCLES = 512
) (
    input logic clk,
    input logic rst_n,
    input logic in_pb_valid,
    input logic [PEND_W-1:0] alloc_entry,
    input logic pb_in_full,
    input logic [PEND_W:0] free_count,
    input logic [PEND_W:0] dq_count,
    input logic [SK_W:0] sk_count,
    input logic pb_cc_lk_valid,
    input logic cc_pb_lk_ready,
    input logic [CTXID_W-1:0] pb_cc_lk_ctxid,
    input logic [PEND_W-1:0] pb_cc_lk_entry,
    input logic lk2_valid,
    input logic [PEND_W-1:0] lk2_entry,
    input logic lk2_drop,
    input logic cc_pb_lk_rsp_valid,
    input logic [PEND_W-1:0] cc_pb_lk_rsp_entry,
    input logic [WALK_N-1:0] we_pb_free,
    input logic pb_we_start_valid,
    input logic [WALK_W-1:0] pb_we_start_walk,
    input logic pb_we_join_valid,
    input logic [ST_W-1:0] lk2_state,
    input logic c_valid,
    input logic c_drop,
    input logic [ST_W-1:0] c_state,
    input logic [ST_W-1:0] state[PEND_N],
    input logic rp_pick_valid,
    input logic [PEND_W-1:0] rp_pick_entry,
    input logic [NCLI*CRED_W-1:0] rp_credit_count,
    input logic [NCLI-1:0] cl_rsp_valid,
    input logic [NCLI-1:0] cl_rsp_credit,
    input logic [NCLI-1:0] pb_in_rsp_sent,
    input logic cq_inv_valid,
    input logic [2:0] cq_inv_scope,
    input logic [ST_W-1:0] pb_state[PEND_N],
    input logic [CLI_W-1:0] in_pb_client,
    input logic [TAG_W-1:0] in_pb_tag,
    input logic [NCLI*TAG_W-1:0] cl_rsp_tag,
    input logic [NCLI*FAULT_W-1:0] cl_rsp_fault,
    input logic [NCLI*PPN_W-1:0] cl_rsp_ppn,
    input logic [NCLI*SIZE_W-1:0] cl_rsp_size,
    input logic [NCLI*SIZE_W-1:0] cl_rsp_span,
    input logic [PEND_W-1:0] c_entry,
    input logic [CTXID_W-1:0] c_ctxid,
    input logic [VPN_W-1:0] c_vpn,
    input logic [WALK_N-1:0] c_match,
    input logic [WALK_N-1:0] wk_open,
    input logic [CTXID_W-1:0] wk_ctxid[WALK_N],
    input logic [VPN_W-1:0] wk_vpn[WALK_N],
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
    input logic [ACC_W-1:0] in_pb_acc,
    input logic pb_rg_busy,
    input logic rg_prq_en,
    input logic [LIMIT_W-1:0] rg_pb_prq_limit,
    input logic cq_pb_rel_valid,
    input logic [1:0] cq_pb_rel_kind,
    input logic [STAG_W-1:0] cq_pb_rel_stag,
    input logic [CTXID_W-1:0] cq_pb_rel_ctxid,
    input logic fq_pb_prq_room,
    input logic fq_pb_prq_err_valid,
    input logic [STAG_W-1:0] fq_pb_prq_err_stag,
    input logic pb_fq_rec_valid,
    input logic pb_fq_rec_prq,
    input logic [STAG_W-1:0] pb_fq_rec_stag,
    input logic pb_fq_prq_ovf,
    input logic [LIMIT_W-1:0] stall_count,
    input logic [GEN_W-1:0] gen[PEND_N],
    input logic [CTXID_W-1:0] entry_ctxid[PEND_N],
    input logic [PEND_N-1:0] entry_cand,
    input logic pb_we_starve,
    input logic head_wait_try,
    input logic [WALK_N-1:0] walk_free,
    input logic cc_pb_fill_valid,
    input logic cc_pb_fill_retry,
    input logic cc_pb_fill_fault,
    input logic [CTXID_W-1:0] cc_pb_fill_ctxid,
    input logic fl_insert,
    input logic sn_pb_inv_valid,
    input logic [CTXID_W-1:0] sn_pb_inv_ctxid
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

  // Receive a request only while the free count shows an entry, as the pending proof assumes
  // An entry picked for a response in the same cycle is free only from the next cycle, so it
  // cannot take the request.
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

  // Mark each entry whose context line is snooped after its lookup was accepted
  // A lookup accepted in the snoop cycle compares its tag after the snoop is applied, so the
  // pop cycle does not mark. A fill passed to the buffer in the snoop cycle is refused.
  logic [PEND_N-1:0] chk_named;
  logic [PEND_N-1:0] chk_snooped;

  always_comb begin
    for (int e = 0; e < PEND_N; e++) begin
      chk_named[e] = sn_pb_inv_valid && entry_ctxid[e] == sn_pb_inv_ctxid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_snooped <= '0;
    end else begin
      for (int e = 0; e < PEND_N; e++) begin
        chk_snooped[e] <= (pb_state[e] == ST_LOOKUP || pb_state[e] == ST_CTXQ) &&
            (chk_snooped[e] || chk_named[e]);
      end
    end
  end

  // Never dispatch a bundle read before a snoop of its context line
  a_snoop_no_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> !chk_snooped[c_entry] && !chk_named[c_entry])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_snoop_answer_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk2_valid && (chk_snooped[lk2_entry] || chk_named[lk2_entry]) |-> lk2_drop)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_snoop_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_insert |-> !(sn_pb_inv_valid && cc_pb_fill_ctxid == sn_pb_inv_ctxid))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Drop only the stages and slots whose context a snoop named
  a_snoop_answer_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk2_drop |-> lk2_valid && (chk_snooped[lk2_entry] || chk_named[lk2_entry]))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_snoop_slot_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_drop |-> !c_valid && c_state == ST_CTXQ && (chk_snooped[c_entry] || chk_named[c_entry]))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  for (genvar e = 0; e < PEND_N; e++) begin : gen_snoop_keep
    a_ctxq_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
        pb_state[e] == ST_CTXQ && !cq_inv_valid && !(c_drop && c_entry == PEND_W'(e)) |=>
        pb_state[e] != ST_RETURN)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  c_snoop_answer_drop :
  cover property (@(posedge clk) disable iff (!rst_n) lk2_drop);
  c_snoop_slot_drop :
  cover property (@(posedge clk) disable iff (!rst_n) c_drop);
  c_snoop_other_dispatch :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && sn_pb_inv_valid);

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

  // Starve: rise only after the head has waited its limit for a walk context with none free,
  // rise once it has, and fall once a walk context is free
  logic head_wait;
  int wait_run;
  int wait_streak;

  assign head_wait = head_wait_try && walk_free == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_run <= 0;
      wait_streak <= 0;
    end else begin
      if (walk_free != '0) begin
        wait_run <= 0;
      end else if (head_wait && wait_run < STARVE_CYCLES) begin
        wait_run <= wait_run + 1;
      end
      if (!head_wait) begin
        wait_streak <= 0;
      end else if (wait_streak < STARVE_CYCLES) begin
        wait_streak <= wait_streak + 1;
      end
    end
  end

  a_starve_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      pb_we_starve |-> $past(wait_run) >= STARVE_CYCLES - 1)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_starve_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_wait && wait_streak >= STARVE_CYCLES - 1 |=> pb_we_starve)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_starve_fall :
  assert property (@(posedge clk) disable iff (!rst_n) walk_free != '0 |=> !pb_we_starve)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  c_starve :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(pb_we_starve) && pb_we_start_valid);

  // A retry notice is never taken by the fill bypass and sends every parked entry of its
  // context back to dispatch
  a_retry_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_pb_fill_valid && cc_pb_fill_retry |-> !cc_pb_fill_fault)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_retry_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_pb_fill_valid && cc_pb_fill_retry |-> !fl_insert)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  for (genvar e = 0; e < PEND_N; e++) begin : gen_retry
    a_retry_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        cc_pb_fill_valid && cc_pb_fill_retry && pb_state[e] == ST_PARKED &&
        entry_ctxid[e] == cc_pb_fill_ctxid |=>
        pb_state[e] == ST_RETURN || pb_state[e] == ST_QUEUED)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end
  logic [PEND_N-1:0] retry_parked;

  always_comb begin
    for (int e = 0; e < PEND_N; e++) begin
      retry_parked[e] = pb_state[e] == ST_PARKED && entry_ctxid[e] == cc_pb_fill_ctxid;
    end
  end

  c_retry_parked :
  cover property (@(posedge clk) disable iff (!rst_n) cc_pb_fill_valid && cc_pb_fill_retry &&
      $countones(retry_parked) > 1);

  // A request that a fault for the writes only sent back walks alone until freed: it never
  // joins, and nothing joins the walk that it starts
  logic [PEND_N-1:0] att;
  logic [WALK_W-1:0] att_walk[PEND_N];
  logic [PEND_N-1:0] solo;
  logic [WALK_N-1:0] walk_solo;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      att <= '0;
      solo <= '0;
      walk_solo <= '0;
    end else begin
      for (int e = 0; e < PEND_N; e++) begin
        if (in_pb_valid && alloc_entry == e) begin
          att[e]  <= 1'b0;
          solo[e] <= 1'b0;
        end else if (c_valid && c_entry == e && pb_state[e] == ST_CTXQ &&
                     (pb_we_start_valid || (pb_we_join_valid && we_pb_join_ok))) begin
          att[e] <= 1'b1;
          att_walk[e] <= pb_we_start_valid ? pb_we_start_walk : pb_we_join_walk;
        end else if (att[e] && we_pb_res_valid && we_pb_res_walk == att_walk[e]) begin
          att[e] <= 1'b0;
          if (!we_pb_res_kind && !cq_inv_valid && we_pb_res_write_only && req_acc[e] != ACC_WRITE) begin
            solo[e] <= 1'b1;
          end
        end else if (pb_state[e] == ST_RETURN) begin
          att[e] <= 1'b0;
        end
      end
      if (pb_we_start_valid) walk_solo[pb_we_start_walk] <= solo[c_entry];
    end
  end

  a_solo_no_join :
  assert property (@(posedge clk) disable iff (!rst_n) pb_we_join_valid |-> !solo[c_entry])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_solo_not_joined :
  assert property (@(posedge clk) disable iff (!rst_n)
      pb_we_join_valid |-> !walk_solo[pb_we_join_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  c_solo_start :
  cover property (@(posedge clk) disable iff (!rst_n) pb_we_start_valid && solo[c_entry]);

  // The head's join compare, selected from the compares of every slot, equals a compare of the
  // head's own context and page with each open walk copy
  logic [WALK_N-1:0] head_match;

  always_comb begin
    for (int w = 0; w < WALK_N; w++) begin
      head_match[w] = wk_open[w] && wk_ctxid[w] == c_ctxid && wk_vpn[w] == c_vpn;
    end
  end

  a_head_match :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid |-> c_match == head_match)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  c_head_match :
  cover property (@(posedge clk) disable iff (!rst_n) c_valid && (c_match != '0));

  // Stalls and their releases

  logic [PEND_N-1:0] stalled;
  logic [PEND_N-1:0] stalled_q;
  logic [PEND_N-1:0] release_ok_q;
  logic [PEND_N-1:0] release_answer_q;
  logic [PEND_N-1:0] chk_suppressed;
  logic [PEND_N-1:0] chk_answered;
  logic prq_rec;
  logic [PEND_W-1:0] prq_entry;
  logic [GEN_W-1:0] prq_gen;
  logic prq_rec_q;
  logic [PEND_W-1:0] prq_entry_q;
  logic [GEN_W-1:0] prq_gen_q;
  logic cmd_stale;
  logic rsp_answered;

  always_comb begin
    for (int e = 0; e < PEND_N; e++) stalled[e] = pb_state[e] == ST_STALLED;
  end

  assign prq_rec = pb_fq_rec_valid && pb_fq_rec_prq;
  assign prq_entry = pb_fq_rec_stag[PEND_W-1:0];
  assign prq_gen = pb_fq_rec_stag[STAG_W-1:PEND_W];

  // Model the releases allowed in each cycle, and the entries whose stalling is suppressed or
  // that software answered, from the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= '0;
      release_ok_q <= '0;
      release_answer_q <= '0;
      chk_suppressed <= '0;
      chk_answered <= '0;
      prq_rec_q <= 1'b0;
      prq_entry_q <= '0;
      prq_gen_q <= '0;
      rsp_answered <= 1'b0;
    end else begin
      rsp_answered <= rp_pick_valid && chk_answered[rp_pick_entry];
      stalled_q <= stalled;
      prq_rec_q <= prq_rec;
      prq_entry_q <= prq_entry;
      prq_gen_q <= prq_gen;
      for (int e = 0; e < PEND_N; e++) begin
        logic tag_cmd;
        logic tag_err;
        logic answer;
        logic suppress;
        tag_cmd = cq_pb_rel_stag == {gen[e], PEND_W'(e)};
        tag_err = fq_pb_prq_err_valid && fq_pb_prq_err_stag == {gen[e], PEND_W'(e)};
        answer = cq_pb_rel_valid && ((cq_pb_rel_kind == REL_ABORT && tag_cmd) ||
                                     (cq_pb_rel_kind == REL_TERM && cq_pb_rel_ctxid == entry_ctxid[e]));
        suppress = !rg_prq_en || tag_err;
        release_ok_q[e] <= answer || suppress || (cq_pb_rel_valid && cq_pb_rel_kind == REL_RETRY && tag_cmd);
        release_answer_q[e] <= answer;
        if (rp_pick_valid && rp_pick_entry == e) begin
          chk_suppressed[e] <= 1'b0;
          chk_answered[e] <= 1'b0;
        end else if (stalled[e] && answer) begin
          chk_answered[e] <= 1'b1;
        end else if (stalled[e] && suppress) begin
          chk_suppressed[e] <= 1'b1;
        end
      end
    end
  end

  // Count every stalled entry, and stall only within the limit, with the ring enabled and room
  a_stall_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(stalled) == int'(stall_count))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_stall_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      prq_rec |-> stall_count < rg_pb_prq_limit && rg_prq_en && fq_pb_prq_room)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_stall_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      prq_rec |=> $countones(stalled) <= int'($past(rg_pb_prq_limit)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Send the page request of a stall on the record path, exactly one per stall
  a_prq_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      prq_rec |=> stalled[prq_entry_q] && !stalled_q[prq_entry_q] && gen[prq_entry_q] == prq_gen_q)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_prq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) pb_fq_prq_ovf |-> rg_prq_en && !prq_rec)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Keep a request outstanding while it is stalled
  a_stall_busy :
  assert property (@(posedge clk) disable iff (!rst_n) stalled != '0 |-> pb_rg_busy)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Send no fault that waits for its stall decision
  a_stall_decided :
  assert property (@(posedge clk) disable iff (!rst_n) rp_pick_valid |-> !entry_cand[rp_pick_entry])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  for (genvar e = 0; e < PEND_N; e++) begin : gen_stall
    // Enter the stalled state only with its page request
    a_stall_enter :
    assert property (@(posedge clk) disable iff (!rst_n)
        stalled[e] && !stalled_q[e] |-> prq_rec_q && prq_entry_q == PEND_W'(e))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Hold no walk and no response while stalled, and stay in use
    a_stall_no_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
        stalled[e] |-> !(req_joined[e] && !req_res[e]) && chk_used[e] &&
        !(c_valid && c_entry == PEND_W'(e)) && !(rp_pick_valid && rp_pick_entry == PEND_W'(e)))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Leave the stalled state only by a release, to dispatch or, by ABORT or STALL_TERM, answered
    a_stall_leave :
    assert property (@(posedge clk) disable iff (!rst_n)
        stalled_q[e] && !stalled[e] |-> release_ok_q[e] &&
        pb_state[e] == (release_answer_q[e] ? ST_DONE : ST_RETURN))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_stall_disable :
    assert property (@(posedge clk) disable iff (!rst_n) stalled[e] && !rg_prq_en |=> !stalled[e])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Never stall an entry whose stalling is suppressed or that software answered
    a_stall_suppressed :
    assert property (@(posedge clk) disable iff (!rst_n)
        prq_rec && prq_entry == PEND_W'(e) |-> !chk_suppressed[e] && !chk_answered[e])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_answered_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_answered[e] |-> !stalled[e] && (pb_state[e] == ST_DONE || !chk_used[e]))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // Answer an entry released by ABORT or STALL_TERM with its fault
  a_answered_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_answered |-> cl_rsp_fault[rsp_client*FAULT_W+:FAULT_W] != FAULT_NONE)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Cover a stall, each release, a stale tag, an overflow and the limit
  assign cmd_stale = cq_pb_rel_valid && cq_pb_rel_kind != REL_TERM &&
      !stalled[cq_pb_rel_stag[PEND_W-1:0]];

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) prq_rec);
  c_release_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      (stalled_q & ~stalled) != '0 && $past(cq_pb_rel_valid && cq_pb_rel_kind == REL_RETRY));
  c_release_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      (stalled_q & ~stalled) != '0 && $past(cq_pb_rel_valid && cq_pb_rel_kind == REL_ABORT));
  c_release_term :
  cover property (@(posedge clk) disable iff (!rst_n)
      (stalled_q & ~stalled) != '0 && $past(cq_pb_rel_valid && cq_pb_rel_kind == REL_TERM));
  c_release_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      (stalled_q & ~stalled) != '0 && $past(fq_pb_prq_err_valid));
  c_release_disable :
  cover property (@(posedge clk) disable iff (!rst_n)
      (stalled_q & ~stalled) != '0 && $past(!rg_prq_en));
  c_release_stale :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_stale);
  c_prq_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) pb_fq_prq_ovf);
  c_prq_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      pb_fq_prq_ovf && stall_count >= rg_pb_prq_limit);
  c_prq_two_gens :
  cover property (@(posedge clk) disable iff (!rst_n) prq_rec && prq_gen > 1);

endmodule
