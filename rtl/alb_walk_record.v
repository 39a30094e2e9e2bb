// Record of consumed lines

module alb_walk_record (
    clk,
    rst_n,
    rec_ctx_valid,
    rec_ctx_walk,
    rec_ctx_line,
    rec_alloc_valid,
    rec_alloc_walk,
    rec_alloc_line,
    rec_alloc_point,
    rec_alloc_ready,
    rec_pool_empty,
    rec_free_walks,
    rec_free_points,
    rec_snoop_valid,
    rec_snoop_line,
    rec_hit_walks,
    rec_hit_points,
    rec_hit_line,
    rec_holds
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter SLOT_N = ALB_REC_N;
  parameter SLOT_W = ALB_REC_W;

  input wire clk;
  input wire rst_n;
  input wire rec_ctx_valid;
  input wire [ALB_WALK_W-1:0] rec_ctx_walk;
  input wire [ALB_LINE_W-1:0] rec_ctx_line;
  input wire rec_alloc_valid;
  input wire [ALB_WALK_W-1:0] rec_alloc_walk;
  input wire [ALB_LINE_W-1:0] rec_alloc_line;
  input wire [ALB_RP_W-1:0] rec_alloc_point;
  output wire rec_alloc_ready;
  output wire rec_pool_empty;
  input wire [ALB_WALK_N-1:0] rec_free_walks;
  input wire [ALB_WALK_N*ALB_RP_W-1:0] rec_free_points;
  input wire rec_snoop_valid;
  input wire [ALB_LINE_W-1:0] rec_snoop_line;
  output reg [ALB_WALK_N-1:0] rec_hit_walks;
  output reg [ALB_WALK_N*ALB_RP_W-1:0] rec_hit_points;
  output wire [ALB_LINE_W-1:0] rec_hit_line;
  output reg [ALB_WALK_N-1:0] rec_holds;

  localparam POINT_N = 8;

  // Slots below ALB_WALK_N hold each walk's context line, the rest are pooled
  reg [SLOT_N-1:0] slot_valid;
  reg [ALB_LINE_W-1:0] slot_line[0:SLOT_N-1];
  reg [ALB_WALK_W-1:0] slot_walk[0:SLOT_N-1];
  reg [ALB_RP_W-1:0] slot_point[0:SLOT_N-1];

  reg [SLOT_W-1:0] alloc_slot;
  reg alloc_found;
  reg [SLOT_W-1:0] next_slot;
  reg next_found;
  wire alloc_freed;
  wire [SLOT_W-1:0] ctx_slot;
  reg [SLOT_N-1:0] slot_free;
  reg [SLOT_N-1:0] slot_match;
  reg [SLOT_N-1:0] match_q;
  reg snoop_valid_q;
  reg [ALB_LINE_W-1:0] snoop_line_q;
  reg [ALB_LINE_W-1:0] compare_line_q;
  reg [ALB_WALK_N*POINT_N-1:0] walk_point_hit;
  integer s;
  integer w;
  integer p;

  // Find the next free pooled slot one cycle ahead, passing over the one offered now
  // The search reads only flops, so the late allocation and release decisions stay off it. A
  // slot released in a cycle is offered two cycles later.
  always @(*) begin
    next_slot  = {SLOT_W{1'b0}};
    next_found = 1'b0;
    for (s = SLOT_N - 1; s >= ALB_WALK_N; s = s - 1) begin
      if (!slot_valid[s] && !(alloc_found && (alloc_slot == s[SLOT_W-1:0]))) begin
        next_slot  = s[SLOT_W-1:0];
        next_found = 1'b1;
      end
    end
  end

  // Keep the offered slot while it is not taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_slot  <= {SLOT_W{1'b0}};
      alloc_found <= 1'b0;
    end else if (rec_alloc_valid || !alloc_found) begin
      alloc_slot  <= next_slot;
      alloc_found <= next_found;
    end
  end
  assign rec_alloc_ready = alloc_found;
  assign rec_pool_empty = &slot_valid[SLOT_N-1:ALB_WALK_N];
  assign ctx_slot = {{(SLOT_W - ALB_WALK_W) {1'b0}}, rec_ctx_walk};

  // Drop an allocation whose walk restarts at or before its point in this cycle
  assign alloc_freed = rec_free_walks[rec_alloc_walk] &&
                       (rec_alloc_point >= rec_free_points[rec_alloc_walk*ALB_RP_W+:ALB_RP_W]);

  // Select the slots released by restarts and walk ends
  always @(*) begin
    for (s = 0; s < SLOT_N; s = s + 1) begin
      slot_free[s] = slot_valid[s] && rec_free_walks[slot_walk[s]] &&
                     (slot_point[s] >= rec_free_points[slot_walk[s]*ALB_RP_W+:ALB_RP_W]);
    end
  end

  // Update the slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {SLOT_N{1'b0}};
    end else begin
      slot_valid <= slot_valid & ~slot_free;
      if (rec_alloc_valid && alloc_found && !alloc_freed) begin
        slot_valid[alloc_slot] <= 1'b1;
      end
      if (rec_ctx_valid) begin
        slot_valid[ctx_slot] <= 1'b1;
      end
    end
  end

  // Slot payload needs no reset because the valid bit qualifies it
  always @(posedge clk) begin
    if (rec_alloc_valid && alloc_found) begin
      slot_line[alloc_slot]  <= rec_alloc_line;
      slot_walk[alloc_slot]  <= rec_alloc_walk;
      slot_point[alloc_slot] <= rec_alloc_point;
    end
    if (rec_ctx_valid) begin
      slot_line[ctx_slot]  <= rec_ctx_line;
      slot_walk[ctx_slot]  <= rec_ctx_walk;
      slot_point[ctx_slot] <= ALB_RP_CTX;
    end
  end

  // Register the snoop line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_q <= 1'b0;
      snoop_line_q  <= {ALB_LINE_W{1'b0}};
    end else begin
      snoop_valid_q <= rec_snoop_valid;
      snoop_line_q  <= rec_snoop_line;
    end
  end

  // Compare every slot, including the ones written in this cycle
  always @(*) begin
    for (s = 0; s < SLOT_N; s = s + 1) begin
      slot_match[s] = snoop_valid_q && slot_valid[s] && !slot_free[s] &&
                      (slot_line[s] == snoop_line_q);
    end
    if (snoop_valid_q && rec_alloc_valid && alloc_found && !alloc_freed &&
        (rec_alloc_line == snoop_line_q)) begin
      slot_match[alloc_slot] = 1'b1;
    end
    if (snoop_valid_q && rec_ctx_valid && (rec_ctx_line == snoop_line_q)) begin
      slot_match[ctx_slot] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= {SLOT_N{1'b0}};
      compare_line_q <= {ALB_LINE_W{1'b0}};
    end else begin
      match_q <= slot_match;
      compare_line_q <= snoop_line_q;
    end
  end

  // Reduce the matches to the earliest restart point of each walk
  always @(*) begin
    walk_point_hit = {(ALB_WALK_N * POINT_N) {1'b0}};
    for (s = 0; s < SLOT_N; s = s + 1) begin
      if (match_q[s] && slot_valid[s]) begin
        walk_point_hit[slot_walk[s]*POINT_N+slot_point[s]] = 1'b1;
      end
    end
  end

  always @(*) begin
    rec_hit_walks  = {ALB_WALK_N{1'b0}};
    rec_hit_points = {(ALB_WALK_N * ALB_RP_W) {1'b0}};
    for (w = 0; w < ALB_WALK_N; w = w + 1) begin
      for (p = POINT_N - 1; p >= 0; p = p - 1) begin
        if (walk_point_hit[w*POINT_N+p]) begin
          rec_hit_walks[w] = 1'b1;
          rec_hit_points[w*ALB_RP_W+:ALB_RP_W] = p[ALB_RP_W-1:0];
        end
      end
    end
  end
  assign rec_hit_line = compare_line_q;

  // Report the walks that hold pooled slots
  always @(*) begin
    rec_holds = {ALB_WALK_N{1'b0}};
    for (s = ALB_WALK_N; s < SLOT_N; s = s + 1) begin
      if (slot_valid[s]) begin
        rec_holds[slot_walk[s]] = 1'b1;
      end
    end
  end

endmodule
