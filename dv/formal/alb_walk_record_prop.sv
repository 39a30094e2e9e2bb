// Record of consumed lines proof properties

module alb_walk_record_prop #(
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int LINE_W = 50,
    parameter int RP_W = 3,
    parameter logic [RP_W-1:0] RP_CTX = '0,
    parameter int RC_W = 2,
    parameter int POOL_N = 2,
    parameter int GROUP_N = 1
) (
    input logic clk,
    input logic rst_n,
    input logic rec_ctx_valid,
    input logic [WALK_W-1:0] rec_ctx_walk,
    input logic [LINE_W-1:0] rec_ctx_line,
    input logic rec_alloc_valid,
    input logic [WALK_W-1:0] rec_alloc_walk,
    input logic [LINE_W-1:0] rec_alloc_line,
    input logic [RP_W-1:0] rec_alloc_point,
    input logic rec_alloc_ready,
    input logic [WALK_N-1:0] rec_busy,
    input logic rec_need,
    input logic [WALK_N-1:0] rec_victim,
    input logic [WALK_N-1:0] rec_free_walks,
    input logic [WALK_N*RP_W-1:0] rec_free_points,
    input logic [WALK_N*RC_W-1:0] rec_walk_counts,
    input logic rec_snoop_valid,
    input logic [LINE_W-1:0] rec_snoop_line,
    input logic [WALK_N-1:0] rec_hit_walks,
    input logic [WALK_N*RP_W-1:0] rec_hit_points,
    input logic [WALK_N*RC_W-1:0] rec_hit_counts,
    input logic [LINE_W-1:0] rec_hit_line,
    input logic [WALK_N-1:0] rec_holds,
    input logic [POOL_N+WALK_N-1:0] slot_valid,
    input logic [WALK_W-1:0] slot_walk[POOL_N+WALK_N],
    input logic [RP_W-1:0] slot_point[POOL_N+WALK_N],
    input logic [POOL_N*GROUP_N-1:0] pool_ahead
);

  localparam int POINT_N = 1 << RP_W;

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  // Record a table line at a point after the context, as the walk engine does
  always @(*) begin
    if (rec_alloc_valid) assume (rec_alloc_point != RP_CTX);
  end

  // Step each walk's restart count at each of its releases, as the walks do
  logic [WALK_N*RC_W-1:0] f_counts_q;
  logic [WALK_N-1:0] f_frees_q;

  always @(posedge clk) begin
    f_counts_q <= rec_walk_counts;
    f_frees_q <= rec_free_walks;
  end

  always @(*) begin
    if (!f_init_q && rst_n) begin
      for (int w = 0; w < WALK_N; w++) begin
        assume (rec_walk_counts[w*RC_W+:RC_W] == f_counts_q[w*RC_W+:RC_W] + f_frees_q[w]);
      end
    end
  end

  // Track one walk and one line, whichever they are
  logic [WALK_W-1:0] f_walk_q;
  logic [LINE_W-1:0] f_line_q;

  always @(posedge clk) begin
    f_walk_q <= f_walk_q;
    f_line_q <= f_line_q;
  end

  logic f_take;
  logic f_start;
  logic f_free;
  logic [RP_W-1:0] f_free_point;
  logic [RP_W-1:0] f_hit_point;

  assign f_take = rec_alloc_valid && rec_alloc_ready && rec_alloc_walk == f_walk_q;
  assign f_start = rec_ctx_valid && rec_ctx_walk == f_walk_q;
  assign f_free = rec_free_walks[f_walk_q];
  assign f_free_point = rec_free_points[f_walk_q*RP_W+:RP_W];
  assign f_hit_point = rec_hit_points[f_walk_q*RP_W+:RP_W];

  // Keep, for every point, whether the walk holds the line there (f_live_q), and whether it held
  // the line there within the last two cycles (f_held_q). Do the same for any pooled line.
  logic [POINT_N-1:0] f_live_q;
  logic [POINT_N-1:0] f_pool_q;
  logic [POINT_N-1:0] f_pool_live_q;
  logic [POINT_N-1:0] f_held_q;
  logic [POINT_N-1:0] f_pool_held_q;
  logic [2*POINT_N-1:0] f_age_q;
  logic [2*POINT_N-1:0] f_pool_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_live_q <= '0;
      f_pool_live_q <= '0;
      f_held_q <= '0;
      f_pool_held_q <= '0;
      f_age_q <= '0;
      f_pool_age_q <= '0;
    end else begin
      for (int p = 0; p < POINT_N; p++) begin
        logic drop;
        logic ctx_drop;
        logic add;
        logic ctx_add;
        logic pool_add;
        drop = f_free && f_free_point <= p;
        ctx_drop = p == RP_CTX && f_start && rec_ctx_line != f_line_q;
        add = f_take && rec_alloc_point == p && rec_alloc_line == f_line_q;
        ctx_add = p == RP_CTX && f_start && rec_ctx_line == f_line_q;
        pool_add = f_take && rec_alloc_point == p;

        // Release at and after the point, and replace the context line of a new start
        f_live_q[p] <= (f_live_q[p] && !drop && !ctx_drop) || (add && !drop) || ctx_add;
        f_pool_live_q[p] <= (f_pool_live_q[p] && !drop) || (pool_add && !drop);

        // Forget a line two cycles after its release
        if (add || ctx_add) begin
          f_held_q[p] <= 1'b1;
          f_age_q[2*p+:2] <= {1'b0, add && drop};
        end else if (f_held_q[p] && (f_age_q[2*p+:2] != 2'd0 || drop || ctx_drop)) begin
          f_held_q[p] <= f_age_q[2*p+:2] != 2'd2;
          f_age_q[2*p+:2] <= f_age_q[2*p+:2] + 2'd1;
        end
        if (pool_add) begin
          f_pool_held_q[p] <= 1'b1;
          f_pool_age_q[2*p+:2] <= {1'b0, drop};
        end else if (f_pool_held_q[p] && (f_pool_age_q[2*p+:2] != 2'd0 || drop)) begin
          f_pool_held_q[p] <= f_pool_age_q[2*p+:2] != 2'd2;
          f_pool_age_q[2*p+:2] <= f_pool_age_q[2*p+:2] + 2'd1;
        end
      end
    end
  end

  // Delay the snoop to its answer, and the pooled lines to their slot write
  logic [1:0] f_snoop_q;
  logic [2*LINE_W-1:0] f_snoop_line_q;
  logic [2*RC_W-1:0] f_snoop_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_snoop_q <= '0;
      f_snoop_line_q <= '0;
      f_snoop_count_q <= '0;
      f_pool_q <= '0;
    end else begin
      f_snoop_q <= {f_snoop_q[0], rec_snoop_valid};
      f_snoop_line_q <= {f_snoop_line_q[LINE_W-1:0], rec_snoop_line};
      f_snoop_count_q <= {f_snoop_count_q[RC_W-1:0], rec_walk_counts[f_walk_q*RC_W+:RC_W]};
      f_pool_q <= f_pool_live_q;
    end
  end

  logic f_answer;
  logic f_any_live;
  logic f_below;

  assign f_answer = f_snoop_q[1] && f_snoop_line_q[2*LINE_W-1:LINE_W] == f_line_q;
  assign f_any_live = f_live_q != '0;

  always @(*) begin
    f_below = 1'b1;
    for (int p = 0; p < POINT_N; p++) begin
      if (f_live_q[p] && p < f_hit_point) f_below = 1'b0;
    end
  end

  // Replay a walk that holds the snooped line, from its earliest point or before
  a_replay :
  assert property (@(posedge clk) !rst_n || !f_answer || !f_any_live ||
      (rec_hit_walks[f_walk_q] && rec_hit_line == f_line_q && f_below));

  // Replay a walk only for a line that it held within two cycles, and from a point where it held
  // that line
  a_replay_held :
  assert property (@(posedge clk) !rst_n || !rec_hit_walks[f_walk_q] || rec_hit_line != f_line_q ||
      f_held_q[f_hit_point]);

  // Carry with each answer the restart count that the walk had when the snoop arrived
  a_hit_count :
  assert property (@(posedge clk) !rst_n || !f_snoop_q[1] ||
      rec_hit_counts[f_walk_q*RC_W+:RC_W] == f_snoop_count_q[2*RC_W-1:RC_W]);

  // Name a pooled line that the walk still holds at that point when it has not restarted since
  a_hit_fresh :
  assert property (@(posedge clk) !rst_n || !rec_hit_walks[f_walk_q] || rec_hit_line != f_line_q ||
      f_hit_point == RP_CTX ||
      rec_hit_counts[f_walk_q*RC_W+:RC_W] != rec_walk_counts[f_walk_q*RC_W+:RC_W] ||
      f_live_q[f_hit_point]);

  // Keep the walk moved last to the back of the victim order, by a start in the cycle before or
  // by an answer two cycles before, the higher index last among walks moved together
  logic [WALK_N-1:0] f_started_q;
  logic [WALK_N-1:0] f_hits_q;
  logic [WALK_W-1:0] f_last_q;
  logic [WALK_N-1:0] f_moves;
  logic [WALK_N-1:0] f_first;
  logic [WALK_N-1:0] f_holds_q;

  always @(*) begin
    f_moves = f_hits_q;
    if (rec_ctx_valid) f_moves[rec_ctx_walk] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_started_q <= '0;
      f_hits_q <= '0;
      f_last_q <= '0;
      f_holds_q <= '0;
    end else begin
      f_holds_q <= rec_holds;
      if (rec_ctx_valid) f_started_q[rec_ctx_walk] <= 1'b1;
      f_hits_q <= rec_hit_walks;
      for (int w = 0; w < WALK_N; w++) begin
        if (f_moves[w]) f_last_q <= WALK_W'(w);
      end
    end
  end

  // A walk is in flight only after its start, and starts only when it is not in flight
  always @(*) begin
    if (rst_n && !f_init_q) begin
      for (int w = 0; w < WALK_N; w++) begin
        if (rec_busy[w]) assume (f_started_q[w]);
      end
      if (rec_ctx_valid) assume (!rec_busy[rec_ctx_walk]);
    end
  end

  // Find the first walk in flight, which with two walks is the one not moved last when both are
  always @(*) begin
    f_first = rec_busy;
    if (rec_busy == '1) f_first[f_last_q] = 1'b0;
  end

  // Choose a victim only while a walk needs a slot, and the first walk in flight only when it
  // was the only walk holding pooled slots in the cycle before
  a_victim_need :
  assert property (@(posedge clk) !rst_n || rec_victim == '0 || rec_need);
  a_victim_first :
  assert property (@(posedge clk) !rst_n || (rec_victim & f_first) == '0 ||
      (f_holds_q & ~f_first) == '0);

  // Report exactly the walks that hold pooled slots, allowing for the two cycles of the release
  a_holds :
  assert property (@(posedge clk) !rst_n || f_pool_q == '0 || rec_holds[f_walk_q]);
  a_holds_held :
  assert property (@(posedge clk) !rst_n || !rec_holds[f_walk_q] || f_pool_held_q != '0);

  // Keep, for every two valid pooled slots of a group, whether the first comes after the second in
  // the same walk
  logic f_order_ok;

  always @(*) begin
    f_order_ok = 1'b1;
    for (int n = 0; n < POOL_N; n++) begin
      for (int m = 0; m < GROUP_N; m++) begin
        int k;
        k = (n / GROUP_N) * GROUP_N + m;
        if (k != n && slot_valid[WALK_N+n] && slot_valid[WALK_N+k] &&
            pool_ahead[n*GROUP_N+m] != (slot_walk[WALK_N+k] == slot_walk[WALK_N+n] &&
                                        slot_point[WALK_N+k] < slot_point[WALK_N+n]))
          f_order_ok = 1'b0;
      end
    end
  end

  a_order :
  assert property (@(posedge clk) !rst_n || f_order_ok);

endmodule

bind alb_walk_record alb_walk_record_prop #(
    .WALK_N(ALB_WALK_N),
    .WALK_W(ALB_WALK_W),
    .LINE_W(ALB_LINE_W),
    .RP_W(ALB_RP_W),
    .RP_CTX(ALB_RP_CTX),
    .RC_W(ALB_RC_W),
    .POOL_N(POOL_N),
    .GROUP_N(GROUP_N)
) u_prop (
    .clk            (clk),
    .rst_n          (rst_n),
    .rec_ctx_valid  (rec_ctx_valid),
    .rec_ctx_walk   (rec_ctx_walk),
    .rec_ctx_line   (rec_ctx_line),
    .rec_alloc_valid(rec_alloc_valid),
    .rec_alloc_walk (rec_alloc_walk),
    .rec_alloc_line (rec_alloc_line),
    .rec_alloc_point(rec_alloc_point),
    .rec_alloc_ready(rec_alloc_ready),
    .rec_busy       (rec_busy),
    .rec_need       (rec_need),
    .rec_victim     (rec_victim),
    .rec_free_walks (rec_free_walks),
    .rec_free_points(rec_free_points),
    .rec_walk_counts(rec_walk_counts),
    .rec_snoop_valid(rec_snoop_valid),
    .rec_snoop_line (rec_snoop_line),
    .rec_hit_walks  (rec_hit_walks),
    .rec_hit_points (rec_hit_points),
    .rec_hit_counts (rec_hit_counts),
    .rec_hit_line   (rec_hit_line),
    .rec_holds      (rec_holds),
    .slot_valid     (slot_valid),
    .slot_walk      (slot_walk),
    .slot_point     (slot_point),
    .pool_ahead     (pool_ahead)
);
