// Walk-cache pins and replay

module alb_wc_pins (
    clk,
    rst_n,
    kill,
    lk_pin,
    lk_walk,
    wr_en,
    fill_walk,
    rel_valid,
    rel_walk,
    ent_valid,
    ent_parent_v,
    ent_parent,
    ent_gt_v,
    ent_gt,
    pins,
    pinned,
    prot,
    replaying,
    replay
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ALB_WC_N-1:0] kill;
  input wire [ALB_WC_N-1:0] lk_pin;
  input wire [ALB_WALK_W-1:0] lk_walk;
  input wire [ALB_WC_N-1:0] wr_en;
  input wire [ALB_WALK_W-1:0] fill_walk;
  input wire rel_valid;
  input wire [ALB_WALK_W-1:0] rel_walk;
  input wire [ALB_WC_N-1:0] ent_valid;
  input wire [ALB_WC_N-1:0] ent_parent_v;
  input wire [ALB_WC_N*ALB_WC_W-1:0] ent_parent;
  input wire [ALB_WC_N-1:0] ent_gt_v;
  input wire [ALB_WC_N*ALB_WC_W-1:0] ent_gt;
  output wire [ALB_WC_N*ALB_WALK_N-1:0] pins;
  output wire [ALB_WC_N-1:0] pinned;
  output reg [ALB_WC_N-1:0] prot;
  output wire [ALB_WALK_N-1:0] replaying;
  output reg [ALB_WALK_N-1:0] replay;

  // Pins of the entries that a walk used, and of the entries that it filled
  reg [ALB_WALK_N-1:0] pin_q[0:ALB_WC_N-1];
  reg [ALB_WALK_N-1:0] fill_pin_q[0:ALB_WC_N-1];
  reg [ALB_WALK_N-1:0] replay_q;
  reg [ALB_WALK_N-1:0] lost_q;
  reg [ALB_WALK_N-1:0] replay_new;
  reg [ALB_WALK_N-1:0] lost_hit;
  reg [ALB_WALK_N-1:0] rel_mask;
  reg [ALB_WALK_N-1:0] lk_mask;
  reg [ALB_WALK_N-1:0] fill_mask;
  reg [ALB_WALK_N-1:0] replay_hit;
  reg lk_pin_kill;
  reg [ALB_WC_N-1:0] prot_up;

  localparam LINK_LO_W = ALB_WC_W - ALB_WC_PART_W;

  integer i;
  genvar e;

  generate
    for (e = 0; e < ALB_WC_N; e = e + 1) begin : g_pin
      assign pins[e*ALB_WALK_N+:ALB_WALK_N] = pin_q[e] | fill_pin_q[e];
      assign pinned[e] = ((pin_q[e] | fill_pin_q[e]) != {ALB_WALK_N{1'b0}});
    end
  endgenerate

  // Decode the walks of this cycle
  always @(*) begin
    rel_mask = {ALB_WALK_N{1'b0}};
    rel_mask[rel_walk] = rel_valid;
    lk_mask = {ALB_WALK_N{1'b0}};
    lk_mask[lk_walk] = 1'b1;
    fill_mask = {ALB_WALK_N{1'b0}};
    fill_mask[fill_walk] = 1'b1;
  end

  // Collect the walks that used a dying entry, including a pin taken in this cycle, and the
  // walks that filled one
  always @(*) begin
    replay_hit = {ALB_WALK_N{1'b0}};
    lost_hit = {ALB_WALK_N{1'b0}};
    lk_pin_kill = 1'b0;
    for (i = 0; i < ALB_WC_N; i = i + 1) begin
      if (kill[i]) begin
        replay_hit = replay_hit | pin_q[i];
        lost_hit = lost_hit | fill_pin_q[i];
        lk_pin_kill = lk_pin_kill || lk_pin[i];
      end
    end
    if (lk_pin_kill) begin
      replay_hit = replay_hit | lk_mask;
    end
  end

  // Pulse each walk once until its release
  always @(*) begin
    replay_new = replay_hit & ~replay_q & ~rel_mask;
  end

  // Refuse the fills of a walk that is replayed or lost an entry that it filled, until its release
  // A filled entry dies only with a line that the walk read, so the record replays the walk from
  // that line, but the walk's links may still name the dead entry's index.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay   <= {ALB_WALK_N{1'b0}};
      replay_q <= {ALB_WALK_N{1'b0}};
      lost_q   <= {ALB_WALK_N{1'b0}};
    end else begin
      replay   <= replay_new;
      replay_q <= (replay_q | replay_new) & ~rel_mask;
      lost_q   <= (lost_q | lost_hit) & ~rel_mask;
    end
  end
  assign replaying = replay_q | lost_q;

  // Update the pins; a release wins over a pin taken in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ALB_WC_N; i = i + 1) begin
        pin_q[i] <= {ALB_WALK_N{1'b0}};
        fill_pin_q[i] <= {ALB_WALK_N{1'b0}};
      end
    end else begin
      for (i = 0; i < ALB_WC_N; i = i + 1) begin
        if (kill[i]) begin
          pin_q[i] <= {ALB_WALK_N{1'b0}};
          fill_pin_q[i] <= {ALB_WALK_N{1'b0}};
        end else begin
          pin_q[i] <= (pin_q[i] | (lk_pin[i] ? lk_mask : {ALB_WALK_N{1'b0}})) & ~rel_mask;
          fill_pin_q[i] <= (fill_pin_q[i] | (wr_en[i] ? fill_mask : {ALB_WALK_N{1'b0}})) & ~rel_mask;
        end
      end
    end
  end

  // Partition of the parent of an entry, fixed for all but the guest-table partition
  function [ALB_WC_PART_W-1:0] parent_part;
    input [ALB_WC_PART_W-1:0] part;
    begin
      case (part)
        ALB_WCP_S1_L2: parent_part = ALB_WCP_S1_L3;
        ALB_WCP_S1_L1: parent_part = ALB_WCP_S1_L2;
        ALB_WCP_S1_L0: parent_part = ALB_WCP_S1_L1;
        ALB_WCP_S2_L1: parent_part = ALB_WCP_S2_L32;
        ALB_WCP_S2_L0: parent_part = ALB_WCP_S2_L1;
        default: parent_part = ALB_WCP_S2_L32;
      endcase
    end
  endfunction

  // Protect the ancestors of pinned entries, one depth per cycle.
  // The link partition is a constant of the child, so each child decodes only 32 targets.
  always @(*) begin
    prot_up = {ALB_WC_N{1'b0}};
    for (i = 0; i < ALB_WC_N; i = i + 1) begin
      if (ent_valid[i] && prot[i] && ent_parent_v[i]) begin
        if (i[ALB_WC_W-1-:ALB_WC_PART_W] == ALB_WCP_S2_GT) begin
          prot_up[ent_parent[i*ALB_WC_W+:ALB_WC_W]] = 1'b1;
        end else begin
          prot_up[{
            parent_part(i[ALB_WC_W-1-:ALB_WC_PART_W]), ent_parent[i*ALB_WC_W+:LINK_LO_W]
          }] = 1'b1;
        end
      end
      if (ent_valid[i] && prot[i] && ent_gt_v[i]) begin
        prot_up[{ALB_WCP_S2_GT, ent_gt[i*ALB_WC_W+:LINK_LO_W]}] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot <= {ALB_WC_N{1'b0}};
    end else begin
      prot <= pinned | prot_up;
    end
  end

endmodule
