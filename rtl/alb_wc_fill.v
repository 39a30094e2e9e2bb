// Walk-cache fill decision

module alb_wc_fill (
    clk,
    rst_n,
    wc_fl1_valid,
    wc_fl1_walk,
    wc_fl1_part,
    wc_fl1_stage,
    wc_fl1_depth3,
    wc_fl1_mode,
    wc_fl1_asid,
    wc_fl1_vmid,
    wc_fl1_root,
    wc_fl1_s2mode,
    wc_fl1_s2root,
    wc_fl1_vpn,
    wc_fl1_line,
    wc_fl1_parent_v,
    wc_fl1_parent,
    wc_fl1_gt_v,
    wc_fl1_gt,
    wc_tag,
    wc_valid,
    wc_depth3,
    wc_kill,
    wc_pinned,
    wc_prot,
    wc_replaying,
    wc_lk1_valid,
    wc_lk_match,
    wc_inv1_valid,
    wc_inv2_valid,
    wc_sn1_valid,
    wc_sn1_line,
    wc_sn2_valid,
    wc_sn2_line,
    wc_fl_ok,
    wc_fl_idx,
    wc_fl_replace,
    wc_fill_match,
    wc_we_fill_done,
    wc_we_fill_walk,
    wc_we_fill_ok,
    wc_we_fill_index
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Array shape
  localparam WC_SET_N = ALB_WC_PARTS * ALB_WC_SETS;
  localparam WC_SET_IDX_W = ALB_WC_PART_W + ALB_WC_SET_W;
  localparam WC_TAG_W = ALB_S1MODE_W + ALB_S2MODE_W + ALB_ASID_W + ALB_VMID_W + 2 * ALB_PPN_W +
      ALB_VPN_W;

  input wire clk;
  input wire rst_n;

  // Registered fill
  input wire wc_fl1_valid;
  input wire [ALB_WALK_W-1:0] wc_fl1_walk;
  input wire [ALB_WC_PART_W-1:0] wc_fl1_part;
  input wire wc_fl1_stage;
  input wire wc_fl1_depth3;
  input wire [ALB_S1MODE_W-1:0] wc_fl1_mode;
  input wire [ALB_ASID_W-1:0] wc_fl1_asid;
  input wire [ALB_VMID_W-1:0] wc_fl1_vmid;
  input wire [ALB_PPN_W-1:0] wc_fl1_root;
  input wire [ALB_S2MODE_W-1:0] wc_fl1_s2mode;
  input wire [ALB_PPN_W-1:0] wc_fl1_s2root;
  input wire [ALB_VPN_W-1:0] wc_fl1_vpn;
  input wire [ALB_LINE_W-1:0] wc_fl1_line;
  input wire wc_fl1_parent_v;
  input wire [ALB_WC_W-1:0] wc_fl1_parent;
  input wire wc_fl1_gt_v;
  input wire [ALB_WC_W-1:0] wc_fl1_gt;

  // State of the entries
  input wire [ALB_WC_N*WC_TAG_W-1:0] wc_tag;
  input wire [ALB_WC_N-1:0] wc_valid;
  input wire [ALB_WC_N-1:0] wc_depth3;
  input wire [ALB_WC_N-1:0] wc_kill;
  input wire [ALB_WC_N-1:0] wc_pinned;
  input wire [ALB_WC_N-1:0] wc_prot;
  input wire [ALB_WALK_N-1:0] wc_replaying;
  input wire wc_lk1_valid;
  input wire [ALB_WC_N-1:0] wc_lk_match;

  // Invalidations in flight
  input wire wc_inv1_valid;
  input wire wc_inv2_valid;
  input wire wc_sn1_valid;
  input wire [ALB_LINE_W-1:0] wc_sn1_line;
  input wire wc_sn2_valid;
  input wire [ALB_LINE_W-1:0] wc_sn2_line;

  // Write of the chosen entry
  output reg wc_fl_ok;
  output reg [ALB_WC_W-1:0] wc_fl_idx;
  output wire wc_fl_replace;
  output reg [ALB_WC_N-1:0] wc_fill_match;

  // Answer
  output reg wc_we_fill_done;
  output reg [ALB_WALK_W-1:0] wc_we_fill_walk;
  output reg wc_we_fill_ok;
  output reg [ALB_WC_W-1:0] wc_we_fill_index;

  // Fill decision
  reg [ALB_WC_SET_W-1:0] wc_fl_set;
  wire [WC_SET_IDX_W-1:0] wc_fl_set_idx;
  reg [ALB_VPN_W-1:0] wc_fl_vpn_mask;
  wire [WC_TAG_W-1:0] wc_fl_key;
  reg [WC_SET_N-1:0] wc_fl_set_sel;
  reg [WC_TAG_W-1:0] wc_fl_way_tag[0:ALB_WC_WAYS-1];
  reg [ALB_WC_WAYS-1:0] wc_fl_way_dup;
  reg [ALB_WC_WAYS-1:0] wc_fl_way_kill;
  reg wc_fl_dup;
  reg [ALB_WC_WAY_W-1:0] wc_fl_dup_way;
  reg [ALB_WC_WAYS-1:0] wc_fl_way_free;
  reg [ALB_WC_WAYS-1:0] wc_fl_way_repl;
  reg wc_fl_free_any;
  reg [ALB_WC_WAY_W-1:0] wc_fl_free_way;
  reg wc_fl_repl_any;
  reg [ALB_WC_WAY_W-1:0] wc_fl_repl_way;
  reg [ALB_WC_WAY_W-1:0] wc_fl_rr_way;
  reg wc_fl_parent_ok;
  reg wc_fl_gt_ok;
  reg wc_fl_fence;
  reg [ALB_WC_WAY_W-1:0] wc_fl_way;
  wire [ALB_WC_W-1:0] wc_fl_parent;
  wire [ALB_WC_W-1:0] wc_fl_gt;

  // Pointer of each set
  reg [ALB_WC_WAY_W-1:0] wc_rr_q[0:WC_SET_N-1];

  integer i;

  // Pick the set from the prefix of the fill's depth
  always @(*) begin
    case (wc_fl1_part)
      ALB_WCP_S1_L3: wc_fl_set = wc_fl1_vpn[36+:ALB_WC_SET_W];
      ALB_WCP_S1_L2: wc_fl_set = wc_fl1_vpn[27+:ALB_WC_SET_W];
      ALB_WCP_S1_L1: wc_fl_set = wc_fl1_vpn[18+:ALB_WC_SET_W];
      ALB_WCP_S1_L0: wc_fl_set = wc_fl1_vpn[9+:ALB_WC_SET_W];
      ALB_WCP_S2_L32:
      wc_fl_set = wc_fl1_depth3 ? wc_fl1_vpn[36+:ALB_WC_SET_W] : wc_fl1_vpn[27+:ALB_WC_SET_W];
      ALB_WCP_S2_L1: wc_fl_set = wc_fl1_vpn[18+:ALB_WC_SET_W];
      ALB_WCP_S2_L0: wc_fl_set = wc_fl1_vpn[9+:ALB_WC_SET_W];
      default: wc_fl_set = wc_fl1_vpn[0+:ALB_WC_SET_W];
    endcase
  end

  assign wc_fl_set_idx = {wc_fl1_part, wc_fl_set};

  // Mask the fill's tag as an entry of its partition and depth stores it
  always @(*) begin
    case (wc_fl1_part)
      ALB_WCP_S1_L3: wc_fl_vpn_mask = {ALB_VPN_W{1'b1}} << 36;
      ALB_WCP_S1_L2: wc_fl_vpn_mask = {ALB_VPN_W{1'b1}} << 27;
      ALB_WCP_S1_L1: wc_fl_vpn_mask = {ALB_VPN_W{1'b1}} << 18;
      ALB_WCP_S1_L0: wc_fl_vpn_mask = {ALB_VPN_W{1'b1}} << 9;
      ALB_WCP_S2_L32:
      wc_fl_vpn_mask = wc_fl1_depth3 ? ({ALB_VPN_W{1'b1}} << 36) : ({ALB_VPN_W{1'b1}} << 27);
      ALB_WCP_S2_L1: wc_fl_vpn_mask = {ALB_VPN_W{1'b1}} << 18;
      ALB_WCP_S2_L0: wc_fl_vpn_mask = {ALB_VPN_W{1'b1}} << 9;
      default: wc_fl_vpn_mask = {ALB_VPN_W{1'b1}};
    endcase
  end

  assign wc_fl_key = wc_fl1_part[ALB_WC_PART_W-1] ?
      {wc_fl1_mode & 3'b011, {ALB_S2MODE_W{1'b0}}, {ALB_ASID_W{1'b0}}, wc_fl1_vmid, {ALB_PPN_W{1'b0}},
       wc_fl1_s2root, wc_fl1_vpn & wc_fl_vpn_mask} :
      {wc_fl1_mode, wc_fl1_s2mode, wc_fl1_asid, wc_fl1_vmid, wc_fl1_root, wc_fl1_s2root,
       wc_fl1_vpn & wc_fl_vpn_mask};

  // Gather the tags of the fill's set, one per way
  // An identical entry has the same prefix, so it can only sit in the set that the fill maps to,
  // and only the eight ways of that set are compared.
  always @(*) begin
    wc_fl_set_sel = {WC_SET_N{1'b0}};
    wc_fl_set_sel[wc_fl_set_idx] = 1'b1;
    for (i = 0; i < ALB_WC_WAYS; i = i + 1) begin
      wc_fl_way_tag[i] = {WC_TAG_W{1'b0}};
    end
    for (i = 0; i < ALB_WC_N; i = i + 1) begin
      wc_fl_way_tag[i%ALB_WC_WAYS] = wc_fl_way_tag[i%ALB_WC_WAYS] |
          ({WC_TAG_W{wc_fl_set_sel[i/ALB_WC_WAYS]}} & wc_tag[i*WC_TAG_W+:WC_TAG_W]);
    end
  end

  // Find an identical entry among the ways
  always @(*) begin
    wc_fl_dup = 1'b0;
    wc_fl_dup_way = {ALB_WC_WAY_W{1'b0}};
    for (i = 0; i < ALB_WC_WAYS; i = i + 1) begin
      wc_fl_way_dup[i] = wc_valid[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}] &&
          ((wc_fl1_part != ALB_WCP_S2_L32) ||
           (wc_depth3[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}] == wc_fl1_depth3)) &&
          (wc_fl_way_tag[i] == wc_fl_key);
      wc_fl_way_kill[i] = wc_kill[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}];
      if (wc_fl_way_dup[i]) begin
        wc_fl_dup = 1'b1;
        wc_fl_dup_way = wc_fl_dup_way | i[ALB_WC_WAY_W-1:0];
      end
    end
  end

  // Show the identical entry over the entries for the checker
  always @(*) begin
    wc_fill_match = {ALB_WC_N{1'b0}};
    for (i = 0; i < ALB_WC_WAYS; i = i + 1) begin
      wc_fill_match[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}] = wc_fl1_valid && wc_fl_way_dup[i];
    end
  end

  assign wc_fl_parent = wc_fl1_parent;
  assign wc_fl_gt = wc_fl1_gt;

  // Sort the ways of the set into free and replaceable
  always @(*) begin
    for (i = 0; i < ALB_WC_WAYS; i = i + 1) begin
      wc_fl_way_free[i] = !wc_valid[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}];
      wc_fl_way_repl[i] = wc_valid[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}] &&
          !wc_kill[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}] &&
          !wc_pinned[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}] &&
          !wc_prot[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}] &&
          !(wc_lk1_valid && wc_lk_match[{wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}]) &&
          !(wc_fl1_parent_v && (wc_fl_parent == {wc_fl_set_idx, i[ALB_WC_WAY_W-1:0]}));
    end
  end

  // Take the lowest free way, else the next replaceable way from the round-robin pointer
  always @(*) begin
    wc_fl_free_any = 1'b0;
    wc_fl_free_way = {ALB_WC_WAY_W{1'b0}};
    for (i = ALB_WC_WAYS - 1; i >= 0; i = i - 1) begin
      if (wc_fl_way_free[i]) begin
        wc_fl_free_any = 1'b1;
        wc_fl_free_way = i[ALB_WC_WAY_W-1:0];
      end
    end
    wc_fl_repl_any = 1'b0;
    wc_fl_repl_way = {ALB_WC_WAY_W{1'b0}};
    for (i = ALB_WC_WAYS - 1; i >= 0; i = i - 1) begin
      wc_fl_rr_way = wc_rr_q[wc_fl_set_idx] + i[ALB_WC_WAY_W-1:0];
      if (wc_fl_way_repl[wc_fl_rr_way]) begin
        wc_fl_repl_any = 1'b1;
        wc_fl_repl_way = wc_fl_rr_way;
      end
    end
  end

  // Check the links: the parent is one depth up in the same stage and still valid
  always @(*) begin
    wc_fl_parent_ok = 1'b1;
    if (wc_fl1_parent_v) begin
      case (wc_fl1_part)
        ALB_WCP_S1_L2: wc_fl_parent_ok = (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S1_L3);
        ALB_WCP_S1_L1: wc_fl_parent_ok = (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S1_L2);
        ALB_WCP_S1_L0: wc_fl_parent_ok = (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S1_L1);
        ALB_WCP_S2_L32:
        wc_fl_parent_ok = !wc_fl1_depth3 &&
            (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L32) && wc_depth3[wc_fl_parent];
        ALB_WCP_S2_L1:
        wc_fl_parent_ok = (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L32) &&
            !wc_depth3[wc_fl_parent];
        ALB_WCP_S2_L0: wc_fl_parent_ok = (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L1);
        ALB_WCP_S2_GT:
        wc_fl_parent_ok = (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L32) ||
            (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L1) ||
            (wc_fl_parent[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L0);
        default: wc_fl_parent_ok = 1'b0;
      endcase
      wc_fl_parent_ok = wc_fl_parent_ok && wc_valid[wc_fl_parent] && !wc_kill[wc_fl_parent];
    end
    wc_fl_gt_ok = !wc_fl1_gt_v ||
        ((wc_fl1_part[ALB_WC_PART_W-1] == 1'b0) &&
         (wc_fl_gt[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_GT) &&
         wc_valid[wc_fl_gt] && !wc_kill[wc_fl_gt]);
  end

  // Drop a fill that an INVAL or snoop in its match or apply cycle cannot see
  always @(*) begin
    wc_fl_fence = wc_inv1_valid || wc_inv2_valid ||
        (wc_sn1_valid && (wc_sn1_line == wc_fl1_line)) ||
        (wc_sn2_valid && (wc_sn2_line == wc_fl1_line));
  end

  // Decide the fill
  always @(*) begin
    wc_fl_ok = wc_fl1_valid && wc_fl_parent_ok && wc_fl_gt_ok && !wc_fl_fence &&
        !wc_replaying[wc_fl1_walk] && (wc_fl1_stage == wc_fl1_part[ALB_WC_PART_W-1]);
    wc_fl_way = wc_fl_free_any ? wc_fl_free_way : wc_fl_repl_way;
    if (wc_fl_dup) begin
      wc_fl_ok  = wc_fl_ok && ((wc_fl_way_dup & wc_fl_way_kill) == {ALB_WC_WAYS{1'b0}});
      wc_fl_idx = {wc_fl_set_idx, wc_fl_dup_way};
    end else begin
      wc_fl_ok  = wc_fl_ok && (wc_fl_free_any || wc_fl_repl_any);
      wc_fl_idx = {wc_fl_set_idx, wc_fl_way};
    end
  end

  assign wc_fl_replace = wc_fl_ok && !wc_fl_dup && !wc_fl_free_any;

  // Answer the fill
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_we_fill_done <= 1'b0;
      wc_we_fill_walk <= {ALB_WALK_W{1'b0}};
      wc_we_fill_ok <= 1'b0;
      wc_we_fill_index <= {ALB_WC_W{1'b0}};
    end else begin
      wc_we_fill_done <= wc_fl1_valid;
      wc_we_fill_walk <= wc_fl1_walk;
      wc_we_fill_ok <= wc_fl_ok;
      wc_we_fill_index <= wc_fl_idx;
    end
  end

  // Move the set pointer past a replaced way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < WC_SET_N; i = i + 1) begin
        wc_rr_q[i] <= {ALB_WC_WAY_W{1'b0}};
      end
    end else if (wc_fl_replace) begin
      wc_rr_q[wc_fl_set_idx] <= wc_fl_repl_way + 1'b1;
    end
  end

endmodule
