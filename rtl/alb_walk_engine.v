// Walk engine

module alb_walk_engine (
    clk,
    rst_n,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_alone,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_acc,
    pb_we_start_ctx,
    pb_we_start_ctx_line,
    we_pb_free,
    pb_we_starve,
    we_pb_open,
    pb_we_join_valid,
    pb_we_join_walk,
    pb_we_join_acc,
    we_pb_join_ok,
    we_pb_res_valid,
    we_pb_res_walk,
    we_pb_res_kind,
    we_pb_res_fault,
    we_pb_res_recov,
    we_pb_res_ppn,
    we_pb_res_size,
    we_pb_res_span,
    we_pb_res_perm,
    we_pb_res_perm2,
    we_pb_res_gpa,
    we_pb_res_level,
    we_pb_res_s2,
    we_pb_res_addr,
    we_pb_res_leaf_level,
    we_pb_res_leaf_addr,
    we_pb_res_write_only,
    we_lb_req_valid,
    we_lb_req_walk,
    we_lb_req_addr,
    we_lb_req_bucket,
    we_lb_req_keep,
    we_lb_leave,
    lb_we_rsp_valid,
    lb_we_rsp_walk,
    lb_we_rsp_status,
    lb_we_rsp_data,
    lb_we_take_s0,
    lb_we_beat_valid,
    lb_we_beat_walks,
    lb_we_beat_data,
    lb_we_beat_err,
    lb_we_retry_wake,
    lb_we_line_valid,
    lb_we_line_walk,
    lb_we_rsp_line,
    lb_we_wait_poison,
    we_wc_lk_valid,
    we_wc_lk_walk,
    we_wc_lk_stage,
    we_wc_lk_mode,
    we_wc_lk_asid,
    we_wc_lk_vmid,
    we_wc_lk_root,
    we_wc_lk_s2mode,
    we_wc_lk_s2root,
    we_wc_lk_addr,
    we_wc_lk_gt_ok,
    wc_we_lk_valid,
    wc_we_lk_walk,
    wc_we_lk_hit,
    wc_we_lk_level,
    wc_we_lk_ppn,
    wc_we_lk_index,
    wc_we_lk_gt,
    wc_we_lk_perm,
    wc_we_lk_size,
    we_wc_fill_valid,
    we_wc_fill_walk,
    we_wc_fill_part,
    we_wc_fill_level,
    we_wc_fill_stage,
    we_wc_fill_mode,
    we_wc_fill_asid,
    we_wc_fill_vmid,
    we_wc_fill_root,
    we_wc_fill_s2mode,
    we_wc_fill_s2root,
    we_wc_fill_addr,
    we_wc_fill_ppn,
    we_wc_fill_perm,
    we_wc_fill_size,
    we_wc_fill_line,
    we_wc_fill_parent_v,
    we_wc_fill_parent,
    we_wc_fill_gt_v,
    we_wc_fill_gt,
    wc_we_fill_done,
    wc_we_fill_walk,
    wc_we_fill_ok,
    wc_we_fill_index,
    we_wc_rel_valid,
    we_wc_rel_walk,
    wc_we_replay,
    we_ax_amo_valid,
    ax_we_amo_ready,
    we_ax_amo_walk,
    we_ax_amo_addr,
    we_ax_amo_cmp,
    we_ax_amo_swap,
    ax_we_amo_done,
    ax_we_amo_done_walk,
    ax_we_amo_done_ok,
    ax_we_amo_done_err,
    we_cq_amo_new,
    we_cq_amo_new_walk,
    cq_inv_valid,
    cq_inv_scope,
    cq_inv_ctxid,
    cq_inv_asid,
    cq_inv_vmid,
    cq_inv_va,
    sn_we_inv_valid,
    sn_we_inv_line
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter REC_SLOTS = ALB_REC_N;
  parameter REC_SLOT_W = ALB_REC_W;

  localparam ACC_N = 3;
  localparam LEVEL_N = 5;

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire pb_we_start_valid;
  input wire [ALB_WALK_W-1:0] pb_we_start_walk;
  input wire pb_we_start_alone;
  input wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  input wire [ALB_VA_W-1:0] pb_we_start_va;
  input wire [ALB_ACC_W-1:0] pb_we_start_acc;
  input wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  input wire [ALB_LINE_W-1:0] pb_we_start_ctx_line;
  output wire [ALB_WALK_N-1:0] we_pb_free;
  input wire pb_we_starve;
  output wire [ALB_WALK_N-1:0] we_pb_open;
  input wire pb_we_join_valid;
  input wire [ALB_WALK_W-1:0] pb_we_join_walk;
  input wire [ALB_ACC_W-1:0] pb_we_join_acc;
  output wire we_pb_join_ok;

  // Results
  output wire we_pb_res_valid;
  output wire [ALB_WALK_W-1:0] we_pb_res_walk;
  output wire we_pb_res_kind;
  output wire [ALB_FAULT_W-1:0] we_pb_res_fault;
  output wire we_pb_res_recov;
  output wire [ALB_PPN_W-1:0] we_pb_res_ppn;
  output wire [ALB_SIZE_W-1:0] we_pb_res_size;
  output wire [ALB_SIZE_W-1:0] we_pb_res_span;
  output wire [ALB_PERM_W-1:0] we_pb_res_perm;
  output wire [ALB_PERM_W-1:0] we_pb_res_perm2;
  output wire [ALB_GPA_W-1:0] we_pb_res_gpa;
  output wire [ALB_LEVEL_W-1:0] we_pb_res_level;
  output wire we_pb_res_s2;
  output wire [ALB_PA_W-1:0] we_pb_res_addr;
  output wire [ALB_LEVEL_W-1:0] we_pb_res_leaf_level;
  output wire [ALB_PA_W-1:0] we_pb_res_leaf_addr;
  output wire we_pb_res_write_only;

  // Line buffer
  output wire we_lb_req_valid;
  output wire [ALB_WALK_W-1:0] we_lb_req_walk;
  output wire [ALB_PA_W-1:0] we_lb_req_addr;
  output wire we_lb_req_bucket;
  output wire we_lb_req_keep;
  output wire [ALB_WALK_N-1:0] we_lb_leave;
  input wire lb_we_rsp_valid;
  input wire [ALB_WALK_W-1:0] lb_we_rsp_walk;
  input wire [ALB_LB_ST_W-1:0] lb_we_rsp_status;
  input wire [ALB_PTE_W-1:0] lb_we_rsp_data;
  input wire [ALB_WALK_N-1:0] lb_we_take_s0;
  input wire lb_we_beat_valid;
  input wire [ALB_WALK_N-1:0] lb_we_beat_walks;
  input wire [ALB_AXI_DATA_W-1:0] lb_we_beat_data;
  input wire lb_we_beat_err;
  input wire lb_we_retry_wake;
  input wire lb_we_line_valid;
  input wire [ALB_WALK_W-1:0] lb_we_line_walk;
  input wire [ALB_LINE_BITS-1:0] lb_we_rsp_line;
  input wire [ALB_WALK_N-1:0] lb_we_wait_poison;

  // Walk-cache lookup
  output wire we_wc_lk_valid;
  output wire [ALB_WALK_W-1:0] we_wc_lk_walk;
  output wire we_wc_lk_stage;
  output wire [ALB_S1MODE_W-1:0] we_wc_lk_mode;
  output wire [ALB_ASID_W-1:0] we_wc_lk_asid;
  output wire [ALB_VMID_W-1:0] we_wc_lk_vmid;
  output wire [ALB_PPN_W-1:0] we_wc_lk_root;
  output wire [ALB_S2MODE_W-1:0] we_wc_lk_s2mode;
  output wire [ALB_PPN_W-1:0] we_wc_lk_s2root;
  output wire [ALB_VA_W-1:0] we_wc_lk_addr;
  output wire we_wc_lk_gt_ok;
  input wire wc_we_lk_valid;
  input wire [ALB_WALK_W-1:0] wc_we_lk_walk;
  input wire wc_we_lk_hit;
  input wire [ALB_LEVEL_W-1:0] wc_we_lk_level;
  input wire [ALB_PPN_W-1:0] wc_we_lk_ppn;
  input wire [ALB_WC_W-1:0] wc_we_lk_index;
  input wire wc_we_lk_gt;
  input wire [ALB_PERM_W-1:0] wc_we_lk_perm;
  input wire [ALB_SIZE_W-1:0] wc_we_lk_size;

  // Walk-cache fill and release
  output wire we_wc_fill_valid;
  output wire [ALB_WALK_W-1:0] we_wc_fill_walk;
  output wire [ALB_WC_PART_W-1:0] we_wc_fill_part;
  output wire [ALB_LEVEL_W-1:0] we_wc_fill_level;
  output wire we_wc_fill_stage;
  output wire [ALB_S1MODE_W-1:0] we_wc_fill_mode;
  output wire [ALB_ASID_W-1:0] we_wc_fill_asid;
  output wire [ALB_VMID_W-1:0] we_wc_fill_vmid;
  output wire [ALB_PPN_W-1:0] we_wc_fill_root;
  output wire [ALB_S2MODE_W-1:0] we_wc_fill_s2mode;
  output wire [ALB_PPN_W-1:0] we_wc_fill_s2root;
  output wire [ALB_VA_W-1:0] we_wc_fill_addr;
  output wire [ALB_PPN_W-1:0] we_wc_fill_ppn;
  output wire [ALB_PERM_W-1:0] we_wc_fill_perm;
  output wire [ALB_SIZE_W-1:0] we_wc_fill_size;
  output wire [ALB_LINE_W-1:0] we_wc_fill_line;
  output wire we_wc_fill_parent_v;
  output wire [ALB_WC_W-1:0] we_wc_fill_parent;
  output wire we_wc_fill_gt_v;
  output wire [ALB_WC_W-1:0] we_wc_fill_gt;
  input wire wc_we_fill_done;
  input wire [ALB_WALK_W-1:0] wc_we_fill_walk;
  input wire wc_we_fill_ok;
  input wire [ALB_WC_W-1:0] wc_we_fill_index;
  output wire we_wc_rel_valid;
  output wire [ALB_WALK_W-1:0] we_wc_rel_walk;
  input wire [ALB_WALK_N-1:0] wc_we_replay;

  // AtomicCompare
  output wire we_ax_amo_valid;
  input wire ax_we_amo_ready;
  output wire [ALB_WALK_W-1:0] we_ax_amo_walk;
  output wire [ALB_PA_W-1:0] we_ax_amo_addr;
  output wire [ALB_PTE_W-1:0] we_ax_amo_cmp;
  output wire [ALB_PTE_W-1:0] we_ax_amo_swap;
  input wire ax_we_amo_done;
  input wire [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  input wire ax_we_amo_done_ok;
  input wire ax_we_amo_done_err;
  output wire we_cq_amo_new;
  output wire [ALB_WALK_W-1:0] we_cq_amo_new_walk;

  // INVAL and snoop
  input wire cq_inv_valid;
  input wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  input wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  input wire [ALB_ASID_W-1:0] cq_inv_asid;
  input wire [ALB_VMID_W-1:0] cq_inv_vmid;
  input wire [ALB_VA_W-1:0] cq_inv_va;
  input wire sn_we_inv_valid;
  input wire [ALB_LINE_W-1:0] sn_we_inv_line;

  // Walk contexts
  wire [ALB_WALK_N*2-1:0] wk_fill_count_flat;
  wire [ALB_WALK_N-1:0] ev_rsp;
  wire [ALB_WALK_N-1:0] wk_apply;
  wire [ALB_WALK_N-1:0] wk_ev_lookup;
  wire [ALB_WALK_N-1:0] wk_ev_lookup2;
  wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_top_flat;
  wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_s2top_flat;
  wire [ALB_WALK_N-1:0] wk_sub_start;
  wire [ALB_WALK_N*ST_W-1:0] wk_state_flat;
  wire [ALB_WALK_N*ALB_CTXID_W-1:0] wk_ctxid_flat;
  wire [ALB_WALK_N*ALB_VA_W-1:0] wk_va_flat;
  wire [ALB_WALK_N*ACC_N-1:0] wk_acc_flat;
  wire [ALB_WALK_N*ALB_S1MODE_W-1:0] wk_mode_flat;
  wire [ALB_WALK_N*ALB_ASID_W-1:0] wk_asid_flat;
  wire [ALB_WALK_N*ALB_VMID_W-1:0] wk_vmid_flat;
  wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_root_flat;
  wire [ALB_WALK_N*ALB_S2MODE_W-1:0] wk_s2mode_flat;
  wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_s2root_flat;
  wire [ALB_WALK_N-1:0] wk_adue;
  wire [ALB_WALK_N-1:0] wk_s2adue;
  wire [ALB_WALK_N-1:0] wk_umode;
  wire [ALB_WALK_N-1:0] wk_s2;
  wire [ALB_WALK_N-1:0] wk_final;
  wire [ALB_WALK_N*ALB_VA_W-1:0] wk_gpa_flat;
  wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_s1_level_flat;
  wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_s1_perm_flat;
  wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_s1_size_flat;
  wire [ALB_WALK_N-1:0] wk_s1_bare;
  wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_upd_perm_flat;
  wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_tbl_perm2_flat;
  wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_res_span_flat;
  wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_res_perm2_flat;
  wire [ALB_WALK_N-1:0] wk_res_s2;
  wire [ALB_WALK_N*ALB_GPA_W-1:0] wk_res_gpa_flat;
  wire [ALB_WALK_N*ALB_PA_W-1:0] wk_res_addr_flat;
  wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_level_flat;
  wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_table_flat;
  wire [ALB_WALK_N*ALB_PA_W-1:0] wk_addr_flat;
  wire [ALB_WALK_N*ALB_PTE_W-1:0] wk_pte_flat;
  wire [ALB_WALK_N*ALB_WALK_N-1:0] younger_flat;
  wire [ALB_WALK_N-1:0] wk_send;
  wire [ALB_WALK_N-1:0] wk_kind;
  wire [ALB_WALK_N*ALB_FAULT_W-1:0] wk_res_fault_flat;
  wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_res_ppn_flat;
  wire [ALB_WALK_N*ALB_SIZE_W-1:0] wk_res_size_flat;
  wire [ALB_WALK_N*ALB_PERM_W-1:0] wk_res_perm_flat;
  wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_res_level_flat;
  wire [ALB_WALK_N-1:0] wk_rs_valid;
  wire [ALB_WALK_N*ALB_RC_W-1:0] wk_count;
  wire [ALB_WALK_N-1:0] wk_hrestore;
  wire [ALB_WALK_N*ALB_HPOS_W-1:0] wk_hrestore_pos;
  wire [ALB_WALK_N-1:0] arrive_err;
  wire [ALB_WALK_N-1:0] st_free;
  wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_leaf_level_flat;
  wire [ALB_WALK_N*ALB_PA_W-1:0] wk_leaf_addr_flat;
  wire [ALB_WALK_N-1:0] wk_rewalk;
  wire [ALB_WALK_N-1:0] wk_rewalk_dirty_only;
  wire [ALB_WALK_N-1:0] wk_amo_dirty;
  wire [ALB_WALK_N-1:0] wk_hashed;
  wire [ALB_WALK_N-1:0] wk_hstep;
  wire start_lookup;
  wire start_bare;
  wire [ALB_S1MODE_W-1:0] start_mode;
  wire [ALB_S2MODE_W-1:0] start_s2mode;
  wire [ALB_VMID_W-1:0] start_vmid;
  wire [ALB_PPN_W-1:0] start_s2root;
  wire start_inv;

  // Check stage
  wire [ALB_WALK_N-1:0] chk_req;
  wire [ALB_WALK_N-1:0] chk_grant;
  wire [ALB_WALK_W-1:0] chk_idx;
  wire chk_fire;
  wire [ALB_PTE_W-1:0] chk_pte;
  wire chk_next;
  wire chk_leaf;
  wire [ALB_FAULT_W-1:0] chk_fault;
  wire chk_recov;
  wire chk_update;
  wire [ALB_PERM_W-1:0] chk_perm;
  wire [ALB_PPN_W-1:0] chk_ppn;
  wire [ALB_SIZE_W-1:0] chk_size;
  wire [ALB_LEVEL_W-1:0] chk_next_level;
  wire [ALB_PA_W-1:0] chk_next_addr;
  wire [ALB_WC_PART_W-1:0] chk_part;
  wire chk_direct;
  wire chk_fast;
  wire chk_spec;
  wire chk_spec_lk;
  wire [ALB_PA_W-1:0] spec_addr;
  wire [ALB_VA_W-1:0] chk_sub_gpa;
  wire [ALB_LEVEL_W-1:0] chk_rec_level;
  wire [ALB_PA_W-1:0] chk_rec_addr;
  wire chk_s2;
  wire chk_final;
  wire chk_nested;
  wire chk_sub;
  wire chk_resume;
  wire chk_lk;
  wire chk_rewalk;
  wire chk_rewalk_bad;
  wire chk_rewalk_dirty_only;
  wire [ALB_VA_W-1:0] chk_gpa;
  wire chk_gpa_bad;
  wire [ALB_PA_W-1:0] chk_issue_addr;
  wire [ALB_RP_W-1:0] chk_point;
  wire start_canon;
  wire chk_hashed;

  // Hashed walks
  wire [ALB_WALK_N*ALB_HPOS_W-1:0] hash_positions;
  wire [ALB_WALK_N*ALB_PA_W-1:0] hash_restore_addrs;
  wire hash_pass;
  wire [1:0] hash_chk_sel;
  wire [1:0] hash_amo_sel;
  wire [ALB_WALK_N*ALB_PA_W-1:0] hash_first_addrs;
  wire hash_chk_hit;
  wire [ALB_PTE_W-1:0] hash_chk_entry;
  wire hash_next;
  wire [ALB_PA_W-1:0] hash_to_addr;
  wire hash_leaf;
  wire [ALB_FAULT_W-1:0] hash_fault;
  wire hash_update;
  wire [ALB_PERM_W-1:0] hash_perm;
  wire [ALB_PPN_W-1:0] hash_ppn;
  wire [ALB_SIZE_W-1:0] hash_size;
  wire [ALB_PA_W-1:0] hash_step_addr;
  wire [ALB_PTE_W-1:0] hash_amo_entry;
  wire [ALB_WALK_N-1:0] hash_hit_walks;
  wire [ALB_WALK_N-1:0] hash_ready;
  wire hash_turn_valid;
  wire [ALB_WALK_W-1:0] hash_turn_walk;

  // Issue stage
  wire [ALB_WALK_N-1:0] victim;
  wire [ALB_WALK_N-1:0] step_req;
  wire [ALB_WALK_N-1:0] step_cand;
  wire [ALB_WALK_N-1:0] step_grant;
  wire [ALB_WALK_W-1:0] step_idx;
  wire step_fire;
  wire step_due;
  wire [ALB_WALK_N-1:0] lk_req;
  wire [ALB_WALK_N-1:0] lk_grant;
  wire lk_fire;
  wire lk_due;
  wire start_lk_yield;
  wire [ALB_PA_W-1:0] step_addr;
  wire rec_alloc_ready;
  wire [ALB_WALK_N-1:0] rec_hit_walks;
  wire [ALB_WALK_N*ALB_RP_W-1:0] rec_hit_points;
  wire [ALB_WALK_N*ALB_RC_W-1:0] rec_hit_counts;
  wire [ALB_LINE_W-1:0] rec_hit_line;
  wire [ALB_WALK_N-1:0] rec_free_walks;
  wire [ALB_WALK_N*ALB_RP_W-1:0] rec_free_points;

  // AtomicCompare stage
  wire [ALB_WALK_N-1:0] amo_live;
  wire amo_inv_valid_q;
  wire [ALB_LINE_W-1:0] amo_inv_line_q;
  wire [ALB_WALK_N-1:0] amo_inv_spare;
  wire amo_close_q;
  wire [ALB_WALK_N-1:0] amo_req;
  wire [ALB_WALK_N-1:0] amo_grant;
  wire [ALB_WALK_W-1:0] amo_idx;
  wire amo_load;
  wire amo_accessed;

  // Result stage
  wire [ALB_WALK_N-1:0] inv_now;
  wire [ALB_WALK_N-1:0] out_req;
  wire [ALB_WALK_N-1:0] out_grant;
  wire out_fire;

  // Fill stage
  wire fill_valid_q;
  wire [ALB_WALK_W-1:0] fill_walk_q;

  // Keep a start off the lookup port while a held lookup pick is due. The bank sends a start
  // that the check stage's lookup preempts through the lookup pick, and does the same here.
  assign start_lk_yield = chk_spec_lk || lk_due;

  // Walk contexts
  alb_walk_bank u_bank (
      .clk                (clk),
      .rst_n              (rst_n),
      .pb_we_start_valid  (pb_we_start_valid),
      .pb_we_start_walk   (pb_we_start_walk),
      .pb_we_start_ctxid  (pb_we_start_ctxid),
      .pb_we_start_va     (pb_we_start_va),
      .pb_we_start_acc    (pb_we_start_acc),
      .pb_we_start_ctx    (pb_we_start_ctx),
      .pb_we_starve       (pb_we_starve),
      .pb_we_join_valid   (pb_we_join_valid),
      .pb_we_join_walk    (pb_we_join_walk),
      .pb_we_join_acc     (pb_we_join_acc),
      .lb_we_rsp_valid    (lb_we_rsp_valid),
      .lb_we_rsp_walk     (lb_we_rsp_walk),
      .lb_we_rsp_status   (lb_we_rsp_status),
      .lb_we_rsp_data     (lb_we_rsp_data),
      .lb_we_beat_valid   (lb_we_beat_valid),
      .lb_we_beat_walks   (lb_we_beat_walks),
      .lb_we_beat_data    (lb_we_beat_data),
      .lb_we_beat_err     (lb_we_beat_err),
      .lb_we_retry_wake   (lb_we_retry_wake),
      .lb_we_line_valid   (lb_we_line_valid),
      .lb_we_line_walk    (lb_we_line_walk),
      .lb_we_wait_poison  (lb_we_wait_poison),
      .wc_we_lk_valid     (wc_we_lk_valid),
      .wc_we_lk_walk      (wc_we_lk_walk),
      .wc_we_lk_hit       (wc_we_lk_hit),
      .wc_we_lk_level     (wc_we_lk_level),
      .wc_we_lk_ppn       (wc_we_lk_ppn),
      .wc_we_lk_gt        (wc_we_lk_gt),
      .wc_we_lk_perm      (wc_we_lk_perm),
      .wc_we_replay       (wc_we_replay),
      .ax_we_amo_done     (ax_we_amo_done),
      .ax_we_amo_done_walk(ax_we_amo_done_walk),
      .ax_we_amo_done_ok  (ax_we_amo_done_ok),
      .ax_we_amo_done_err (ax_we_amo_done_err),
      .wk_fill_count_flat (wk_fill_count_flat),
      .hash_positions     (hash_positions),
      .hash_restore_addrs (hash_restore_addrs),
      .inv_now            (inv_now),
      .victim             (victim),
      .amo_live           (amo_live),
      .amo_close_q        (amo_close_q),
      .chk_grant          (chk_grant),
      .chk_fire           (chk_fire),
      .step_grant         (step_grant),
      .step_fire          (step_fire),
      .lk_grant           (lk_grant),
      .lk_fire            (lk_fire),
      .amo_grant          (amo_grant),
      .out_grant          (out_grant),
      .out_fire           (out_fire),
      .chk_pte            (chk_pte),
      .chk_next           (chk_next),
      .chk_leaf           (chk_leaf),
      .chk_fault          (chk_fault),
      .chk_update         (chk_update),
      .chk_perm           (chk_perm),
      .chk_ppn            (chk_ppn),
      .chk_size           (chk_size),
      .chk_next_level     (chk_next_level),
      .chk_next_addr      (chk_next_addr),
      .chk_direct         (chk_direct),
      .chk_fast           (chk_fast),
      .chk_spec_lk        (start_lk_yield),
      .chk_sub_gpa        (chk_sub_gpa),
      .chk_rec_level      (chk_rec_level),
      .chk_rec_addr       (chk_rec_addr),
      .chk_sub            (chk_sub),
      .chk_resume         (chk_resume),
      .chk_rewalk           (chk_rewalk),
      .chk_rewalk_dirty_only     (chk_rewalk_dirty_only),
      .chk_issue_addr     (chk_issue_addr),
      .start_canon        (start_canon),
      .hash_first_addrs   (hash_first_addrs),
      .hash_hit_walks     (hash_hit_walks),
      .hash_turn_valid    (hash_turn_valid),
      .hash_turn_walk     (hash_turn_walk),
      .step_addr          (step_addr),
      .rec_hit_walks      (rec_hit_walks),
      .rec_hit_points     (rec_hit_points),
      .rec_hit_counts     (rec_hit_counts),
      .rec_hit_line       (rec_hit_line),
      .start_inv          (start_inv),
      .fill_valid_q       (fill_valid_q),
      .fill_walk_q        (fill_walk_q),
      .amo_load           (amo_load),
      .amo_accessed       (amo_accessed),
      .we_pb_free         (we_pb_free),
      .we_pb_open         (we_pb_open),
      .we_pb_join_ok      (we_pb_join_ok),
      .ev_rsp             (ev_rsp),
      .wk_apply           (wk_apply),
      .we_lb_leave        (we_lb_leave),
      .wk_ev_lookup       (wk_ev_lookup),
      .wk_ev_lookup2      (wk_ev_lookup2),
      .wk_top_flat        (wk_top_flat),
      .wk_s2top_flat      (wk_s2top_flat),
      .wk_sub_start       (wk_sub_start),
      .wk_state_flat      (wk_state_flat),
      .wk_ctxid_flat      (wk_ctxid_flat),
      .wk_va_flat         (wk_va_flat),
      .wk_acc_flat        (wk_acc_flat),
      .wk_mode_flat       (wk_mode_flat),
      .wk_asid_flat       (wk_asid_flat),
      .wk_vmid_flat       (wk_vmid_flat),
      .wk_root_flat       (wk_root_flat),
      .wk_s2mode_flat     (wk_s2mode_flat),
      .wk_s2root_flat     (wk_s2root_flat),
      .wk_adue            (wk_adue),
      .wk_s2adue          (wk_s2adue),
      .wk_umode           (wk_umode),
      .wk_s2              (wk_s2),
      .wk_final           (wk_final),
      .wk_gpa_flat        (wk_gpa_flat),
      .wk_s1_level_flat   (wk_s1_level_flat),
      .wk_s1_perm_flat    (wk_s1_perm_flat),
      .wk_s1_size_flat    (wk_s1_size_flat),
      .wk_s1_bare         (wk_s1_bare),
      .wk_upd_perm_flat   (wk_upd_perm_flat),
      .wk_tbl_perm2_flat  (wk_tbl_perm2_flat),
      .wk_res_span_flat   (wk_res_span_flat),
      .wk_res_perm2_flat  (wk_res_perm2_flat),
      .wk_res_s2          (wk_res_s2),
      .wk_res_gpa_flat    (wk_res_gpa_flat),
      .wk_res_addr_flat   (wk_res_addr_flat),
      .wk_level_flat      (wk_level_flat),
      .wk_table_flat      (wk_table_flat),
      .wk_addr_flat       (wk_addr_flat),
      .wk_pte_flat        (wk_pte_flat),
      .younger_flat       (younger_flat),
      .wk_send            (wk_send),
      .wk_kind            (wk_kind),
      .wk_res_fault_flat  (wk_res_fault_flat),
      .wk_res_ppn_flat    (wk_res_ppn_flat),
      .wk_res_size_flat   (wk_res_size_flat),
      .wk_res_perm_flat   (wk_res_perm_flat),
      .wk_res_level_flat  (wk_res_level_flat),
      .wk_rs_valid        (wk_rs_valid),
      .wk_count           (wk_count),
      .wk_hrestore        (wk_hrestore),
      .wk_hrestore_pos    (wk_hrestore_pos),
      .arrive_err         (arrive_err),
      .st_free            (st_free),
      .chk_req            (chk_req),
      .step_req           (step_req),
      .step_cand          (step_cand),
      .lk_req             (lk_req),
      .amo_req            (amo_req),
      .out_req            (out_req),
      .wk_leaf_level_flat (wk_leaf_level_flat),
      .wk_leaf_addr_flat  (wk_leaf_addr_flat),
      .wk_rewalk            (wk_rewalk),
      .wk_rewalk_dirty_only      (wk_rewalk_dirty_only),
      .wk_amo_dirty       (wk_amo_dirty),
      .hash_ready         (hash_ready),
      .start_lookup       (start_lookup),
      .start_bare         (start_bare),
      .rec_free_walks     (rec_free_walks),
      .rec_free_points    (rec_free_points),
      .start_mode         (start_mode),
      .start_s2mode       (start_s2mode),
      .start_vmid         (start_vmid),
      .start_s2root       (start_s2root)
  );

  // Check stage
  alb_walk_check u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .pb_we_start_va   (pb_we_start_va),
      .wk_va_flat       (wk_va_flat),
      .wk_acc_flat      (wk_acc_flat),
      .wk_mode_flat     (wk_mode_flat),
      .wk_s2mode_flat   (wk_s2mode_flat),
      .wk_s2root_flat   (wk_s2root_flat),
      .wk_adue          (wk_adue),
      .wk_s2adue        (wk_s2adue),
      .wk_umode         (wk_umode),
      .wk_s2            (wk_s2),
      .wk_final         (wk_final),
      .wk_gpa_flat      (wk_gpa_flat),
      .wk_s1_level_flat (wk_s1_level_flat),
      .wk_s1_perm_flat  (wk_s1_perm_flat),
      .wk_tbl_perm2_flat(wk_tbl_perm2_flat),
      .wk_level_flat    (wk_level_flat),
      .wk_addr_flat     (wk_addr_flat),
      .hash_positions   (hash_positions),
      .wk_pte_flat      (wk_pte_flat),
      .lb_we_take_s0    (lb_we_take_s0),
      .lb_we_beat_data  (lb_we_beat_data),
      .lb_we_beat_err   (lb_we_beat_err),
      .lb_we_rsp_valid  (lb_we_rsp_valid),
      .lb_we_rsp_walk   (lb_we_rsp_walk),
      .lb_we_rsp_status (lb_we_rsp_status),
      .lb_we_rsp_data   (lb_we_rsp_data),
      .arrive_err       (arrive_err),
      .chk_req          (chk_req),
      .hash_pass        (hash_pass),
      .wk_rewalk          (wk_rewalk),
      .hash_chk_sel     (hash_chk_sel),
      .hash_chk_hit     (hash_chk_hit),
      .hash_chk_entry   (hash_chk_entry),
      .hash_next        (hash_next),
      .hash_to_addr     (hash_to_addr),
      .hash_leaf        (hash_leaf),
      .hash_fault       (hash_fault),
      .hash_update      (hash_update),
      .hash_perm        (hash_perm),
      .hash_ppn         (hash_ppn),
      .hash_size        (hash_size),
      .hash_turn_walk   (hash_turn_walk),
      .rec_alloc_ready  (rec_alloc_ready),
      .step_due         (step_due),
      .lk_due           (lk_due),
      .start_mode       (start_mode),
      .chk_grant        (chk_grant),
      .chk_idx          (chk_idx),
      .chk_fire         (chk_fire),
      .chk_pte          (chk_pte),
      .chk_next         (chk_next),
      .chk_leaf         (chk_leaf),
      .chk_fault        (chk_fault),
      .chk_recov        (chk_recov),
      .chk_update       (chk_update),
      .chk_perm         (chk_perm),
      .chk_ppn          (chk_ppn),
      .chk_size         (chk_size),
      .chk_next_level   (chk_next_level),
      .chk_next_addr    (chk_next_addr),
      .chk_part         (chk_part),
      .chk_direct       (chk_direct),
      .chk_fast         (chk_fast),
      .chk_spec         (chk_spec),
      .chk_spec_lk      (chk_spec_lk),
      .spec_addr        (spec_addr),
      .chk_sub_gpa      (chk_sub_gpa),
      .chk_rec_level    (chk_rec_level),
      .chk_rec_addr     (chk_rec_addr),
      .chk_s2           (chk_s2),
      .chk_final        (chk_final),
      .chk_nested       (chk_nested),
      .chk_sub          (chk_sub),
      .chk_resume       (chk_resume),
      .chk_lk           (chk_lk),
      .chk_rewalk         (chk_rewalk),
      .chk_rewalk_bad     (chk_rewalk_bad),
      .chk_rewalk_dirty_only   (chk_rewalk_dirty_only),
      .chk_gpa          (chk_gpa),
      .chk_gpa_bad      (chk_gpa_bad),
      .chk_issue_addr   (chk_issue_addr),
      .chk_point        (chk_point),
      .start_canon      (start_canon),
      .wk_hashed        (wk_hashed),
      .wk_hstep         (wk_hstep),
      .chk_hashed       (chk_hashed)
  );

  // Hashed bucket compare and probes
  alb_walk_hash u_hash (
      .clk               (clk),
      .rst_n             (rst_n),
      .pb_we_start_valid (pb_we_start_valid),
      .pb_we_start_walk  (pb_we_start_walk),
      .pb_we_start_ctxid (pb_we_start_ctxid),
      .pb_we_start_va    (pb_we_start_va),
      .pb_we_start_ctx   (pb_we_start_ctx),
      .lb_we_rsp_valid   (lb_we_rsp_valid),
      .lb_we_rsp_walk    (lb_we_rsp_walk),
      .lb_we_rsp_status  (lb_we_rsp_status),
      .lb_we_line_valid  (lb_we_line_valid),
      .lb_we_line_walk   (lb_we_line_walk),
      .lb_we_rsp_line    (lb_we_rsp_line),
      .wc_we_lk_valid    (wc_we_lk_valid),
      .wc_we_lk_walk     (wc_we_lk_walk),
      .ev_rsp            (ev_rsp),
      .wk_state_flat     (wk_state_flat),
      .wk_ctxid_flat     (wk_ctxid_flat),
      .wk_va_flat        (wk_va_flat),
      .wk_acc_flat       (wk_acc_flat),
      .wk_adue           (wk_adue),
      .wk_umode          (wk_umode),
      .younger_flat      (younger_flat),
      .wk_hrestore       (wk_hrestore),
      .wk_hrestore_pos   (wk_hrestore_pos),
      .arrive_err        (arrive_err),
      .chk_fire          (chk_fire),
      .step_idx          (step_idx),
      .amo_idx           (amo_idx),
      .wk_hstep          (wk_hstep),
      .chk_hashed        (chk_hashed),
      .hash_ready        (hash_ready),
      .start_mode        (start_mode),
      .hash_positions    (hash_positions),
      .hash_restore_addrs(hash_restore_addrs),
      .hash_pass         (hash_pass),
      .hash_chk_sel      (hash_chk_sel),
      .hash_amo_sel      (hash_amo_sel),
      .hash_first_addrs  (hash_first_addrs),
      .hash_chk_hit      (hash_chk_hit),
      .hash_chk_entry    (hash_chk_entry),
      .hash_next         (hash_next),
      .hash_to_addr      (hash_to_addr),
      .hash_leaf         (hash_leaf),
      .hash_fault        (hash_fault),
      .hash_update       (hash_update),
      .hash_perm         (hash_perm),
      .hash_ppn          (hash_ppn),
      .hash_size         (hash_size),
      .hash_step_addr    (hash_step_addr),
      .hash_amo_entry    (hash_amo_entry),
      .hash_hit_walks    (hash_hit_walks),
      .hash_turn_valid   (hash_turn_valid),
      .hash_turn_walk    (hash_turn_walk)
  );

  // Issue stage and record of consumed lines
  alb_walk_issue #(
      .REC_SLOTS (REC_SLOTS),
      .REC_SLOT_W(REC_SLOT_W)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pb_we_start_valid   (pb_we_start_valid),
      .pb_we_start_walk    (pb_we_start_walk),
      .pb_we_start_va      (pb_we_start_va),
      .pb_we_start_ctx     (pb_we_start_ctx),
      .pb_we_start_ctx_line(pb_we_start_ctx_line),
      .sn_we_inv_valid     (sn_we_inv_valid),
      .sn_we_inv_line      (sn_we_inv_line),
      .wk_va_flat          (wk_va_flat),
      .wk_mode_flat        (wk_mode_flat),
      .wk_asid_flat        (wk_asid_flat),
      .wk_vmid_flat        (wk_vmid_flat),
      .wk_root_flat        (wk_root_flat),
      .wk_s2mode_flat      (wk_s2mode_flat),
      .wk_s2root_flat      (wk_s2root_flat),
      .wk_s2               (wk_s2),
      .wk_final            (wk_final),
      .wk_gpa_flat         (wk_gpa_flat),
      .wk_s1_level_flat    (wk_s1_level_flat),
      .wk_level_flat       (wk_level_flat),
      .wk_table_flat       (wk_table_flat),
      .younger_flat        (younger_flat),
      .wk_rs_valid         (wk_rs_valid),
      .wk_count            (wk_count),
      .hash_positions      (hash_positions),
      .st_free             (st_free),
      .amo_inv_valid_q     (amo_inv_valid_q),
      .amo_inv_line_q      (amo_inv_line_q),
      .amo_inv_spare       (amo_inv_spare),
      .chk_idx             (chk_idx),
      .chk_fire            (chk_fire),
      .step_req            (step_req),
      .step_cand           (step_cand),
      .lk_req              (lk_req),
      .chk_next            (chk_next),
      .chk_fast            (chk_fast),
      .chk_spec            (chk_spec),
      .chk_spec_lk         (chk_spec_lk),
      .spec_addr           (spec_addr),
      .chk_lk              (chk_lk),
      .wk_rewalk             (wk_rewalk),
      .chk_gpa             (chk_gpa),
      .chk_point           (chk_point),
      .wk_hashed           (wk_hashed),
      .wk_hstep            (wk_hstep),
      .hash_step_addr      (hash_step_addr),
      .start_lookup        (start_lookup),
      .rec_free_walks      (rec_free_walks),
      .rec_free_points     (rec_free_points),
      .start_mode          (start_mode),
      .start_s2mode        (start_s2mode),
      .start_vmid          (start_vmid),
      .start_s2root        (start_s2root),
      .we_lb_req_valid     (we_lb_req_valid),
      .we_lb_req_walk      (we_lb_req_walk),
      .we_lb_req_addr      (we_lb_req_addr),
      .we_lb_req_bucket    (we_lb_req_bucket),
      .we_lb_req_keep      (we_lb_req_keep),
      .we_wc_lk_valid      (we_wc_lk_valid),
      .we_wc_lk_walk       (we_wc_lk_walk),
      .we_wc_lk_stage      (we_wc_lk_stage),
      .we_wc_lk_mode       (we_wc_lk_mode),
      .we_wc_lk_asid       (we_wc_lk_asid),
      .we_wc_lk_vmid       (we_wc_lk_vmid),
      .we_wc_lk_root       (we_wc_lk_root),
      .we_wc_lk_s2mode     (we_wc_lk_s2mode),
      .we_wc_lk_s2root     (we_wc_lk_s2root),
      .we_wc_lk_addr       (we_wc_lk_addr),
      .we_wc_lk_gt_ok      (we_wc_lk_gt_ok),
      .victim              (victim),
      .step_grant          (step_grant),
      .step_idx            (step_idx),
      .step_fire           (step_fire),
      .step_due            (step_due),
      .lk_grant            (lk_grant),
      .lk_fire             (lk_fire),
      .lk_due              (lk_due),
      .step_addr           (step_addr),
      .rec_alloc_ready     (rec_alloc_ready),
      .rec_hit_walks       (rec_hit_walks),
      .rec_hit_points      (rec_hit_points),
      .rec_hit_counts      (rec_hit_counts),
      .rec_hit_line        (rec_hit_line)
  );

  // AtomicCompare stage
  alb_walk_amo u_amo (
      .clk                (clk),
      .rst_n              (rst_n),
      .sn_we_inv_valid    (sn_we_inv_valid),
      .ax_we_amo_ready    (ax_we_amo_ready),
      .ax_we_amo_done     (ax_we_amo_done),
      .ax_we_amo_done_walk(ax_we_amo_done_walk),
      .wk_state_flat      (wk_state_flat),
      .wk_upd_perm_flat   (wk_upd_perm_flat),
      .wk_addr_flat       (wk_addr_flat),
      .wk_pte_flat        (wk_pte_flat),
      .amo_req            (amo_req),
      .wk_hstep           (wk_hstep),
      .hash_amo_sel       (hash_amo_sel),
      .hash_amo_entry     (hash_amo_entry),
      .we_ax_amo_valid    (we_ax_amo_valid),
      .we_ax_amo_walk     (we_ax_amo_walk),
      .we_ax_amo_addr     (we_ax_amo_addr),
      .we_ax_amo_cmp      (we_ax_amo_cmp),
      .we_ax_amo_swap     (we_ax_amo_swap),
      .we_cq_amo_new      (we_cq_amo_new),
      .we_cq_amo_new_walk (we_cq_amo_new_walk),
      .amo_live           (amo_live),
      .amo_inv_valid_q    (amo_inv_valid_q),
      .amo_inv_line_q     (amo_inv_line_q),
      .amo_inv_spare      (amo_inv_spare),
      .amo_close_q        (amo_close_q),
      .amo_grant          (amo_grant),
      .amo_idx            (amo_idx),
      .amo_load           (amo_load),
      .amo_accessed       (amo_accessed)
  );

  // Result stage and INVAL match
  alb_walk_result u_result (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pb_we_start_ctxid   (pb_we_start_ctxid),
      .pb_we_start_va      (pb_we_start_va),
      .pb_we_start_ctx     (pb_we_start_ctx),
      .cq_inv_valid        (cq_inv_valid),
      .cq_inv_scope        (cq_inv_scope),
      .cq_inv_ctxid        (cq_inv_ctxid),
      .cq_inv_asid         (cq_inv_asid),
      .cq_inv_vmid         (cq_inv_vmid),
      .cq_inv_va           (cq_inv_va),
      .wk_ctxid_flat       (wk_ctxid_flat),
      .wk_va_flat          (wk_va_flat),
      .wk_mode_flat        (wk_mode_flat),
      .wk_asid_flat        (wk_asid_flat),
      .wk_vmid_flat        (wk_vmid_flat),
      .wk_s2mode_flat      (wk_s2mode_flat),
      .wk_gpa_flat         (wk_gpa_flat),
      .wk_s1_perm_flat     (wk_s1_perm_flat),
      .wk_s1_size_flat     (wk_s1_size_flat),
      .wk_s1_bare          (wk_s1_bare),
      .wk_res_span_flat    (wk_res_span_flat),
      .wk_res_perm2_flat   (wk_res_perm2_flat),
      .wk_res_s2           (wk_res_s2),
      .wk_res_gpa_flat     (wk_res_gpa_flat),
      .wk_res_addr_flat    (wk_res_addr_flat),
      .wk_send             (wk_send),
      .wk_kind             (wk_kind),
      .wk_res_fault_flat   (wk_res_fault_flat),
      .wk_res_ppn_flat     (wk_res_ppn_flat),
      .wk_res_size_flat    (wk_res_size_flat),
      .wk_res_perm_flat    (wk_res_perm_flat),
      .wk_res_level_flat   (wk_res_level_flat),
      .st_free             (st_free),
      .chk_idx             (chk_idx),
      .out_req             (out_req),
      .chk_fault           (chk_fault),
      .chk_recov           (chk_recov),
      .chk_perm            (chk_perm),
      .chk_ppn             (chk_ppn),
      .chk_size            (chk_size),
      .chk_direct          (chk_direct),
      .chk_sub_gpa         (chk_sub_gpa),
      .chk_rec_level       (chk_rec_level),
      .chk_rec_addr        (chk_rec_addr),
      .wk_leaf_level_flat  (wk_leaf_level_flat),
      .wk_leaf_addr_flat   (wk_leaf_addr_flat),
      .chk_s2              (chk_s2),
      .chk_final           (chk_final),
      .chk_rewalk_bad        (chk_rewalk_bad),
      .wk_rewalk             (wk_rewalk),
      .wk_rewalk_dirty_only       (wk_rewalk_dirty_only),
      .wk_amo_dirty        (wk_amo_dirty),
      .chk_gpa_bad         (chk_gpa_bad),
      .start_bare          (start_bare),
      .start_mode          (start_mode),
      .start_s2mode        (start_s2mode),
      .start_vmid          (start_vmid),
      .we_pb_res_valid     (we_pb_res_valid),
      .we_pb_res_walk      (we_pb_res_walk),
      .we_pb_res_kind      (we_pb_res_kind),
      .we_pb_res_fault     (we_pb_res_fault),
      .we_pb_res_recov     (we_pb_res_recov),
      .we_pb_res_ppn       (we_pb_res_ppn),
      .we_pb_res_size      (we_pb_res_size),
      .we_pb_res_span      (we_pb_res_span),
      .we_pb_res_perm      (we_pb_res_perm),
      .we_pb_res_perm2     (we_pb_res_perm2),
      .we_pb_res_gpa       (we_pb_res_gpa),
      .we_pb_res_level     (we_pb_res_level),
      .we_pb_res_s2        (we_pb_res_s2),
      .we_pb_res_addr      (we_pb_res_addr),
      .we_pb_res_leaf_level(we_pb_res_leaf_level),
      .we_pb_res_leaf_addr (we_pb_res_leaf_addr),
      .we_pb_res_write_only(we_pb_res_write_only),
      .we_wc_rel_valid     (we_wc_rel_valid),
      .we_wc_rel_walk      (we_wc_rel_walk),
      .inv_now             (inv_now),
      .out_grant           (out_grant),
      .out_fire            (out_fire),
      .start_inv           (start_inv)
  );

  // Walk-cache fill stage and links
  alb_walk_fill u_fill (
      .clk                (clk),
      .rst_n              (rst_n),
      .pb_we_start_valid  (pb_we_start_valid),
      .pb_we_start_walk   (pb_we_start_walk),
      .wc_we_lk_hit       (wc_we_lk_hit),
      .wc_we_lk_level     (wc_we_lk_level),
      .wc_we_lk_index     (wc_we_lk_index),
      .wc_we_lk_gt        (wc_we_lk_gt),
      .wc_we_fill_done    (wc_we_fill_done),
      .wc_we_fill_walk    (wc_we_fill_walk),
      .wc_we_fill_ok      (wc_we_fill_ok),
      .wc_we_fill_index   (wc_we_fill_index),
      .wk_apply           (wk_apply),
      .wk_ev_lookup       (wk_ev_lookup),
      .wk_ev_lookup2      (wk_ev_lookup2),
      .wk_top_flat        (wk_top_flat),
      .wk_s2top_flat      (wk_s2top_flat),
      .wk_sub_start       (wk_sub_start),
      .wk_va_flat         (wk_va_flat),
      .wk_mode_flat       (wk_mode_flat),
      .wk_asid_flat       (wk_asid_flat),
      .wk_vmid_flat       (wk_vmid_flat),
      .wk_root_flat       (wk_root_flat),
      .wk_s2mode_flat     (wk_s2mode_flat),
      .wk_s2root_flat     (wk_s2root_flat),
      .wk_s2              (wk_s2),
      .wk_gpa_flat        (wk_gpa_flat),
      .wk_level_flat      (wk_level_flat),
      .wk_addr_flat       (wk_addr_flat),
      .wk_rs_valid        (wk_rs_valid),
      .inv_now            (inv_now),
      .chk_grant          (chk_grant),
      .chk_idx            (chk_idx),
      .chk_fire           (chk_fire),
      .chk_pte            (chk_pte),
      .chk_next           (chk_next),
      .chk_perm           (chk_perm),
      .chk_ppn            (chk_ppn),
      .chk_size           (chk_size),
      .chk_next_level     (chk_next_level),
      .chk_part           (chk_part),
      .chk_s2             (chk_s2),
      .chk_nested         (chk_nested),
      .chk_resume         (chk_resume),
      .chk_hashed         (chk_hashed),
      .rec_hit_walks      (rec_hit_walks),
      .we_wc_fill_valid   (we_wc_fill_valid),
      .we_wc_fill_walk    (we_wc_fill_walk),
      .we_wc_fill_part    (we_wc_fill_part),
      .we_wc_fill_level   (we_wc_fill_level),
      .we_wc_fill_stage   (we_wc_fill_stage),
      .we_wc_fill_mode    (we_wc_fill_mode),
      .we_wc_fill_asid    (we_wc_fill_asid),
      .we_wc_fill_vmid    (we_wc_fill_vmid),
      .we_wc_fill_root    (we_wc_fill_root),
      .we_wc_fill_s2mode  (we_wc_fill_s2mode),
      .we_wc_fill_s2root  (we_wc_fill_s2root),
      .we_wc_fill_addr    (we_wc_fill_addr),
      .we_wc_fill_ppn     (we_wc_fill_ppn),
      .we_wc_fill_perm    (we_wc_fill_perm),
      .we_wc_fill_size    (we_wc_fill_size),
      .we_wc_fill_line    (we_wc_fill_line),
      .we_wc_fill_parent_v(we_wc_fill_parent_v),
      .we_wc_fill_parent  (we_wc_fill_parent),
      .we_wc_fill_gt_v    (we_wc_fill_gt_v),
      .we_wc_fill_gt      (we_wc_fill_gt),
      .wk_fill_count_flat (wk_fill_count_flat),
      .fill_valid_q       (fill_valid_q),
      .fill_walk_q        (fill_walk_q)
  );

  // Inputs kept for nested and guest-table walks and for walks that take no joins
  wire unused_ok;
  assign unused_ok = &{1'b0, wc_we_lk_size, pb_we_start_alone};

endmodule
