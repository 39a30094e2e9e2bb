// Walk cache

module alb_walk_cache (
    clk,
    rst_n,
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
    cq_inv_valid,
    cq_inv_scope,
    cq_inv_asid,
    cq_inv_vmid,
    cq_inv_va,
    cq_inv_ctxid,
    sn_wc_inv_valid,
    sn_wc_inv_line,
    wc_busy
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Array shape
  localparam WC_PART_SIZE_W = ALB_WC_SET_W + ALB_WC_WAY_W;
  localparam WC_PAYLOAD_W = ALB_PPN_W + ALB_PERM_W + ALB_SIZE_W;
  localparam WC_TAG_W = ALB_S1MODE_W + ALB_S2MODE_W + ALB_ASID_W + ALB_VMID_W + 2 * ALB_PPN_W +
      ALB_VPN_W;
  localparam [ALB_LEVEL_W-1:0] WC_LEVEL_3 = 3'd3;

  input wire clk;
  input wire rst_n;

  // Lookup
  input wire we_wc_lk_valid;
  input wire [ALB_WALK_W-1:0] we_wc_lk_walk;
  input wire we_wc_lk_stage;
  input wire [ALB_S1MODE_W-1:0] we_wc_lk_mode;
  input wire [ALB_ASID_W-1:0] we_wc_lk_asid;
  input wire [ALB_VMID_W-1:0] we_wc_lk_vmid;
  input wire [ALB_PPN_W-1:0] we_wc_lk_root;
  input wire [ALB_S2MODE_W-1:0] we_wc_lk_s2mode;
  input wire [ALB_PPN_W-1:0] we_wc_lk_s2root;
  // Tags hold page numbers, so the page offset is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] we_wc_lk_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire we_wc_lk_gt_ok;
  output wire wc_we_lk_valid;
  output wire [ALB_WALK_W-1:0] wc_we_lk_walk;
  output wire wc_we_lk_hit;
  output wire [ALB_LEVEL_W-1:0] wc_we_lk_level;
  output wire [ALB_PPN_W-1:0] wc_we_lk_ppn;
  output wire [ALB_WC_W-1:0] wc_we_lk_index;
  output wire wc_we_lk_gt;
  output wire [ALB_PERM_W-1:0] wc_we_lk_perm;
  output wire [ALB_SIZE_W-1:0] wc_we_lk_size;

  // Fill
  input wire we_wc_fill_valid;
  input wire [ALB_WALK_W-1:0] we_wc_fill_walk;
  input wire [ALB_WC_PART_W-1:0] we_wc_fill_part;
  input wire [ALB_LEVEL_W-1:0] we_wc_fill_level;
  input wire we_wc_fill_stage;
  input wire [ALB_S1MODE_W-1:0] we_wc_fill_mode;
  input wire [ALB_ASID_W-1:0] we_wc_fill_asid;
  input wire [ALB_VMID_W-1:0] we_wc_fill_vmid;
  input wire [ALB_PPN_W-1:0] we_wc_fill_root;
  input wire [ALB_S2MODE_W-1:0] we_wc_fill_s2mode;
  input wire [ALB_PPN_W-1:0] we_wc_fill_s2root;
  // The page offset of a fill address is not part of any tag.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] we_wc_fill_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_PPN_W-1:0] we_wc_fill_ppn;
  input wire [ALB_PERM_W-1:0] we_wc_fill_perm;
  input wire [ALB_SIZE_W-1:0] we_wc_fill_size;
  input wire [ALB_LINE_W-1:0] we_wc_fill_line;
  input wire we_wc_fill_parent_v;
  input wire [ALB_WC_W-1:0] we_wc_fill_parent;
  input wire we_wc_fill_gt_v;
  input wire [ALB_WC_W-1:0] we_wc_fill_gt;
  output wire wc_we_fill_done;
  output wire [ALB_WALK_W-1:0] wc_we_fill_walk;
  output wire wc_we_fill_ok;
  output wire [ALB_WC_W-1:0] wc_we_fill_index;

  // Release and replay
  input wire we_wc_rel_valid;
  input wire [ALB_WALK_W-1:0] we_wc_rel_walk;
  output wire [ALB_WALK_N-1:0] wc_we_replay;

  // Invalidation
  input wire cq_inv_valid;
  input wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  input wire [ALB_ASID_W-1:0] cq_inv_asid;
  input wire [ALB_VMID_W-1:0] cq_inv_vmid;
  // INVAL by VA matches page numbers only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] cq_inv_va;
  /* verilator lint_on UNUSEDSIGNAL */
  // The context scope matches walk-cache entries by the ASID and VMID that come with it.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sn_wc_inv_valid;
  input wire [ALB_LINE_W-1:0] sn_wc_inv_line;
  output wire wc_busy;

  // Lookup request stage
  reg wc_lk1_valid;
  reg [ALB_WALK_W-1:0] wc_lk1_walk;
  reg wc_lk1_stage;
  reg wc_lk1_gt_ok;
  reg [ALB_S1MODE_W-1:0] wc_lk1_mode;
  reg [ALB_ASID_W-1:0] wc_lk1_asid;
  reg [ALB_VMID_W-1:0] wc_lk1_vmid;
  reg [ALB_PPN_W-1:0] wc_lk1_root;
  reg [ALB_S2MODE_W-1:0] wc_lk1_s2mode;
  reg [ALB_PPN_W-1:0] wc_lk1_s2root;
  reg [ALB_VPN_W-1:0] wc_lk1_vpn;

  // Fill request stage
  reg wc_fl1_valid;
  reg [ALB_WALK_W-1:0] wc_fl1_walk;
  reg [ALB_WC_PART_W-1:0] wc_fl1_part;
  reg wc_fl1_stage;
  reg wc_fl1_depth3;
  reg [ALB_S1MODE_W-1:0] wc_fl1_mode;
  reg [ALB_ASID_W-1:0] wc_fl1_asid;
  reg [ALB_VMID_W-1:0] wc_fl1_vmid;
  reg [ALB_PPN_W-1:0] wc_fl1_root;
  reg [ALB_S2MODE_W-1:0] wc_fl1_s2mode;
  reg [ALB_PPN_W-1:0] wc_fl1_s2root;
  reg [ALB_VPN_W-1:0] wc_fl1_vpn;
  reg [WC_PAYLOAD_W-1:0] wc_fl1_payload;
  reg [ALB_LINE_W-1:0] wc_fl1_line;
  reg wc_fl1_parent_v;
  reg [ALB_WC_W-1:0] wc_fl1_parent;
  reg wc_fl1_gt_v;
  reg [ALB_WC_W-1:0] wc_fl1_gt;

  // Invalidation match stage
  reg wc_inv1_valid;
  reg wc_inv1_all;
  reg wc_inv1_vmid_only;
  reg wc_inv1_s1;
  reg wc_inv1_va;
  reg [ALB_ASID_W-1:0] wc_inv1_asid;
  reg [ALB_VMID_W-1:0] wc_inv1_vmid;
  reg [ALB_VPN_W-1:0] wc_inv1_vpn;
  reg wc_sn1_valid;
  reg [ALB_LINE_W-1:0] wc_sn1_line;

  // Invalidation apply stage
  reg wc_inv2_valid;
  reg wc_sn2_valid;
  reg [ALB_LINE_W-1:0] wc_sn2_line;
  reg [ALB_WC_N-1:0] wc_inv_hit_q;

  // Entry state outside the entries
  reg [ALB_WC_N-1:0] wc_dead_q;

  // Entry outputs
  wire [ALB_WC_N-1:0] wc_lk_match;
  wire [ALB_WC_N*WC_TAG_W-1:0] wc_tag;
  wire [ALB_WC_N-1:0] wc_inv_match;
  wire [ALB_WC_N-1:0] wc_cascade;
  wire [ALB_WC_N-1:0] wc_valid;
  wire [ALB_WC_N-1:0] wc_depth3;
  wire [ALB_WC_N-1:0] wc_parent_v;
  wire [ALB_WC_N-1:0] wc_gt_v;
  wire [ALB_WC_N*ALB_WC_W-1:0] wc_parent;
  wire [ALB_WC_N*ALB_WC_W-1:0] wc_gt;
  wire [ALB_WC_N-1:0] wc_wr_en;
  wire [ALB_WC_N-1:0] wc_kill;
  wire [ALB_WC_N-1:0] wc_replaced;

  // Lookup select
  wire [ALB_WC_N-1:0] wc_lk_pin;

  // Fill decision
  wire wc_fl_ok;
  wire [ALB_WC_W-1:0] wc_fl_idx;
  wire wc_fl_replace;
  // Only the bound checker reads the identical entry as a vector over the entries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_WC_N-1:0] wc_fill_match;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pins and replay
  // Only the bound checker reads the pin of each walk.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_WC_N*ALB_WALK_N-1:0] wc_pins;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ALB_WC_N-1:0] wc_pinned;
  wire [ALB_WC_N-1:0] wc_prot;
  wire [ALB_WALK_N-1:0] wc_replaying;

  genvar e;

  // ---------------------------------------------------------------------------
  // Request registers

  // Register a lookup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_lk1_valid <= 1'b0;
      wc_lk1_walk <= {ALB_WALK_W{1'b0}};
      wc_lk1_stage <= 1'b0;
      wc_lk1_gt_ok <= 1'b0;
      wc_lk1_mode <= {ALB_S1MODE_W{1'b0}};
      wc_lk1_asid <= {ALB_ASID_W{1'b0}};
      wc_lk1_vmid <= {ALB_VMID_W{1'b0}};
      wc_lk1_root <= {ALB_PPN_W{1'b0}};
      wc_lk1_s2mode <= {ALB_S2MODE_W{1'b0}};
      wc_lk1_s2root <= {ALB_PPN_W{1'b0}};
      wc_lk1_vpn <= {ALB_VPN_W{1'b0}};
    end else begin
      wc_lk1_valid <= we_wc_lk_valid;
      if (we_wc_lk_valid) begin
        wc_lk1_walk <= we_wc_lk_walk;
        wc_lk1_stage <= we_wc_lk_stage;
        wc_lk1_gt_ok <= we_wc_lk_gt_ok;
        wc_lk1_mode <= we_wc_lk_mode;
        wc_lk1_asid <= we_wc_lk_asid;
        wc_lk1_vmid <= we_wc_lk_vmid;
        wc_lk1_root <= we_wc_lk_root;
        wc_lk1_s2mode <= we_wc_lk_s2mode;
        wc_lk1_s2root <= we_wc_lk_s2root;
        wc_lk1_vpn <= we_wc_lk_addr[ALB_VA_W-1:ALB_PAGE_SHIFT];
      end
    end
  end

  // Register a fill
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_fl1_valid <= 1'b0;
      wc_fl1_walk <= {ALB_WALK_W{1'b0}};
      wc_fl1_part <= {ALB_WC_PART_W{1'b0}};
      wc_fl1_stage <= 1'b0;
      wc_fl1_depth3 <= 1'b0;
      wc_fl1_mode <= {ALB_S1MODE_W{1'b0}};
      wc_fl1_asid <= {ALB_ASID_W{1'b0}};
      wc_fl1_vmid <= {ALB_VMID_W{1'b0}};
      wc_fl1_root <= {ALB_PPN_W{1'b0}};
      wc_fl1_s2mode <= {ALB_S2MODE_W{1'b0}};
      wc_fl1_s2root <= {ALB_PPN_W{1'b0}};
      wc_fl1_vpn <= {ALB_VPN_W{1'b0}};
      wc_fl1_payload <= {WC_PAYLOAD_W{1'b0}};
      wc_fl1_line <= {ALB_LINE_W{1'b0}};
      wc_fl1_parent_v <= 1'b0;
      wc_fl1_parent <= {ALB_WC_W{1'b0}};
      wc_fl1_gt_v <= 1'b0;
      wc_fl1_gt <= {ALB_WC_W{1'b0}};
    end else begin
      wc_fl1_valid <= we_wc_fill_valid;
      if (we_wc_fill_valid) begin
        wc_fl1_walk <= we_wc_fill_walk;
        wc_fl1_part <= we_wc_fill_part;
        wc_fl1_stage <= we_wc_fill_stage;
        wc_fl1_depth3 <= (we_wc_fill_part == ALB_WCP_S2_L32) && (we_wc_fill_level == WC_LEVEL_3);
        wc_fl1_mode <= we_wc_fill_mode;
        wc_fl1_asid <= we_wc_fill_asid;
        wc_fl1_vmid <= we_wc_fill_vmid;
        wc_fl1_root <= we_wc_fill_root;
        wc_fl1_s2mode <= we_wc_fill_s2mode;
        wc_fl1_s2root <= we_wc_fill_s2root;
        wc_fl1_vpn <= we_wc_fill_addr[ALB_VA_W-1:ALB_PAGE_SHIFT];
        wc_fl1_payload <= {we_wc_fill_ppn, we_wc_fill_perm, we_wc_fill_size};
        wc_fl1_line <= we_wc_fill_line;
        wc_fl1_parent_v <= we_wc_fill_parent_v;
        wc_fl1_parent <= we_wc_fill_parent;
        wc_fl1_gt_v <= we_wc_fill_gt_v;
        wc_fl1_gt <= we_wc_fill_gt;
      end
    end
  end

  // Register an INVAL or a snoop for its match cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_inv1_valid <= 1'b0;
      wc_inv1_all <= 1'b0;
      wc_inv1_vmid_only <= 1'b0;
      wc_inv1_s1 <= 1'b0;
      wc_inv1_va <= 1'b0;
      wc_inv1_asid <= {ALB_ASID_W{1'b0}};
      wc_inv1_vmid <= {ALB_VMID_W{1'b0}};
      wc_inv1_vpn <= {ALB_VPN_W{1'b0}};
      wc_sn1_valid <= 1'b0;
      wc_sn1_line <= {ALB_LINE_W{1'b0}};
    end else begin
      wc_inv1_valid <= cq_inv_valid;
      wc_sn1_valid  <= sn_wc_inv_valid;
      if (cq_inv_valid) begin
        wc_inv1_va <= (cq_inv_scope == ALB_SCOPE_VA);
        wc_inv1_s1 <= (cq_inv_scope == ALB_SCOPE_VA) || (cq_inv_scope == ALB_SCOPE_ASID) ||
            (cq_inv_scope == ALB_SCOPE_CTX);
        wc_inv1_vmid_only <= (cq_inv_scope == ALB_SCOPE_VMID);
        // Treat an unknown scope as ALL, which is always safe.
        wc_inv1_all <= (cq_inv_scope != ALB_SCOPE_VA) && (cq_inv_scope != ALB_SCOPE_ASID) &&
            (cq_inv_scope != ALB_SCOPE_CTX) && (cq_inv_scope != ALB_SCOPE_VMID);
        wc_inv1_asid <= cq_inv_asid;
        wc_inv1_vmid <= cq_inv_vmid;
        wc_inv1_vpn <= cq_inv_va[ALB_VA_W-1:ALB_PAGE_SHIFT];
      end
      if (sn_wc_inv_valid) begin
        wc_sn1_line <= sn_wc_inv_line;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries

  generate
    for (e = 0; e < ALB_WC_N; e = e + 1) begin : g_entry
      localparam [ALB_WC_W-1:0] ENTRY_IDX = e;
      alb_wc_entry #(
          .PART(ENTRY_IDX[ALB_WC_W-1-:ALB_WC_PART_W])
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .lk_mode(wc_lk1_mode),
          .lk_s2mode(wc_lk1_s2mode),
          .lk_asid(wc_lk1_asid),
          .lk_vmid(wc_lk1_vmid),
          .lk_root(wc_lk1_root),
          .lk_s2root(wc_lk1_s2root),
          .lk_vpn(wc_lk1_vpn),
          .lk_match(wc_lk_match[e]),
          .fill_depth3(wc_fl1_depth3),
          .fill_mode(wc_fl1_mode),
          .fill_s2mode(wc_fl1_s2mode),
          .fill_asid(wc_fl1_asid),
          .fill_vmid(wc_fl1_vmid),
          .fill_root(wc_fl1_root),
          .fill_s2root(wc_fl1_s2root),
          .fill_vpn(wc_fl1_vpn),
          .wr_en(wc_wr_en[e]),
          .wr_line(wc_fl1_line),
          .wr_parent_v(wc_fl1_parent_v),
          .wr_parent(wc_fl1_parent),
          .wr_gt_v(wc_fl1_gt_v),
          .wr_gt(wc_fl1_gt[WC_PART_SIZE_W-1:0]),
          .kill(wc_kill[e]),
          .inv_any(wc_inv1_valid),
          .inv_all(wc_inv1_all),
          .inv_vmid_only(wc_inv1_vmid_only),
          .inv_s1(wc_inv1_s1),
          .inv_va(wc_inv1_va),
          .inv_asid(wc_inv1_asid),
          .inv_vmid(wc_inv1_vmid),
          .inv_vpn(wc_inv1_vpn),
          .sn_valid(wc_sn1_valid),
          .sn_line(wc_sn1_line),
          .inv_match(wc_inv_match[e]),
          .dead(wc_dead_q),
          .cascade(wc_cascade[e]),
          .ent_valid(wc_valid[e]),
          .ent_depth3(wc_depth3[e]),
          .ent_parent_v(wc_parent_v[e]),
          .ent_parent(wc_parent[e*ALB_WC_W+:ALB_WC_W]),
          .ent_gt_v(wc_gt_v[e]),
          .ent_gt(wc_gt[e*ALB_WC_W+:ALB_WC_W]),
          .ent_tag(wc_tag[e*WC_TAG_W+:WC_TAG_W])
      );

      // Invalidate a matched entry or a child of a dead one
      assign wc_kill[e]  = wc_valid[e] && (wc_inv_hit_q[e] || wc_cascade[e]);

      // Write the identical entry, else the chosen way of the set
      assign wc_wr_en[e] = wc_fl_ok && (wc_fl_idx == ENTRY_IDX);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lookup

  alb_wc_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .wc_lk1_valid(wc_lk1_valid),
      .wc_lk1_walk(wc_lk1_walk),
      .wc_lk1_stage(wc_lk1_stage),
      .wc_lk1_gt_ok(wc_lk1_gt_ok),
      .wc_lk_match(wc_lk_match),
      .wc_depth3(wc_depth3),
      .wc_fl_ok(wc_fl_ok),
      .wc_fl_idx(wc_fl_idx),
      .wc_fl1_payload(wc_fl1_payload),
      .wc_lk_pin(wc_lk_pin),
      .wc_we_lk_valid(wc_we_lk_valid),
      .wc_we_lk_walk(wc_we_lk_walk),
      .wc_we_lk_hit(wc_we_lk_hit),
      .wc_we_lk_level(wc_we_lk_level),
      .wc_we_lk_ppn(wc_we_lk_ppn),
      .wc_we_lk_index(wc_we_lk_index),
      .wc_we_lk_gt(wc_we_lk_gt),
      .wc_we_lk_perm(wc_we_lk_perm),
      .wc_we_lk_size(wc_we_lk_size)
  );

  // ---------------------------------------------------------------------------
  // Fill

  alb_wc_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .wc_fl1_valid(wc_fl1_valid),
      .wc_fl1_walk(wc_fl1_walk),
      .wc_fl1_part(wc_fl1_part),
      .wc_fl1_stage(wc_fl1_stage),
      .wc_fl1_depth3(wc_fl1_depth3),
      .wc_fl1_mode(wc_fl1_mode),
      .wc_fl1_asid(wc_fl1_asid),
      .wc_fl1_vmid(wc_fl1_vmid),
      .wc_fl1_root(wc_fl1_root),
      .wc_fl1_s2mode(wc_fl1_s2mode),
      .wc_fl1_s2root(wc_fl1_s2root),
      .wc_fl1_vpn(wc_fl1_vpn),
      .wc_fl1_line(wc_fl1_line),
      .wc_fl1_parent_v(wc_fl1_parent_v),
      .wc_fl1_parent(wc_fl1_parent),
      .wc_fl1_gt_v(wc_fl1_gt_v),
      .wc_fl1_gt(wc_fl1_gt),
      .wc_tag(wc_tag),
      .wc_valid(wc_valid),
      .wc_depth3(wc_depth3),
      .wc_kill(wc_kill),
      .wc_pinned(wc_pinned),
      .wc_prot(wc_prot),
      .wc_replaying(wc_replaying),
      .wc_lk1_valid(wc_lk1_valid),
      .wc_lk_match(wc_lk_match),
      .wc_inv1_valid(wc_inv1_valid),
      .wc_inv2_valid(wc_inv2_valid),
      .wc_sn1_valid(wc_sn1_valid),
      .wc_sn1_line(wc_sn1_line),
      .wc_sn2_valid(wc_sn2_valid),
      .wc_sn2_line(wc_sn2_line),
      .wc_fl_ok(wc_fl_ok),
      .wc_fl_idx(wc_fl_idx),
      .wc_fl_replace(wc_fl_replace),
      .wc_fill_match(wc_fill_match),
      .wc_we_fill_done(wc_we_fill_done),
      .wc_we_fill_walk(wc_we_fill_walk),
      .wc_we_fill_ok(wc_we_fill_ok),
      .wc_we_fill_index(wc_we_fill_index)
  );

  // ---------------------------------------------------------------------------
  // Invalidation and cascade

  // Mark the ways that a fill replaces
  assign wc_replaced = wc_wr_en & {ALB_WC_N{wc_fl_replace}};

  // Register the matches; a way replaced in the match cycle no longer holds the matched entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_inv2_valid <= 1'b0;
      wc_sn2_valid  <= 1'b0;
      wc_sn2_line   <= {ALB_LINE_W{1'b0}};
      wc_inv_hit_q  <= {ALB_WC_N{1'b0}};
    end else begin
      wc_inv2_valid <= wc_inv1_valid;
      wc_sn2_valid  <= wc_sn1_valid;
      wc_sn2_line   <= wc_sn1_line;
      wc_inv_hit_q  <= wc_inv_match & ~wc_replaced;
    end
  end

  // Mark dead entries; their children die in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_dead_q <= {ALB_WC_N{1'b0}};
    end else begin
      wc_dead_q <= wc_kill | wc_replaced;
    end
  end

  assign wc_busy = wc_inv1_valid || wc_sn1_valid || wc_inv2_valid || wc_sn2_valid ||
      (wc_dead_q != {ALB_WC_N{1'b0}});

  // ---------------------------------------------------------------------------
  // Pins, protection and replay

  alb_wc_pins u_pins (
      .clk(clk),
      .rst_n(rst_n),
      .kill(wc_kill),
      .lk_pin(wc_lk_pin),
      .lk_walk(wc_lk1_walk),
      .wr_en(wc_wr_en),
      .fill_walk(wc_fl1_walk),
      .rel_valid(we_wc_rel_valid),
      .rel_walk(we_wc_rel_walk),
      .ent_valid(wc_valid),
      .ent_parent_v(wc_parent_v),
      .ent_parent(wc_parent),
      .ent_gt_v(wc_gt_v),
      .ent_gt(wc_gt),
      .pins(wc_pins),
      .pinned(wc_pinned),
      .prot(wc_prot),
      .replaying(wc_replaying),
      .replay(wc_we_replay)
  );

endmodule
