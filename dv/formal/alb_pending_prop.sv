// Pending buffer proof properties

module alb_pending_prop #(
    parameter int NCLI = 16,
    parameter int CLI_W = 4,
    parameter int TAG_W = 8,
    parameter int PEND_N = 64,
    parameter int PEND_W = 6,
    parameter int WALK_W = 4,
    parameter int CRED_W = 4,
    parameter int CRED_MAX = 15,
    parameter int FAULT_W = 4,
    parameter int PPN_W = 44,
    parameter int SIZE_W = 3,
    parameter int PERM_W = 8,
    parameter logic [FAULT_W-1:0] FAULT_NONE = '0,
    parameter int PTE_V = 0,
    parameter logic [FAULT_W-1:0] FAULT_GUEST_PAGE = 4'd2,
    parameter int STAG_W = 14,
    parameter int LIMIT_W = 7,
    parameter int CTXID_W = 16,
    parameter int SK_N = 4,
    parameter int SK_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_pb_valid,
    input logic [CLI_W-1:0] in_pb_client,
    input logic [TAG_W-1:0] in_pb_tag,
    input logic pb_in_full,
    input logic pb_we_start_valid,
    input logic pb_we_join_valid,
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
    input logic cq_inv_valid,
    input logic [NCLI-1:0] cl_rsp_valid,
    input logic [NCLI*TAG_W-1:0] cl_rsp_tag,
    input logic [NCLI*FAULT_W-1:0] cl_rsp_fault,
    input logic [NCLI*PPN_W-1:0] cl_rsp_ppn,
    input logic [NCLI*SIZE_W-1:0] cl_rsp_size,
    input logic [NCLI*SIZE_W-1:0] cl_rsp_span,
    input logic [NCLI-1:0] cl_rsp_credit,
    input logic [NCLI*CRED_W-1:0] rp_credit_count,
    input logic [PEND_W-1:0] alloc_entry,
    input logic rp_pick_valid,
    input logic [PEND_W-1:0] rp_pick_entry,
    input logic c_valid,
    input logic [PEND_W-1:0] c_entry,
    input logic [PEND_W:0] free_count,
    input logic [TAG_W-1:0] entry_tag,
    input logic [WALK_W-1:0] entry_walk,
    input logic [FAULT_W-1:0] entry_fault,
    input logic [PPN_W-1:0] entry_ppn,
    input logic [SIZE_W-1:0] entry_size,
    input logic [SIZE_W-1:0] entry_span,
    input logic rg_prq_en,
    input logic pb_fq_rec_valid,
    input logic pb_fq_rec_prq,
    input logic [STAG_W-1:0] pb_fq_rec_stag,
    input logic [LIMIT_W-1:0] stall_count,
    input logic cc_pb_fill_valid,
    input logic cc_pb_fill_retry,
    input logic cc_pb_fill_fault,
    input logic [CTXID_W-1:0] cc_pb_fill_ctxid,
    input logic fl_insert,
    input logic head_solo,
    input logic join_walk_solo,
    input logic [CTXID_W-1:0] entry_ctxid,
    input logic sn_pb_inv_valid,
    input logic [CTXID_W-1:0] sn_pb_inv_ctxid,
    input logic lk1_valid,
    input logic lk2_valid,
    input logic [CTXID_W-1:0] lk2_ctxid,
    input logic lk2_snooped,
    input logic lk_hit,
    input logic [CTXID_W-1:0] head_ctxid,
    input logic [SK_N-1:0] sk_stale,
    input logic [CTXID_W-1:0] sk_ctxid[SK_N],
    input logic [SK_W-1:0] sk_rd,
    input logic [SK_W-1:0] sk_wr,
    input logic [SK_W:0] sk_count,
    input logic c_pop,
    input logic ctx_flush
);

  localparam logic [3:0] ST_FREE = 4'd0;
  localparam logic [3:0] ST_QUEUED = 4'd1;
  localparam logic [3:0] ST_PARKED = 4'd4;
  localparam logic [3:0] ST_CTXQ = 4'd3;
  localparam logic [3:0] ST_WALK = 4'd5;
  localparam logic [3:0] ST_DONE = 4'd6;
  localparam logic [3:0] ST_RETURN = 4'd7;
  localparam logic [3:0] ST_STALLED = 4'd8;

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  // Take a request only while an entry is free, as the intake's counts keep one
  // An entry picked for a response is free only from the next cycle, so it is not counted.
  always @(*) begin
    if (rst_n && in_pb_valid) assume (free_count != '0);
  end

  // Keep the full flag of the cycle before, for the lemma on the free count
  logic f_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_full_q <= 1'b0;
    else f_full_q <= pb_in_full;
  end

  // Track one entry, whichever it is
  logic [PEND_W-1:0] f_entry_q;

  always @(posedge clk) f_entry_q <= f_entry_q;

  logic [3:0] f_state;
  logic f_alloc;
  logic f_pick;
  logic f_dispatch;
  logic f_join;
  logic f_result;

  assign f_state = alb_pending.u_entries.pb_state_q[f_entry_q];
  assign f_alloc = in_pb_valid && alloc_entry == f_entry_q;
  assign f_pick = rp_pick_valid && rp_pick_entry == f_entry_q;
  assign f_dispatch = c_valid && c_entry == f_entry_q && f_state == ST_CTXQ;
  assign f_join = f_dispatch && pb_we_join_valid && we_pb_join_ok;

  // Record the request of the entry and the walk that it joined
  logic f_live_q;
  logic [CLI_W-1:0] f_client_q;
  logic [TAG_W-1:0] f_tag_q;
  logic f_joined_q;
  logic [WALK_W-1:0] f_walk_q;
  logic f_res_q;
  logic [FAULT_W-1:0] f_fault_q;
  logic [PPN_W-1:0] f_ppn_q;
  logic [SIZE_W-1:0] f_size_q;
  logic [SIZE_W-1:0] f_span_q;
  logic f_leaf_q;
  logic f_leaf2_q;

  assign f_result = f_joined_q && !f_res_q && we_pb_res_valid && we_pb_res_walk == f_walk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_live_q <= 1'b0;
      f_client_q <= '0;
      f_tag_q <= '0;
      f_joined_q <= 1'b0;
      f_walk_q <= '0;
      f_res_q <= 1'b0;
      f_fault_q <= '0;
      f_ppn_q <= '0;
      f_size_q <= '0;
      f_span_q <= '0;
      f_leaf_q <= 1'b0;
      f_leaf2_q <= 1'b0;
    end else begin
      if (f_alloc) begin
        f_live_q <= 1'b1;
        f_client_q <= in_pb_client;
        f_tag_q <= in_pb_tag;
        f_joined_q <= 1'b0;
      end else if (f_pick) begin
        f_live_q <= 1'b0;
      end
      if (f_dispatch) begin
        f_joined_q <= f_join;
        f_walk_q <= pb_we_join_walk;
        f_res_q <= 1'b0;
      end else if ((f_result && (we_pb_res_kind || cq_inv_valid)) || f_state == ST_RETURN) begin
        f_joined_q <= 1'b0;
      end else if (f_result) begin
        f_res_q <= 1'b1;
        f_fault_q <= we_pb_res_fault;
        f_ppn_q <= we_pb_res_ppn;
        f_size_q <= we_pb_res_size;
        f_span_q <= we_pb_res_span;
        f_leaf_q <= we_pb_res_perm[PTE_V];
        // A refusing final second-stage leaf (bits 1 to 4 are R, W, X and U) may turn the fault
        // into a guest-page fault
        f_leaf2_q <= we_pb_res_perm2[PTE_V] && !(&we_pb_res_perm2[4:1]);
      end
    end
  end

  // Carry the pick of the tracked entry to its response cycle
  logic f_sent_q;
  logic f_check_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_sent_q  <= 1'b0;
      f_check_q <= 1'b0;
    end else begin
      f_sent_q  <= f_pick;
      f_check_q <= f_pick && f_joined_q;
    end
  end

  logic [TAG_W-1:0] f_rsp_tag;
  logic [FAULT_W-1:0] f_rsp_fault;
  logic [PPN_W-1:0] f_rsp_ppn;
  logic [SIZE_W-1:0] f_rsp_size;
  logic [SIZE_W-1:0] f_rsp_span;

  assign f_rsp_tag = cl_rsp_tag[f_client_q*TAG_W+:TAG_W];
  assign f_rsp_fault = cl_rsp_fault[f_client_q*FAULT_W+:FAULT_W];
  assign f_rsp_ppn = cl_rsp_ppn[f_client_q*PPN_W+:PPN_W];
  assign f_rsp_size = cl_rsp_size[f_client_q*SIZE_W+:SIZE_W];
  assign f_rsp_span = cl_rsp_span[f_client_q*SIZE_W+:SIZE_W];

  // Allocate only an entry whose request was answered, and answer a request only once
  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !f_alloc || !f_live_q);
  a_pick_live :
  assert property (@(posedge clk) !rst_n || !f_pick || f_live_q);

  // Answer the request of the entry on its own client's port with its tag
  a_rsp_request :
  assert property (@(posedge clk) !rst_n || !f_sent_q ||
      (cl_rsp_valid == (NCLI'(1) << f_client_q) && f_rsp_tag == f_tag_q));

  // Answer a joined request only after its walk's result, and with that result
  a_join_done :
  assert property (@(posedge clk) !rst_n || !f_pick || !f_joined_q || f_res_q);
  a_join_result :
  assert property (@(posedge clk) !rst_n || !f_check_q ||
      ((f_rsp_fault != FAULT_NONE || (f_rsp_ppn == f_ppn_q && f_rsp_size == f_size_q &&
                                      f_rsp_span == f_span_q)) &&
       (f_fault_q == FAULT_NONE || f_rsp_fault != FAULT_NONE) &&
       (f_fault_q == FAULT_NONE || f_leaf_q || f_rsp_fault == f_fault_q ||
        (f_leaf2_q && f_rsp_fault == FAULT_GUEST_PAGE))));

  // Send a response only on a credit held in the cycle before
  for (genvar c = 0; c < NCLI; c++) begin : g_client
    logic [CRED_W-1:0] f_credit_q;
    logic [CRED_W:0] f_credit_next;

    assign f_credit_next = f_credit_q + cl_rsp_credit[c] - cl_rsp_valid[c];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) f_credit_q <= '0;
      else f_credit_q <= (f_credit_next > CRED_MAX) ? CRED_MAX[CRED_W-1:0] : f_credit_next[CRED_W-1:0];
    end

    a_rsp_credit :
    assert property (@(posedge clk) !rst_n || !cl_rsp_valid[c] || f_credit_q != '0);

    // Relate the credit count of the unit to the ports, for the induction step
    a_credit_count :
    assert property (@(posedge clk) !rst_n ||
        rp_credit_count[c*CRED_W+:CRED_W] + cl_rsp_valid[c] == f_credit_q);
  end

  // Tie the free count and the tracked entry to the unit's registers, for the induction step
  logic [PEND_W:0] f_free_n;

  always @(*) begin
    f_free_n = '0;
    for (int e = 0; e < PEND_N; e++) f_free_n = f_free_n + (alb_pending.u_entries.pb_state_q[e] == ST_FREE);
  end

  a_free_count :
  assert property (@(posedge clk) !rst_n || (free_count == f_free_n &&
      pb_in_full == (f_full_q ? free_count == '0 : free_count < 2)));
  a_entry :
  assert property (@(posedge clk) !rst_n || (f_live_q == (f_state != ST_FREE) &&
      (!f_live_q || (alb_pending.pb_client_q[f_entry_q*CLI_W+:CLI_W] == f_client_q &&
                     entry_tag == f_tag_q))));
  a_entry_walk :
  assert property (@(posedge clk) !rst_n || !f_joined_q ||
      (f_res_q ? (f_state == ST_DONE || f_state == ST_RETURN || f_state == ST_FREE ||
                  f_state == ST_STALLED) :
                 (f_state == ST_WALK && entry_walk == f_walk_q)));
  a_entry_result :
  assert property (@(posedge clk) !rst_n || !f_joined_q || !f_res_q ||
      (f_state != ST_DONE && f_state != ST_STALLED) ||
      ((entry_fault != FAULT_NONE ||
        (entry_ppn == f_ppn_q && entry_size == f_size_q &&
         entry_span == f_span_q)) &&
       (f_fault_q == FAULT_NONE || entry_fault != FAULT_NONE) &&
       (f_fault_q == FAULT_NONE || f_leaf_q || entry_fault == f_fault_q ||
        (f_leaf2_q && entry_fault == FAULT_GUEST_PAGE))));

  // Stalls: a stalled request stays outstanding and is answered once, after a release

  logic [3:0] f_state_q;
  logic f_prq_q;
  logic f_off_q;
  logic f_answered_q;
  logic f_answered;
  logic f_answer_check_q;

  assign f_answered = f_answered_q || (f_state_q == ST_STALLED && f_state == ST_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_state_q <= ST_FREE;
      f_prq_q <= 1'b0;
      f_off_q <= 1'b0;
      f_answered_q <= 1'b0;
      f_answer_check_q <= 1'b0;
    end else begin
      f_state_q <= f_state;
      f_prq_q <= pb_fq_rec_valid && pb_fq_rec_prq && pb_fq_rec_stag[PEND_W-1:0] == f_entry_q;
      f_off_q <= f_state == ST_STALLED && !rg_prq_en;
      f_answer_check_q <= f_pick && f_answered;
      f_answered_q <= f_answered && !f_alloc && !f_pick;
    end
  end

  // Stall only with a page request, answer no stalled entry, release every one when the ring is
  // disabled, never stall an answered entry again, and answer it with its fault
  a_stall_record :
  assert property (@(posedge clk) !rst_n || f_state != ST_STALLED || f_state_q == ST_STALLED ||
      f_prq_q);
  a_stall_pick :
  assert property (@(posedge clk) !rst_n || !f_pick || f_state == ST_DONE);
  a_stall_disable :
  assert property (@(posedge clk) !rst_n || !f_off_q || f_state != ST_STALLED);
  a_answered :
  assert property (@(posedge clk) !rst_n || !f_answered || f_state == ST_DONE);
  a_answered_fault :
  assert property (@(posedge clk) !rst_n || !f_answer_check_q || f_rsp_fault != FAULT_NONE);

  // Tie the stall count and the stalled entry's fault to the unit's registers, for the induction
  // step
  logic [PEND_W:0] f_stalled_n;

  always @(*) begin
    f_stalled_n = '0;
    for (int e = 0; e < PEND_N; e++) f_stalled_n = f_stalled_n + (alb_pending.u_entries.pb_state_q[e] == ST_STALLED);
  end

  a_stall_count :
  assert property (@(posedge clk) !rst_n || stall_count == LIMIT_W'(f_stalled_n));
  a_stall_fault :
  assert property (@(posedge clk) !rst_n ||
      (f_state != ST_STALLED && !alb_pending.u_entries.pb_abort_q[f_entry_q] &&
       !(f_state == ST_DONE && alb_pending.u_entries.pb_cand_q[f_entry_q])) ||
      entry_fault != FAULT_NONE);
  a_answered_cand :
  assert property (@(posedge clk) !rst_n || !alb_pending.u_entries.pb_abort_q[f_entry_q] ||
      (f_state == ST_DONE && !alb_pending.u_entries.pb_cand_q[f_entry_q]));
  a_answered_state :
  assert property (@(posedge clk) !rst_n ||
      f_answered == alb_pending.u_entries.pb_abort_q[f_entry_q]);

  // A retry notice is never taken by the fill bypass, and sends the tracked entry back to
  // dispatch when it is parked on that context
  logic f_retry_q;

  always @(*) begin
    if (rst_n && cc_pb_fill_valid && cc_pb_fill_retry) assume (!cc_pb_fill_fault);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_retry_q <= 1'b0;
    else f_retry_q <= cc_pb_fill_valid && cc_pb_fill_retry && f_state == ST_PARKED &&
        entry_ctxid == cc_pb_fill_ctxid;
  end

  a_retry_bypass :
  assert property (@(posedge clk) !rst_n || !(cc_pb_fill_valid && cc_pb_fill_retry) || !fl_insert);
  a_retry_parked :
  assert property (@(posedge clk) !rst_n || !f_retry_q || f_state == ST_RETURN ||
      f_state == ST_QUEUED);

  // A snoop drops the lookup answer and the head that it names, in its own cycle or, for the
  // answer, the cycle before, and a fill that it names never passes the lookup
  a_snoop_answer :
  assert property (@(posedge clk) !rst_n || !lk_hit ||
      !(lk2_snooped || (sn_pb_inv_valid && lk2_ctxid == sn_pb_inv_ctxid)));
  a_snoop_head :
  assert property (@(posedge clk) !rst_n || !c_valid ||
      !(sn_pb_inv_valid && head_ctxid == sn_pb_inv_ctxid));
  a_snoop_fill :
  assert property (@(posedge clk) !rst_n || !fl_insert ||
      !(sn_pb_inv_valid && cc_pb_fill_ctxid == sn_pb_inv_ctxid));

  // Room for every lookup in flight, and pointers that agree with the count, for the induction
  // step
  a_inv_sk_ptr :
  assert property (@(posedge clk) !rst_n || sk_wr == sk_rd + sk_count[SK_W-1:0]);
  a_inv_sk_room :
  assert property (@(posedge clk) !rst_n ||
      ({1'b0, sk_count} + {{SK_W{1'b0}}, lk1_valid} + {{SK_W{1'b0}}, lk2_valid}) <= (SK_W + 1)'(SK_N));

  // A slot that a snoop names stays stale until it leaves the buffer, and a stale head is never
  // dispatched
  logic [SK_N-1:0] f_slot_named_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_slot_named_q <= '0;
    end else begin
      for (int i = 0; i < SK_N; i++) begin
        f_slot_named_q[i] <= sn_pb_inv_valid && sk_ctxid[i] == sn_pb_inv_ctxid && !ctx_flush &&
            (SK_W'(i - int'(sk_rd)) < sk_count) && !(c_pop && sk_rd == SK_W'(i));
      end
    end
  end

  for (genvar i = 0; i < SK_N; i++) begin : g_slot
    a_snoop_slot :
    assert property (@(posedge clk) !rst_n || !f_slot_named_q[i] || sk_stale[i]);
  end
  a_stale_head :
  assert property (@(posedge clk) !rst_n || !c_valid || !sk_stale[sk_rd]);

  // A head that walks alone never joins, and no head joins a walk started by one
  a_solo_join :
  assert property (@(posedge clk) !rst_n || !pb_we_join_valid || !head_solo);
  a_solo_joined :
  assert property (@(posedge clk) !rst_n || !pb_we_join_valid || !join_walk_solo);

endmodule

bind alb_pending alb_pending_prop #(
    .NCLI(ALB_NCLI),
    .CLI_W(ALB_CLI_W),
    .TAG_W(ALB_TAG_W),
    .PEND_N(ALB_PEND_N),
    .PEND_W(ALB_PEND_W),
    .WALK_W(ALB_WALK_W),
    .CRED_W(ALB_CRED_W),
    .CRED_MAX(ALB_RSP_CRED_MAX),
    .FAULT_W(ALB_FAULT_W),
    .PPN_W(ALB_PPN_W),
    .SIZE_W(ALB_SIZE_W),
    .PERM_W(ALB_PERM_W),
    .FAULT_NONE(ALB_FAULT_NONE),
    .PTE_V(ALB_PTE_V),
    .FAULT_GUEST_PAGE(ALB_FAULT_GUEST_PAGE),
    .STAG_W(ALB_STAG_W),
    .LIMIT_W(ALB_PRQ_LIMIT_W),
    .CTXID_W(ALB_CTXID_W),
    .SK_N(PB_SK_N),
    .SK_W(PB_SK_W)
) u_prop (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_pb_valid      (in_pb_valid),
    .in_pb_client     (in_pb_client),
    .in_pb_tag        (in_pb_tag),
    .pb_in_full       (pb_in_full),
    .pb_we_start_valid(pb_we_start_valid),
    .pb_we_join_valid (pb_we_join_valid),
    .pb_we_join_walk  (pb_we_join_walk),
    .we_pb_join_ok    (we_pb_join_ok),
    .we_pb_res_valid  (we_pb_res_valid),
    .we_pb_res_walk   (we_pb_res_walk),
    .we_pb_res_kind   (we_pb_res_kind),
    .we_pb_res_fault  (we_pb_res_fault),
    .we_pb_res_ppn    (we_pb_res_ppn),
    .we_pb_res_size   (we_pb_res_size),
    .we_pb_res_span   (we_pb_res_span),
    .we_pb_res_perm   (we_pb_res_perm),
    .we_pb_res_perm2  (we_pb_res_perm2),
    .cq_inv_valid     (cq_inv_valid),
    .cl_rsp_valid     (cl_rsp_valid),
    .cl_rsp_tag       (cl_rsp_tag),
    .cl_rsp_fault     (cl_rsp_fault),
    .cl_rsp_ppn       (cl_rsp_ppn),
    .cl_rsp_size      (cl_rsp_size),
    .cl_rsp_span      (cl_rsp_span),
    .cl_rsp_credit    (cl_rsp_credit),
    .rp_credit_count  (rp_credit_count),
    .alloc_entry      (pb_alloc_entry),
    .rp_pick_valid    (rp_pick_valid),
    .rp_pick_entry    (rp_pick_entry),
    .c_valid          (c_valid),
    .c_entry          (c_entry),
    .free_count       (pb_free_count_q),
    .entry_tag        (u_entries.pb_tag_q[u_prop.f_entry_q]),
    .entry_walk       (u_entries.pb_walk_q[u_prop.f_entry_q]),
    .entry_fault      (u_entries.pb_fault_q[u_prop.f_entry_q]),
    .entry_ppn        (u_entries.pb_ppn_q[u_prop.f_entry_q]),
    .entry_size       (u_entries.pb_size_q[u_prop.f_entry_q]),
    .entry_span       (u_entries.pb_span_q[u_prop.f_entry_q]),
    .rg_prq_en        (rg_prq_en),
    .pb_fq_rec_valid  (pb_fq_rec_valid),
    .pb_fq_rec_prq    (pb_fq_rec_prq),
    .pb_fq_rec_stag   (pb_fq_rec_stag),
    .stall_count      (u_stall.sc_count),
    .cc_pb_fill_valid (cc_pb_fill_valid),
    .cc_pb_fill_retry (cc_pb_fill_retry),
    .cc_pb_fill_fault (cc_pb_fill_fault),
    .cc_pb_fill_ctxid (cc_pb_fill_ctxid),
    .fl_insert        (fl_insert),
    .head_solo        (u_dispatch.c_solo),
    .join_walk_solo   (u_dispatch.wk_solo_q[pb_we_join_walk]),
    .entry_ctxid      (u_entries.pb_ctxid_q[u_prop.f_entry_q]),
    .sn_pb_inv_valid  (sn_pb_inv_valid),
    .sn_pb_inv_ctxid  (sn_pb_inv_ctxid),
    .lk1_valid        (u_dispatch.lk1_valid_q),
    .lk2_valid        (lk2_valid_q),
    .lk2_ctxid        (u_dispatch.lk2_ctxid_q),
    .lk2_snooped      (u_dispatch.lk2_snooped_q),
    .lk_hit           (lk_hit),
    .head_ctxid       (u_dispatch.c_ctxid),
    .sk_stale         (u_dispatch.sk_stale_q),
    .sk_ctxid         (u_dispatch.sk_ctxid_q),
    .sk_rd            (u_dispatch.sk_rd_q),
    .sk_wr            (u_dispatch.sk_wr_q),
    .sk_count         (u_dispatch.sk_count_q),
    .c_pop            (u_dispatch.c_pop),
    .ctx_flush        (ctx_flush)
);
