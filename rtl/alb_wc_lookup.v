// Walk-cache lookup select and answer

module alb_wc_lookup (
    clk,
    rst_n,
    wc_lk1_valid,
    wc_lk1_walk,
    wc_lk1_stage,
    wc_lk1_gt_ok,
    wc_lk_match,
    wc_depth3,
    wc_fl_ok,
    wc_fl_idx,
    wc_fl1_payload,
    wc_lk_pin,
    wc_we_lk_valid,
    wc_we_lk_walk,
    wc_we_lk_hit,
    wc_we_lk_level,
    wc_we_lk_ppn,
    wc_we_lk_index,
    wc_we_lk_gt,
    wc_we_lk_perm,
    wc_we_lk_size
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WC_PART_SIZE_W = ALB_WC_SET_W + ALB_WC_WAY_W;
  localparam WC_PAYLOAD_W = ALB_PPN_W + ALB_PERM_W + ALB_SIZE_W;

  input wire clk;
  input wire rst_n;

  // Registered lookup and the matches of the entries
  input wire wc_lk1_valid;
  input wire [ALB_WALK_W-1:0] wc_lk1_walk;
  input wire wc_lk1_stage;
  input wire wc_lk1_gt_ok;
  input wire [ALB_WC_N-1:0] wc_lk_match;
  input wire [ALB_WC_N-1:0] wc_depth3;

  // Payload write of a fill
  input wire wc_fl_ok;
  input wire [ALB_WC_W-1:0] wc_fl_idx;
  input wire [WC_PAYLOAD_W-1:0] wc_fl1_payload;

  // Pin of the selected entry
  output reg [ALB_WC_N-1:0] wc_lk_pin;

  // Answer
  output reg wc_we_lk_valid;
  output reg [ALB_WALK_W-1:0] wc_we_lk_walk;
  output reg wc_we_lk_hit;
  output reg [ALB_LEVEL_W-1:0] wc_we_lk_level;
  output wire [ALB_PPN_W-1:0] wc_we_lk_ppn;
  output reg [ALB_WC_W-1:0] wc_we_lk_index;
  output reg wc_we_lk_gt;
  output wire [ALB_PERM_W-1:0] wc_we_lk_perm;
  output wire [ALB_SIZE_W-1:0] wc_we_lk_size;

  // Lookup select
  reg [ALB_WC_PARTS-1:0] wc_lk_part_en;
  reg [ALB_WC_PARTS-1:0] wc_lk_part_hit;
  reg [WC_PART_SIZE_W-1:0] wc_lk_part_idx[0:ALB_WC_PARTS-1];
  reg wc_lk_d3_hit;
  reg [WC_PART_SIZE_W-1:0] wc_lk_d3_idx;
  reg wc_lk_hit;
  reg [ALB_WC_W-1:0] wc_lk_idx;
  reg [ALB_LEVEL_W-1:0] wc_lk_level;
  reg wc_lk_gt;
  reg [ALB_WC_PARTS-1:0] wc_lk_sel_part;
  reg wc_lk_sel_d3;

  // RAM ports
  wire [WC_PAYLOAD_W-1:0] wc_ram_rd_data;
  reg wc_lk2_hit_gt;

  integer i;

  // Enable the partitions of the looked-up stage
  always @(*) begin
    wc_lk_part_en = {ALB_WC_PARTS{1'b0}};
    if (wc_lk1_stage) begin
      wc_lk_part_en[ALB_WCP_S2_L32] = 1'b1;
      wc_lk_part_en[ALB_WCP_S2_L1]  = 1'b1;
      wc_lk_part_en[ALB_WCP_S2_L0]  = 1'b1;
      wc_lk_part_en[ALB_WCP_S2_GT]  = wc_lk1_gt_ok;
    end else begin
      wc_lk_part_en[ALB_WCP_S1_L3] = 1'b1;
      wc_lk_part_en[ALB_WCP_S1_L2] = 1'b1;
      wc_lk_part_en[ALB_WCP_S1_L1] = 1'b1;
      wc_lk_part_en[ALB_WCP_S1_L0] = 1'b1;
    end
  end

  // Encode the hit of each partition; at most one per partition and depth
  always @(*) begin
    for (i = 0; i < ALB_WC_PARTS; i = i + 1) begin
      wc_lk_part_hit[i] = 1'b0;
      wc_lk_part_idx[i] = {WC_PART_SIZE_W{1'b0}};
    end
    wc_lk_d3_hit = 1'b0;
    wc_lk_d3_idx = {WC_PART_SIZE_W{1'b0}};
    for (i = 0; i < ALB_WC_N; i = i + 1) begin
      if (wc_lk_match[i] && (i[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_L32) && wc_depth3[i]) begin
        wc_lk_d3_hit = 1'b1;
        wc_lk_d3_idx = wc_lk_d3_idx | i[WC_PART_SIZE_W-1:0];
      end else if (wc_lk_match[i]) begin
        wc_lk_part_hit[i[ALB_WC_W-1-:ALB_WC_PART_W]] = 1'b1;
        wc_lk_part_idx[i[ALB_WC_W-1-:ALB_WC_PART_W]] = wc_lk_part_idx[i[ALB_WC_W-1-:ALB_WC_PART_W]] |
            i[WC_PART_SIZE_W-1:0];
      end
    end
  end

  // Pick the deepest hit of the stage
  always @(*) begin
    wc_lk_hit = 1'b0;
    wc_lk_idx = {ALB_WC_W{1'b0}};
    wc_lk_level = {ALB_LEVEL_W{1'b0}};
    wc_lk_gt = 1'b0;
    wc_lk_sel_part = {ALB_WC_PARTS{1'b0}};
    wc_lk_sel_d3 = 1'b0;
    if (wc_lk_part_en[ALB_WCP_S2_GT] && wc_lk_part_hit[ALB_WCP_S2_GT]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S2_GT, wc_lk_part_idx[ALB_WCP_S2_GT]};
      wc_lk_sel_part[ALB_WCP_S2_GT] = 1'b1;
      wc_lk_gt = 1'b1;
    end else if (wc_lk_part_en[ALB_WCP_S2_L0] && wc_lk_part_hit[ALB_WCP_S2_L0]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S2_L0, wc_lk_part_idx[ALB_WCP_S2_L0]};
      wc_lk_sel_part[ALB_WCP_S2_L0] = 1'b1;
      wc_lk_level = 3'd0;
    end else if (wc_lk_part_en[ALB_WCP_S2_L1] && wc_lk_part_hit[ALB_WCP_S2_L1]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S2_L1, wc_lk_part_idx[ALB_WCP_S2_L1]};
      wc_lk_sel_part[ALB_WCP_S2_L1] = 1'b1;
      wc_lk_level = 3'd1;
    end else if (wc_lk_part_en[ALB_WCP_S2_L32] && wc_lk_part_hit[ALB_WCP_S2_L32]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S2_L32, wc_lk_part_idx[ALB_WCP_S2_L32]};
      wc_lk_sel_part[ALB_WCP_S2_L32] = 1'b1;
      wc_lk_level = 3'd2;
    end else if (wc_lk_part_en[ALB_WCP_S2_L32] && wc_lk_d3_hit) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S2_L32, wc_lk_d3_idx};
      wc_lk_sel_part[ALB_WCP_S2_L32] = 1'b1;
      wc_lk_sel_d3 = 1'b1;
      wc_lk_level = 3'd3;
    end else if (wc_lk_part_en[ALB_WCP_S1_L0] && wc_lk_part_hit[ALB_WCP_S1_L0]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S1_L0, wc_lk_part_idx[ALB_WCP_S1_L0]};
      wc_lk_sel_part[ALB_WCP_S1_L0] = 1'b1;
      wc_lk_level = 3'd0;
    end else if (wc_lk_part_en[ALB_WCP_S1_L1] && wc_lk_part_hit[ALB_WCP_S1_L1]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S1_L1, wc_lk_part_idx[ALB_WCP_S1_L1]};
      wc_lk_sel_part[ALB_WCP_S1_L1] = 1'b1;
      wc_lk_level = 3'd1;
    end else if (wc_lk_part_en[ALB_WCP_S1_L2] && wc_lk_part_hit[ALB_WCP_S1_L2]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S1_L2, wc_lk_part_idx[ALB_WCP_S1_L2]};
      wc_lk_sel_part[ALB_WCP_S1_L2] = 1'b1;
      wc_lk_level = 3'd2;
    end else if (wc_lk_part_en[ALB_WCP_S1_L3] && wc_lk_part_hit[ALB_WCP_S1_L3]) begin
      wc_lk_hit = 1'b1;
      wc_lk_idx = {ALB_WCP_S1_L3, wc_lk_part_idx[ALB_WCP_S1_L3]};
      wc_lk_sel_part[ALB_WCP_S1_L3] = 1'b1;
      wc_lk_level = 3'd3;
    end
    wc_lk_hit = wc_lk_hit && wc_lk1_valid;
  end

  // Pin the selected match; masking the match vector avoids decoding the index
  always @(*) begin
    for (i = 0; i < ALB_WC_N; i = i + 1) begin
      wc_lk_pin[i] = wc_lk1_valid && wc_lk_match[i] &&
          wc_lk_sel_part[i[ALB_WC_W-1-:ALB_WC_PART_W]] &&
          ((i[ALB_WC_W-1-:ALB_WC_PART_W] != ALB_WCP_S2_L32) || (wc_depth3[i] == wc_lk_sel_d3));
    end
  end

  // Answer the lookup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_we_lk_valid <= 1'b0;
      wc_we_lk_walk <= {ALB_WALK_W{1'b0}};
      wc_we_lk_hit <= 1'b0;
      wc_we_lk_level <= {ALB_LEVEL_W{1'b0}};
      wc_we_lk_index <= {ALB_WC_W{1'b0}};
      wc_we_lk_gt <= 1'b0;
      wc_lk2_hit_gt <= 1'b0;
    end else begin
      wc_we_lk_valid <= wc_lk1_valid;
      wc_we_lk_walk <= wc_lk1_walk;
      wc_we_lk_hit <= wc_lk_hit;
      wc_we_lk_level <= wc_lk_level;
      wc_we_lk_index <= wc_lk_idx;
      wc_we_lk_gt <= wc_lk_gt;
      wc_lk2_hit_gt <= wc_lk_gt;
    end
  end

  // Payload comes from the RAM; perm and size only mean something for a guest-table hit.
  assign wc_we_lk_ppn = wc_we_lk_hit ? wc_ram_rd_data[WC_PAYLOAD_W-1-:ALB_PPN_W] :
      {ALB_PPN_W{1'b0}};
  assign wc_we_lk_perm = wc_lk2_hit_gt ?
      wc_ram_rd_data[ALB_SIZE_W+ALB_PERM_W-1-:ALB_PERM_W] : {ALB_PERM_W{1'b0}};
  assign wc_we_lk_size = wc_lk2_hit_gt ? wc_ram_rd_data[ALB_SIZE_W-1:0] : {ALB_SIZE_W{1'b0}};

  alb_ram_1r1w #(
      .DEPTH (ALB_WC_N),
      .ADDR_W(ALB_WC_W),
      .WIDTH (WC_PAYLOAD_W)
  ) u_payload (
      .clk(clk),
      .wr_en(wc_fl_ok),
      .wr_addr(wc_fl_idx),
      .wr_data(wc_fl1_payload),
      .rd_en(wc_lk_hit),
      .rd_addr(wc_lk_idx),
      .rd_data(wc_ram_rd_data)
  );

endmodule
