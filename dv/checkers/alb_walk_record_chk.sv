// Record of consumed lines checker

module alb_walk_record_chk #(
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int LINE_W = 50,
    parameter int RP_W = 3,
    parameter logic [RP_W-1:0] RP_CTX = '0,
    parameter int RC_W = 2,
    parameter int POOL_N = 256,
    parameter int GROUPS = 8,
    parameter int GROUP_N = 32,
    parameter int REC_MAX = 320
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
    input logic rec_amo_valid,
    input logic [LINE_W-1:0] rec_amo_line,
    input logic [WALK_N-1:0] rec_amo_spare,
    input logic [WALK_N-1:0] rec_hit_walks,
    input logic [WALK_N*RP_W-1:0] rec_hit_points,
    input logic [WALK_N*RC_W-1:0] rec_hit_counts,
    input logic [LINE_W-1:0] rec_hit_line,
    input logic [WALK_N-1:0] rec_holds,
    input logic [POOL_N+WALK_N-1:0] slot_valid,
    input logic [WALK_W-1:0] slot_walk[POOL_N+WALK_N],
    input logic [POOL_N*WALK_N-1:0] pool_walk_onehot,
    input logic [RP_W-1:0] slot_point[POOL_N+WALK_N],
    input logic [POOL_N*GROUP_N-1:0] pool_ahead
);

  // Records of the lines consumed by the walks, each with its walk and point. A record is live
  // until its walk releases it at or below its point, or a new start replaces its context line,
  // and it is held for two more cycles, which is how long the unit may still report it.
  logic [REC_MAX-1:0] rec_used;
  logic [REC_MAX-1:0] rec_live;
  logic [REC_MAX-1:0] rec_pool;
  logic [1:0] rec_age[REC_MAX];
  logic [WALK_W-1:0] rec_walk[REC_MAX];
  logic [LINE_W-1:0] rec_line[REC_MAX];
  logic [RP_W-1:0] rec_point[REC_MAX];
  logic rec_full;

  // Carry the snoop to its answer, and the pooled records to their slot write
  logic [1:0] snoop_q;
  logic [LINE_W-1:0] snoop_line_q[2];
  logic [WALK_N-1:0] pool_live_q;
  logic [WALK_N-1:0] spare_q[2];

  // Results of the checks, taken at each edge from the values before it
  logic [WALK_N-1:0] bad_replay_q;
  logic [WALK_N-1:0] bad_held_q;
  logic [WALK_N-1:0] bad_holds_q;
  logic [WALK_N-1:0] bad_holds_held_q;
  logic [WALK_N-1:0] bad_fresh_q;
  logic [WALK_N-1:0] bad_count_q;
  logic [WALK_N-1:0] bad_step_q;
  logic bad_line_q;

  // Carry the restart counts of the snoop to its answer
  logic [WALK_N*RC_W-1:0] counts_q[2];
  logic [WALK_N-1:0] free_walks_q;

  // Order of the walks by start, and by start or snoop hit, as stamps of cycle and walk
  // A hit moves a walk in the victim order two cycles after its answer, as in the unit, and a
  // walk counts as hit since its start from its answer on.
  longint unsigned cycle_q;
  longint unsigned start_stamp[WALK_N];
  longint unsigned order_stamp[WALK_N];
  logic [WALK_N-1:0] hit_since_start;
  logic [WALK_N-1:0] hits_q;
  logic [WALK_N-1:0] pool_held_q;
  logic [WALK_N-1:0] pool_full_q;
  logic [WALK_N-1:0] bad_victim_first_q;
  logic [WALK_N-1:0] bad_victim_oldest_q;
  logic [WALK_N-1:0] bad_victim_held_q;
  logic bad_victim_need_q;

  function automatic logic released(input logic [WALK_W-1:0] walk, input logic [RP_W-1:0] point);
    released = rec_free_walks[walk] && rec_free_points[walk*RP_W+:RP_W] <= point;
  endfunction

  // Check and update the records in one pass, so that the model costs one loop a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_used <= '0;
      rec_live <= '0;
      rec_pool <= '0;
      rec_full <= 1'b0;
      snoop_q <= '0;
      spare_q[0] <= '0;
      spare_q[1] <= '0;
      pool_live_q <= '0;
      bad_replay_q <= '0;
      bad_held_q <= '0;
      bad_holds_q <= '0;
      bad_holds_held_q <= '0;
      bad_fresh_q <= '0;
      bad_count_q <= '0;
      bad_step_q <= '0;
      bad_line_q <= 1'b0;
      counts_q[0] <= '0;
      counts_q[1] <= '0;
      free_walks_q <= '0;
      cycle_q <= 0;
      for (int w = 0; w < WALK_N; w++) begin
        start_stamp[w] <= 0;
        order_stamp[w] <= 0;
      end
      hit_since_start <= '0;
      hits_q <= '0;
      pool_held_q <= '0;
      pool_full_q <= '0;
      bad_victim_first_q <= '0;
      bad_victim_oldest_q <= '0;
      bad_victim_held_q <= '0;
      bad_victim_need_q <= 1'b0;
    end else begin
      logic take;
      int free_slot[2];
      int slot;
      logic [WALK_N-1:0] pool_live;
      logic [WALK_N-1:0] pool_held;
      logic [WALK_N-1:0] line_live;
      logic [RP_W-1:0] line_first[WALK_N];
      logic [(1<<RP_W)-1:0] line_held[WALK_N];
      logic [(1<<RP_W)-1:0] line_at[WALK_N];
      int pool_count[WALK_N];

      take = rec_alloc_valid && rec_alloc_ready;
      free_slot[0] = -1;
      free_slot[1] = -1;
      pool_live = '0;
      pool_held = '0;
      line_live = '0;
      for (int w = 0; w < WALK_N; w++) begin
        line_first[w] = '1;
        line_held[w] = '0;
        line_at[w] = '0;
        pool_count[w] = 0;
      end

      // Find two free records, the walks holding pooled lines and the holders of the snooped
      // line, and age the records that a release or a new start ends
      for (int r = REC_MAX - 1; r >= 0; r--) begin
        if (!rec_used[r]) begin
          free_slot[1] = free_slot[0];
          free_slot[0] = r;
        end else begin
          if (rec_pool[r]) begin
            pool_held[rec_walk[r]] = 1'b1;
            pool_count[rec_walk[r]]++;
            if (rec_live[r]) pool_live[rec_walk[r]] = 1'b1;
          end
          if (rec_line[r] == rec_hit_line) begin
            line_held[rec_walk[r]][rec_point[r]] = 1'b1;
            if (rec_live[r]) begin
              line_live[rec_walk[r]] = 1'b1;
              line_at[rec_walk[r]][rec_point[r]] = 1'b1;
              if (rec_point[r] < line_first[rec_walk[r]]) line_first[rec_walk[r]] = rec_point[r];
            end
          end
          if (!rec_live[r] || released(rec_walk[r], rec_point[r]) ||
              (!rec_pool[r] && rec_ctx_valid && rec_ctx_walk == rec_walk[r])) begin
            rec_live[r] <= 1'b0;
            rec_age[r] <= rec_age[r] + 2'd1;
            if (rec_age[r] == 2'd2) rec_used[r] <= 1'b0;
          end
        end
      end

      // Check the answer and the holders of this cycle
      bad_line_q <= snoop_q[1] && rec_hit_line != snoop_line_q[1];
      for (int w = 0; w < WALK_N; w++) begin
        logic [RP_W-1:0] point;
        point = rec_hit_points[w*RP_W+:RP_W];
        if (spare_q[1][w])
          bad_replay_q[w] <= rec_hit_walks[w];
        else
          bad_replay_q[w] <= snoop_q[1] && line_live[w] && !(rec_hit_walks[w] && point <= line_first[w]);
        bad_held_q[w] <= rec_hit_walks[w] && !line_held[w][point];
        bad_holds_q[w] <= pool_live_q[w] && !rec_holds[w];
        bad_holds_held_q[w] <= rec_holds[w] && !pool_held[w];
        bad_fresh_q[w] <= rec_hit_walks[w] && point != RP_CTX &&
                          rec_hit_counts[w*RC_W+:RC_W] == rec_walk_counts[w*RC_W+:RC_W] &&
                          !line_at[w][point];
        bad_count_q[w] <= snoop_q[1] && rec_hit_counts[w*RC_W+:RC_W] != counts_q[1][w*RC_W+:RC_W];
        bad_step_q[w] <= counts_q[0][w*RC_W+:RC_W] + free_walks_q[w] != rec_walk_counts[w*RC_W+:RC_W];
      end
      counts_q[1] <= counts_q[0];
      counts_q[0] <= rec_walk_counts;

      // Check the victim against the first walk in flight by start and by victim order
      begin
        int first_start;
        int first_order;
        first_start = -1;
        first_order = -1;
        for (int w = 0; w < WALK_N; w++) begin
          if (rec_busy[w]) begin
            if (first_start < 0 || start_stamp[w] < start_stamp[first_start]) first_start = w;
            if (first_order < 0 || order_stamp[w] < order_stamp[first_order]) first_order = w;
          end
        end
        for (int w = 0; w < WALK_N; w++) begin
          bad_victim_first_q[w] <= rec_victim[w] && w == first_order && !pool_full_q[w];
          bad_victim_oldest_q[w] <= rec_victim[w] && w == first_start && !hit_since_start[w] &&
                                    !pool_full_q[w];
          bad_victim_held_q[w] <= rec_victim[w] && !(pool_held[w] || pool_held_q[w]);
        end
        bad_victim_need_q <= rec_victim != '0 && !rec_need;
      end

      // Move the walks started and the walks hit two cycles ago behind every other
      cycle_q <= cycle_q + 1;
      hits_q <= rec_hit_walks;
      pool_held_q <= pool_held;
      for (int w = 0; w < WALK_N; w++) pool_full_q[w] <= pool_count[w] >= POOL_N;
      for (int w = 0; w < WALK_N; w++) begin
        if (rec_ctx_valid && rec_ctx_walk == w) begin
          start_stamp[w] <= (cycle_q + 1) * WALK_N + w;
          order_stamp[w] <= (cycle_q + 1) * WALK_N + w;
          hit_since_start[w] <= 1'b0;
        end else begin
          if (hits_q[w]) order_stamp[w] <= (cycle_q + 1) * WALK_N + w;
          if (rec_hit_walks[w]) hit_since_start[w] <= 1'b1;
        end
      end
      free_walks_q <= rec_free_walks;
      pool_live_q <= pool_live;
      snoop_q <= {snoop_q[0], rec_snoop_valid || rec_amo_valid};
      snoop_line_q[1] <= snoop_line_q[0];
      snoop_line_q[0] <= rec_snoop_valid ? rec_snoop_line : rec_amo_line;
      spare_q[1] <= spare_q[0];
      spare_q[0] <= rec_amo_valid ? rec_amo_spare : '0;

      // Add the line of a start and the line of an allocation
      slot = rec_ctx_valid ? free_slot[1] : free_slot[0];
      if (rec_ctx_valid && free_slot[0] >= 0) begin
        rec_used[free_slot[0]] <= 1'b1;
        rec_pool[free_slot[0]] <= 1'b0;
        rec_live[free_slot[0]] <= 1'b1;
        rec_age[free_slot[0]] <= 2'd0;
        rec_walk[free_slot[0]] <= rec_ctx_walk;
        rec_line[free_slot[0]] <= rec_ctx_line;
        rec_point[free_slot[0]] <= RP_CTX;
      end
      if (take && slot >= 0) begin
        rec_used[slot] <= 1'b1;
        rec_pool[slot] <= 1'b1;
        rec_live[slot] <= !released(rec_alloc_walk, rec_alloc_point);
        rec_age[slot] <= {1'b0, released(rec_alloc_walk, rec_alloc_point)};
        rec_walk[slot] <= rec_alloc_walk;
        rec_line[slot] <= rec_alloc_line;
        rec_point[slot] <= rec_alloc_point;
      end
      if ((rec_ctx_valid && free_slot[0] < 0) || (take && slot < 0)) rec_full <= 1'b1;
    end
  end

  // Each check fails in the cycle after the one that it names
  a_rec_room :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_full)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_hit_line :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_line_q)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Take an AtomicCompare's line only in a cycle without a snoop line
  a_amo_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_snoop_valid && rec_amo_valid))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  for (genvar w = 0; w < WALK_N; w++) begin : g_walk
    // Replay a walk that holds the snooped line, from its earliest point or before
    a_replay :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_replay_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Replay a walk only for a line that it held within two cycles, from a point where it held it
    a_replay_held :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_held_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Report the walks that hold pooled slots
    a_holds :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_holds_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
    a_holds_held :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_holds_held_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Carry with each answer the restart count that the walk had when the snoop arrived
    a_hit_count :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_count_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Name a pooled line that the walk still holds at that point when it has not restarted since
    a_hit_fresh :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_fresh_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // Choose a victim only for a slot that a walk needs, among the walks that held pooled slots
  a_victim_need :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_victim_need_q)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  for (genvar w = 0; w < WALK_N; w++) begin : g_victim
    a_victim_held :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_victim_held_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Never choose the oldest walk in flight unless a snoop has hit it since its start, or it
    // held a record for every pooled slot in the cycle before
    a_victim_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_victim_oldest_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end

    // Never choose the first walk in flight by the later of its start and its last snoop hit,
    // unless it held a record for every pooled slot in the cycle before
    a_victim_first :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_victim_first_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // Count every release, one step each
  for (genvar w = 0; w < WALK_N; w++) begin : g_count
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) !bad_step_q[w])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // Keep, for every two valid pooled slots of a group, whether the first comes after the second in
  // the same walk. One group is checked in each cycle, in turn, to bound the cost of the check.
  int order_group_q;
  logic bad_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) order_group_q <= 0;
    else order_group_q <= (order_group_q + 1) % GROUPS;
  end

  always_comb begin
    bad_order = 1'b0;
    for (int r = 0; r < GROUP_N; r++) begin
      for (int m = 0; m < GROUP_N; m++) begin
        int n;
        int k;
        n = order_group_q * GROUP_N + r;
        k = order_group_q * GROUP_N + m;
        if (k != n && n < POOL_N && k < POOL_N && slot_valid[WALK_N+n] && slot_valid[WALK_N+k] &&
            pool_ahead[n*GROUP_N+m] != (slot_walk[WALK_N+k] == slot_walk[WALK_N+n] &&
                                        slot_point[WALK_N+k] < slot_point[WALK_N+n]))
          bad_order = 1'b1;
      end
    end
  end

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_order)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Keep the walk decode of every valid pooled slot equal to its walk
  logic [POOL_N-1:0] bad_onehot;

  always_comb begin
    for (int p = 0; p < POOL_N; p++) begin
      bad_onehot[p] = slot_valid[WALK_N+p] &&
                      pool_walk_onehot[p*WALK_N+:WALK_N] != (WALK_N'(1) << slot_walk[WALK_N+p]);
    end
  end

  a_walk_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) bad_onehot == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

endmodule
