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
    rec_busy,
    rec_need,
    rec_victim,
    rec_free_walks,
    rec_free_points,
    rec_walk_counts,
    rec_snoop_valid,
    rec_snoop_line,
    rec_amo_valid,
    rec_amo_line,
    rec_amo_spare,
    rec_hit_walks,
    rec_hit_points,
    rec_hit_counts,
    rec_hit_line
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter SLOT_N = ALB_REC_N;
  parameter SLOT_W = ALB_REC_W;
  // Index bits of the pooled groups, fewer for the proof so that a group holds several slots
  parameter TOP_MAX = 3;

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
  input wire [ALB_WALK_N-1:0] rec_busy;
  input wire rec_need;
  output wire [ALB_WALK_N-1:0] rec_victim;
  input wire [ALB_WALK_N-1:0] rec_free_walks;
  input wire [ALB_WALK_N*ALB_RP_W-1:0] rec_free_points;
  input wire [ALB_WALK_N*ALB_RC_W-1:0] rec_walk_counts;
  input wire rec_snoop_valid;
  input wire [ALB_LINE_W-1:0] rec_snoop_line;
  input wire rec_amo_valid;
  input wire [ALB_LINE_W-1:0] rec_amo_line;
  input wire [ALB_WALK_N-1:0] rec_amo_spare;
  output reg [ALB_WALK_N-1:0] rec_hit_walks;
  output reg [ALB_WALK_N*ALB_RP_W-1:0] rec_hit_points;
  output wire [ALB_WALK_N*ALB_RC_W-1:0] rec_hit_counts;
  output wire [ALB_LINE_W-1:0] rec_hit_line;

  // Earliest matching point of a walk, with a top bit set for no match
  localparam HIT_W = ALB_RP_W + 1;
  localparam [HIT_W-1:0] HIT_NONE = {1'b1, {ALB_RP_W{1'b0}}};

  localparam SLOT_P = 1 << SLOT_W;

  // Pooled slots, reduced per walk in groups in the compare cycle and over the groups in the next
  localparam POOL_N = SLOT_N - ALB_WALK_N;
  localparam POOL_W = $clog2(POOL_N);
  localparam TOP_W = (POOL_W < TOP_MAX) ? POOL_W : TOP_MAX;
  localparam GROUP_W = POOL_W - TOP_W;
  localparam GROUP_N = 1 << GROUP_W;
  localparam GROUPS = 1 << TOP_W;
  localparam POOL_P = GROUPS * GROUP_N;

  // Slots below ALB_WALK_N hold each walk's context line, outside the pool of the rest
  reg [SLOT_N-1:0] slot_valid;
  reg [ALB_LINE_W-1:0] slot_line[0:SLOT_N-1];
  reg [ALB_WALK_W-1:0] slot_walk[0:SLOT_N-1];
  reg [ALB_RP_W-1:0] slot_point[0:SLOT_N-1];
  reg [POOL_N*ALB_WALK_N-1:0] pool_walk_onehot;

  // Offered slot
  reg [SLOT_N-1:0] alloc_onehot;
  reg alloc_found;
  wire alloc_take;
  wire [SLOT_P-1:0] slot_cand;
  wire [SLOT_W-1:0] next_slot;
  wire next_found;

  // Release registered from the walks
  reg [ALB_WALK_N-1:0] free_walks_q;
  reg [ALB_WALK_N*ALB_RP_W-1:0] free_points_q;
  reg [SLOT_N-1:0] slot_free;

  // Allocation of the last cycle, written to its slot in this cycle
  reg last_valid_q;
  reg [SLOT_N-1:0] last_onehot_q;
  reg [ALB_LINE_W-1:0] last_line_q;
  reg [ALB_WALK_W-1:0] last_walk_q;
  reg [ALB_RP_W-1:0] last_point_q;
  wire [ALB_WALK_N-1:0] last_walk_onehot;
  wire last_write;
  wire last_hit;
  reg early_hit_q;
  reg [ALB_WALK_W-1:0] early_walk_q;
  reg [ALB_RP_W-1:0] early_point_q;

  wire [SLOT_W-1:0] ctx_slot;

  // Context line of a start, written to its slot in the next cycle
  reg ctx_valid_q;
  reg [ALB_WALK_W-1:0] ctx_walk_q;
  reg [ALB_LINE_W-1:0] ctx_line_q;
  wire ctx_hit;
  reg ctx_early_hit_q;
  reg [ALB_WALK_W-1:0] ctx_early_walk_q;
  reg [SLOT_N-1:0] slot_next;
  wire [SLOT_N-1:0] slot_hit;
  wire [POOL_P-1:0] pool_live;
  wire [POOL_P-1:0] pool_first;
  wire [ALB_RP_W*POOL_P-1:0] pool_point_bits;
  wire [ALB_WALK_N*POOL_P-1:0] pool_walk_bits;

  // Order of the slots within each group, each row naming the slots of its walk at earlier points
  reg [POOL_N*GROUP_N-1:0] pool_ahead;
  wire [POOL_P-1:0] pool_write;
  wire [POOL_P-1:0] pool_earlier;
  wire [POOL_P-1:0] pool_later;
  wire [ALB_WALK_N*GROUPS*HIT_W-1:0] group_min;
  reg [ALB_WALK_N*GROUPS*HIT_W-1:0] group_min_q;
  reg [ALB_WALK_N-1:0] ctx_slot_hit_q;
  reg snoop_valid_q;
  wire [ALB_LINE_W-1:0] snoop_line_next;
  reg [ALB_LINE_W-1:0] snoop_line_q;
  reg [ALB_WALK_N*ALB_RC_W-1:0] snoop_counts_q;
  reg compare_valid_q;
  reg [ALB_WALK_N-1:0] spare_q;
  reg [ALB_WALK_N-1:0] spare_cmp_q;
  reg [ALB_LINE_W-1:0] compare_line_q;
  reg [ALB_WALK_N*ALB_RC_W-1:0] compare_counts_q;
  reg [ALB_WALK_N*HIT_W-1:0] walk_min;
  reg [GROUPS*GROUPS-1:0] pair_below;
  reg [HIT_W-1:0] walk_pick;
  reg group_win;
  wire [ALB_WALK_N*GROUPS-1:0] group_none;
  wire [ALB_WALK_N-1:0] walk_any;
  reg ctx_any;
  reg [HIT_W-1:0] side_best;
  reg [ALB_RP_W-1:0] walk_best;

  // Walks that hold pooled slots
  reg [ALB_WALK_N-1:0] rec_holds;
  wire pool_empty;

  // Victim order, each row naming the walks behind its walk
  reg [ALB_WALK_N-1:0] hit_walks_q;
  wire [ALB_WALK_N-1:0] order_move;
  wire [ALB_WALK_N-1:0] start_onehot;
  reg [ALB_WALK_N*ALB_WALK_N-1:0] order_behind;
  wire [ALB_WALK_N*ALB_WALK_N-1:0] order_upto;
  wire [ALB_WALK_N-1:0] order_first;
  wire [ALB_WALK_N-1:0] order_last;
  wire [ALB_WALK_N-1:0] order_holders;
  wire first_alone;
  reg [ALB_WALK_N-1:0] victim_pick_q;
  reg victim_first_q;
  integer s;
  integer w;
  integer r;
  integer i;
  integer k;
  genvar g;
  genvar n;
  genvar v;
  genvar j;
  genvar b;

  // Find a free pooled slot one cycle ahead, passing over the one offered now
  // The search reads only flops, so the late allocation and release decisions stay off it. A
  // slot released in a cycle is offered three cycles later.
  generate
    for (g = 0; g < SLOT_P; g = g + 1) begin : gen_cand
      if ((g >= ALB_WALK_N) && (g < SLOT_N)) begin : gen_pool
        assign slot_cand[g] = !slot_valid[g] && !alloc_onehot[g] && !(last_valid_q && last_onehot_q[g]);
      end else begin : gen_none
        assign slot_cand[g] = 1'b0;
      end
    end
  endgenerate

  // Search by a tree of pairs, one level per index bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(SLOT_W+1)*SLOT_P-1:0] tree_any;
  wire [(SLOT_W+1)*SLOT_P*SLOT_W-1:0] tree_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tree_any[SLOT_P-1:0] = slot_cand;
  generate
    for (n = 0; n < SLOT_P; n = n + 1) begin : gen_leaf
      localparam [SLOT_W-1:0] LEAF_IDX = n;
      assign tree_idx[n*SLOT_W+:SLOT_W] = LEAF_IDX;
    end
    for (g = 1; g <= SLOT_W; g = g + 1) begin : gen_level
      for (n = 0; n < SLOT_P; n = n + 1) begin : gen_node
        if (n < (SLOT_P >> g)) begin : gen_pair
          assign tree_any[g*SLOT_P+n] = tree_any[(g-1)*SLOT_P+2*n] |
                                        tree_any[(g-1)*SLOT_P+2*n+1];
          assign tree_idx[(g*SLOT_P+n)*SLOT_W+:SLOT_W] =
              tree_any[(g-1)*SLOT_P+2*n] ? tree_idx[((g-1)*SLOT_P+2*n)*SLOT_W+:SLOT_W] :
                                           tree_idx[((g-1)*SLOT_P+2*n+1)*SLOT_W+:SLOT_W];
        end else begin : gen_empty
          assign tree_any[g*SLOT_P+n] = 1'b0;
          assign tree_idx[(g*SLOT_P+n)*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
        end
      end
    end
  endgenerate
  assign next_found = tree_any[SLOT_W*SLOT_P];
  assign next_slot = tree_idx[SLOT_W*SLOT_P*SLOT_W+:SLOT_W];

  // Keep the offered slot while it is not taken
  assign alloc_take = rec_alloc_valid && alloc_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_onehot <= {SLOT_N{1'b0}};
      alloc_found  <= 1'b0;
    end else if (rec_alloc_valid || !alloc_found) begin
      alloc_found <= next_found;
      for (s = 0; s < SLOT_N; s = s + 1) begin
        alloc_onehot[s] <= next_found && (next_slot == s[SLOT_W-1:0]);
      end
    end
  end
  assign rec_alloc_ready = alloc_found;
  assign pool_empty = &slot_valid[SLOT_N-1:ALB_WALK_N];
  assign ctx_slot = {{(SLOT_W - ALB_WALK_W) {1'b0}}, ctx_walk_q};

  // Register the release, so the late restart decisions end at these flops
  // A slot stays valid one cycle longer, which can only add a replay, and an allocation made in
  // the cycle of its walk's restart is released with the rest.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_walks_q  <= {ALB_WALK_N{1'b0}};
      free_points_q <= {(ALB_WALK_N * ALB_RP_W) {1'b0}};
    end else begin
      free_walks_q  <= rec_free_walks;
      free_points_q <= rec_free_points;
    end
  end

  // Select the slots released
  always @(*) begin
    for (s = 0; s < SLOT_N; s = s + 1) begin
      slot_free[s] = slot_valid[s] && free_walks_q[slot_walk[s]] &&
                     (slot_point[s] >= free_points_q[slot_walk[s]*ALB_RP_W+:ALB_RP_W]);
    end
  end

  // Register each allocation and write its slot in the next cycle
  // The late request then loads only these flops. An allocation whose walk restarted at or before
  // its point in the allocation cycle is dropped here by the registered release.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q  <= 1'b0;
      last_onehot_q <= {SLOT_N{1'b0}};
      last_line_q   <= {ALB_LINE_W{1'b0}};
      last_walk_q   <= {ALB_WALK_W{1'b0}};
      last_point_q  <= {ALB_RP_W{1'b0}};
    end else begin
      last_valid_q <= alloc_take;
      if (alloc_take) begin
        last_onehot_q <= alloc_onehot;
        last_line_q   <= rec_alloc_line;
        last_walk_q   <= rec_alloc_walk;
        last_point_q  <= rec_alloc_point;
      end
    end
  end
  assign last_write = last_valid_q &&
                      !(free_walks_q[last_walk_q] &&
                        (last_point_q >= free_points_q[last_walk_q*ALB_RP_W+:ALB_RP_W]));

  // Register the context line of a start, which comes late from dispatch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
      ctx_walk_q  <= {ALB_WALK_W{1'b0}};
      ctx_line_q  <= {ALB_LINE_W{1'b0}};
    end else begin
      ctx_valid_q <= rec_ctx_valid;
      if (rec_ctx_valid) begin
        ctx_walk_q <= rec_ctx_walk;
        ctx_line_q <= rec_ctx_line;
      end
    end
  end

  // Update the slots
  always @(*) begin
    for (s = 0; s < SLOT_N; s = s + 1) begin
      slot_next[s] = (slot_valid[s] && !slot_free[s]) || (last_write && last_onehot_q[s]) ||
                     (ctx_valid_q && (ctx_slot == s[SLOT_W-1:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {SLOT_N{1'b0}};
    end else begin
      slot_valid <= slot_next;
    end
  end

  // Slot payload needs no reset because the valid bit qualifies it
  // A pooled slot also keeps its walk decoded, so the group minima select a walk by one AND.
  assign last_walk_onehot = {{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << last_walk_q;

  always @(posedge clk) begin
    for (s = 0; s < SLOT_N; s = s + 1) begin
      if (last_valid_q && last_onehot_q[s]) begin
        slot_line[s]  <= last_line_q;
        slot_walk[s]  <= last_walk_q;
        slot_point[s] <= last_point_q;
      end
    end
    for (s = ALB_WALK_N; s < SLOT_N; s = s + 1) begin
      if (last_valid_q && last_onehot_q[s]) begin
        pool_walk_onehot[(s-ALB_WALK_N)*ALB_WALK_N+:ALB_WALK_N] <= last_walk_onehot;
      end
    end
    if (ctx_valid_q) begin
      slot_line[ctx_slot]  <= ctx_line_q;
      slot_walk[ctx_slot]  <= ctx_walk_q;
      slot_point[ctx_slot] <= ALB_RP_CTX;
    end
  end

  // Register the snoop line, or the line of an AtomicCompare with the walks that it spares, with
  // the restart count of every walk
  // The memory master never issues an AtomicCompare in the cycle of an invalidating snoop, so the
  // two never arrive together. The slots compared in the next cycle hold no line that a restart
  // before this sample freed, so a walk drops a match made against an older count when a restart
  // since lies at or before it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_q  <= 1'b0;
      snoop_line_q   <= {ALB_LINE_W{1'b0}};
      spare_q        <= {ALB_WALK_N{1'b0}};
      snoop_counts_q <= {(ALB_WALK_N * ALB_RC_W) {1'b0}};
    end else begin
      snoop_valid_q  <= rec_snoop_valid || rec_amo_valid;
      snoop_line_q   <= snoop_line_next;
      spare_q        <= (rec_amo_valid && !rec_snoop_valid) ? rec_amo_spare : {ALB_WALK_N{1'b0}};
      snoop_counts_q <= rec_walk_counts;
    end
  end

  assign snoop_line_next = rec_snoop_valid ? rec_snoop_line : rec_amo_line;

  // Compare every slot with the snoop line
  // The snoop line is the one register that the snoop input loads, so the input meets hold at the
  // register alone. Its buffer tree to the slots fits in the compare cycle because the search
  // after the compares is shallow.
  generate
    for (g = 0; g < SLOT_N; g = g + 1) begin : gen_hit
      assign slot_hit[g] = snoop_valid_q && slot_valid[g] && (slot_line[g] == snoop_line_q);
    end
  endgenerate

  // Match the allocation being written in the compare cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_hit_q      <= 1'b0;
      early_walk_q     <= {ALB_WALK_W{1'b0}};
      early_point_q    <= {ALB_RP_W{1'b0}};
      ctx_early_hit_q  <= 1'b0;
      ctx_early_walk_q <= {ALB_WALK_W{1'b0}};
    end else begin
      early_hit_q      <= snoop_valid_q && last_write && (last_line_q == snoop_line_q);
      early_walk_q     <= last_walk_q;
      early_point_q    <= last_point_q;
      ctx_early_hit_q  <= snoop_valid_q && ctx_valid_q && (ctx_line_q == snoop_line_q);
      ctx_early_walk_q <= ctx_walk_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      spare_cmp_q <= {ALB_WALK_N{1'b0}};
      compare_line_q <= {ALB_LINE_W{1'b0}};
      compare_counts_q <= {(ALB_WALK_N * ALB_RC_W) {1'b0}};
    end else begin
      compare_valid_q <= snoop_valid_q;
      compare_line_q <= snoop_line_q;
      spare_cmp_q <= spare_q;
      compare_counts_q <= snoop_counts_q;
    end
  end
  // Match the allocation and the start of the compare cycle from their registers
  assign last_hit = compare_valid_q && last_valid_q && (last_line_q == compare_line_q);
  assign ctx_hit = compare_valid_q && ctx_valid_q && (ctx_line_q == compare_line_q);

  // Keep the pooled hits that the walk's release of this cycle spares, with their points and walks
  // A release frees every slot of the walk at or after its point, so the earliest hit that it
  // spares is the earliest hit of all, or there is none when it frees that one.
  generate
    for (n = 0; n < POOL_P; n = n + 1) begin : gen_live
      if (n < POOL_N) begin : gen_slot
        assign pool_live[n] = slot_hit[ALB_WALK_N+n] && !slot_free[ALB_WALK_N+n];
        for (b = 0; b < ALB_RP_W; b = b + 1) begin : gen_bit
          assign pool_point_bits[b*POOL_P+n] = slot_point[ALB_WALK_N+n][b];
        end
        for (v = 0; v < ALB_WALK_N; v = v + 1) begin : gen_walk
          assign pool_walk_bits[v*POOL_P+n] = pool_walk_onehot[n*ALB_WALK_N+v];
        end
      end else begin : gen_pad
        assign pool_live[n] = 1'b0;
        for (b = 0; b < ALB_RP_W; b = b + 1) begin : gen_bit
          assign pool_point_bits[b*POOL_P+n] = 1'b0;
        end
        for (v = 0; v < ALB_WALK_N; v = v + 1) begin : gen_walk
          assign pool_walk_bits[v*POOL_P+n] = 1'b0;
        end
      end
    end
  endgenerate

  // Compare every pooled slot with the allocation being written, by walk and by point
  generate
    for (n = 0; n < POOL_P; n = n + 1) begin : gen_compare
      if (n < POOL_N) begin : gen_slot
        wire same;
        assign same = |(pool_walk_onehot[n*ALB_WALK_N+:ALB_WALK_N] & last_walk_onehot);
        assign pool_write[n] = last_valid_q && last_onehot_q[ALB_WALK_N+n];
        assign pool_earlier[n] = same && (slot_point[ALB_WALK_N+n] < last_point_q);
        assign pool_later[n] = same && (last_point_q < slot_point[ALB_WALK_N+n]);
      end else begin : gen_pad
        assign pool_write[n] = 1'b0;
        assign pool_earlier[n] = 1'b0;
        assign pool_later[n] = 1'b0;
      end
    end
  endgenerate

  // Update the order of a group with each slot written in it
  // The written slot takes its row from the compares, and each other slot of the group sets its
  // bit of the written slot when it lies later in the same walk. The order needs no reset
  // because only live slots read it, and a slot's own bit is never read.
  always @(posedge clk) begin
    for (s = 0; s < POOL_N; s = s + 1) begin
      if (pool_write[s]) begin
        pool_ahead[s*GROUP_N+:GROUP_N] <= pool_earlier[(s>>GROUP_W)*GROUP_N+:GROUP_N];
      end else begin
        pool_ahead[s*GROUP_N+:GROUP_N] <=
            (pool_ahead[s*GROUP_N+:GROUP_N] & ~pool_write[(s>>GROUP_W)*GROUP_N+:GROUP_N]) |
            (pool_write[(s>>GROUP_W)*GROUP_N+:GROUP_N] & {GROUP_N{pool_later[s]}});
      end
    end
  end

  // Keep each live slot that no live slot of its walk in its group comes before
  generate
    for (n = 0; n < POOL_P; n = n + 1) begin : gen_first
      if (n < POOL_N) begin : gen_slot
        localparam GROUP = n >> GROUP_W;
        localparam [GROUP_N-1:0] SELF = 1 << (n - GROUP * GROUP_N);
        assign pool_first[n] = pool_live[n] &&
            !(|(pool_live[GROUP*GROUP_N+:GROUP_N] & pool_ahead[n*GROUP_N+:GROUP_N] & ~SELF));
      end else begin : gen_pad
        assign pool_first[n] = 1'b0;
      end
    end
  endgenerate

  // Take each walk's earliest point within each group from its first slots, which share it
  generate
    for (v = 0; v < ALB_WALK_N; v = v + 1) begin : gen_walk
      for (j = 0; j < GROUPS; j = j + 1) begin : gen_group
        wire [GROUP_N-1:0] live;
        wire [GROUP_N-1:0] first;
        wire [ALB_RP_W-1:0] point;

        assign live = pool_live[j*GROUP_N+:GROUP_N] & pool_walk_bits[v*POOL_P+j*GROUP_N+:GROUP_N];
        assign first = pool_first[j*GROUP_N+:GROUP_N] & pool_walk_bits[v*POOL_P+j*GROUP_N+:GROUP_N];
        for (b = 0; b < ALB_RP_W; b = b + 1) begin : gen_bit
          assign point[b] = |(first & pool_point_bits[b*POOL_P+j*GROUP_N+:GROUP_N]);
        end
        assign group_min[(v*GROUPS+j)*HIT_W+:HIT_W] = (|live) ? {1'b0, point} : HIT_NONE;
      end
    end
  endgenerate

  // Register the group minima, and the hit of each walk's own context slot that stays valid
  // A context slot always holds its own walk at the context point, so it needs no search.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_min_q    <= {(ALB_WALK_N * GROUPS) {HIT_NONE}};
      ctx_slot_hit_q <= {ALB_WALK_N{1'b0}};
    end else begin
      group_min_q    <= group_min;
      ctx_slot_hit_q <= slot_hit[ALB_WALK_N-1:0] & slot_next[ALB_WALK_N-1:0];
    end
  end

  // Reduce the group minima of each walk to its earliest point
  // Every pair of minima is compared at once, and the first minimum that no other one undercuts
  // is selected, so the answer meets one compare instead of a tree of them.
  always @(*) begin
    for (r = 0; r < ALB_WALK_N; r = r + 1) begin
      pair_below = {(GROUPS * GROUPS) {1'b0}};
      for (i = 0; i < GROUPS; i = i + 1) begin
        for (k = i + 1; k < GROUPS; k = k + 1) begin
          pair_below[i*GROUPS+k] = group_min_q[(r*GROUPS+i)*HIT_W+:HIT_W] <=
                                   group_min_q[(r*GROUPS+k)*HIT_W+:HIT_W];
        end
      end
      walk_pick = {HIT_W{1'b0}};
      for (i = 0; i < GROUPS; i = i + 1) begin
        group_win = 1'b1;
        for (k = 0; k < GROUPS; k = k + 1) begin
          if (k < i) begin
            group_win = group_win && !pair_below[k*GROUPS+i];
          end
          if (k > i) begin
            group_win = group_win && pair_below[i*GROUPS+k];
          end
        end
        if (group_win) begin
          walk_pick = walk_pick | group_min_q[(r*GROUPS+i)*HIT_W+:HIT_W];
        end
      end
      walk_min[r*HIT_W+:HIT_W] = walk_pick;
    end
  end

  // Tell a hit from the group flops alone, ahead of the reduction
  generate
    for (v = 0; v < ALB_WALK_N; v = v + 1) begin : gen_top
      for (j = 0; j < GROUPS; j = j + 1) begin : gen_none
        assign group_none[v*GROUPS+j] = group_min_q[(v*GROUPS+j)*HIT_W+ALB_RP_W];
      end
      assign walk_any[v] = !(&group_none[v*GROUPS+:GROUPS]);
    end
  endgenerate

  // Add the allocation and the context line that the slots do not hold yet
  // The two allocations are merged first, off the reduction, so it meets a single compare.
  always @(*) begin
    rec_hit_walks  = {ALB_WALK_N{1'b0}};
    rec_hit_points = {(ALB_WALK_N * ALB_RP_W) {1'b0}};
    for (w = 0; w < ALB_WALK_N; w = w + 1) begin
      side_best = HIT_NONE;
      if (early_hit_q && (early_walk_q == w[ALB_WALK_W-1:0])) begin
        side_best = {1'b0, early_point_q};
      end
      if (last_hit && (last_walk_q == w[ALB_WALK_W-1:0]) &&
          ({1'b0, last_point_q} < side_best)) begin
        side_best = {1'b0, last_point_q};
      end
      walk_best = (walk_min[w*HIT_W+:HIT_W] <= side_best) ? walk_min[w*HIT_W+:ALB_RP_W] :
                                                             side_best[ALB_RP_W-1:0];
      ctx_any = ctx_slot_hit_q[w] || (ctx_early_hit_q && (ctx_early_walk_q == w[ALB_WALK_W-1:0])) ||
                (ctx_hit && (ctx_walk_q == w[ALB_WALK_W-1:0]));
      if (ctx_any) begin
        walk_best = ALB_RP_CTX;
      end
      rec_hit_walks[w] = walk_any[w] || !side_best[ALB_RP_W] || ctx_any;
      rec_hit_points[w*ALB_RP_W+:ALB_RP_W] = walk_best;
    end
    rec_hit_walks = rec_hit_walks & ~spare_cmp_q;
  end
  assign rec_hit_line   = compare_line_q;
  assign rec_hit_counts = compare_counts_q;

  // Report the walks that hold pooled slots
  always @(*) begin
    rec_holds = {ALB_WALK_N{1'b0}};
    for (s = ALB_WALK_N; s < SLOT_N; s = s + 1) begin
      if (slot_valid[s]) begin
        rec_holds[slot_walk[s]] = 1'b1;
      end
    end
  end

  // Register the walks of each answer, which leave the victim order's update off the answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_walks_q <= {ALB_WALK_N{1'b0}};
    end else begin
      hit_walks_q <= rec_hit_walks;
    end
  end

  // Move a walk behind every other at its start and when a snoop or an AtomicCompare hits it
  // A walk whose own lines are rewritten without end then keeps no place ahead of a walk that no
  // rewrite touches, while the pool keeps a walk's earlier lines across such a replay. Walks
  // that move together are ordered by index.
  assign start_onehot = rec_ctx_valid ? ({{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << rec_ctx_walk) :
                                        {ALB_WALK_N{1'b0}};
  assign order_move = hit_walks_q | start_onehot;
  generate
    for (v = 0; v < ALB_WALK_N; v = v + 1) begin : gen_upto
      localparam [ALB_WALK_N-1:0] UPTO = {ALB_WALK_N{1'b1}} >> (ALB_WALK_N - 1 - v);
      assign order_upto[v*ALB_WALK_N+:ALB_WALK_N] = UPTO;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_behind <= {(ALB_WALK_N * ALB_WALK_N) {1'b0}};
    end else begin
      for (w = 0; w < ALB_WALK_N; w = w + 1) begin
        if (order_move[w]) begin
          order_behind[w*ALB_WALK_N+:ALB_WALK_N] <=
              order_move & ~order_upto[w*ALB_WALK_N+:ALB_WALK_N];
        end else begin
          order_behind[w*ALB_WALK_N+:ALB_WALK_N] <=
              order_behind[w*ALB_WALK_N+:ALB_WALK_N] | order_move;
        end
      end
    end
  end

  // Find the first walk in flight in the order and the last walk that holds pooled slots
  assign order_holders = rec_holds & rec_busy;
  generate
    for (v = 0; v < ALB_WALK_N; v = v + 1) begin : gen_order
      localparam [ALB_WALK_N-1:0] SELF = {{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << v;
      assign order_first[v] = rec_busy[v] &&
          ((order_behind[v*ALB_WALK_N+:ALB_WALK_N] | ~rec_busy | SELF) == {ALB_WALK_N{1'b1}});
      assign order_last[v] = order_holders[v] &&
          ((order_behind[v*ALB_WALK_N+:ALB_WALK_N] & order_holders) == {ALB_WALK_N{1'b0}});
    end
  endgenerate

  // Pick the victim a cycle ahead, the first walk in the order only when it holds every slot
  // A walk that has ended still holds its slots for two cycles, and the pick passes it over, so
  // when the first walk is the only other holder no victim is chosen and those slots free. The
  // first walk can hold the whole pool only at the reduced size, where it then replays itself
  // rather than wait for a slot that no other walk can free. A full pool gets no new holder
  // before a release, so the first walk still holds it all in the next cycle.
  assign first_alone = pool_empty && ((rec_holds & order_first) != {ALB_WALK_N{1'b0}}) &&
                       ((rec_holds & ~order_first) == {ALB_WALK_N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_pick_q  <= {ALB_WALK_N{1'b0}};
      victim_first_q <= 1'b0;
    end else begin
      victim_pick_q  <= first_alone ? order_first : (order_last & ~order_first);
      victim_first_q <= first_alone;
    end
  end

  // Drop the pick when its place in the order has changed since
  assign rec_victim = !(rec_need && pool_empty) ? {ALB_WALK_N{1'b0}} :
                      victim_first_q ? (victim_pick_q & order_first) :
                                       (victim_pick_q & ~order_first);

endmodule
