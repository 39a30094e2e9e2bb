// Walk contexts of the engine

module alb_walk_bank (
    clk,
    rst_n,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_acc,
    pb_we_start_ctx,
    pb_we_starve,
    pb_we_join_valid,
    pb_we_join_walk,
    pb_we_join_acc,
    lb_we_rsp_valid,
    lb_we_rsp_walk,
    lb_we_rsp_status,
    lb_we_rsp_data,
    lb_we_beat_valid,
    lb_we_beat_walks,
    lb_we_beat_data,
    lb_we_beat_err,
    lb_we_retry_wake,
    lb_we_line_valid,
    lb_we_line_walk,
    lb_we_wait_poison,
    wc_we_lk_valid,
    wc_we_lk_walk,
    wc_we_lk_hit,
    wc_we_lk_level,
    wc_we_lk_ppn,
    wc_we_lk_gt,
    wc_we_lk_perm,
    wc_we_replay,
    ax_we_amo_done,
    ax_we_amo_done_walk,
    ax_we_amo_done_ok,
    ax_we_amo_done_err,
    wk_fill_count_flat,
    hash_positions,
    hash_restore_addrs,
    inv_now,
    victim,
    amo_live,
    amo_close_q,
    chk_grant,
    chk_fire,
    step_grant,
    step_fire,
    lk_grant,
    lk_fire,
    amo_grant,
    out_grant,
    out_fire,
    chk_pte,
    chk_next,
    chk_leaf,
    chk_fault,
    chk_update,
    chk_perm,
    chk_ppn,
    chk_size,
    chk_next_level,
    chk_next_addr,
    chk_direct,
    chk_fast,
    chk_spec_lk,
    chk_sub_gpa,
    chk_rec_level,
    chk_rec_addr,
    chk_sub,
    chk_resume,
    chk_rewalk,
    chk_rewalk_dirty_only,
    chk_issue_addr,
    start_canon,
    hash_first_addrs,
    hash_hit_walks,
    hash_turn_valid,
    hash_turn_walk,
    step_addr,
    rec_hit_walks,
    rec_hit_points,
    rec_hit_counts,
    rec_hit_line,
    start_inv,
    fill_valid_q,
    fill_walk_q,
    amo_load,
    amo_accessed,
    we_pb_free,
    we_pb_open,
    we_pb_join_ok,
    ev_rsp,
    wk_apply,
    we_lb_leave,
    wk_ev_lookup,
    wk_ev_lookup2,
    wk_top_flat,
    wk_s2top_flat,
    wk_sub_start,
    wk_state_flat,
    wk_ctxid_flat,
    wk_va_flat,
    wk_acc_flat,
    wk_mode_flat,
    wk_asid_flat,
    wk_vmid_flat,
    wk_root_flat,
    wk_s2mode_flat,
    wk_s2root_flat,
    wk_adue,
    wk_s2adue,
    wk_umode,
    wk_s2,
    wk_final,
    wk_gpa_flat,
    wk_s1_level_flat,
    wk_s1_perm_flat,
    wk_s1_size_flat,
    wk_s1_bare,
    wk_upd_perm_flat,
    wk_tbl_perm2_flat,
    wk_res_span_flat,
    wk_res_perm2_flat,
    wk_res_s2,
    wk_res_gpa_flat,
    wk_res_addr_flat,
    wk_level_flat,
    wk_table_flat,
    wk_addr_flat,
    wk_pte_flat,
    younger_flat,
    wk_send,
    wk_kind,
    wk_res_fault_flat,
    wk_res_ppn_flat,
    wk_res_size_flat,
    wk_res_perm_flat,
    wk_res_level_flat,
    wk_rs_valid,
    wk_count,
    wk_hrestore,
    wk_hrestore_pos,
    arrive_err,
    st_free,
    chk_req,
    step_req,
    step_cand,
    lk_req,
    amo_req,
    out_req,
    wk_leaf_level_flat,
    wk_leaf_addr_flat,
    wk_rewalk,
    wk_rewalk_dirty_only,
    wk_amo_dirty,
    hash_ready,
    start_lookup,
    start_bare,
    rec_free_walks,
    rec_free_points,
    start_mode,
    start_s2mode,
    start_vmid,
    start_s2root
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ACC_N = 3;

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire pb_we_start_valid;
  input wire [ALB_WALK_W-1:0] pb_we_start_walk;
  input wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  input wire [ALB_VA_W-1:0] pb_we_start_va;
  input wire [ALB_ACC_W-1:0] pb_we_start_acc;
  input wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  input wire pb_we_starve;
  input wire pb_we_join_valid;
  input wire [ALB_WALK_W-1:0] pb_we_join_walk;
  input wire [ALB_ACC_W-1:0] pb_we_join_acc;
  output wire [ALB_WALK_N-1:0] we_pb_free;
  output wire [ALB_WALK_N-1:0] we_pb_open;
  output wire we_pb_join_ok;

  // Line buffer
  input wire lb_we_rsp_valid;
  input wire [ALB_WALK_W-1:0] lb_we_rsp_walk;
  input wire [ALB_LB_ST_W-1:0] lb_we_rsp_status;
  input wire [ALB_PTE_W-1:0] lb_we_rsp_data;
  input wire lb_we_beat_valid;
  input wire [ALB_WALK_N-1:0] lb_we_beat_walks;
  input wire [ALB_AXI_DATA_W-1:0] lb_we_beat_data;
  input wire lb_we_beat_err;
  input wire lb_we_retry_wake;
  input wire lb_we_line_valid;
  input wire [ALB_WALK_W-1:0] lb_we_line_walk;
  input wire [ALB_WALK_N-1:0] lb_we_wait_poison;

  // Walk-cache lookup
  input wire wc_we_lk_valid;
  input wire [ALB_WALK_W-1:0] wc_we_lk_walk;
  input wire wc_we_lk_hit;
  input wire [ALB_LEVEL_W-1:0] wc_we_lk_level;
  input wire [ALB_PPN_W-1:0] wc_we_lk_ppn;
  input wire wc_we_lk_gt;
  input wire [ALB_PERM_W-1:0] wc_we_lk_perm;

  // Walk-cache fill and release
  input wire [ALB_WALK_N-1:0] wc_we_replay;

  // AtomicCompare
  input wire ax_we_amo_done;
  input wire [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  input wire ax_we_amo_done_ok;
  input wire ax_we_amo_done_err;

  // Walk contexts
  input wire [ALB_WALK_N*2-1:0] wk_fill_count_flat;
  input wire start_inv;
  output wire [ALB_WALK_N-1:0] ev_rsp;
  output wire [ALB_WALK_N-1:0] wk_apply;
  output wire [ALB_WALK_N-1:0] we_lb_leave;
  output wire [ALB_WALK_N-1:0] wk_ev_lookup;
  output wire [ALB_WALK_N-1:0] wk_ev_lookup2;
  output wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_top_flat;
  output wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_s2top_flat;
  output wire [ALB_WALK_N-1:0] wk_sub_start;
  output wire [ALB_WALK_N*ST_W-1:0] wk_state_flat;
  output wire [ALB_WALK_N*ALB_CTXID_W-1:0] wk_ctxid_flat;
  output wire [ALB_WALK_N*ALB_VA_W-1:0] wk_va_flat;
  output wire [ALB_WALK_N*ACC_N-1:0] wk_acc_flat;
  output wire [ALB_WALK_N*ALB_S1MODE_W-1:0] wk_mode_flat;
  output wire [ALB_WALK_N*ALB_ASID_W-1:0] wk_asid_flat;
  output wire [ALB_WALK_N*ALB_VMID_W-1:0] wk_vmid_flat;
  output wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_root_flat;
  output wire [ALB_WALK_N*ALB_S2MODE_W-1:0] wk_s2mode_flat;
  output wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_s2root_flat;
  output wire [ALB_WALK_N-1:0] wk_adue;
  output wire [ALB_WALK_N-1:0] wk_s2adue;
  output wire [ALB_WALK_N-1:0] wk_umode;
  output wire [ALB_WALK_N-1:0] wk_s2;
  output wire [ALB_WALK_N-1:0] wk_final;
  output wire [ALB_WALK_N*ALB_VA_W-1:0] wk_gpa_flat;
  output wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_s1_level_flat;
  output wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_s1_perm_flat;
  output wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_s1_size_flat;
  output wire [ALB_WALK_N-1:0] wk_s1_bare;
  output wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_upd_perm_flat;
  output wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_tbl_perm2_flat;
  output wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_res_span_flat;
  output wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_res_perm2_flat;
  output wire [ALB_WALK_N-1:0] wk_res_s2;
  output wire [ALB_WALK_N*ALB_GPA_W-1:0] wk_res_gpa_flat;
  output wire [ALB_WALK_N*ALB_PA_W-1:0] wk_res_addr_flat;
  output wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_level_flat;
  output wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_table_flat;
  output wire [ALB_WALK_N*ALB_PA_W-1:0] wk_addr_flat;
  output wire [ALB_WALK_N*ALB_PTE_W-1:0] wk_pte_flat;
  output wire [ALB_WALK_N*ALB_WALK_N-1:0] younger_flat;
  output wire [ALB_WALK_N-1:0] wk_send;
  output wire [ALB_WALK_N-1:0] wk_kind;
  output wire [ALB_WALK_N*ALB_FAULT_W-1:0] wk_res_fault_flat;
  output wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_res_ppn_flat;
  output wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_res_size_flat;
  output wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_res_perm_flat;
  output wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_res_level_flat;
  output wire [ALB_WALK_N-1:0] wk_rs_valid;
  output wire [ALB_WALK_N*ALB_RC_W-1:0] wk_count;
  output wire [ALB_WALK_N-1:0] wk_hrestore;
  output wire [ALB_WALK_N*ALB_HPOS_W-1:0] wk_hrestore_pos;
  output wire [ALB_WALK_N-1:0] arrive_err;
  output wire [ALB_WALK_N-1:0] st_free;
  output wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_leaf_level_flat;
  output wire [ALB_WALK_N*ALB_PA_W-1:0] wk_leaf_addr_flat;
  output wire [ALB_WALK_N-1:0] wk_rewalk;
  output wire [ALB_WALK_N-1:0] wk_rewalk_dirty_only;
  output wire [ALB_WALK_N-1:0] wk_amo_dirty;
  output wire start_lookup;
  output wire start_bare;
  output wire [ALB_S1MODE_W-1:0] start_mode;
  output wire [ALB_S2MODE_W-1:0] start_s2mode;
  output wire [ALB_VMID_W-1:0] start_vmid;
  output wire [ALB_PPN_W-1:0] start_s2root;

  // Check stage
  input wire [ALB_WALK_N-1:0] chk_grant;
  input wire chk_fire;
  // The PTE is taken whole, its PPN by the contexts
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PTE_W-1:0] chk_pte;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire chk_next;
  input wire chk_leaf;
  input wire [ALB_FAULT_W-1:0] chk_fault;
  input wire chk_update;
  input wire [ALB_PERM_W-1:0] chk_perm;
  input wire [ALB_PPN_W-1:0] chk_ppn;
  input wire [ALB_SIZE_W-1:0] chk_size;
  input wire [ALB_LEVEL_W-1:0] chk_next_level;
  input wire [ALB_PA_W-1:0] chk_next_addr;
  input wire chk_direct;
  input wire chk_fast;
  input wire chk_spec_lk;
  input wire [ALB_VA_W-1:0] chk_sub_gpa;
  input wire [ALB_LEVEL_W-1:0] chk_rec_level;
  input wire [ALB_PA_W-1:0] chk_rec_addr;
  input wire chk_sub;
  input wire chk_resume;
  input wire chk_rewalk;
  input wire chk_rewalk_dirty_only;
  input wire [ALB_PA_W-1:0] chk_issue_addr;
  input wire start_canon;
  output wire [ALB_WALK_N-1:0] chk_req;

  // Hashed walks
  input wire [ALB_WALK_N*ALB_HPOS_W-1:0] hash_positions;
  input wire [ALB_WALK_N*ALB_PA_W-1:0] hash_restore_addrs;
  input wire [ALB_WALK_N*ALB_PA_W-1:0] hash_first_addrs;
  input wire [ALB_WALK_N-1:0] hash_hit_walks;
  input wire hash_turn_valid;
  input wire [ALB_WALK_W-1:0] hash_turn_walk;
  output wire [ALB_WALK_N-1:0] hash_ready;

  // Issue stage
  input wire [ALB_WALK_N-1:0] victim;
  input wire [ALB_WALK_N-1:0] step_grant;
  input wire step_fire;
  input wire [ALB_WALK_N-1:0] lk_grant;
  input wire lk_fire;
  input wire [ALB_PA_W-1:0] step_addr;
  input wire [ALB_WALK_N-1:0] rec_hit_walks;
  input wire [ALB_WALK_N*ALB_RP_W-1:0] rec_hit_points;
  input wire [ALB_WALK_N*ALB_RC_W-1:0] rec_hit_counts;
  // The matched line is taken whole, its table page by the contexts
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_LINE_W-1:0] rec_hit_line;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [ALB_WALK_N-1:0] step_req;
  output wire [ALB_WALK_N-1:0] step_cand;
  output wire [ALB_WALK_N-1:0] lk_req;
  output wire [ALB_WALK_N-1:0] rec_free_walks;
  output wire [ALB_WALK_N*ALB_RP_W-1:0] rec_free_points;

  // AtomicCompare stage
  input wire [ALB_WALK_N-1:0] amo_live;
  input wire amo_close_q;
  input wire [ALB_WALK_N-1:0] amo_grant;
  input wire amo_load;
  input wire amo_accessed;
  output wire [ALB_WALK_N-1:0] amo_req;

  // Result stage
  input wire [ALB_WALK_N-1:0] inv_now;
  input wire [ALB_WALK_N-1:0] out_grant;
  input wire out_fire;
  output wire [ALB_WALK_N-1:0] out_req;

  // Fill stage
  input wire fill_valid_q;
  input wire [ALB_WALK_W-1:0] fill_walk_q;

  // Fill counts and lookup waits are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_WALK_N-1:0] wk_s2lk_pend;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ALB_WALK_N-1:0] wk_noncanon;
  wire [ALB_WALK_N-1:0] closing;
  wire [ACC_N-1:0] start_acc;
  wire [ACC_N-1:0] join_acc;

  // Dispatch waiting for a free walk context, registered once for all walks
  localparam STARVE_HOLD_CYCLES = 511;
  localparam STARVE_HOLD_W = 9;
  reg dispatch_starved_q;
  reg [STARVE_HOLD_W-1:0] starve_hold_q;

  genvar g;

  // Functions take whole fields and use the bits they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Decode an access type into the attached mask
  function [ACC_N-1:0] acc_mask;
    input [ALB_ACC_W-1:0] acc;
    begin
      case (acc)
        ALB_ACC_READ: acc_mask = 3'b001;
        ALB_ACC_WRITE: acc_mask = 3'b010;
        ALB_ACC_EXEC: acc_mask = 3'b100;
        default: acc_mask = 3'b001;
      endcase
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Unpack the start bundle; stage-1 tags carry VMID and s2 root only under a second stage
  assign start_acc = acc_mask(pb_we_start_acc);
  assign join_acc = acc_mask(pb_we_join_acc);
  assign start_mode = pb_we_start_ctx[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO];
  assign start_s2mode = pb_we_start_ctx[ALB_CTX_S2MODE_HI:ALB_CTX_S2MODE_LO];
  assign start_vmid = (start_s2mode == ALB_S2_BARE) ? {ALB_VMID_W{1'b0}} :
                      pb_we_start_ctx[ALB_CTX_VMID_HI:ALB_CTX_VMID_LO];
  assign start_s2root = (start_s2mode == ALB_S2_BARE) ? {ALB_PPN_W{1'b0}} :
                        pb_we_start_ctx[ALB_CTX_S2ROOT_HI:ALB_CTX_S2ROOT_LO];
  assign start_bare = (start_mode == ALB_S1_BARE);
  assign start_lookup = pb_we_start_valid && start_canon && !start_bare && !chk_spec_lk;

  // Register the starved dispatch head ahead of the restart merge of every walk, and hold it
  // Hold it for 512 cycles, because the walks started in the freed walk contexts mostly belong to
  // the same rewritten contexts and soon wait on poisoned fills again. A request further down the
  // dispatch queue would otherwise wait another 512 cycles each time they fill the walk contexts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_starved_q <= 1'b0;
      starve_hold_q <= {STARVE_HOLD_W{1'b0}};
    end else begin
      dispatch_starved_q <= pb_we_starve || (starve_hold_q != {STARVE_HOLD_W{1'b0}});
      if (pb_we_starve) begin
        starve_hold_q <= STARVE_HOLD_CYCLES[STARVE_HOLD_W-1:0];
      end else if (starve_hold_q != {STARVE_HOLD_W{1'b0}}) begin
        starve_hold_q <= starve_hold_q - 1'b1;
      end
    end
  end

  // Walk contexts
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_walk
      assign st_free[g] = (wk_state_flat[g*ST_W+:ST_W] == ST_FREE);

      alb_walk_req u_req (
          .clk         (clk),
          .rst_n       (rst_n),
          .start_valid (pb_we_start_valid && (pb_we_start_walk == g)),
          .start_any   (pb_we_start_valid),
          .start_walk  (pb_we_start_walk),
          .start_ctxid (pb_we_start_ctxid),
          .start_va    (pb_we_start_va),
          .start_acc   (start_acc),
          .start_mode  (start_mode),
          .start_asid  (pb_we_start_ctx[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO]),
          .start_vmid  (start_vmid),
          .start_root  (pb_we_start_ctx[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO]),
          .start_s2mode(start_s2mode),
          .start_s2root(start_s2root),
          .start_adue  (pb_we_start_ctx[ALB_CTX_S1ADUE]),
          .start_s2adue(pb_we_start_ctx[ALB_CTX_S2ADUE]),
          .start_umode (pb_we_start_ctx[ALB_CTX_UMODE]),
          .start_canon (start_canon),
          .join_valid  (we_pb_join_ok && (pb_we_join_walk == g)),
          .join_acc    (join_acc),
          .wk_ctxid    (wk_ctxid_flat[g*ALB_CTXID_W+:ALB_CTXID_W]),
          .wk_va       (wk_va_flat[g*ALB_VA_W+:ALB_VA_W]),
          .wk_acc      (wk_acc_flat[g*ACC_N+:ACC_N]),
          .wk_mode     (wk_mode_flat[g*ALB_S1MODE_W+:ALB_S1MODE_W]),
          .wk_asid     (wk_asid_flat[g*ALB_ASID_W+:ALB_ASID_W]),
          .wk_vmid     (wk_vmid_flat[g*ALB_VMID_W+:ALB_VMID_W]),
          .wk_root     (wk_root_flat[g*ALB_PPN_W+:ALB_PPN_W]),
          .wk_s2mode   (wk_s2mode_flat[g*ALB_S2MODE_W+:ALB_S2MODE_W]),
          .wk_s2root   (wk_s2root_flat[g*ALB_PPN_W+:ALB_PPN_W]),
          .wk_adue     (wk_adue[g]),
          .wk_s2adue   (wk_s2adue[g]),
          .wk_umode    (wk_umode[g]),
          .wk_noncanon (wk_noncanon[g]),
          .wk_older    (younger_flat[g*ALB_WALK_N+:ALB_WALK_N])
      );

      alb_walk_ctx u_ctx (
          .clk           (clk),
          .rst_n         (rst_n),
          .start_valid   (pb_we_start_valid && (pb_we_start_walk == g)),
          .start_va      (pb_we_start_va),
          .start_mode    (start_mode),
          .start_root    (pb_we_start_ctx[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO]),
          .start_s2mode  (start_s2mode),
          .start_s2root  (start_s2root),
          .start_umode   (pb_we_start_ctx[ALB_CTX_UMODE]),
          .start_lk      (start_lookup),
          .start_canon   (start_canon),
          .start_inv     (start_inv),
          .lk_grant      (lk_fire && lk_grant[g]),
          .lk_answer     (wc_we_lk_valid && (wc_we_lk_walk == g)),
          .lk_hit        (wc_we_lk_hit),
          .lk_level      (wc_we_lk_level),
          .lk_ppn        (wc_we_lk_ppn),
          .lk_gt         (wc_we_lk_gt),
          .lk_perm       (wc_we_lk_perm),
          .step_grant    (step_fire && step_grant[g]),
          .step_addr     (step_addr),
          .rsp_valid     (lb_we_rsp_valid && (lb_we_rsp_walk == g)),
          .rsp_status    (lb_we_rsp_status),
          .rsp_data      (lb_we_rsp_data),
          .beat_valid    (lb_we_beat_valid && lb_we_beat_walks[g]),
          .beat_data     (lb_we_beat_data),
          .beat_err      (lb_we_beat_err),
          .retry_wake    (lb_we_retry_wake),
          .chk_grant     (chk_fire && chk_grant[g]),
          .chk_next      (chk_next),
          .chk_leaf      (chk_leaf),
          .chk_update    (chk_update),
          .chk_fast      (chk_fast),
          .chk_direct    (chk_direct),
          .chk_fault     (chk_fault),
          .chk_ppn       (chk_ppn),
          .chk_size      (chk_size),
          .chk_perm      (chk_perm),
          .chk_next_level(chk_next_level),
          .chk_next_addr (chk_next_addr),
          .chk_table     (chk_pte[ALB_PTE_PPN_HI:ALB_PTE_PPN_LO]),
          .chk_sub       (chk_sub),
          .chk_rewalk      (chk_rewalk),
          .chk_rewalk_dirty_only(chk_rewalk_dirty_only),
          .chk_resume    (chk_resume),
          .chk_gpa       (chk_sub_gpa),
          .chk_issue_addr(chk_issue_addr),
          .chk_rec_level (chk_rec_level),
          .chk_rec_addr  (chk_rec_addr),
          .hash_hit      (hash_hit_walks[g]),
          .hash_gpa      (hash_first_addrs[g*ALB_PA_W+:ALB_PA_W]),
          .hash_turn     (hash_turn_valid && (hash_turn_walk == g)),
          .hash_pos      (hash_positions[g*ALB_HPOS_W+:ALB_HPOS_W]),
          .hash_restore_addr(hash_restore_addrs[g*ALB_PA_W+:ALB_PA_W]),
          .line_valid    (lb_we_line_valid && (lb_we_line_walk == g)),
          .amo_grant     (amo_load && amo_grant[g]),
          .amo_accessed  (amo_accessed),
          .amo_done      (ax_we_amo_done && (ax_we_amo_done_walk == g) && amo_live[g]),
          .amo_ok        (ax_we_amo_done_ok),
          .amo_err       (ax_we_amo_done_err),
          .out_grant     (out_fire && out_grant[g] && !chk_direct),
          .fill_pending  (fill_valid_q && (fill_walk_q == g)),
          .wait_poison   (lb_we_wait_poison[g]),
          .inv_hit       (inv_now[g]),
          .starve        (dispatch_starved_q),
          .snoop_hit     (rec_hit_walks[g]),
          .snoop_point   (rec_hit_points[g*ALB_RP_W+:ALB_RP_W]),
          .snoop_count   (rec_hit_counts[g*ALB_RC_W+:ALB_RC_W]),
          .snoop_table   (rec_hit_line[ALB_LINE_W-1:ALB_LINE_W-ALB_PPN_W]),
          .snoop_amo     (amo_close_q),
          .replay        (wc_we_replay[g]),
          .victim        (victim[g]),
          .wk_state      (wk_state_flat[g*ST_W+:ST_W]),
          .wk_free       (we_pb_free[g]),
          .wk_open       (we_pb_open[g]),
          .wk_closing    (closing[g]),
          .wk_rsp        (ev_rsp[g]),
          .wk_free_slots (rec_free_walks[g]),
          .wk_free_point (rec_free_points[g*ALB_RP_W+:ALB_RP_W]),
          .wk_count      (wk_count[g*ALB_RC_W+:ALB_RC_W]),
          .wk_hrestore   (wk_hrestore[g]),
          .wk_hrestore_pos(wk_hrestore_pos[g*ALB_HPOS_W+:ALB_HPOS_W]),
          .wk_chk_req    (chk_req[g]),
          .wk_step_req   (step_req[g]),
          .wk_step_cand  (step_cand[g]),
          .wk_lk_req     (lk_req[g]),
          .wk_amo_req    (amo_req[g]),
          .wk_out_req    (out_req[g]),
          .wk_va         (wk_va_flat[g*ALB_VA_W+:ALB_VA_W]),
          .wk_mode       (wk_mode_flat[g*ALB_S1MODE_W+:ALB_S1MODE_W]),
          .wk_root       (wk_root_flat[g*ALB_PPN_W+:ALB_PPN_W]),
          .wk_s2mode     (wk_s2mode_flat[g*ALB_S2MODE_W+:ALB_S2MODE_W]),
          .wk_s2root     (wk_s2root_flat[g*ALB_PPN_W+:ALB_PPN_W]),
          .wk_noncanon   (wk_noncanon[g]),
          .wk_s2         (wk_s2[g]),
          .wk_final      (wk_final[g]),
          .wk_gpa        (wk_gpa_flat[g*ALB_VA_W+:ALB_VA_W]),
          .wk_s1_level   (wk_s1_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W]),
          .wk_s1_perm    (wk_s1_perm_flat[g*ALB_PERM_W+:ALB_PERM_W]),
          .wk_s1_size    (wk_s1_size_flat[g*ALB_SIZE_W+:ALB_SIZE_W]),
          .wk_s1_bare    (wk_s1_bare[g]),
          .wk_s2lk_pend  (wk_s2lk_pend[g]),
          .wk_upd_perm   (wk_upd_perm_flat[g*ALB_PERM_W+:ALB_PERM_W]),
          .wk_tbl_perm2  (wk_tbl_perm2_flat[g*ALB_PERM_W+:ALB_PERM_W]),
          .wk_rewalk       (wk_rewalk[g]),
          .wk_rewalk_dirty_only (wk_rewalk_dirty_only[g]),
          .wk_amo_dirty  (wk_amo_dirty[g]),
          .wk_level      (wk_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W]),
          .wk_table      (wk_table_flat[g*ALB_PPN_W+:ALB_PPN_W]),
          .wk_addr       (wk_addr_flat[g*ALB_PA_W+:ALB_PA_W]),
          .wk_pte        (wk_pte_flat[g*ALB_PTE_W+:ALB_PTE_W]),
          .wk_arrive_err (arrive_err[g]),
          .wk_send       (wk_send[g]),
          .wk_kind       (wk_kind[g]),
          .wk_res_fault  (wk_res_fault_flat[g*ALB_FAULT_W+:ALB_FAULT_W]),
          .wk_res_ppn    (wk_res_ppn_flat[g*ALB_PPN_W+:ALB_PPN_W]),
          .wk_res_size   (wk_res_size_flat[g*ALB_SIZE_W+:ALB_SIZE_W]),
          .wk_res_perm   (wk_res_perm_flat[g*ALB_PERM_W+:ALB_PERM_W]),
          .wk_res_level  (wk_res_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W]),
          .wk_res_span   (wk_res_span_flat[g*ALB_SIZE_W+:ALB_SIZE_W]),
          .wk_res_perm2  (wk_res_perm2_flat[g*ALB_PERM_W+:ALB_PERM_W]),
          .wk_res_s2     (wk_res_s2[g]),
          .wk_res_gpa    (wk_res_gpa_flat[g*ALB_GPA_W+:ALB_GPA_W]),
          .wk_res_addr   (wk_res_addr_flat[g*ALB_PA_W+:ALB_PA_W]),
          .wk_leaf_level (wk_leaf_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W]),
          .wk_leaf_addr  (wk_leaf_addr_flat[g*ALB_PA_W+:ALB_PA_W]),
          .wk_rs_valid   (wk_rs_valid[g]),
          .wk_fill_count (wk_fill_count_flat[g*2+:2]),
          .apply         (wk_apply[g]),
          .wk_leave      (we_lb_leave[g]),
          .ev_lookup     (wk_ev_lookup[g]),
          .ev_lookup2    (wk_ev_lookup2[g]),
          .top           (wk_top_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W]),
          .s2top         (wk_s2top_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W]),
          .sub_start     (wk_sub_start[g]),
          .wk_hash_ready (hash_ready[g])
      );
    end
  endgenerate

  // Join a request while the walk is open
  assign we_pb_join_ok = pb_we_join_valid && we_pb_open[pb_we_join_walk] &&
                         !closing[pb_we_join_walk];

endmodule
