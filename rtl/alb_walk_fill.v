// Walk engine fill stage

module alb_walk_fill (
    clk,
    rst_n,
    pb_we_start_valid,
    pb_we_start_walk,
    wc_we_lk_hit,
    wc_we_lk_level,
    wc_we_lk_index,
    wc_we_lk_gt,
    wc_we_fill_done,
    wc_we_fill_walk,
    wc_we_fill_ok,
    wc_we_fill_index,
    wk_apply,
    wk_ev_lookup,
    wk_ev_lookup2,
    wk_top_flat,
    wk_s2top_flat,
    wk_sub_start,
    wk_va_flat,
    wk_mode_flat,
    wk_asid_flat,
    wk_vmid_flat,
    wk_root_flat,
    wk_s2mode_flat,
    wk_s2root_flat,
    wk_s2,
    wk_gpa_flat,
    wk_level_flat,
    wk_addr_flat,
    wk_rs_valid,
    inv_now,
    chk_grant,
    chk_idx,
    chk_fire,
    chk_pte,
    chk_next,
    chk_perm,
    chk_ppn,
    chk_size,
    chk_next_level,
    chk_part,
    chk_s2,
    chk_nested,
    chk_resume,
    chk_hashed,
    rec_hit_walks,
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
    wk_fill_count_flat,
    fill_valid_q,
    fill_walk_q
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEVEL_N = 5;
  localparam LINK_N = 1 << ALB_LEVEL_W;

  input wire clk;
  input wire rst_n;

  // Start and join
  input wire pb_we_start_valid;
  input wire [ALB_WALK_W-1:0] pb_we_start_walk;

  // Walk-cache lookup
  input wire wc_we_lk_hit;
  input wire [ALB_LEVEL_W-1:0] wc_we_lk_level;
  input wire [ALB_WC_W-1:0] wc_we_lk_index;
  input wire wc_we_lk_gt;

  // Walk-cache fill and release
  input wire wc_we_fill_done;
  input wire [ALB_WALK_W-1:0] wc_we_fill_walk;
  input wire wc_we_fill_ok;
  input wire [ALB_WC_W-1:0] wc_we_fill_index;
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

  // Walk contexts
  input wire [ALB_WALK_N-1:0] wk_apply;
  input wire [ALB_WALK_N-1:0] wk_ev_lookup;
  input wire [ALB_WALK_N-1:0] wk_ev_lookup2;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_top_flat;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_s2top_flat;
  input wire [ALB_WALK_N-1:0] wk_sub_start;
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_va_flat;
  input wire [ALB_WALK_N*ALB_S1MODE_W-1:0] wk_mode_flat;
  input wire [ALB_WALK_N*ALB_ASID_W-1:0] wk_asid_flat;
  input wire [ALB_WALK_N*ALB_VMID_W-1:0] wk_vmid_flat;
  input wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_root_flat;
  input wire [ALB_WALK_N*ALB_S2MODE_W-1:0] wk_s2mode_flat;
  input wire [ALB_WALK_N*ALB_PPN_W-1:0] wk_s2root_flat;
  input wire [ALB_WALK_N-1:0] wk_s2;
  input wire [ALB_WALK_N*ALB_VA_W-1:0] wk_gpa_flat;
  input wire [ALB_WALK_N*ALB_LEVEL_W-1:0] wk_level_flat;
  input wire [ALB_WALK_N*ALB_PA_W-1:0] wk_addr_flat;
  input wire [ALB_WALK_N-1:0] wk_rs_valid;
  output wire [ALB_WALK_N*2-1:0] wk_fill_count_flat;

  // Check stage
  input wire [ALB_WALK_N-1:0] chk_grant;
  input wire [ALB_WALK_W-1:0] chk_idx;
  input wire chk_fire;
  // The PTE is taken whole, its PPN and permissions by the fill
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PTE_W-1:0] chk_pte;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire chk_next;
  input wire [ALB_PERM_W-1:0] chk_perm;
  input wire [ALB_PPN_W-1:0] chk_ppn;
  input wire [ALB_SIZE_W-1:0] chk_size;
  input wire [ALB_LEVEL_W-1:0] chk_next_level;
  input wire [ALB_WC_PART_W-1:0] chk_part;
  input wire chk_s2;
  input wire chk_nested;
  input wire chk_resume;
  input wire chk_hashed;

  // Issue stage
  input wire [ALB_WALK_N-1:0] rec_hit_walks;

  // Result stage
  input wire [ALB_WALK_N-1:0] inv_now;

  // Fill stage
  output reg fill_valid_q;
  output reg [ALB_WALK_W-1:0] fill_walk_q;

  wire [LEVEL_N-1:0] wk_par2_valid[0:ALB_WALK_N-1];
  wire [LEVEL_N-1:0] wk_par2_root[0:ALB_WALK_N-1];
  wire [LEVEL_N*ALB_WC_W-1:0] wk_par2_index[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] wk_gt_v;
  wire [ALB_WC_W-1:0] wk_gt_index[0:ALB_WALK_N-1];
  wire [LEVEL_N-1:0] wk_par_valid[0:ALB_WALK_N-1];
  wire [LEVEL_N-1:0] wk_par_root[0:ALB_WALK_N-1];
  wire [LEVEL_N*ALB_WC_W-1:0] wk_par_index[0:ALB_WALK_N-1];
  wire [ALB_WALK_N-1:0] ev_fill_done;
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
  wire [ALB_LEVEL_W-1:0] wk_top[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_s2top[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_va[0:ALB_WALK_N-1];
  wire [ALB_S1MODE_W-1:0] wk_mode[0:ALB_WALK_N-1];
  wire [ALB_ASID_W-1:0] wk_asid[0:ALB_WALK_N-1];
  wire [ALB_VMID_W-1:0] wk_vmid[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_root[0:ALB_WALK_N-1];
  wire [ALB_S2MODE_W-1:0] wk_s2mode[0:ALB_WALK_N-1];
  wire [ALB_PPN_W-1:0] wk_s2root[0:ALB_WALK_N-1];
  wire [ALB_VA_W-1:0] wk_gpa[0:ALB_WALK_N-1];
  wire [ALB_LEVEL_W-1:0] wk_level[0:ALB_WALK_N-1];
  wire [ALB_PA_W-1:0] wk_addr[0:ALB_WALK_N-1];

  integer i;
  genvar g;

  // Unpack the per-walk fields
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_unpack
      assign wk_top[g] = wk_top_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_s2top[g] = wk_s2top_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_va[g] = wk_va_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_mode[g] = wk_mode_flat[g*ALB_S1MODE_W+:ALB_S1MODE_W];
      assign wk_asid[g] = wk_asid_flat[g*ALB_ASID_W+:ALB_ASID_W];
      assign wk_vmid[g] = wk_vmid_flat[g*ALB_VMID_W+:ALB_VMID_W];
      assign wk_root[g] = wk_root_flat[g*ALB_PPN_W+:ALB_PPN_W];
      assign wk_s2mode[g] = wk_s2mode_flat[g*ALB_S2MODE_W+:ALB_S2MODE_W];
      assign wk_s2root[g] = wk_s2root_flat[g*ALB_PPN_W+:ALB_PPN_W];
      assign wk_gpa[g] = wk_gpa_flat[g*ALB_VA_W+:ALB_VA_W];
      assign wk_level[g] = wk_level_flat[g*ALB_LEVEL_W+:ALB_LEVEL_W];
      assign wk_addr[g] = wk_addr_flat[g*ALB_PA_W+:ALB_PA_W];
    end
  endgenerate

  // Keep the walk-cache links of every walk
  generate
    for (g = 0; g < ALB_WALK_N; g = g + 1) begin : gen_links
      assign ev_fill_done[g] = wc_we_fill_done && (wc_we_fill_walk == g);

      alb_walk_links u_links (
          .clk            (clk),
          .rst_n          (rst_n),
          .start_valid    (pb_we_start_valid && (pb_we_start_walk == g)),
          .restart        (wk_apply[g]),
          .s1_answer      (wk_ev_lookup[g]),
          .s1_top         (wk_top[g]),
          .s2_answer      (wk_ev_lookup2[g]),
          .s2_top         (wk_s2top[g]),
          .lk_hit         (wc_we_lk_hit),
          .lk_gt          (wc_we_lk_gt),
          .lk_level       (wc_we_lk_level),
          .lk_index       (wc_we_lk_index),
          .sub_start      (wk_sub_start[g]),
          .next_valid     (chk_fire && chk_grant[g] && chk_next),
          .next_stage     (wk_s2[g]),
          .next_level     (chk_next_level),
          .fill_sent      (fill_fire && (fill_walk_q == g)),
          .fill_sent_gt   (fill_gt_q),
          .fill_done      (ev_fill_done[g]),
          .fill_done_stage(meta2_stage_q),
          .fill_done_gt   (meta2_gt_q),
          .fill_done_level(meta2_level_q),
          .fill_ok        (wc_we_fill_ok),
          .fill_index     (wc_we_fill_index),
          .wk_par_valid   (wk_par_valid[g]),
          .wk_par_root    (wk_par_root[g]),
          .wk_par_index   (wk_par_index[g]),
          .wk_par2_valid  (wk_par2_valid[g]),
          .wk_par2_root   (wk_par2_root[g]),
          .wk_par2_index  (wk_par2_index[g]),
          .wk_gt_v        (wk_gt_v[g]),
          .wk_gt_index    (wk_gt_index[g]),
          .wk_fill_count  (wk_fill_count_flat[g*2+:2])
      );
    end
  endgenerate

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

endmodule
