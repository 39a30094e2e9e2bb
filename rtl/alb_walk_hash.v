// Walk engine hashed bucket compare

module alb_walk_hash (
    clk,
    rst_n,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_ctx,
    lb_we_rsp_valid,
    lb_we_rsp_walk,
    lb_we_rsp_status,
    lb_we_line_valid,
    lb_we_line_walk,
    lb_we_rsp_line,
    wc_we_lk_valid,
    wc_we_lk_walk,
    ev_rsp,
    wk_state_flat,
    wk_ctxid_flat,
    wk_va_flat,
    wk_acc_flat,
    wk_adue,
    wk_umode,
    younger_flat,
    wk_hrestore,
    wk_hrestore_pos,
    arrive_err,
    chk_fire,
    step_idx,
    amo_idx,
    wk_hstep,
    chk_hashed,
    hash_ready,
    start_mode,
    hash_positions,
    hash_restore_addrs,
    hash_pass,
    hash_chk_sel,
    hash_amo_sel,
    hash_first_addrs,
    hash_chk_hit,
    hash_chk_entry,
    hash_next,
    hash_to_addr,
    hash_leaf,
    hash_fault,
    hash_update,
    hash_perm,
    hash_ppn,
    hash_size,
    hash_step_addr,
    hash_amo_entry,
    hash_hit_walks,
    hash_turn_valid,
    hash_turn_walk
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
  input wire [ALB_CTXB_W-1:0] pb_we_start_ctx;

  // Line buffer
  input wire lb_we_rsp_valid;
  input wire [ALB_WALK_W-1:0] lb_we_rsp_walk;
  input wire [ALB_LB_ST_W-1:0] lb_we_rsp_status;
  input wire lb_we_line_valid;
  input wire [ALB_WALK_W-1:0] lb_we_line_walk;
  input wire [ALB_LINE_BITS-1:0] lb_we_rsp_line;

  // Walk-cache lookup
  input wire wc_we_lk_valid;
  input wire [ALB_WALK_W-1:0] wc_we_lk_walk;

  // Walk contexts
  input wire [ALB_WALK_N-1:0] ev_rsp;
  input wire [ALB_WALK_N*ST_W-1:0] wk_state_flat;
  input wire [ALB_WALK_N*ALB_CTXID_W-1:0] wk_ctxid_flat;
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_va_flat;
  input wire [ALB_WALK_N*ACC_N-1:0] wk_acc_flat;
  input wire [ALB_WALK_N-1:0] wk_adue;
  input wire [ALB_WALK_N-1:0] wk_umode;
  input wire [ALB_WALK_N*ALB_WALK_N-1:0] younger_flat;
  input wire [ALB_WALK_N-1:0] wk_hrestore;
  input wire [ALB_WALK_N*ALB_HPOS_W-1:0] wk_hrestore_pos;
  input wire [ALB_WALK_N-1:0] arrive_err;
  input wire [ALB_WALK_N-1:0] wk_hstep;
  input wire [ALB_S1MODE_W-1:0] start_mode;

  // Check stage
  input wire chk_fire;
  input wire chk_hashed;

  // Hashed walks
  input wire [ALB_WALK_N-1:0] hash_ready;
  output wire [ALB_WALK_N*ALB_HPOS_W-1:0] hash_positions;
  output wire [ALB_WALK_N*ALB_PA_W-1:0] hash_restore_addrs;
  output wire hash_pass;
  output wire [1:0] hash_chk_sel;
  output wire [1:0] hash_amo_sel;
  output wire [ALB_WALK_N*ALB_PA_W-1:0] hash_first_addrs;
  output wire hash_chk_hit;
  output wire [ALB_PTE_W-1:0] hash_chk_entry;
  output wire hash_next;
  output wire [ALB_PA_W-1:0] hash_to_addr;
  output wire hash_leaf;
  output wire [ALB_FAULT_W-1:0] hash_fault;
  output wire hash_update;
  output wire [ALB_PERM_W-1:0] hash_perm;
  output wire [ALB_PPN_W-1:0] hash_ppn;
  output wire [ALB_SIZE_W-1:0] hash_size;
  output wire [ALB_PA_W-1:0] hash_step_addr;
  output wire [ALB_PTE_W-1:0] hash_amo_entry;
  output wire [ALB_WALK_N-1:0] hash_hit_walks;
  output wire hash_turn_valid;
  output wire [ALB_WALK_W-1:0] hash_turn_walk;

  // Issue stage
  input wire [ALB_WALK_W-1:0] step_idx;

  // AtomicCompare stage
  input wire [ALB_WALK_W-1:0] amo_idx;

  wire hash_cmp_valid;
  wire [ALB_WALK_W-1:0] hash_cmp_walk;
  wire [ALB_SIZE_W-1:0] hash_cmp_size;
  wire hash_cmp_hit;
  wire [1:0] hash_cmp_sel;
  wire [ALB_PTE_W-1:0] hash_cmp_entry;
  wire hash_cmp_rsvd;
  wire hash_cmp_next_v;
  wire [ALB_HASH_IDX_W-1:0] hash_cmp_next_index;
  wire hash_chk_rsvd;
  wire hash_chk_next_v;
  wire [ALB_HASH_IDX_W-1:0] hash_chk_next_index;
  wire [ALB_HASH_IDX_W-1:0] hash_chk_cur_index;
  wire [(ALB_HASH_BOUND_MAX-1)*ALB_HASH_IDX_W-1:0] hash_chk_seen;
  wire [3:0] hash_chk_count;
  wire [2:0] hash_chk_probe;
  wire [ALB_PPN_W-1:0] hash_chk_hbase;
  wire [ALB_PPN_W-ALB_HASH_IDX_W+5:0] hash_chk_hrun;
  wire [ALB_CTX_HLOG2_HI-ALB_CTX_HLOG2_LO:0] hash_chk_hlog2;
  wire [3:0] hash_chk_hbound;
  wire [2:0] hash_chk_hnprobe;
  wire [ALB_CTX_HORDER_HI-ALB_CTX_HORDER_LO:0] hash_chk_horder;
  wire hash_new_probe;
  wire [ALB_HASH_IDX_W-1:0] hash_to_index;
  wire [ST_W-1:0] wk_state[0:ALB_WALK_N-1];
  wire [ALB_CTXID_W-1:0] wk_ctxid[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_va[0:ALB_WALK_N-1];
  wire [ACC_N-1:0] wk_acc[0:ALB_WALK_N-1];

  genvar g;

  // Unpack the per-walk fields
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_unpack
      assign wk_state[g] = wk_state_flat[g*ST_W+:ST_W];
      assign wk_ctxid[g] = wk_ctxid_flat[g*ALB_CTXID_W+:ALB_CTXID_W];
      assign wk_va[g] = wk_va_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_acc[g] = wk_acc_flat[g*ACC_N+:ACC_N];
    end
  endgenerate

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
      .hx_chk_hrun      (hash_chk_hrun),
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
      .hs_hrun      (hash_chk_hrun),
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

endmodule
