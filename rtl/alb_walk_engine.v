// Walk engine

module alb_walk_engine (
    clk,
    rst_n,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_acc,
    pb_we_start_ctx,
    pb_we_start_ctx_line,
    we_pb_free,
    we_pb_open,
    pb_we_join_valid,
    pb_we_join_walk,
    pb_we_join_acc,
    we_pb_join_ok,
    we_pb_res_valid,
    we_pb_res_walk,
    we_pb_res_kind,
    we_pb_res_fault,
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
    lb_we_rsp_line,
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
  /* verilator lint_on UNUSEDPARAM */

  parameter REC_SLOTS = ALB_REC_N;
  parameter REC_SLOT_W = ALB_REC_W;

  // Walk states
  localparam ST_W = 4;
  localparam ST_FREE = 4'd0;
  localparam ST_LK_WAIT = 4'd2;
  localparam ST_AMO_WAIT = 4'd9;

  // Result kinds
  localparam KIND_DONE = 1'b0;

  // Attached access mask
  localparam ACC_N = 3;

  localparam LEVEL_N = 5;
  localparam LINK_N = 1 << ALB_LEVEL_W;
  localparam VPN_PART_W = 9;

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire pb_we_start_valid;
  input wire [ALB_WALK_W-1:0] pb_we_start_walk;
  input wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  input wire [ALB_VA_W-1:0] pb_we_start_va;
  input wire [ALB_ACC_W-1:0] pb_we_start_acc;
  input wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  input wire [ALB_LINE_W-1:0] pb_we_start_ctx_line;
  output wire [ALB_WALK_N-1:0] we_pb_free;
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
  input wire [ALB_LINE_BITS-1:0] lb_we_rsp_line;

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

  // Fill counts and line-buffer answers are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] wk_fill_count[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] ev_rsp;
  wire [ALB_WALK_N-1:0] wk_s2lk_pend;
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk contexts
  wire [ST_W-1:0] wk_state[0:ALB_WALK_N-1];
  wire [ALB_CTXID_W-1:0] wk_ctxid[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_va[0:ALB_WALK_N-1];
  wire [ACC_N-1:0] wk_acc[0:ALB_WALK_N-1];
  wire [ALB_S1MODE_W-1:0] wk_mode[0:ALB_WALK_N-1];
  wire [ALB_ASID_W-1:0] wk_asid[0:ALB_WALK_N-1];
  wire [ALB_VMID_W-1:0] wk_vmid[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_root[0:ALB_WALK_N-1];
  wire [ALB_S2MODE_W-1:0] wk_s2mode[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_s2root[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_adue;
  wire [ALB_WALK_N-1:0] wk_s2adue;
  wire [ALB_WALK_N-1:0] wk_umode;
  wire [ALB_WALK_N-1:0] wk_s2;
  wire [ALB_WALK_N-1:0] wk_final;
  wire [ALB_VA_W-1:0] wk_gpa[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_s1_level[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_s1_perm[0:ALB_WALK_N-1];
  wire [ALB_SIZE_W-1:0] wk_s1_size[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_s1_bare;
  wire [ALB_PERM_W-1:0] wk_upd_perm[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_tbl_perm2[0:ALB_WALK_N-1];
  wire [ALB_SIZE_W-1:0] wk_res_span[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_res_perm2[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_res_s2;
  wire [ALB_GPA_W-1:0] wk_res_gpa[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_res_addr[0:ALB_WALK_N-1];
  wire [LEVEL_N-1:0] wk_par2_valid[0:ALB_WALK_N-1];
  wire [LEVEL_N-1:0] wk_par2_root[0:ALB_WALK_N-1];
  wire [LEVEL_N*ALB_WC_W-1:0] wk_par2_index[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_gt_v;
  wire [ALB_WC_W-1:0] wk_gt_index[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_level[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_table[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_addr[0:ALB_WALK_N-1];
  wire [ALB_PTE_W-1:0] wk_pte[0:ALB_WALK_N-1];
  wire [LEVEL_N-1:0] wk_par_valid[0:ALB_WALK_N-1];
  wire [LEVEL_N-1:0] wk_par_root[0:ALB_WALK_N-1];
  wire [LEVEL_N*ALB_WC_W-1:0] wk_par_index[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_older[0:ALB_WALK_N-1];
  wire [ALB_WALK_N*ALB_WALK_N-1:0] younger_flat;
  wire [ALB_WALK_N-1:0] wk_send;
  wire [ALB_WALK_N-1:0] wk_kind;
  wire [ALB_FAULT_W-1:0] wk_res_fault[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_res_ppn[0:ALB_WALK_N-1];
  wire [ALB_SIZE_W-1:0] wk_res_size[0:ALB_WALK_N-1];
  wire [ALB_PERM_W-1:0] wk_res_perm[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_res_level[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_rs_valid;
  wire [ALB_WALK_N*ALB_RC_W-1:0] wk_count;
  wire [ALB_WALK_N-1:0] wk_hrestore;
  wire [ALB_WALK_N*ALB_HPOS_W-1:0] wk_hrestore_pos;
  wire [ALB_WALK_N*ALB_HPOS_W-1:0] hash_positions;
  wire [ALB_WALK_N*ALB_PA_W-1:0] hash_restore_addrs;
  wire [ALB_HPOS_W-1:0] step_pos;
  wire [ALB_HPOS_W-1:0] chk_pos;
  wire [ALB_PTE_W-1:0] arrive_pte[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] arrive_err;
  wire [ALB_WALK_N-1:0] st_free;
  wire [ALB_WALK_N-1:0] ev_fill_done;
  wire [ALB_WALK_N-1:0] closing;
  wire [ALB_WALK_N-1:0] inv_scope;
  wire [ALB_WALK_N-1:0] inv_now;
  reg [ALB_WALK_N-1:0] inv_prev;
  wire [ALB_WALK_N-1:0] victim;
  reg [ALB_WALK_N-1:0] amo_out;
  reg [ALB_WALK_N-1:0] amo_stale;
  wire [ALB_WALK_N-1:0] amo_ask;
  wire [ALB_WALK_N-1:0] amo_live;
  reg amo_inv_valid_q;
  reg [ALB_LINE_W-1:0] amo_inv_line_q;
  reg [ALB_WALK_W-1:0] amo_inv_walk_q;
  reg amo_inv_skip_q;

  // Arbiters
  wire [ALB_WALK_N-1:0] chk_req;
  wire [ALB_WALK_N-1:0] chk_grant;
  wire [ALB_WALK_W-1:0] chk_idx;
  wire chk_fire;
  wire [ALB_WALK_N-1:0] step_req;
  wire [ALB_WALK_N-1:0] step_grant;
  wire [ALB_WALK_W-1:0] step_idx;
  wire [ALB_WALK_N-1:0] rr_step_grant;
  wire [ALB_WALK_W-1:0] rr_step_idx;
  wire [ALB_WALK_N-1:0] oldest;
  reg [ALB_WALK_N-1:0] oldest_q;
  reg [ALB_WALK_W-1:0] oldest_idx_q;
  reg [ALB_WALK_W-1:0] oldest_idx;
  wire oldest_step;
  wire step_fire;
  wire [ALB_WALK_N-1:0] lk_req;
  wire [ALB_WALK_N-1:0] lk_grant;
  wire [ALB_WALK_W-1:0] lk_idx;
  wire lk_fire;
  wire [ALB_WALK_N-1:0] amo_req;
  wire [ALB_WALK_N-1:0] amo_grant;
  wire [ALB_WALK_W-1:0] amo_idx;
  wire amo_fire;
  wire [ALB_WALK_N-1:0] out_req;
  wire [ALB_WALK_N-1:0] out_grant;
  wire [ALB_WALK_W-1:0] out_idx;
  wire out_fire;

  // Check stage
  wire [ALB_PTE_W-1:0] chk_pte;
  wire chk_err;
  wire chk_next;
  wire chk_leaf;
  wire [ALB_FAULT_W-1:0] chk_fault;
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
  wire spec_pointer;
  wire spec_leaf;
  wire [ALB_PPN_W-1:0] spec_page;
  wire [ALB_VA_W-1:0] spec_gpa;
  wire [ALB_PA_W-1:0] spec_addr;
  reg req_keep_q;
  wire chk_pass;
  wire radix_pass;
  wire hash_pass;
  wire [ALB_VA_W-1:0] chk_sub_gpa;
  wire [ALB_VA_W-1:0] hash_gpa;
  wire radix_gpa_bad;
  wire hash_gpa_bad;
  wire [ALB_LEVEL_W-1:0] chk_rec_level;
  wire [ALB_PA_W-1:0] chk_rec_addr;
  wire [ALB_PA_W-1:0] hash_rec_addr;
  wire [ALB_LEVEL_W-1:0] wk_leaf_level[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_leaf_addr[0:ALB_WALK_N-1];
  wire chk_s2;
  wire chk_final;
  wire chk_nested;
  wire chk_sub;
  wire chk_resume;
  wire chk_issue;
  wire chk_cont;
  wire chk_lk;
  wire chk_table_read;
  wire chk_dr19;
  wire chk_dr19_bad;
  wire chk_resume_read;
  wire [ALB_WALK_N-1:0] wk_dr19;
  wire chk_dr19_dirty;
  wire [ALB_WALK_N-1:0] wk_dr19_dirty;
  wire [ALB_WALK_N-1:0] wk_amo_dirty;
  wire [ALB_WALK_N-1:0] wk_write_only;
  wire [ALB_VA_W-1:0] chk_gpa;
  wire chk_gpa_bad;
  wire [ALB_PA_W-1:0] chk_s2_root_addr;
  wire [ALB_PA_W-1:0] chk_issue_addr;
  wire [ALB_RP_W-1:0] chk_point;
  wire [ALB_VA_W-1:0] chk_va;
  wire [ACC_N-1:0] chk_acc;
  wire chk_s1_ok;
  wire [ACC_N-1:0] chk_s1_acc;
  wire [ALB_FAULT_W-1:0] dir_fault;
  wire dir_final;
  wire dir_wide;
  wire [ALB_SIZE_W-1:0] dir_size;
  wire [ALB_SIZE_W-1:0] dir_span;
  wire [ALB_PERM_W-1:0] dir_perm;
  wire [ALB_PERM_W-1:0] dir_perm2;
  wire start_canon;

  // Hashed walks
  wire [ALB_WALK_N-1:0] wk_hashed;
  wire [ALB_WALK_N-1:0] wk_hstep;
  wire [1:0] hash_chk_sel;
  wire [1:0] hash_amo_sel;
  wire [ALB_WALK_N*ALB_PA_W-1:0] hash_first_addrs;
  wire chk_hashed;
  wire radix_next;
  wire radix_leaf;
  wire [ALB_FAULT_W-1:0] radix_fault;
  wire radix_update;
  wire [ALB_PERM_W-1:0] radix_perm;
  wire [ALB_PPN_W-1:0] radix_ppn;
  wire [ALB_SIZE_W-1:0] radix_size;
  wire [ALB_LEVEL_W-1:0] radix_next_level;
  wire hash_cmp_valid;
  wire [ALB_WALK_W-1:0] hash_cmp_walk;
  wire [ALB_SIZE_W-1:0] hash_cmp_size;
  wire hash_cmp_hit;
  wire [1:0] hash_cmp_sel;
  wire [ALB_PTE_W-1:0] hash_cmp_entry;
  wire hash_cmp_rsvd;
  wire hash_cmp_next_v;
  wire [ALB_HASH_IDX_W-1:0] hash_cmp_next_index;
  wire hash_chk_hit;
  wire [ALB_PTE_W-1:0] hash_chk_entry;
  wire hash_chk_rsvd;
  wire hash_chk_next_v;
  wire [ALB_HASH_IDX_W-1:0] hash_chk_next_index;
  wire [ALB_HASH_IDX_W-1:0] hash_chk_cur_index;
  wire [(ALB_HASH_BOUND_MAX-1)*ALB_HASH_IDX_W-1:0] hash_chk_seen;
  wire [3:0] hash_chk_count;
  wire [2:0] hash_chk_probe;
  wire [ALB_PPN_W-1:0] hash_chk_hbase;
  wire [ALB_CTX_HLOG2_HI-ALB_CTX_HLOG2_LO:0] hash_chk_hlog2;
  wire [3:0] hash_chk_hbound;
  wire [2:0] hash_chk_hnprobe;
  wire [ALB_CTX_HORDER_HI-ALB_CTX_HORDER_LO:0] hash_chk_horder;
  wire hash_next;
  wire hash_new_probe;
  wire [ALB_HASH_IDX_W-1:0] hash_to_index;
  wire [ALB_PA_W-1:0] hash_to_addr;
  wire hash_leaf;
  wire [ALB_FAULT_W-1:0] hash_fault;
  wire hash_update;
  wire [ALB_PERM_W-1:0] hash_perm;
  wire [ALB_PPN_W-1:0] hash_ppn;
  wire [ALB_SIZE_W-1:0] hash_size;
  wire [ALB_PA_W-1:0] hash_step_addr;
  wire [ALB_PTE_W-1:0] hash_amo_entry;
  wire [ALB_PTE_W-1:0] amo_word;
  wire [ALB_WALK_N-1:0] hash_hit_walks;
  wire [ALB_WALK_N-1:0] hash_ready;
  wire hash_turn_valid;
  wire [ALB_WALK_W-1:0] hash_turn_walk;

  // Issue stage
  wire start_lookup;
  wire [ALB_PA_W-1:0] step_addr;
  wire [ALB_RP_W-1:0] step_point;
  wire [ALB_RP_W-1:0] issue_point;
  wire start_bare;
  wire rec_alloc_ready;
  wire rec_pool_empty;
  wire [ALB_WALK_N-1:0] rec_hit_walks;
  wire [ALB_WALK_N*ALB_RP_W-1:0] rec_hit_points;
  wire [ALB_WALK_N*ALB_RC_W-1:0] rec_hit_counts;
  wire rec_alloc_valid;
  wire [ALB_LINE_W-1:0] rec_hit_line;
  wire [ALB_WALK_N-1:0] rec_holds;
  wire [ALB_WALK_N-1:0] rec_free_walks;
  wire [ALB_WALK_N*ALB_RP_W-1:0] rec_free_points;
  wire need_slot;
  wire [ALB_WALK_N-1:0] youngest;
  wire [ALB_WALK_N-1:0] holders;
  wire [ACC_N-1:0] start_acc;
  wire [ACC_N-1:0] join_acc;
  wire [ALB_S1MODE_W-1:0] start_mode;
  wire [ALB_S2MODE_W-1:0] start_s2mode;
  wire [ALB_VMID_W-1:0] start_vmid;
  wire [ALB_PPN_W-1:0] start_s2root;
  wire start_inv;

  // Fill stage
  reg fill_valid_q;
  reg [ALB_WALK_W-1:0] fill_walk_q;
  reg [ALB_LEVEL_W-1:0] fill_level_q;
  wire [LINK_N-1:0] fill_link_root;
  wire [LINK_N-1:0] fill_link_valid;
  wire [LINK_N*ALB_WC_W-1:0] fill_link_index;
  reg [ALB_WC_PART_W-1:0] fill_part_q;
  reg [ALB_PPN_W-1:0] fill_ppn_q;
  reg [ALB_PERM_W-1:0] fill_perm_q;
  reg [ALB_LINE_W-1:0] fill_line_q;
  reg fill_stage_q;
  reg fill_gt_q;
  reg fill_nested_q;
  reg [ALB_SIZE_W-1:0] fill_size_q;
  reg fill_link_gt_v_q;
  reg [ALB_WC_W-1:0] fill_link_gt_q;
  reg [ALB_WALK_N-1:0] done_now_gt;
  wire fill_gt_ok;
  wire [ALB_WC_W-1:0] fill_gt_index;
  reg meta1_valid_q;
  reg meta1_stage_q;
  reg meta1_gt_q;
  reg [ALB_LEVEL_W-1:0] meta1_level_q;
  reg meta2_stage_q;
  reg meta2_gt_q;
  reg [ALB_LEVEL_W-1:0] meta2_level_q;
  wire fill_bypass;
  wire fill_root;
  wire fill_parent_ok;
  wire [ALB_WC_W-1:0] fill_parent;
  wire fill_fire;

  // Result stage
  reg out_res_q;
  reg out_rel_q;
  reg [ALB_WALK_W-1:0] out_walk_q;
  reg out_kind_q;
  reg [ALB_FAULT_W-1:0] out_fault_q;
  reg [ALB_PPN_W-1:0] out_ppn_q;
  reg [ALB_SIZE_W-1:0] out_size_q;
  reg [ALB_PERM_W-1:0] out_perm_q;
  reg [ALB_LEVEL_W-1:0] out_level_q;
  reg [ALB_SIZE_W-1:0] out_span_q;
  reg [ALB_PERM_W-1:0] out_perm2_q;
  reg out_s2_q;
  reg [ALB_GPA_W-1:0] out_gpa_q;
  reg [ALB_PA_W-1:0] out_addr_q;
  reg [ALB_LEVEL_W-1:0] out_leaf_level_q;
  reg [ALB_PA_W-1:0] out_leaf_addr_q;
  reg out_write_only_q;

  // AtomicCompare stage
  reg amo_valid_q;
  reg [ALB_WALK_W-1:0] amo_walk_q;
  reg [ALB_PA_W-1:0] amo_addr_q;
  reg [ALB_PTE_W-1:0] amo_cmp_q;
  reg [ALB_PTE_W-1:0] amo_swap_q;
  wire amo_load;

  integer i;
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

  // Restart points of the sub-walk that translates a first-stage table, and of its read
  function [ALB_RP_W-1:0] sub_point;
    input [ALB_LEVEL_W-1:0] level;
    begin
      sub_point = ALB_RP_FIRST + {{(ALB_RP_W - ALB_LEVEL_W - 1) {1'b0}}, 3'd4 - level, 1'b0};
    end
  endfunction

  function [ALB_RP_W-1:0] read_point;
    input [ALB_LEVEL_W-1:0] level;
    begin
      read_point = sub_point(level) + 1'b1;
    end
  endfunction

  // Restart points of a hashed bucket's page sub-walk and of its read
  function [ALB_RP_W-1:0] bucket_point;
    input [ALB_HPOS_W-1:0] pos;
    input read;
    begin
      bucket_point = ALB_RP_FIRST + {pos, read};
    end
  endfunction

  // VPN slice of a level
  function [VPN_PART_W-1:0] vpn_at;
    input [ALB_VA_W-1:0] va;
    input [ALB_LEVEL_W-1:0] level;
    begin
      case (level)
        3'd0: vpn_at = va[ALB_PAGE_SHIFT+:VPN_PART_W];
        3'd1: vpn_at = va[ALB_PAGE_SHIFT+VPN_PART_W+:VPN_PART_W];
        3'd2: vpn_at = va[ALB_PAGE_SHIFT+2*VPN_PART_W+:VPN_PART_W];
        3'd3: vpn_at = va[ALB_PAGE_SHIFT+3*VPN_PART_W+:VPN_PART_W];
        default: vpn_at = va[ALB_PAGE_SHIFT+4*VPN_PART_W+:VPN_PART_W];
      endcase
    end
  endfunction

  // Page of a leaf PTE, with the VA bits below a superpage and an Svnapot page
  function [ALB_PPN_W-1:0] leaf_page;
    input [ALB_PTE_W-1:0] pte;
    input [ALB_VA_W-1:0] va;
    input [ALB_LEVEL_W-1:0] level;
    reg [ALB_PPN_W-1:0] ppn;
    begin
      ppn = pte[ALB_PTE_PPN_HI:ALB_PTE_PPN_LO];
      case (level)
        3'd0: leaf_page = (pte[ALB_PTE_N] && (ppn[3:0] == 4'b1000)) ?
            {ppn[ALB_PPN_W-1:4], va[ALB_PAGE_SHIFT+:4]} : ppn;
        3'd1: leaf_page = {ppn[ALB_PPN_W-1:VPN_PART_W], va[ALB_PAGE_SHIFT+:VPN_PART_W]};
        3'd2: leaf_page = {ppn[ALB_PPN_W-1:2*VPN_PART_W], va[ALB_PAGE_SHIFT+:2*VPN_PART_W]};
        default: leaf_page = {ppn[ALB_PPN_W-1:3*VPN_PART_W], va[ALB_PAGE_SHIFT+:3*VPN_PART_W]};
      endcase
    end
  endfunction

  // Second-stage PTE address; the 16 KiB root takes two more index bits
  function [ALB_PA_W-1:0] s2_pte_addr;
    input [ALB_PPN_W-1:0] table_ppn;
    input [ALB_VA_W-1:0] gpa;
    input [ALB_LEVEL_W-1:0] level;
    input is_root;
    reg [1:0] index_hi;
    begin
      case (level)
        3'd2: index_hi = gpa[39+:2];
        3'd3: index_hi = gpa[48+:2];
        default: index_hi = gpa[57+:2];
      endcase
      s2_pte_addr = {table_ppn[ALB_PPN_W-1:2], is_root ? index_hi : table_ppn[1:0],
                     vpn_at(gpa, level), 3'b000};
    end
  endfunction

  // Top table level of a second-stage mode
  function [ALB_LEVEL_W-1:0] s2_top_of;
    input [ALB_S2MODE_W-1:0] mode;
    begin
      s2_top_of = (mode == ALB_S2_SV39X4) ? 3'd2 : ((mode == ALB_S2_SV48X4) ? 3'd3 : 3'd4);
    end
  endfunction

  // GPA within the second-stage width
  function gpa_fits;
    input [ALB_VA_W-1:0] gpa;
    input [ALB_S2MODE_W-1:0] mode;
    begin
      case (mode)
        ALB_S2_SV39X4: gpa_fits = (gpa[ALB_VA_W-1:41] == 0);
        ALB_S2_SV48X4: gpa_fits = (gpa[ALB_VA_W-1:50] == 0);
        default: gpa_fits = (gpa[ALB_VA_W-1:59] == 0);
      endcase
    end
  endfunction

  // INVAL scope against one walk, with VAs matched at the largest leaf of the mode, which is
  // 1 GiB for Sv39 and for a bare first stage over Sv39x4
  function inv_match;
    input [ALB_CTXID_W-1:0] ctxid;
    input [ALB_ASID_W-1:0] asid;
    input [ALB_VMID_W-1:0] vmid;
    input leaf_1g;
    input [ALB_VA_W-1:0] va;
    input [ALB_SCOPE_W-1:0] inv_scope_in;
    input [ALB_CTXID_W-1:0] inv_ctxid_in;
    input [ALB_ASID_W-1:0] inv_asid_in;
    input [ALB_VMID_W-1:0] inv_vmid_in;
    input [ALB_VA_W-1:0] inv_va_in;
    reg va_hit;
    begin
      va_hit = (va[ALB_VA_W-1:39] == inv_va_in[ALB_VA_W-1:39]) &&
               (!leaf_1g || (va[38:30] == inv_va_in[38:30]));
      case (inv_scope_in)
        ALB_SCOPE_VA: inv_match = (asid == inv_asid_in) && (vmid == inv_vmid_in) && va_hit;
        ALB_SCOPE_ASID: inv_match = (asid == inv_asid_in) && (vmid == inv_vmid_in);
        ALB_SCOPE_VMID: inv_match = (vmid == inv_vmid_in);
        ALB_SCOPE_CTX: inv_match = (ctxid == inv_ctxid_in);
        default: inv_match = 1'b1;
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
  assign start_inv = cq_inv_valid && inv_match(
      pb_we_start_ctxid,
      pb_we_start_ctx[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO],
      start_vmid,
      (start_mode == ALB_S1_SV39) || (start_bare && (start_s2mode == ALB_S2_SV39X4)),
      pb_we_start_va,
      cq_inv_scope,
      cq_inv_ctxid,
      cq_inv_asid,
      cq_inv_vmid,
      cq_inv_va
  );
  assign start_bare = (start_mode == ALB_S1_BARE);
  assign start_lookup = pb_we_start_valid && start_canon && !start_bare && !chk_spec_lk;

  // Walk contexts
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_walk
      assign st_free[g] = (wk_state[g] == ST_FREE);
      assign ev_fill_done[g] = wc_we_fill_done && (wc_we_fill_walk == g);
      assign inv_scope[g] = inv_match(
          wk_ctxid[g],
          wk_asid[g],
          wk_vmid[g],
          (wk_mode[g] == ALB_S1_SV39) || (wk_s1_bare[g] && (wk_s2mode[g] == ALB_S2_SV39X4)),
          wk_va[g],
          cq_inv_scope,
          cq_inv_ctxid,
          cq_inv_asid,
          cq_inv_vmid,
          cq_inv_va
      );
      assign inv_now[g] = cq_inv_valid && inv_scope[g] && !st_free[g];

      alb_walk_ctx u_ctx (
          .clk           (clk),
          .rst_n         (rst_n),
          .start_valid   (pb_we_start_valid && (pb_we_start_walk == g)),
          .start_any     (pb_we_start_valid),
          .start_walk    (pb_we_start_walk),
          .start_ctxid   (pb_we_start_ctxid),
          .start_va      (pb_we_start_va),
          .start_acc     (start_acc),
          .start_mode    (start_mode),
          .start_asid    (pb_we_start_ctx[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO]),
          .start_vmid    (start_vmid),
          .start_root    (pb_we_start_ctx[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO]),
          .start_s2mode  (start_s2mode),
          .start_s2root  (start_s2root),
          .start_adue    (pb_we_start_ctx[ALB_CTX_S1ADUE]),
          .start_s2adue  (pb_we_start_ctx[ALB_CTX_S2ADUE]),
          .start_umode   (pb_we_start_ctx[ALB_CTX_UMODE]),
          .start_lk      (start_lookup),
          .start_canon   (start_canon),
          .start_inv     (start_inv),
          .join_valid    (we_pb_join_ok && (pb_we_join_walk == g)),
          .join_acc      (join_acc),
          .lk_grant      (lk_fire && lk_grant[g]),
          .lk_answer     (wc_we_lk_valid && (wc_we_lk_walk == g)),
          .lk_hit        (wc_we_lk_hit),
          .lk_level      (wc_we_lk_level),
          .lk_ppn        (wc_we_lk_ppn),
          .lk_index      (wc_we_lk_index),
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
          .chk_dr19      (chk_dr19),
          .chk_dr19_dirty(chk_dr19_dirty),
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
          .amo_accessed  (amo_word[ALB_PTE_A]),
          .amo_done      (ax_we_amo_done && (ax_we_amo_done_walk == g) && amo_live[g]),
          .amo_ok        (ax_we_amo_done_ok),
          .amo_err       (ax_we_amo_done_err),
          .out_grant     (out_fire && out_grant[g] && !chk_direct),
          .fill_pending  (fill_valid_q && (fill_walk_q == g)),
          .fill_sent     (fill_fire && (fill_walk_q == g)),
          .fill_sent_gt  (fill_gt_q),
          .fill_done     (ev_fill_done[g]),
          .fill_done_stage(meta2_stage_q),
          .fill_done_gt  (meta2_gt_q),
          .fill_done_level(meta2_level_q),
          .fill_ok       (wc_we_fill_ok),
          .fill_index    (wc_we_fill_index),
          .inv_hit       (inv_now[g]),
          .snoop_hit     (rec_hit_walks[g]),
          .snoop_point   (rec_hit_points[g*ALB_RP_W+:ALB_RP_W]),
          .snoop_count   (rec_hit_counts[g*ALB_RC_W+:ALB_RC_W]),
          .snoop_table   (rec_hit_line[ALB_LINE_W-1:ALB_LINE_W-ALB_PPN_W]),
          .replay        (wc_we_replay[g]),
          .victim        (victim[g]),
          .wk_state      (wk_state[g]),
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
          .wk_lk_req     (lk_req[g]),
          .wk_amo_req    (amo_req[g]),
          .wk_out_req    (out_req[g]),
          .wk_ctxid      (wk_ctxid[g]),
          .wk_va         (wk_va[g]),
          .wk_acc        (wk_acc[g]),
          .wk_mode       (wk_mode[g]),
          .wk_asid       (wk_asid[g]),
          .wk_vmid       (wk_vmid[g]),
          .wk_root       (wk_root[g]),
          .wk_s2mode     (wk_s2mode[g]),
          .wk_s2root     (wk_s2root[g]),
          .wk_adue       (wk_adue[g]),
          .wk_s2adue     (wk_s2adue[g]),
          .wk_umode      (wk_umode[g]),
          .wk_s2         (wk_s2[g]),
          .wk_final      (wk_final[g]),
          .wk_gpa        (wk_gpa[g]),
          .wk_s1_level   (wk_s1_level[g]),
          .wk_s1_perm    (wk_s1_perm[g]),
          .wk_s1_size    (wk_s1_size[g]),
          .wk_s1_bare    (wk_s1_bare[g]),
          .wk_s2lk_pend  (wk_s2lk_pend[g]),
          .wk_upd_perm   (wk_upd_perm[g]),
          .wk_tbl_perm2  (wk_tbl_perm2[g]),
          .wk_dr19       (wk_dr19[g]),
          .wk_dr19_dirty (wk_dr19_dirty[g]),
          .wk_amo_dirty  (wk_amo_dirty[g]),
          .wk_level      (wk_level[g]),
          .wk_table      (wk_table[g]),
          .wk_addr       (wk_addr[g]),
          .wk_pte        (wk_pte[g]),
          .wk_arrive_pte (arrive_pte[g]),
          .wk_arrive_err (arrive_err[g]),
          .wk_send       (wk_send[g]),
          .wk_kind       (wk_kind[g]),
          .wk_res_fault  (wk_res_fault[g]),
          .wk_res_ppn    (wk_res_ppn[g]),
          .wk_res_size   (wk_res_size[g]),
          .wk_res_perm   (wk_res_perm[g]),
          .wk_res_level  (wk_res_level[g]),
          .wk_res_span   (wk_res_span[g]),
          .wk_res_perm2  (wk_res_perm2[g]),
          .wk_res_s2     (wk_res_s2[g]),
          .wk_res_gpa    (wk_res_gpa[g]),
          .wk_res_addr   (wk_res_addr[g]),
          .wk_leaf_level (wk_leaf_level[g]),
          .wk_leaf_addr  (wk_leaf_addr[g]),
          .wk_rs_valid   (wk_rs_valid[g]),
          .wk_par_valid  (wk_par_valid[g]),
          .wk_par_root   (wk_par_root[g]),
          .wk_par_index  (wk_par_index[g]),
          .wk_par2_valid (wk_par2_valid[g]),
          .wk_par2_root  (wk_par2_root[g]),
          .wk_par2_index (wk_par2_index[g]),
          .wk_gt_v       (wk_gt_v[g]),
          .wk_gt_index   (wk_gt_index[g]),
          .wk_fill_count (wk_fill_count[g]),
          .wk_older      (wk_older[g]),
          .wk_hash_ready (hash_ready[g])
      );
    end
  endgenerate

  // Choose the youngest walk that holds pooled slots when the pool is empty
  assign holders = rec_holds & ~st_free;
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_age
      assign youngest[g] = holders[g] && ((wk_older[g] & holders) == 0);
      assign oldest[g] = !st_free[g] &&
          ((younger_flat[g*ALB_WALK_N+:ALB_WALK_N] | st_free | (1 << g)) == {ALB_WALK_N{1'b1}});
      assign younger_flat[g*ALB_WALK_N+:ALB_WALK_N] = wk_older[g];
    end
  endgenerate
  assign need_slot = rec_pool_empty && ((chk_fire && chk_next) || (step_req != 0));
  assign victim = need_slot ? youngest : {ALB_WALK_N{1'b0}};

  // Arbitrate the check stage
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_chk_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (chk_req),
      .advance  (1'b1),
      .grant    (chk_grant),
      .grant_idx(chk_idx)
  );
  assign chk_fire = (chk_req != 0);
  assign chk_pte  = arrive_pte[chk_idx];
  assign chk_err  = arrive_err[chk_idx];

  // Check the PTE against its stage; a guest table page is checked for a read
  assign chk_s2 = wk_s2[chk_idx];
  assign chk_final = wk_final[chk_idx];
  assign chk_nested = (wk_s2mode[chk_idx] != ALB_S2_BARE);
  assign chk_table_read = chk_s2 && !chk_final;
  assign chk_va = chk_s2 ? wk_gpa[chk_idx] : wk_va[chk_idx];
  assign chk_acc = chk_table_read ? (wk_dr19[chk_idx] ? 3'b011 : 3'b001) :
                   (chk_s2 && chk_final) ? (wk_acc[chk_idx] & chk_s1_acc) : wk_acc[chk_idx];

  // Carry only the accesses that passed the first-stage leaf into the final sub-walk, so a
  // joined access that the leaf denies sets no second-stage A or D. The pass needs A, D for a
  // write and the context's U, as in the pending buffer's check, because with update off a
  // clear A or D fails there.
  assign chk_s1_ok = wk_s1_perm[chk_idx][ALB_PTE_A] &&
                     (wk_s1_perm[chk_idx][ALB_PTE_U] == wk_umode[chk_idx]);
  assign chk_s1_acc = {wk_s1_perm[chk_idx][ALB_PTE_X] && chk_s1_ok,
                       wk_s1_perm[chk_idx][ALB_PTE_WRITE] && wk_s1_perm[chk_idx][ALB_PTE_D] && chk_s1_ok,
                       wk_s1_perm[chk_idx][ALB_PTE_R] && chk_s1_ok};

  alb_radix_step u_step (
      .rs_pte       (chk_pte),
      .rs_err       (chk_err),
      .rs_level     (wk_level[chk_idx]),
      .rs_va        (chk_va),
      .rs_acc       (chk_acc),
      .rs_umode     (wk_umode[chk_idx]),
      .rs_adue      (chk_s2 ? wk_s2adue[chk_idx] : wk_adue[chk_idx]),
      .rs_stage2    (chk_s2),
      .rs_table     (chk_table_read),
      .rs_next      (radix_next),
      .rs_leaf      (radix_leaf),
      .rs_fault     (radix_fault),
      .rs_update    (radix_update),
      .rs_new_perm  (radix_perm),
      .rs_ppn       (radix_ppn),
      .rs_size      (radix_size),
      .rs_next_level(radix_next_level),
      .rs_next_addr (chk_next_addr),
      .rs_fill_part (chk_part),
      .rs_pass      (radix_pass),
      .cn_va        (pb_we_start_va),
      .cn_mode      (start_mode),
      .cn_ok        (start_canon)
  );

  // Mark hashed walks
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_hashed
      assign wk_hashed[g] = (wk_mode[g] == ALB_S1_HASHED);
      assign wk_hstep[g]  = wk_hashed[g] && !wk_s2[g];
    end
  endgenerate
  // A second-stage sub-walk of a hashed walk takes the radix checks
  assign chk_hashed = ((chk_grant & wk_hstep) != 0);

  // Compare a bucket line as it is answered, on a hit or at the end of its fill
  assign hash_cmp_valid = lb_we_line_valid ||
                          (lb_we_rsp_valid && (lb_we_rsp_status == ALB_LB_HIT) &&
                           ev_rsp[lb_we_rsp_walk] && wk_hstep[lb_we_rsp_walk]);
  assign hash_cmp_walk = lb_we_line_valid ? lb_we_line_walk : lb_we_rsp_walk;

  alb_hash_ctx u_hash_ctx (
      .clk              (clk),
      .rst_n            (rst_n),
      .hx_start_valid   (pb_we_start_valid && (start_mode == ALB_S1_HASHED)),
      .hx_start_walk    (pb_we_start_walk),
      .hx_start_va      (pb_we_start_va),
      .hx_start_ctxid   (pb_we_start_ctxid),
      .hx_start_ctx     (pb_we_start_ctx),
      .hx_rewind_valid  (wc_we_lk_valid && (wk_state[wc_we_lk_walk] == ST_LK_WAIT)),
      .hx_rewind_walk   (wc_we_lk_walk),
      .hx_restore       (wk_hrestore),
      .hx_restore_pos   (wk_hrestore_pos),
      .hx_cmp_valid     (hash_cmp_valid),
      .hx_cmp_walk      (hash_cmp_walk),
      .hx_cmp_hit       (hash_cmp_hit),
      .hx_cmp_sel       (hash_cmp_sel),
      .hx_cmp_entry     (hash_cmp_entry),
      .hx_cmp_rsvd      (hash_cmp_rsvd),
      .hx_cmp_next_v    (hash_cmp_next_v),
      .hx_cmp_next_index(hash_cmp_next_index),
      .hx_cmp_size      (hash_cmp_size),
      .hx_chk_valid     (chk_fire && chk_hashed && hash_next),
      .hx_chk_walk      (hash_turn_walk),
      .hx_chk_new_probe (hash_new_probe),
      .hx_chk_index     (hash_to_index),
      .hx_chk_addr      (hash_to_addr),
      .hx_chk_hit       (hash_chk_hit),
      .hx_chk_sel       (hash_chk_sel),
      .hx_chk_entry     (hash_chk_entry),
      .hx_chk_rsvd      (hash_chk_rsvd),
      .hx_chk_next_v    (hash_chk_next_v),
      .hx_chk_next_index(hash_chk_next_index),
      .hx_chk_cur_index (hash_chk_cur_index),
      .hx_chk_seen      (hash_chk_seen),
      .hx_chk_count     (hash_chk_count),
      .hx_chk_probe     (hash_chk_probe),
      .hx_chk_hbase     (hash_chk_hbase),
      .hx_chk_hlog2     (hash_chk_hlog2),
      .hx_chk_hbound    (hash_chk_hbound),
      .hx_chk_hnprobe   (hash_chk_hnprobe),
      .hx_chk_horder    (hash_chk_horder),
      .hx_step_walk     (step_idx),
      .hx_step_addr     (hash_step_addr),
      .hx_amo_walk      (amo_idx),
      .hx_amo_sel       (hash_amo_sel),
      .hx_amo_entry     (hash_amo_entry),
      .hx_hit_walks     (hash_hit_walks),
      .hx_first_addrs   (hash_first_addrs),
      .hx_restore_addrs (hash_restore_addrs),
      .hx_positions     (hash_positions),
      .hx_ready         (hash_ready),
      .hx_younger       (younger_flat),
      .hx_turn_used     (chk_fire && chk_hashed),
      .hx_turn_valid    (hash_turn_valid),
      .hx_turn_walk     (hash_turn_walk)
  );

  alb_hash_step u_hash_step (
      .hc_line      (lb_we_rsp_line),
      .hc_va        (wk_va[hash_cmp_walk]),
      .hc_size      (hash_cmp_size),
      .hc_ctxid     (wk_ctxid[hash_cmp_walk]),
      .hc_hit       (hash_cmp_hit),
      .hc_sel       (hash_cmp_sel),
      .hc_entry     (hash_cmp_entry),
      .hc_rsvd      (hash_cmp_rsvd),
      .hc_next_v    (hash_cmp_next_v),
      .hc_next_index(hash_cmp_next_index),
      .hs_err       (arrive_err[hash_turn_walk]),
      .hs_hit       (hash_chk_hit),
      .hs_entry     (hash_chk_entry),
      .hs_rsvd      (hash_chk_rsvd),
      .hs_next_v    (hash_chk_next_v),
      .hs_next_index(hash_chk_next_index),
      .hs_index     (hash_chk_cur_index),
      .hs_seen      (hash_chk_seen),
      .hs_count     (hash_chk_count),
      .hs_probe     (hash_chk_probe),
      .hs_hbase     (hash_chk_hbase),
      .hs_hlog2     (hash_chk_hlog2),
      .hs_hbound    (hash_chk_hbound),
      .hs_hnprobe   (hash_chk_hnprobe),
      .hs_horder    (hash_chk_horder),
      .hs_ctxid     (wk_ctxid[hash_turn_walk]),
      .hs_va        (wk_va[hash_turn_walk]),
      .hs_acc       (wk_acc[hash_turn_walk]),
      .hs_umode     (wk_umode[hash_turn_walk]),
      .hs_adue      (wk_adue[hash_turn_walk]),
      .hs_next      (hash_next),
      .hs_new_probe (hash_new_probe),
      .hs_to_index  (hash_to_index),
      .hs_to_addr   (hash_to_addr),
      .hs_leaf      (hash_leaf),
      .hs_fault     (hash_fault),
      .hs_update    (hash_update),
      .hs_new_perm  (hash_perm),
      .hs_pass      (hash_pass),
      .hs_ppn       (hash_ppn),
      .hs_size      (hash_size)
  );

  // Select the radix or hashed outcome at the check stage
  assign chk_next   = chk_hashed ? hash_next : radix_next;
  assign chk_leaf   = chk_hashed ? hash_leaf : radix_leaf;
  assign chk_fault  = chk_hashed ? hash_fault : radix_fault;
  assign chk_update = chk_hashed ? hash_update : radix_update;
  assign chk_perm   = chk_hashed ? hash_perm : radix_perm;
  assign chk_ppn    = chk_hashed ? hash_ppn : radix_ppn;
  assign chk_size   = chk_hashed ? hash_size : radix_size;
  assign chk_next_level = chk_hashed ? wk_level[hash_turn_walk] : radix_next_level;
  assign chk_pass   = chk_hashed ? hash_pass : radix_pass;

  // Name the hit entry in a hashed record, the last bucket for a chain fault or a read error,
  // and nothing for a miss
  assign hash_rec_addr = (arrive_err[hash_turn_walk] || (!hash_chk_hit && (hash_fault != ALB_FAULT_PAGE))) ?
                         wk_addr[hash_turn_walk] :
                         hash_chk_hit ? {wk_addr[hash_turn_walk][ALB_PA_W-1:ALB_LINE_SHIFT], hash_chk_sel,
                                         {(ALB_LINE_SHIFT - 2) {1'b0}}} : {ALB_PA_W{1'b0}};
  assign chk_rec_level = chk_hashed ? {ALB_LEVEL_W{1'b0}} : wk_level[chk_idx];
  assign chk_rec_addr = chk_hashed ? hash_rec_addr : wk_addr[chk_idx];

  // Start a sub-walk for the next first-stage table or the final page
  assign chk_sub = chk_fire && !chk_s2 && chk_nested &&
                   (chk_next || (chk_leaf && !chk_update && chk_pass));
  assign chk_gpa = chk_dr19 ? wk_gpa[chk_idx] :
                   chk_next ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, chk_next_addr} :
                              {{(ALB_VA_W - ALB_PA_W) {1'b0}}, chk_ppn, {ALB_PAGE_SHIFT{1'b0}}};
  // A hashed walk translates its next bucket or its hit entry's page
  assign hash_gpa = hash_next ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, hash_to_addr} :
                                {{(ALB_VA_W - ALB_PA_W) {1'b0}}, hash_ppn, {ALB_PAGE_SHIFT{1'b0}}};
  assign chk_sub_gpa = chk_hashed ? hash_gpa : chk_gpa;
  assign radix_gpa_bad = chk_sub && !gpa_fits(chk_gpa, wk_s2mode[chk_idx]);
  assign hash_gpa_bad = chk_sub && !gpa_fits(hash_gpa, wk_s2mode[chk_idx]);
  assign chk_gpa_bad = chk_hashed ? hash_gpa_bad : radix_gpa_bad;
  assign chk_s2_root_addr = s2_pte_addr(wk_s2root[chk_idx], chk_gpa, s2_top_of(wk_s2mode[chk_idx]),
                                        1'b1);

  // A first-stage update writes the guest table page, so its second-stage leaf needs W and D.
  // Walk the page again as a write when either is clear. The walk sets D where it may, and
  // otherwise faults on that leaf, whose level and address the record needs and which a
  // guest-table hit does not give.
  assign chk_dr19 = chk_fire && !chk_s2 && chk_nested && chk_leaf && chk_update &&
                    !(wk_tbl_perm2[chk_idx][ALB_PTE_WRITE] && wk_tbl_perm2[chk_idx][ALB_PTE_D]);
  // Note when A is already set, so the update is needed only for the writes
  assign chk_dr19_dirty = chk_hashed ? hash_chk_entry[ALB_HE_A] : chk_pte[ALB_PTE_A];

  // Resume the first stage at the translated table page, or make the first-stage update
  assign chk_resume = chk_fire && chk_table_read && chk_leaf && !chk_update;
  // A hashed walk reads its bucket from the step arbiter, as a bucket request
  assign chk_resume_read = chk_resume && !wk_dr19[chk_idx] && !wk_hashed[chk_idx];
  assign chk_dr19_bad = chk_resume && wk_dr19[chk_idx] &&
                        !(chk_perm[ALB_PTE_WRITE] && chk_perm[ALB_PTE_D]);

  // Issue the next read from the check stage, which holds the R-to-AR budget across stages
  assign chk_issue = chk_next || chk_sub || chk_dr19 || chk_resume_read;
  assign chk_cont = (chk_leaf && chk_update) || (chk_issue && !chk_gpa_bad) ||
                    (chk_resume && !chk_dr19_bad);
  assign chk_direct = chk_fire && !chk_cont;
  assign chk_fast = chk_spec && chk_issue && !radix_gpa_bad && !chk_dr19;
  assign chk_lk = chk_fast && chk_sub;
  assign chk_issue_addr = (chk_sub || chk_dr19) ? chk_s2_root_addr :
                          chk_resume ? {chk_ppn, wk_gpa[chk_idx][ALB_PAGE_SHIFT-1:0]} :
                          chk_next_addr;
  // Point of the read issued from the check: the next level of a sub-walk, the first-stage PTE
  // after its table's sub-walk, or the first read of a new sub-walk or level
  assign chk_pos = hash_positions[chk_idx*ALB_HPOS_W+:ALB_HPOS_W];
  assign chk_point = (chk_s2 && chk_final) ? ALB_RP_FINAL :
                     (chk_s2 && wk_hashed[chk_idx]) ? bucket_point(chk_pos, 1'b0) :
                     (chk_s2 && chk_resume) ? read_point(wk_s1_level[chk_idx]) :
                     chk_s2 ? sub_point(wk_s1_level[chk_idx]) :
                     chk_dr19 ? sub_point(wk_level[chk_idx]) :
                     (chk_sub && !chk_next) ? ALB_RP_FINAL :
                     chk_sub ? sub_point(chk_next_level) : read_point(chk_next_level);

  // Send the read that the PTE names before its check is done, from the PTE's form alone, and
  // keep it in the next cycle only when the check issues exactly that read. This keeps the checks
  // off the line buffer's tag compare. A guest table page walked again as a write is never sent
  // early, because its address comes from the table's GPA and not from the PTE.
  assign spec_pointer = chk_pte[ALB_PTE_V] && !chk_pte[ALB_PTE_R] && !chk_pte[ALB_PTE_WRITE] &&
                        !chk_pte[ALB_PTE_X];
  assign spec_leaf = chk_pte[ALB_PTE_V] &&
                     (chk_pte[ALB_PTE_R] || chk_pte[ALB_PTE_WRITE] || chk_pte[ALB_PTE_X]);
  assign chk_spec = chk_fire && !chk_hashed && rec_alloc_ready && !chk_err &&
                    (spec_pointer || (spec_leaf && ((!chk_s2 && chk_nested) ||
                                                    (chk_table_read && !wk_dr19[chk_idx] &&
                                                     !wk_hashed[chk_idx]))));
  assign chk_spec_lk = chk_spec && !chk_s2 && chk_nested;

  // Form the early address by concatenation: the next table's PTE, the root PTE of the
  // sub-walk of the next table or the final page, or the first-stage PTE in a translated page
  assign spec_page = leaf_page(chk_pte, chk_va, wk_level[chk_idx]);
  assign spec_gpa = spec_pointer ? {{(ALB_VA_W - ALB_PA_W) {1'b0}}, chk_next_addr} :
                                   {{(ALB_VA_W - ALB_PA_W) {1'b0}}, spec_page, {ALB_PAGE_SHIFT{1'b0}}};
  assign spec_addr = (!chk_s2 && chk_nested) ?
      s2_pte_addr(wk_s2root[chk_idx], spec_gpa, s2_top_of(wk_s2mode[chk_idx]), 1'b1) :
      spec_pointer ? chk_next_addr : {spec_page, wk_gpa[chk_idx][ALB_PAGE_SHIFT-1:0]};

  // Keep the request once the check has issued it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_keep_q <= 1'b0;
    end else begin
      req_keep_q <= chk_fast || step_fire;
    end
  end

  // Register the oldest walk in flight
  always @(*) begin
    oldest_idx = {ALB_WALK_W{1'b0}};
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      if (oldest[i]) begin
        oldest_idx = oldest_idx | i[ALB_WALK_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q <= {ALB_WALK_N{1'b0}};
      oldest_idx_q <= {ALB_WALK_W{1'b0}};
    end else begin
      oldest_q <= oldest;
      oldest_idx_q <= oldest_idx;
    end
  end

  // Arbitrate line-buffer requests, the oldest walk first, then in turn
  // Snoops that keep replaying every walk would otherwise hold them all in step, so that none ends
  // between two rewrites of lines they share.
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_step_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (step_req),
      .advance  (step_fire && !oldest_step),
      .grant    (rr_step_grant),
      .grant_idx(rr_step_idx)
  );
  assign oldest_step = (step_req & oldest_q) != {ALB_WALK_N{1'b0}};
  assign step_grant = oldest_step ? oldest_q : rr_step_grant;
  assign step_idx = oldest_step ? oldest_idx_q : rr_step_idx;
  assign step_fire = !chk_spec && rec_alloc_ready && (step_req != 0);
  assign step_addr = wk_hstep[step_idx] ?
      ((wk_s2mode[step_idx] == ALB_S2_BARE) ? hash_step_addr :
                                              {wk_table[step_idx], hash_step_addr[ALB_PAGE_SHIFT-1:0]}) :
                     wk_s2[step_idx] ?
      s2_pte_addr(wk_table[step_idx], wk_gpa[step_idx], wk_level[step_idx],
                  wk_level[step_idx] == s2_top_of(wk_s2mode[step_idx])) :
      {wk_table[step_idx], vpn_at(wk_va[step_idx], wk_level[step_idx]), 3'b000};
  assign step_pos = hash_positions[step_idx*ALB_HPOS_W+:ALB_HPOS_W];
  assign step_point = (wk_s2[step_idx] && wk_final[step_idx]) ? ALB_RP_FINAL :
                      wk_hashed[step_idx] ? bucket_point(step_pos, !wk_s2[step_idx]) :
                      !wk_s2[step_idx] ? read_point(wk_level[step_idx]) : sub_point(wk_s1_level[step_idx]);
  assign issue_point = chk_spec ? chk_point : step_point;

  assign we_lb_req_valid = chk_spec || step_fire;
  assign we_lb_req_walk = chk_spec ? chk_idx : step_idx;
  assign we_lb_req_addr = chk_spec ? spec_addr : step_addr;
  assign we_lb_req_bucket = !chk_spec && wk_hstep[step_idx];
  assign we_lb_req_keep = req_keep_q;

  // Arbitrate walk-cache lookups, a sub-walk from the check stage first, then a start
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_lk_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (lk_req),
      .advance  (lk_fire),
      .grant    (lk_grant),
      .grant_idx(lk_idx)
  );
  assign lk_fire = !chk_spec_lk && !start_lookup && (lk_req != 0);

  assign we_wc_lk_valid = chk_lk || start_lookup || lk_fire;
  assign we_wc_lk_walk = chk_lk ? chk_idx : start_lookup ? pb_we_start_walk : lk_idx;
  assign we_wc_lk_stage = chk_lk || (!start_lookup && wk_s2[lk_idx]);
  assign we_wc_lk_mode = chk_lk ? {1'b0, wk_s2mode[chk_idx]} :
                         start_lookup ? start_mode :
                         wk_s2[lk_idx] ? {1'b0, wk_s2mode[lk_idx]} : wk_mode[lk_idx];
  assign we_wc_lk_asid = start_lookup ? pb_we_start_ctx[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO] :
                                        wk_asid[lk_idx];
  assign we_wc_lk_vmid = chk_lk ? wk_vmid[chk_idx] : start_lookup ? start_vmid : wk_vmid[lk_idx];
  assign we_wc_lk_root = start_lookup ? pb_we_start_ctx[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO] :
                                        wk_root[lk_idx];
  assign we_wc_lk_s2mode = chk_lk ? wk_s2mode[chk_idx] : start_lookup ? start_s2mode : wk_s2mode[lk_idx];
  assign we_wc_lk_s2root = chk_lk ? wk_s2root[chk_idx] : start_lookup ? start_s2root : wk_s2root[lk_idx];
  assign we_wc_lk_addr = chk_lk ? chk_gpa : start_lookup ? pb_we_start_va :
                         wk_s2[lk_idx] ? wk_gpa[lk_idx] : wk_va[lk_idx];
  assign we_wc_lk_gt_ok = chk_lk ? chk_next :
                          (!start_lookup && wk_s2[lk_idx] && !wk_final[lk_idx] && !wk_dr19[lk_idx]);

  // Arbitrate AtomicCompares
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_amo_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (amo_ask),
      .advance  (amo_load),
      .grant    (amo_grant),
      .grant_idx(amo_idx)
  );
  assign amo_ask = amo_req & ~amo_out;
  assign amo_fire = (amo_ask != 0);
  assign amo_word = wk_hstep[amo_idx] ? hash_amo_entry : wk_pte[amo_idx];
  assign amo_load = amo_fire && (!amo_valid_q || ax_we_amo_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_valid_q <= 1'b0;
      amo_walk_q  <= {ALB_WALK_W{1'b0}};
      amo_addr_q  <= {ALB_PA_W{1'b0}};
      amo_cmp_q   <= {ALB_PTE_W{1'b0}};
      amo_swap_q  <= {ALB_PTE_W{1'b0}};
    end else if (amo_load) begin
      amo_valid_q <= 1'b1;
      amo_walk_q  <= amo_idx;
      amo_addr_q  <= wk_hstep[amo_idx] ?
                     {wk_addr[amo_idx][ALB_PA_W-1:ALB_LINE_SHIFT], hash_amo_sel, {(ALB_LINE_SHIFT - 2) {1'b0}}} :
                     wk_addr[amo_idx];
      amo_cmp_q   <= amo_word;
      amo_swap_q  <= {amo_word[ALB_PTE_W-1:ALB_PERM_W], wk_upd_perm[amo_idx]};
    end else if (ax_we_amo_ready) begin
      amo_valid_q <= 1'b0;
    end
  end

  // Keep one AtomicCompare per walk from its creation to its response
  // A walk that leaves its wait before the response has replayed or restarted, so the response
  // only frees the ID and the SYNC tracking and never reaches the walk.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_out   <= {ALB_WALK_N{1'b0}};
      amo_stale <= {ALB_WALK_N{1'b0}};
    end else begin
      for (i = 0; i < ALB_WALK_N; i = i + 1) begin
        if (amo_load && (amo_idx == i[ALB_WALK_W-1:0])) begin
          amo_out[i]   <= 1'b1;
          amo_stale[i] <= 1'b0;
        end else if (ax_we_amo_done && (ax_we_amo_done_walk == i[ALB_WALK_W-1:0])) begin
          amo_out[i]   <= 1'b0;
          amo_stale[i] <= 1'b0;
        end else if (amo_out[i] && (wk_state[i] != ST_AMO_WAIT)) begin
          amo_stale[i] <= 1'b1;
        end
      end
    end
  end

  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_amo_live
      assign amo_live[g] = amo_out[g] && !amo_stale[g] && (wk_state[g] == ST_AMO_WAIT);
    end
  endgenerate

  // Count the AtomicCompare for SYNC from its creation
  assign {we_cq_amo_new, we_cq_amo_new_walk} = {amo_load, amo_idx};

  // Snoop the line of an AtomicCompare for the other walks in the cycle after its issue
  // The sender is left out only while it still waits for this AtomicCompare. A stale one may
  // belong to a walk that was sent back to dispatch, and the next walk of that context can hold
  // the old PTE.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_inv_valid_q <= 1'b0;
      amo_inv_line_q  <= {ALB_LINE_W{1'b0}};
      amo_inv_walk_q  <= {ALB_WALK_W{1'b0}};
      amo_inv_skip_q  <= 1'b0;
    end else begin
      amo_inv_valid_q <= amo_valid_q && ax_we_amo_ready;
      if (amo_valid_q && ax_we_amo_ready) begin
        amo_inv_line_q <= amo_addr_q[ALB_PA_W-1:ALB_LINE_SHIFT];
        amo_inv_walk_q <= amo_walk_q;
        amo_inv_skip_q <= amo_live[amo_walk_q];
      end
    end
  end

  assign we_ax_amo_valid = amo_valid_q;
  assign we_ax_amo_walk  = amo_walk_q;
  assign we_ax_amo_addr  = amo_addr_q;
  assign we_ax_amo_cmp   = amo_cmp_q;
  assign we_ax_amo_swap  = amo_swap_q;

  // Form a direct result; the final second-stage leaf merges with the saved first-stage leaf
  assign dir_wide = chk_gpa_bad;
  assign dir_fault = (dir_wide || chk_dr19_bad) ? ALB_FAULT_GUEST_PAGE : chk_fault;
  assign dir_final = chk_s2 && chk_final;
  assign dir_size = !dir_final || wk_s1_bare[chk_idx] || (chk_size < wk_s1_size[chk_idx]) ?
                    chk_size : wk_s1_size[chk_idx];
  assign dir_span = (dir_final && !wk_s1_bare[chk_idx]) ? wk_s1_size[chk_idx] : chk_size;
  // A fault found after the first-stage leaf check carries that leaf, so a request that fails
  // the check still gets its page fault
  assign dir_perm = (dir_final || wk_dr19[chk_idx]) ? wk_s1_perm[chk_idx] : chk_perm;
  assign dir_perm2 = dir_final ? chk_perm : {ALB_PERM_W{1'b1}};

  // Mark a fault that ends the walk of a guest table page again as a write for a D update
  // alone, or an AXI error on an AtomicCompare made only for D. A read or execute request would
  // not make that update on its own, so the pending buffer gives the fault to the writes and
  // sends the other requests back to dispatch.
  assign wk_write_only = (wk_dr19 & wk_dr19_dirty) | wk_amo_dirty;

  // Arbitrate the result stage, a direct result from the check stage first
  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_out_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (out_req),
      .advance  (out_fire && !chk_direct),
      .grant    (out_grant),
      .grant_idx(out_idx)
  );
  assign out_fire = (out_req != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_res_q   <= 1'b0;
      out_rel_q   <= 1'b0;
      out_walk_q  <= {ALB_WALK_W{1'b0}};
      out_kind_q  <= KIND_DONE;
      out_fault_q <= ALB_FAULT_NONE;
      out_ppn_q   <= {ALB_PPN_W{1'b0}};
      out_size_q  <= ALB_SIZE_4K;
      out_perm_q  <= {ALB_PERM_W{1'b0}};
      out_level_q <= {ALB_LEVEL_W{1'b0}};
      out_span_q  <= ALB_SIZE_4K;
      out_perm2_q <= {ALB_PERM_W{1'b1}};
      out_s2_q    <= 1'b0;
      out_gpa_q   <= {ALB_GPA_W{1'b0}};
      out_addr_q  <= {ALB_PA_W{1'b0}};
      out_leaf_level_q <= {ALB_LEVEL_W{1'b0}};
      out_leaf_addr_q <= {ALB_PA_W{1'b0}};
      out_write_only_q <= 1'b0;
    end else if (chk_direct) begin
      out_res_q   <= 1'b1;
      out_rel_q   <= 1'b1;
      out_walk_q  <= chk_idx;
      out_kind_q  <= KIND_DONE;
      out_fault_q <= dir_fault;
      out_ppn_q   <= (dir_fault != ALB_FAULT_NONE) ? {ALB_PPN_W{1'b0}} : chk_ppn;
      out_size_q  <= dir_size;
      out_perm_q  <= dir_perm;
      out_level_q <= dir_wide ? {ALB_LEVEL_W{1'b0}} : chk_rec_level;
      out_span_q  <= dir_span;
      out_perm2_q <= dir_perm2;
      out_s2_q    <= chk_s2 || dir_wide;
      out_gpa_q   <= chk_gpa_bad ? chk_sub_gpa[ALB_GPA_W-1:0] :
                     chk_s2 ? wk_gpa[chk_idx][ALB_GPA_W-1:0] : {ALB_GPA_W{1'b0}};
      out_addr_q  <= dir_wide ? {ALB_PA_W{1'b0}} : chk_rec_addr;
      out_leaf_level_q <= chk_s2 ? wk_leaf_level[chk_idx] : chk_rec_level;
      out_leaf_addr_q <= chk_s2 ? wk_leaf_addr[chk_idx] : chk_rec_addr;
      out_write_only_q <= wk_write_only[chk_idx];
    end else if (out_fire) begin
      out_res_q   <= wk_send[out_idx];
      out_rel_q   <= 1'b1;
      out_walk_q  <= out_idx;
      out_kind_q  <= wk_kind[out_idx];
      out_fault_q <= wk_res_fault[out_idx];
      out_ppn_q   <= wk_res_ppn[out_idx];
      out_size_q  <= wk_res_size[out_idx];
      out_perm_q  <= wk_res_perm[out_idx];
      out_level_q <= wk_res_level[out_idx];
      out_span_q  <= wk_res_span[out_idx];
      out_perm2_q <= wk_res_perm2[out_idx];
      out_s2_q    <= wk_res_s2[out_idx];
      out_gpa_q   <= wk_res_gpa[out_idx];
      out_addr_q  <= wk_res_addr[out_idx];
      out_leaf_level_q <= wk_leaf_level[out_idx];
      out_leaf_addr_q <= wk_leaf_addr[out_idx];
      out_write_only_q <= wk_write_only[out_idx];
    end else begin
      out_res_q <= 1'b0;
      out_rel_q <= 1'b0;
    end
  end

  // A result meeting an INVAL of its walk, now or in the cycle it was built, leaves as REDO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_prev <= {ALB_WALK_N{1'b0}};
    end else begin
      inv_prev <= cq_inv_valid ? inv_scope : {ALB_WALK_N{1'b0}};
    end
  end
  assign we_pb_res_valid = out_res_q;
  assign we_pb_res_walk = out_walk_q;
  assign we_pb_res_kind = out_kind_q || inv_prev[out_walk_q] ||
                          (cq_inv_valid && inv_scope[out_walk_q]);
  assign we_pb_res_fault = out_fault_q;
  assign we_pb_res_ppn = out_ppn_q;
  assign we_pb_res_size = out_size_q;
  assign we_pb_res_span = out_span_q;
  assign we_pb_res_perm = out_perm_q;
  assign we_pb_res_perm2 = out_perm2_q;
  assign we_pb_res_gpa = out_s2_q ? out_gpa_q : {ALB_GPA_W{1'b0}};
  assign we_pb_res_level = out_level_q;
  assign we_pb_res_s2 = out_s2_q && (out_fault_q != ALB_FAULT_NONE);
  assign we_pb_res_addr = out_addr_q;
  assign we_pb_res_leaf_level = out_leaf_level_q;
  assign we_pb_res_leaf_addr = out_leaf_addr_q;
  assign we_pb_res_write_only = out_write_only_q && (out_fault_q != ALB_FAULT_NONE);
  assign we_wc_rel_valid = out_rel_q;
  assign we_wc_rel_walk = out_walk_q;

  // Register a walk-cache fill for each pointer consumed and each guest table page translated
  always @(*) begin
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      done_now_gt[i] = ev_fill_done[i] && meta2_gt_q && wc_we_fill_ok;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_walk_q  <= {ALB_WALK_W{1'b0}};
      fill_level_q <= {ALB_LEVEL_W{1'b0}};
      fill_part_q  <= {ALB_WC_PART_W{1'b0}};
      fill_ppn_q   <= {ALB_PPN_W{1'b0}};
      fill_perm_q  <= {ALB_PERM_W{1'b0}};
      fill_line_q  <= {ALB_LINE_W{1'b0}};
      fill_stage_q <= 1'b0;
      fill_gt_q    <= 1'b0;
      fill_nested_q <= 1'b0;
      fill_size_q  <= ALB_SIZE_4K;
      fill_link_gt_v_q <= 1'b0;
      fill_link_gt_q <= {ALB_WC_W{1'b0}};
    end else begin
      fill_valid_q <= chk_fire && (chk_next || chk_resume) && !chk_hashed;
      if (chk_fire && (chk_next || chk_resume)) begin
        fill_walk_q  <= chk_idx;
        fill_level_q <= wk_level[chk_idx];
        fill_part_q  <= chk_resume ? ALB_WCP_S2_GT : chk_part;
        fill_ppn_q   <= chk_resume ? chk_ppn : chk_pte[ALB_PTE_PPN_HI:ALB_PTE_PPN_LO];
        fill_perm_q  <= chk_resume ? chk_perm : chk_pte[ALB_PERM_W-1:0];
        fill_size_q  <= chk_resume ? chk_size : ALB_SIZE_4K;
        fill_line_q  <= wk_addr[chk_idx][ALB_PA_W-1:ALB_LINE_SHIFT];
        fill_stage_q <= chk_s2;
        fill_gt_q    <= chk_resume;
        fill_nested_q <= chk_nested && !chk_s2;
        fill_link_gt_v_q <= wk_gt_v[chk_idx] || done_now_gt[chk_idx];
        fill_link_gt_q <= done_now_gt[chk_idx] ? wc_we_fill_index : wk_gt_index[chk_idx];
      end
    end
  end

  // Carry each fill's kind to its answer two cycles later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta1_valid_q <= 1'b0;
      meta1_stage_q <= 1'b0;
      meta1_gt_q <= 1'b0;
      meta1_level_q <= {ALB_LEVEL_W{1'b0}};
      meta2_stage_q <= 1'b0;
      meta2_gt_q <= 1'b0;
      meta2_level_q <= {ALB_LEVEL_W{1'b0}};
    end else begin
      meta1_valid_q <= fill_fire;
      meta1_stage_q <= fill_stage_q;
      meta1_gt_q <= fill_gt_q;
      meta1_level_q <= fill_level_q;
      meta2_stage_q <= meta1_stage_q;
      meta2_gt_q <= meta1_gt_q && meta1_valid_q;
      meta2_level_q <= meta1_level_q;
    end
  end

  // Take the parent from the answer arriving now, else from the walk's links of the stage
  assign fill_bypass = ev_fill_done[fill_walk_q] && !meta2_gt_q && (meta2_stage_q == fill_stage_q) &&
                       (meta2_level_q == fill_level_q + 1'b1);
  // Pad the links to every code of the level field, so no read passes the end
  assign fill_link_root = {{(LINK_N - LEVEL_N) {1'b0}},
                           fill_stage_q ? wk_par2_root[fill_walk_q] : wk_par_root[fill_walk_q]};
  assign fill_link_valid = {{(LINK_N - LEVEL_N) {1'b0}},
                            fill_stage_q ? wk_par2_valid[fill_walk_q] : wk_par_valid[fill_walk_q]};
  assign fill_link_index = {{((LINK_N - LEVEL_N) * ALB_WC_W) {1'b0}},
                            fill_stage_q ? wk_par2_index[fill_walk_q] : wk_par_index[fill_walk_q]};
  assign fill_root = !fill_bypass && fill_link_root[fill_level_q];
  assign fill_parent_ok = fill_bypass ? wc_we_fill_ok :
                          (fill_root || fill_link_valid[fill_level_q]);
  assign fill_parent = fill_bypass ? wc_we_fill_index :
                       fill_link_index[fill_level_q*ALB_WC_W+:ALB_WC_W];

  // A first-stage entry under a second stage needs the guest-table link of its table
  assign fill_gt_ok = !fill_nested_q || fill_link_gt_v_q || done_now_gt[fill_walk_q];
  assign fill_gt_index = done_now_gt[fill_walk_q] ? wc_we_fill_index : fill_link_gt_q;
  // A snoop match of the walk now drops the fill, because the walk cache matched the snoop
  // before this fill reaches it.
  assign fill_fire = fill_valid_q && fill_parent_ok && fill_gt_ok && !wk_rs_valid[fill_walk_q] &&
                     !inv_now[fill_walk_q] && !rec_hit_walks[fill_walk_q];

  assign we_wc_fill_valid = fill_fire;
  assign we_wc_fill_walk = fill_walk_q;
  assign we_wc_fill_part = fill_part_q;
  assign we_wc_fill_level = fill_level_q - 1'b1;
  assign we_wc_fill_stage = fill_stage_q;
  assign we_wc_fill_mode = fill_stage_q ? {1'b0, wk_s2mode[fill_walk_q]} : wk_mode[fill_walk_q];
  assign we_wc_fill_asid = wk_asid[fill_walk_q];
  assign we_wc_fill_vmid = wk_vmid[fill_walk_q];
  assign we_wc_fill_root = wk_root[fill_walk_q];
  assign we_wc_fill_s2mode = wk_s2mode[fill_walk_q];
  assign we_wc_fill_s2root = wk_s2root[fill_walk_q];
  assign we_wc_fill_addr = fill_stage_q ? wk_gpa[fill_walk_q] : wk_va[fill_walk_q];
  assign we_wc_fill_ppn = fill_ppn_q;
  assign we_wc_fill_perm = fill_perm_q;
  assign we_wc_fill_size = fill_size_q;
  assign we_wc_fill_line = fill_line_q;
  assign we_wc_fill_parent_v = fill_parent_ok && !fill_root;
  assign we_wc_fill_parent = fill_parent;
  assign we_wc_fill_gt_v = fill_nested_q;
  assign we_wc_fill_gt = fill_gt_index;

  // Record consumed lines
  // A walk redirected with a restart pending reads without a slot. It will not check that read,
  // and a slot taken after the restart's release would stay and could later replay the walk
  // from a point that it has not reached again.
  assign rec_alloc_valid = (chk_fast || step_fire) && !wk_rs_valid[we_lb_req_walk];

  alb_walk_record #(
      .SLOT_N(REC_SLOTS),
      .SLOT_W(REC_SLOT_W)
  ) u_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec_ctx_valid  (pb_we_start_valid),
      .rec_ctx_walk   (pb_we_start_walk),
      .rec_ctx_line   (pb_we_start_ctx_line),
      .rec_alloc_valid(rec_alloc_valid),
      .rec_alloc_walk (we_lb_req_walk),
      .rec_alloc_line (we_lb_req_addr[ALB_PA_W-1:ALB_LINE_SHIFT]),
      .rec_alloc_point(issue_point),
      .rec_alloc_ready(rec_alloc_ready),
      .rec_pool_empty (rec_pool_empty),
      .rec_free_walks (rec_free_walks),
      .rec_free_points(rec_free_points),
      .rec_walk_counts(wk_count),
      .rec_snoop_valid(sn_we_inv_valid),
      .rec_snoop_line (sn_we_inv_line),
      .rec_amo_valid  (amo_inv_valid_q),
      .rec_amo_line   (amo_inv_line_q),
      .rec_amo_walk   (amo_inv_walk_q),
      .rec_amo_skip   (amo_inv_skip_q),
      .rec_hit_walks  (rec_hit_walks),
      .rec_hit_points (rec_hit_points),
      .rec_hit_counts (rec_hit_counts),
      .rec_hit_line   (rec_hit_line),
      .rec_holds      (rec_holds)
  );

  // Join a request while the walk is open
  assign we_pb_join_ok = pb_we_join_valid && we_pb_open[pb_we_join_walk] &&
                         !closing[pb_we_join_walk];


  // Inputs kept for nested and guest-table walks
  wire unused_ok;
  assign unused_ok = &{1'b0, wc_we_lk_size, cq_inv_va[29:0],
                        rec_hit_line[ALB_LINE_W-ALB_PPN_W-1:0]};

endmodule
