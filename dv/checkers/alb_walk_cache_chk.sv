// Walk-cache checker

module alb_walk_cache_chk #(
    parameter int WC_N = 256,
    parameter int WC_W = 8,
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int PART_W = 3,
    parameter int LEVEL_W = 3,
    parameter int TAG_W = 175,
    parameter int SET_W = 2,
    parameter int WAY_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic we_wc_lk_valid,
    input logic [WALK_W-1:0] we_wc_lk_walk,
    input logic wc_we_lk_valid,
    input logic [WALK_W-1:0] wc_we_lk_walk,
    input logic wc_we_lk_hit,
    input logic we_wc_fill_valid,
    input logic [WALK_W-1:0] we_wc_fill_walk,
    input logic [PART_W-1:0] we_wc_fill_part,
    input logic [LEVEL_W-1:0] we_wc_fill_level,
    input logic wc_we_fill_done,
    input logic [WALK_W-1:0] wc_we_fill_walk,
    input logic wc_we_fill_ok,
    input logic we_wc_rel_valid,
    input logic [WALK_W-1:0] we_wc_rel_walk,
    input logic [WALK_N-1:0] wc_we_replay,
    input logic wc_busy,
    input logic wc_fl1_valid,
    input logic [WC_N-1:0] wc_fill_match,
    input logic [WC_N-1:0] wc_lk_match,
    input logic [WC_N-1:0] wc_depth3,
    input logic wc_lk1_valid,
    input logic [WALK_W-1:0] wc_lk1_walk,
    input logic [WC_N-1:0] wc_lk_pin,
    input logic wc_fl_replace,
    input logic [WC_W-1:0] wc_fl_idx,
    input logic [WC_N-1:0] wc_valid,
    input logic [WC_N-1:0] wc_parent_v,
    input logic [WC_N-1:0] wc_gt_v,
    input logic [WC_N*WC_W-1:0] wc_parent,
    input logic [WC_N*WC_W-1:0] wc_gt,
    input logic [WC_N-1:0] wc_kill,
    input logic [WC_N*WALK_N-1:0] wc_pins,
    input logic [WC_N*TAG_W-1:0] wc_tag
);

  localparam int PART_SIZE = WC_N >> PART_W;
  localparam logic [LEVEL_W-1:0] LEVEL_3 = 3'd3;
  localparam logic [LEVEL_W-1:0] LEVEL_2 = 3'd2;
  localparam logic [LEVEL_W-1:0] LEVEL_1 = 3'd1;
  localparam logic [LEVEL_W-1:0] LEVEL_0 = 3'd0;

  logic [WALK_N-1:0] chk_replay_src;
  logic [WALK_N-1:0] chk_replay_src_q;
  logic chk_links_ok;
  logic chk_lk_unique;
  logic chk_fill_level_ok;
  logic chk_set_ok;

  // Every valid entry sits in the set that its own prefix maps to, which lets a fill look for an
  // identical entry in that set only
  always_comb begin
    chk_set_ok = 1'b1;
    for (int e = 0; e < WC_N; e++) begin
      int shift;
      logic [TAG_W-1:0] tag;
      tag = wc_tag[e*TAG_W+:TAG_W];
      case (e / PART_SIZE)
        0: shift = 36;
        1: shift = 27;
        2: shift = 18;
        3: shift = 9;
        4: shift = wc_depth3[e] ? 36 : 27;
        5: shift = 18;
        6: shift = 9;
        default: shift = 0;
      endcase
      if (wc_valid[e] && (((tag >> shift) & ((1 << SET_W) - 1)) != ((e >> WAY_W) & ((1 << SET_W) - 1))))
        chk_set_ok = 1'b0;
    end
  end

  a_set_of_tag :
  assert property (@(posedge clk) disable iff (!rst_n) chk_set_ok)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Walks that held a pin on a dying entry
  always_comb begin
    chk_replay_src = '0;
    for (int e = 0; e < WC_N; e++) begin
      if (wc_kill[e]) begin
        chk_replay_src |= wc_pins[e*WALK_N+:WALK_N];
        if (wc_lk_pin[e]) chk_replay_src[wc_lk1_walk] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_replay_src_q <= '0;
    else chk_replay_src_q <= chk_replay_src;
  end

  // Every valid entry has its linked entries present
  always_comb begin
    chk_links_ok = 1'b1;
    for (int e = 0; e < WC_N; e++) begin
      if (wc_valid[e] && wc_parent_v[e] && !wc_valid[wc_parent[e*WC_W+:WC_W]]) chk_links_ok = 1'b0;
      if (wc_valid[e] && wc_gt_v[e] && !wc_valid[wc_gt[e*WC_W+:WC_W]]) chk_links_ok = 1'b0;
    end
  end

  // At most one lookup match per partition and depth
  always_comb begin
    chk_lk_unique = 1'b1;
    for (int p = 0; p < (WC_N / PART_SIZE); p++) begin
      if (!$onehot0(wc_lk_match[p*PART_SIZE+:PART_SIZE] & wc_depth3[p*PART_SIZE+:PART_SIZE]))
        chk_lk_unique = 1'b0;
      if (!$onehot0(wc_lk_match[p*PART_SIZE+:PART_SIZE] & ~wc_depth3[p*PART_SIZE+:PART_SIZE]))
        chk_lk_unique = 1'b0;
    end
  end

  // Fill level agrees with the partition
  always_comb begin
    case (we_wc_fill_part)
      3'd0: chk_fill_level_ok = (we_wc_fill_level == LEVEL_3);
      3'd1: chk_fill_level_ok = (we_wc_fill_level == LEVEL_2);
      3'd2: chk_fill_level_ok = (we_wc_fill_level == LEVEL_1);
      3'd3: chk_fill_level_ok = (we_wc_fill_level == LEVEL_0);
      3'd4: chk_fill_level_ok = (we_wc_fill_level == LEVEL_3) || (we_wc_fill_level == LEVEL_2);
      3'd5: chk_fill_level_ok = (we_wc_fill_level == LEVEL_1);
      3'd6: chk_fill_level_ok = (we_wc_fill_level == LEVEL_0);
      default: chk_fill_level_ok = 1'b1;
    endcase
  end

  // Lookup answer two cycles after the request
  a_lk_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_wc_lk_valid |-> ##2 (wc_we_lk_valid && (wc_we_lk_walk == $past(
      we_wc_lk_walk, 2
  ))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_lk_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) wc_we_lk_valid |-> $past(we_wc_lk_valid, 2))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Fill answer two cycles after the request
  a_fill_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_wc_fill_valid |-> ##2 (wc_we_fill_done && (wc_we_fill_walk == $past(
      we_wc_fill_walk, 2
  ))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_fill_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) wc_we_fill_done |-> $past(
      we_wc_fill_valid, 2
  ))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_fill_ok_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) wc_we_fill_ok |-> wc_we_fill_done)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_lk_hit_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wc_we_lk_hit |-> wc_we_lk_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // No two valid entries of a set share a tag
  a_fill_unique :
  assert property (@(posedge clk) disable iff (!rst_n) wc_fl1_valid |-> $onehot0(wc_fill_match))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_lk_unique :
  assert property (@(posedge clk) disable iff (!rst_n) wc_lk1_valid |-> chk_lk_unique)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A pinned entry is never replaced
  a_no_pinned_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    wc_fl_replace |-> ((wc_pins[wc_fl_idx*WALK_N+:WALK_N] == '0) && !wc_lk_pin[wc_fl_idx]))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The path of every valid entry is present once the cascade is over
  a_links :
  assert property (@(posedge clk) disable iff (!rst_n) !wc_busy |-> chk_links_ok)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A replay pulse names only walks that pinned an invalidated entry
  a_replay_source :
  assert property (@(posedge clk) disable iff (!rst_n) (wc_we_replay & ~chk_replay_src_q) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The walk engine gives a level that fits the partition
  a_fill_level :
  assert property (@(posedge clk) disable iff (!rst_n) we_wc_fill_valid |-> chk_fill_level_ok)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Cover the cascade and a replay
  c_cascade :
  cover property (@(posedge clk) disable iff (!rst_n) wc_busy ##1 wc_busy ##1 wc_busy);
  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) wc_we_replay != '0);
  c_release_replay :
  cover property (@(posedge clk) disable iff (!rst_n) (wc_we_replay != '0) ##[1:8] we_wc_rel_valid);
  c_dropped_fill :
  cover property (@(posedge clk) disable iff (!rst_n) wc_we_fill_done && !wc_we_fill_ok);


  // Depth of each invalidated entry below the entry that started its cascade
  logic [WC_N-1:0] kill_q;
  logic [1:0] kill_depth[WC_N];
  logic [1:0] kill_depth_q[WC_N];
  logic cascade_depth3;

  always_comb begin
    cascade_depth3 = 1'b0;
    for (int e = 0; e < WC_N; e++) begin
      logic [WC_W-1:0] up;
      kill_depth[e] = 2'd1;
      up = wc_parent[e*WC_W+:WC_W];
      if (wc_parent_v[e] && kill_q[up] && kill_depth_q[up] >= kill_depth[e]) begin
        kill_depth[e] = (kill_depth_q[up] == 2'd3) ? 2'd3 : kill_depth_q[up] + 2'd1;
      end
      up = wc_gt[e*WC_W+:WC_W];
      if (wc_gt_v[e] && kill_q[up] && kill_depth_q[up] >= kill_depth[e]) begin
        kill_depth[e] = (kill_depth_q[up] == 2'd3) ? 2'd3 : kill_depth_q[up] + 2'd1;
      end
      if (wc_kill[e] && kill_depth[e] == 2'd3) cascade_depth3 = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= '0;
      for (int e = 0; e < WC_N; e++) kill_depth_q[e] <= 2'd0;
    end else begin
      kill_q <= wc_kill;
      for (int e = 0; e < WC_N; e++) kill_depth_q[e] <= kill_depth[e];
    end
  end

  // A cascade that reaches the grandchild of the first invalidated entry
  c_cascade_depth3 :
  cover property (@(posedge clk) disable iff (!rst_n) cascade_depth3);

endmodule
