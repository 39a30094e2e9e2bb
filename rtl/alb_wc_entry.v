// Walk-cache entry

module alb_wc_entry (
    clk,
    rst_n,
    lk_mode,
    lk_s2mode,
    lk_asid,
    lk_vmid,
    lk_root,
    lk_s2root,
    lk_vpn,
    lk_match,
    fill_depth3,
    fill_mode,
    fill_s2mode,
    fill_asid,
    fill_vmid,
    fill_root,
    fill_s2root,
    fill_vpn,
    wr_en,
    wr_line,
    wr_parent_v,
    wr_parent,
    wr_gt_v,
    wr_gt,
    kill,
    inv_any,
    inv_all,
    inv_vmid_only,
    inv_s1,
    inv_va,
    inv_asid,
    inv_vmid,
    inv_vpn,
    sn_valid,
    sn_line,
    inv_match,
    dead,
    cascade,
    ent_valid,
    ent_depth3,
    ent_parent_v,
    ent_parent,
    ent_gt_v,
    ent_gt,
    ent_tag
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter [ALB_WC_PART_W-1:0] PART = ALB_WCP_S1_L3;

  // Partition shape
  localparam STAGE2 = (PART >= 4);
  localparam IS_GT = (PART == ALB_WCP_S2_GT);
  localparam IS_L32 = (PART == ALB_WCP_S2_L32);
  localparam [ALB_LEVEL_W-1:0] PART_LEVEL =
      (PART == ALB_WCP_S1_L3) ? 3'd3 :
      (PART == ALB_WCP_S1_L2) ? 3'd2 :
      (PART == ALB_WCP_S1_L1) ? 3'd1 :
      (PART == ALB_WCP_S2_L32) ? 3'd2 :
      (PART == ALB_WCP_S2_L1) ? 3'd1 : 3'd0;
  localparam VPN_SHIFT = IS_GT ? 0 : 9 * (PART_LEVEL + 1);
  localparam VPN_SHIFT_D3 = 36;

  // Parent partition, fixed for every partition but the guest-table one
  localparam HAS_PARENT = (PART != ALB_WCP_S1_L3);
  localparam PARENT_ANY = IS_GT;
  localparam [ALB_WC_PART_W-1:0] PARENT_PART =
      (PART == ALB_WCP_S1_L2) ? ALB_WCP_S1_L3 :
      (PART == ALB_WCP_S1_L1) ? ALB_WCP_S1_L2 :
      (PART == ALB_WCP_S1_L0) ? ALB_WCP_S1_L1 :
      (PART == ALB_WCP_S2_L1) ? ALB_WCP_S2_L32 :
      (PART == ALB_WCP_S2_L0) ? ALB_WCP_S2_L1 : ALB_WCP_S2_L32;
  localparam LINK_LO_W = ALB_WC_W - ALB_WC_PART_W;
  localparam TAG_W = ALB_S1MODE_W + ALB_S2MODE_W + ALB_ASID_W + ALB_VMID_W + 2 * ALB_PPN_W + ALB_VPN_W;

  // Field masks
  localparam [ALB_S1MODE_W-1:0] MODE_MASK = STAGE2 ? 3'b011 : 3'b111;
  localparam [ALB_VPN_W-1:0] VPN_MASK = {ALB_VPN_W{1'b1}} << VPN_SHIFT;
  localparam [ALB_VPN_W-1:0] VPN_MASK_D3 = {ALB_VPN_W{1'b1}} << VPN_SHIFT_D3;

  input wire clk;
  input wire rst_n;
  input wire [ALB_S1MODE_W-1:0] lk_mode;
  input wire [ALB_S2MODE_W-1:0] lk_s2mode;
  input wire [ALB_ASID_W-1:0] lk_asid;
  input wire [ALB_VMID_W-1:0] lk_vmid;
  input wire [ALB_PPN_W-1:0] lk_root;
  input wire [ALB_PPN_W-1:0] lk_s2root;
  input wire [ALB_VPN_W-1:0] lk_vpn;
  output wire lk_match;
  input wire fill_depth3;
  input wire [ALB_S1MODE_W-1:0] fill_mode;
  input wire [ALB_S2MODE_W-1:0] fill_s2mode;
  input wire [ALB_ASID_W-1:0] fill_asid;
  input wire [ALB_VMID_W-1:0] fill_vmid;
  input wire [ALB_PPN_W-1:0] fill_root;
  input wire [ALB_PPN_W-1:0] fill_s2root;
  input wire [ALB_VPN_W-1:0] fill_vpn;
  input wire wr_en;
  input wire [ALB_LINE_W-1:0] wr_line;
  input wire wr_parent_v;
  input wire [ALB_WC_W-1:0] wr_parent;
  input wire wr_gt_v;
  input wire [LINK_LO_W-1:0] wr_gt;
  input wire kill;
  input wire inv_any;
  input wire inv_all;
  input wire inv_vmid_only;
  input wire inv_s1;
  input wire inv_va;
  input wire [ALB_ASID_W-1:0] inv_asid;
  input wire [ALB_VMID_W-1:0] inv_vmid;
  input wire [ALB_VPN_W-1:0] inv_vpn;
  input wire sn_valid;
  input wire [ALB_LINE_W-1:0] sn_line;
  output wire inv_match;
  input wire [ALB_WC_N-1:0] dead;
  output wire cascade;
  output wire ent_valid;
  output wire ent_depth3;
  output wire ent_parent_v;
  output wire [ALB_WC_W-1:0] ent_parent;
  output wire ent_gt_v;
  output wire [ALB_WC_W-1:0] ent_gt;
  output wire [TAG_W-1:0] ent_tag;

  reg ent_valid_q;
  reg ent_depth3_q;
  reg [ALB_S1MODE_W-1:0] ent_mode_q;
  reg [ALB_S2MODE_W-1:0] ent_s2mode_q;
  reg [ALB_ASID_W-1:0] ent_asid_q;
  reg [ALB_VMID_W-1:0] ent_vmid_q;
  reg [ALB_PPN_W-1:0] ent_root_q;
  reg [ALB_PPN_W-1:0] ent_s2root_q;
  reg [ALB_VPN_W-1:0] ent_vpn_q;
  reg [ALB_LINE_W-1:0] ent_line_q;
  reg ent_parent_v_q;
  reg [ALB_WC_W-1:0] ent_parent_q;
  reg ent_gt_v_q;
  reg [LINK_LO_W-1:0] ent_gt_q;

  wire [ALB_VPN_W-1:0] ent_vpn_mask;
  wire [ALB_VPN_W-1:0] fill_vpn_mask;
  wire [ALB_S1MODE_W-1:0] fill_mode_m;
  wire [ALB_S2MODE_W-1:0] fill_s2mode_m;
  wire [ALB_ASID_W-1:0] fill_asid_m;
  wire [ALB_PPN_W-1:0] fill_root_m;
  wire [ALB_VPN_W-1:0] fill_vpn_m;
  wire tag_lk_eq;
  wire inv_scope_hit;
  wire [ALB_WC_W-1:0] parent_idx;
  wire [ALB_WC_W-1:0] gt_idx;
  wire parent_dead;

  // Prefix width, from the depth for the shared stage-2 partition
  assign ent_vpn_mask = (IS_L32 && ent_depth3_q) ? VPN_MASK_D3 : VPN_MASK;
  assign fill_vpn_mask = (IS_L32 && fill_depth3) ? VPN_MASK_D3 : VPN_MASK;

  // Stage-2 entries keep no ASID, first-stage root or second-stage mode field
  assign fill_mode_m = fill_mode & MODE_MASK;
  assign fill_s2mode_m = STAGE2 ? {ALB_S2MODE_W{1'b0}} : fill_s2mode;
  assign fill_asid_m = STAGE2 ? {ALB_ASID_W{1'b0}} : fill_asid;
  assign fill_root_m = STAGE2 ? {ALB_PPN_W{1'b0}} : fill_root;
  assign fill_vpn_m = fill_vpn & fill_vpn_mask;

  // Lookup compare
  assign tag_lk_eq = (ent_mode_q == (lk_mode & MODE_MASK)) &&
      (ent_s2mode_q == (STAGE2 ? {ALB_S2MODE_W{1'b0}} : lk_s2mode)) &&
      (ent_asid_q == (STAGE2 ? {ALB_ASID_W{1'b0}} : lk_asid)) &&
      (ent_vmid_q == lk_vmid) &&
      (ent_root_q == (STAGE2 ? {ALB_PPN_W{1'b0}} : lk_root)) &&
      (ent_s2root_q == lk_s2root) &&
      (ent_vpn_q == (lk_vpn & ent_vpn_mask));
  assign lk_match = ent_valid_q && tag_lk_eq;

  // Tag for the fill's search of its set
  assign ent_tag = {
    ent_mode_q, ent_s2mode_q, ent_asid_q, ent_vmid_q, ent_root_q, ent_s2root_q, ent_vpn_q
  };

  // Invalidation match, INVAL scope or source line
  assign inv_scope_hit = inv_all ||
      (inv_vmid_only && (ent_vmid_q == inv_vmid)) ||
      (!STAGE2 && inv_s1 && (ent_asid_q == inv_asid) && (ent_vmid_q == inv_vmid) &&
       (!inv_va || (ent_vpn_q == (inv_vpn & ent_vpn_mask))));
  assign inv_match = ent_valid_q &&
      ((inv_any && inv_scope_hit) || (sn_valid && (ent_line_q == sn_line)));

  // Links
  assign parent_idx = PARENT_ANY ? ent_parent_q : {PARENT_PART, ent_parent_q[LINK_LO_W-1:0]};
  assign gt_idx = {ALB_WCP_S2_GT, ent_gt_q};

  // Select the parent's dead bit; a guest-table entry's parent is in one of three partitions
  generate
    if (PARENT_ANY) begin : g_parent_any
      wire dead_l32;
      wire dead_l1;
      wire dead_l0;

      assign dead_l32 = dead[{ALB_WCP_S2_L32, ent_parent_q[LINK_LO_W-1:0]}];
      assign dead_l1 = dead[{ALB_WCP_S2_L1, ent_parent_q[LINK_LO_W-1:0]}];
      assign dead_l0 = dead[{ALB_WCP_S2_L0, ent_parent_q[LINK_LO_W-1:0]}];
      assign parent_dead =
          (ent_parent_q[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L32) ? dead_l32 :
          (ent_parent_q[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L1) ? dead_l1 : dead_l0;
    end else begin : g_parent_fixed
      assign parent_dead = dead[parent_idx];
    end
  endgenerate

  // Cascade from a parent that died last cycle
  assign cascade = ent_valid_q && ((ent_parent_v_q && parent_dead) || (ent_gt_v_q && dead[gt_idx]));

  assign ent_valid = ent_valid_q;
  assign ent_depth3 = ent_depth3_q;
  assign ent_parent_v = ent_parent_v_q;
  assign ent_parent = parent_idx;
  assign ent_gt_v = ent_gt_v_q;
  assign ent_gt = gt_idx;

  // Valid bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= 1'b0;
    end else if (wr_en) begin
      ent_valid_q <= 1'b1;
    end else if (kill) begin
      ent_valid_q <= 1'b0;
    end
  end

  // Depth and link valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_depth3_q <= 1'b0;
      ent_parent_v_q <= 1'b0;
      ent_gt_v_q <= 1'b0;
    end else if (wr_en) begin
      ent_depth3_q <= IS_L32 && fill_depth3;
      ent_parent_v_q <= HAS_PARENT && wr_parent_v;
      ent_gt_v_q <= !STAGE2 && wr_gt_v;
    end
  end

  // Tag, source line and links, which the valid bit qualifies, so they are not reset
  always @(posedge clk) begin
    if (wr_en) begin
      ent_mode_q <= fill_mode_m;
      ent_s2mode_q <= fill_s2mode_m;
      ent_asid_q <= fill_asid_m;
      ent_vmid_q <= fill_vmid;
      ent_root_q <= fill_root_m;
      ent_s2root_q <= fill_s2root;
      ent_vpn_q <= fill_vpn_m;
      ent_line_q <= wr_line;
      ent_parent_q <= PARENT_ANY ? wr_parent : {{ALB_WC_PART_W{1'b0}}, wr_parent[LINK_LO_W-1:0]};
      ent_gt_q <= wr_gt;
    end
  end

endmodule
