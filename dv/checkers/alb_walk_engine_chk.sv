// Walk engine checker

module alb_walk_engine_chk #(
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int SLOT_N = 256
) (
    input logic clk,
    input logic rst_n,
    input logic pb_we_start_valid,
    input logic [WALK_W-1:0] pb_we_start_walk,
    input logic pb_we_start_alone,
    input logic [WALK_N-1:0] we_pb_free,
    input logic pb_we_join_valid,
    input logic [WALK_W-1:0] pb_we_join_walk,
    input logic we_pb_join_ok,
    input logic we_pb_res_valid,
    input logic [WALK_W-1:0] we_pb_res_walk,
    input logic [3:0] we_pb_res_fault,
    input logic [43:0] we_pb_res_ppn,
    input logic [7:0] we_pb_res_perm,
    input logic we_lb_req_valid,
    input logic [55:0] we_lb_req_addr,
    input logic we_lb_req_keep,
    input logic lb_we_rsp_valid,
    input logic [WALK_W-1:0] lb_we_rsp_walk,
    input logic lb_we_beat_valid,
    input logic [WALK_N-1:0] lb_we_beat_walks,
    input logic wc_we_lk_valid,
    input logic [WALK_W-1:0] wc_we_lk_walk,
    input logic wc_we_fill_done,
    input logic [WALK_W-1:0] wc_we_fill_walk,
    input logic ax_we_amo_done,
    input logic [WALK_W-1:0] ax_we_amo_done_walk,
    input logic we_ax_amo_valid,
    input logic ax_we_amo_ready,
    input logic [WALK_W-1:0] we_ax_amo_walk,
    input logic [55:0] we_ax_amo_addr,
    input logic [WALK_N-1:0] amo_inv_spare,
    input logic sn_we_inv_valid,
    input logic [WALK_N-1:0] we_pb_open,
    input logic [WALK_N*4-1:0] wk_state_flat,
    input logic [WALK_N*2-1:0] wk_fill_count_flat,
    input logic [WALK_N-1:0] ev_rsp,
    input logic [WALK_N-1:0] chk_grant,
    input logic chk_fire,
    input logic chk_leaf,
    input logic chk_next,
    input logic chk_direct,
    input logic chk_issue,
    input logic chk_gpa_bad,
    input logic chk_lk,
    input logic chk_fast,
    input logic chk_spec,
    input logic chk_rewalk,
    input logic [3:0] chk_fault,
    input logic [55:0] chk_issue_addr,
    input logic chk_table_read,
    input logic [WALK_N-1:0] wk_s2lk_pend,
    input logic we_wc_lk_valid,
    input logic [WALK_W-1:0] we_wc_lk_walk,
    input logic [WALK_W-1:0] chk_idx,
    input logic rec_alloc_ready,
    input logic step_due,
    input logic lk_due,
    input logic chk_sub,
    input logic [WALK_W-1:0] we_lb_req_walk,
    input logic [SLOT_N-1:0] slot_valid,
    input logic [WALK_W-1:0] slot_walk[SLOT_N],
    input logic chk_hashed,
    input logic lb_we_line_valid,
    input logic [WALK_W-1:0] lb_we_line_walk,
    input logic [WALK_N*3-1:0] wk_mode_flat,
    input logic [WALK_N*2-1:0] wk_s2mode_flat,
    input logic [WALK_N-1:0] victim,
    input logic ax_we_amo_done_ok,
    input logic ax_we_amo_done_err,
    input logic [WALK_N-1:0] rec_hit_walks,
    input logic [WALK_N*7-1:0] rec_hit_points,
    input logic [WALK_N*56-1:0] wk_addr_flat,
    input logic we_cq_amo_new,
    input logic [WALK_W-1:0] we_cq_amo_new_walk,
    input logic [WALK_N-1:0] we_lb_leave,
    input logic [WALK_N-1:0] lb_we_wait_poison
);

  localparam logic [3:0] ST_FREE = 4'd0;
  localparam logic [3:0] ST_LK_WAIT = 4'd2;
  localparam logic [3:0] ST_LB_WAIT = 4'd4;
  localparam logic [3:0] ST_BEAT = 4'd5;
  localparam logic [3:0] ST_AMO_WAIT = 4'd9;
  localparam logic [3:0] ST_RESULT = 4'd10;
  localparam logic [2:0] S1_SV39 = 3'd1;
  localparam logic [2:0] S1_SV48 = 3'd2;
  localparam logic [2:0] S1_SV57 = 3'd3;
  localparam logic [2:0] S1_HASHED = 3'd4;
  localparam logic [1:0] S2_BARE = 2'd0;
  localparam logic [1:0] S2_SV39X4 = 2'd1;
  localparam logic [1:0] S2_SV48X4 = 2'd2;
  localparam logic [1:0] S2_SV57X4 = 2'd3;
  localparam logic [3:0] FAULT_HASH_CHAIN = 4'd5;

  logic [3:0] wk_state[WALK_N];
  logic [1:0] wk_fill_count[WALK_N];
  logic [2:0] wk_mode[WALK_N];
  logic [1:0] wk_s2mode[WALK_N];
  logic [55:0] wk_addr[WALK_N];

  // Unpack the per-walk fields
  always_comb begin
    for (int w = 0; w < WALK_N; w++) begin
      wk_state[w] = wk_state_flat[w*4+:4];
      wk_fill_count[w] = wk_fill_count_flat[w*2+:2];
      wk_mode[w] = wk_mode_flat[w*3+:3];
      wk_s2mode[w] = wk_s2mode_flat[w*2+:2];
      wk_addr[w] = wk_addr_flat[w*56+:56];
    end
  end

  logic [WALK_N-1:0] started;
  logic [WALK_N-1:0] answered;
  logic [WALK_N-1:0] closed;
  logic [WALK_N-1:0] free_q;
  logic [WALK_N-1:0] idle_q;
  logic [WALK_N-1:0] beat_ok;
  logic [WALK_N-1:0] slot_owner;
  logic [WALK_N-1:0] amo_out;
  logic [WALK_N-1:0] amo_left;

  // Track each walk from start to result to free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started  <= '0;
      answered <= '0;
      closed   <= '0;
      free_q   <= '1;
      idle_q   <= '1;
    end else begin
      free_q <= we_pb_free;
      for (int w = 0; w < WALK_N; w++) begin
        idle_q[w] <= (wk_state[w] == ST_FREE);
      end
      for (int w = 0; w < WALK_N; w++) begin
        if (pb_we_start_valid && pb_we_start_walk == w) begin
          started[w]  <= 1'b1;
          answered[w] <= 1'b0;
          closed[w]   <= 1'b0;
        end else begin
          if (we_pb_res_valid && we_pb_res_walk == w) answered[w] <= 1'b1;
          if (chk_fire && chk_grant[w] && chk_leaf && !chk_table_read) closed[w] <= 1'b1;
          if (we_pb_free[w] && !free_q[w]) started[w] <= 1'b0;
        end
      end
    end
  end

  // Start only a free context
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pb_we_start_valid |-> we_pb_free[pb_we_start_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // One result per started walk, and none after it
  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_pb_res_valid |-> started[we_pb_res_walk] && !answered[we_pb_res_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  generate
    for (genvar w = 0; w < WALK_N; w++) begin : gen_walk
      a_free_after_result :
      assert property (@(posedge clk) disable iff (!rst_n)
        (we_pb_free[w] && !free_q[w]) |-> answered[w] || !started[w])
      else begin
        alb_chk_pkg::note_failure();
        $error;
      end

      // Pooled and context slots go with their walk
      always_comb begin
        slot_owner[w] = 1'b0;
        for (int s = 0; s < SLOT_N; s++) begin
          if (slot_valid[s] && slot_walk[s] == w) slot_owner[w] = 1'b1;
        end
      end
      // The record releases slots one cycle after the walk ends
      a_free_no_slots :
      assert property (@(posedge clk) disable iff (!rst_n)
        (wk_state[w] == ST_FREE) && idle_q[w] |-> !slot_owner[w])
      else begin
        alb_chk_pkg::note_failure();
        $error;
      end

      // Beats only for walks waiting on one
      assign beat_ok[w] = !lb_we_beat_walks[w] || wk_state[w] == ST_BEAT ||
          (wk_state[w] == ST_LB_WAIT && ev_rsp[w]);
    end
  endgenerate

  // No join after the leaf check; the leaf of a guest table page leaves the walk open
  a_join_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_pb_join_ok |-> pb_we_join_valid && !closed[pb_we_join_walk] &&
        !(chk_fire && chk_grant[pb_we_join_walk] && chk_leaf && !chk_table_read))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Leave only the beat wait of a poisoned fill, and only for the context lookup
  generate
    for (genvar w = 0; w < WALK_N; w++) begin : g_leave
      a_leave_poisoned :
      assert property (@(posedge clk) disable iff (!rst_n)
        we_lb_leave[w] |-> (wk_state[w] == ST_BEAT) && lb_we_wait_poison[w] ##1
            (wk_state[w] == ST_RESULT))
      else begin
        alb_chk_pkg::note_failure();
        $error;
      end
    end
  endgenerate
  c_leave :
  cover property (@(posedge clk) disable iff (!rst_n) we_lb_leave != '0);

  // Answers only for walks waiting on them
  a_lb_rsp_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_we_rsp_valid |-> wk_state[lb_we_rsp_walk] == ST_LB_WAIT)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_lb_beat_wait :
  assert property (@(posedge clk) disable iff (!rst_n) lb_we_beat_valid |-> &beat_ok)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_wc_lk_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    wc_we_lk_valid |-> wk_state[wc_we_lk_walk] == ST_LK_WAIT || wk_s2lk_pend[wc_we_lk_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A sub-walk started by the check stage sends its second-stage lookup in the same cycle
  a_sub_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_lk |-> we_wc_lk_valid && we_wc_lk_walk == chk_idx)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_wc_fill_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    wc_we_fill_done |-> wk_fill_count[wc_we_fill_walk] != 2'd0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  // Track each walk's AtomicCompare from its creation, and whether the walk has left its wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_out  <= '0;
      amo_left <= '0;
    end else begin
      for (int a = 0; a < WALK_N; a++) begin
        if (we_cq_amo_new && (we_cq_amo_new_walk == a)) begin
          amo_out[a]  <= 1'b1;
          amo_left[a] <= 1'b0;
        end else if (ax_we_amo_done && (ax_we_amo_done_walk == a)) begin
          amo_out[a]  <= 1'b0;
          amo_left[a] <= 1'b0;
        end else if (amo_out[a] && (wk_state[a] != ST_AMO_WAIT)) begin
          amo_left[a] <= 1'b1;
        end
      end
    end
  end

  // Never two AtomicCompares outstanding for one walk
  a_amo_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_cq_amo_new |-> !amo_out[we_cq_amo_new_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A response names a walk with one outstanding
  a_amo_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    ax_we_amo_done |-> amo_out[ax_we_amo_done_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A replayed walk waits again only after the old response
  for (genvar a = 0; a < WALK_N; a++) begin : g_amo_back
    a_amo_back :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(amo_left[a] && wk_state[a] == ST_AMO_WAIT))
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // Note each issue
  logic issue_q;
  logic [WALK_N-1:0] spared;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_q <= 1'b0;
    else issue_q <= we_ax_amo_valid && ax_we_amo_ready;
  end

  // Note the walks that take no joins
  logic [WALK_N-1:0] alone;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alone <= '0;
    else if (pb_we_start_valid) alone[pb_we_start_walk] <= pb_we_start_alone;
  end

  // A walk that takes no joins is never joined
  a_alone_join :
  assert property (@(posedge clk) disable iff (!rst_n) we_pb_join_ok |-> !alone[pb_we_join_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A walk that waits for its own AtomicCompare to any PTE, created by the issue cycle, is
  // decided by its own response and is left out of the record's answer for that issue
  always_comb begin
    for (int a = 0; a < WALK_N; a++) begin
      spared[a] = issue_q && amo_out[a] && !amo_left[a] && wk_state[a] == ST_AMO_WAIT;
    end
  end
  a_amo_spare_mask :
  assert property (@(posedge clk) disable iff (!rst_n) issue_q |-> amo_inv_spare == spared)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  for (genvar a = 0; a < WALK_N; a++) begin : g_amo_spare
    a_amo_spare :
    assert property (@(posedge clk) disable iff (!rst_n) spared[a] |-> ##2 !rec_hit_walks[a])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // Two walks waiting for AtomicCompares to one PTE at an issue
  c_amo_spare_other :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(spared) >= 2);

  // Find the record's answer for the line of each issue, two cycles after the issue, which a
  // snoop in the issue cycle takes instead
  logic amo_answer_d1;
  logic amo_answer;
  logic [WALK_N-1:0] amo_closed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_answer_d1 <= 1'b0;
      amo_answer <= 1'b0;
    end else begin
      amo_answer_d1 <= issue_q && !sn_we_inv_valid;
      amo_answer <= amo_answer_d1;
    end
  end

  // Note each walk that the answer names, until the walk context starts another walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_closed <= '0;
    end else begin
      for (int a = 0; a < WALK_N; a++) begin
        if (pb_we_start_valid && pb_we_start_walk == a) amo_closed[a] <= 1'b0;
        else if (amo_answer && rec_hit_walks[a]) amo_closed[a] <= 1'b1;
      end
    end
  end

  // Every walk that the answer names is closed to joins in the next cycle, which is the third
  // after the issue
  for (genvar a = 0; a < WALK_N; a++) begin : g_amo_close
    a_amo_close :
    assert property (@(posedge clk) disable iff (!rst_n)
      amo_answer && rec_hit_walks[a] && !(pb_we_start_valid && pb_we_start_walk == a) |=>
          !we_pb_open[a])
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

  // No join is taken by such a walk from the third cycle after the issue on. A request accepted
  // in the issue cycle or later reaches the join check five cycles after its handshake at the
  // earliest.
  a_amo_join_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_pb_join_ok |-> !amo_closed[pb_we_join_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // An AtomicCompare's answer closes a walk that took joins
  c_amo_close_open :
  cover property (@(posedge clk) disable iff (!rst_n) amo_answer && (rec_hit_walks & we_pb_open) != '0);

  // AtomicCompare request held until taken
  a_amo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_ax_amo_valid && !ax_we_amo_ready |=> we_ax_amo_valid && $stable(
      we_ax_amo_walk
  ))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A checked pointer issues its next read in the same cycle when a slot is free, except the
  // walk of a guest table page again as a write and a read that gives way to a held pick
  a_step_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_fire && chk_issue && !chk_gpa_bad && rec_alloc_ready && !chk_hashed && !chk_rewalk &&
        !step_due && !(lk_due && chk_sub) |->
        chk_fast && we_lb_req_valid && we_lb_req_walk == chk_idx)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The read sent before the check is kept only when the check issues that same read
  a_early_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_fast |-> chk_spec && we_lb_req_valid && we_lb_req_addr == chk_issue_addr)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_early_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_lb_req_valid |=> we_lb_req_keep == $past(chk_fast || !chk_spec))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // No read is kept from a PTE that failed its check
  a_early_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_spec && chk_fault != 4'd0 |=> !we_lb_req_keep)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  c_early_drop :
  cover property (@(posedge clk) disable iff (!rst_n) chk_spec && !chk_fast);

  // A bucket line is delivered only to a walk waiting for it, and never with a line-buffer answer
  a_line_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_we_line_valid |-> wk_state[lb_we_line_walk] == ST_BEAT && !ev_rsp[lb_we_line_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A leaf with no A/D update, or a fault, answers in the next cycle
  a_result_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_direct |=> we_pb_res_valid && we_pb_res_walk == $past(
      chk_idx
  ))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Pool within its size
  a_pool_size :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid) <= SLOT_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A fault carries no page; its perm holds at most the first-stage leaf, which has V set
  a_fault_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    we_pb_res_valid && we_pb_res_fault != 4'd0 |->
        we_pb_res_ppn == '0 && (we_pb_res_perm == '0 || we_pb_res_perm[0]))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Joins onto a walk of each mode
  logic [2:0] join_mode;
  logic [1:0] join_s2mode;
  assign join_mode = wk_mode[pb_we_join_walk];
  assign join_s2mode = wk_s2mode[pb_we_join_walk];

  c_join_sv39 :
  cover property (@(posedge clk) disable iff (!rst_n)
    we_pb_join_ok && join_mode == S1_SV39 && join_s2mode == S2_BARE);
  c_join_sv48 :
  cover property (@(posedge clk) disable iff (!rst_n)
    we_pb_join_ok && join_mode == S1_SV48 && join_s2mode == S2_BARE);
  c_join_sv57 :
  cover property (@(posedge clk) disable iff (!rst_n)
    we_pb_join_ok && join_mode == S1_SV57 && join_s2mode == S2_BARE);
  c_join_hashed :
  cover property (@(posedge clk) disable iff (!rst_n)
    we_pb_join_ok && join_mode == S1_HASHED && join_s2mode == S2_BARE);
  c_join_nested_sv39x4 :
  cover property (@(posedge clk) disable iff (!rst_n) we_pb_join_ok && join_s2mode == S2_SV39X4);
  c_join_nested_sv48x4 :
  cover property (@(posedge clk) disable iff (!rst_n) we_pb_join_ok && join_s2mode == S2_SV48X4);
  c_join_nested_sv57x4 :
  cover property (@(posedge clk) disable iff (!rst_n) we_pb_join_ok && join_s2mode == S2_SV57X4);

  // Snoops that replay a walk, one cover per kind of restart point: the context lookup, the walk
  // start, the sub-walk of a first-stage table, each first-stage level, a hashed bucket and the
  // final sub-walk
  logic [9:0] snoop_point_hit;
  always_comb begin
    snoop_point_hit = '0;
    for (int w = 0; w < WALK_N; w++) begin
      if (rec_hit_walks[w]) begin
        logic [6:0] point;
        point = rec_hit_points[w*7+:7];
        // No line is recorded at the walk start, so a snoop never names it. The first bucket of a
        // hashed walk stands for it, because the start lookup of a hashed walk always misses.
        if (wk_mode[w] == S1_HASHED && point[6:1] == 6'd1) snoop_point_hit[1] = 1'b1;
        if (point == 7'd127) snoop_point_hit[9] = 1'b1;
        else if (point >= 7'd12) snoop_point_hit[8] = 1'b1;
        else if (point >= 7'd2 && !point[0]) snoop_point_hit[7] = 1'b1;
        else if (point >= 7'd3) snoop_point_hit[2 + (point - 7'd3) / 2] = 1'b1;
        else snoop_point_hit[point[0]] = 1'b1;
      end
    end
  end

  c_snoop_replay_ctx :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[0]);
  c_snoop_replay_start :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[1]);
  c_snoop_replay_l4 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[2]);
  c_snoop_replay_l3 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[3]);
  c_snoop_replay_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[4]);
  c_snoop_replay_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[5]);
  c_snoop_replay_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[6]);
  c_snoop_replay_sub :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[7]);
  c_snoop_replay_bucket :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[8]);
  c_snoop_replay_final :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_point_hit[9]);

  // Replay of the youngest walk when the record pool is empty
  c_pool_empty_replay :
  cover property (@(posedge clk) disable iff (!rst_n) victim != '0);

  // AtomicCompare whose compare failed
  c_amo_compare_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
    ax_we_amo_done && !ax_we_amo_done_ok && !ax_we_amo_done_err);

  // Hashed chain fault
  c_hash_chain_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
    we_pb_res_valid && we_pb_res_fault == FAULT_HASH_CHAIN);

endmodule

// Restart checker of one walk

module alb_walk_restart_chk #(
    parameter int RP_W = 7,
    parameter logic [RP_W-1:0] RP_CTX = '0
) (
    input logic clk,
    input logic rst_n,
    input logic starve,
    input logic inv_hit,
    input logic beat_poison,
    input logic apply,
    input logic st_beat,
    input logic rq_new,
    input logic rq_ctx,
    input logic wk_rs_valid,
    input logic [RP_W-1:0] wk_rs_point,
    input logic wk_free_slots,
    input logic [RP_W-1:0] wk_free_point
);

  // Restart from the context lookup for every request while dispatch is starved
  a_starve_to_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    (starve && rq_new) |=> (wk_rs_valid && (wk_rs_point == RP_CTX)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Close to joins and free every record slot as an INVAL does
  a_starve_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (starve && rq_new) |-> (rq_ctx && wk_free_slots && (wk_free_point == RP_CTX)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Leave the wait of a poisoned fill for the context lookup while starved, and apply no other
  // restart in the beat wait
  a_starve_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
    (starve && beat_poison) |-> rq_new || (wk_rs_valid && (wk_rs_point == RP_CTX)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_beat_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apply && st_beat) |-> beat_poison && (wk_rs_point == RP_CTX))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  c_beat_apply :
  cover property (@(posedge clk) disable iff (!rst_n) apply && st_beat);

  c_starve_restart :
  cover property (@(posedge clk) disable iff (!rst_n) starve && rq_new && !inv_hit);

endmodule

// AtomicCompare checker of one walk context

module alb_walk_ctx_amo_chk #(
    parameter int RP_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic snoop_hit,
    input logic snoop_amo,
    input logic close_ok,
    input logic start_valid,
    input logic wk_open,
    input logic snoop_take,
    input logic wk_close,
    input logic close_hold,
    input logic [RP_W-1:0] close_point,
    input logic rq_new,
    input logic wk_rs_valid,
    input logic [RP_W-1:0] wk_rs_point,
    input logic wk_ending,
    input logic wk_chk_req,
    input logic wk_amo_req,
    input logic wk_out_req
);

  // The record's answer for the line of an AtomicCompare replays no walk that may go on
  a_amo_no_replay :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_amo && close_ok |-> !snoop_take)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // It closes the walk to joins in every case
  a_amo_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    snoop_hit && snoop_amo && !start_valid |=> !wk_open)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A walk that goes on after an update has no restart pending
  a_close_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n) wk_close |-> !wk_rs_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Once it has read again it neither checks, updates nor answers before a restart
  a_close_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_hold |-> !(wk_chk_req || wk_amo_req || wk_out_req || wk_ending))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Any restart of such a walk goes back at least to the point where it took the line
  a_close_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    wk_close && rq_new |=> wk_rs_valid && (wk_rs_point <= $past(close_point)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  c_close_keep :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_hit && snoop_amo && close_ok);
  c_close_restart :
  cover property (@(posedge clk) disable iff (!rst_n) close_hold && rq_new);

endmodule

// Hashed check turn checker

module alb_hash_turn_chk #(
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int BOUND = 31
) (
    input logic clk,
    input logic rst_n,
    input logic [WALK_N-1:0] hx_ready,
    input logic hx_turn_valid,
    input logic [WALK_W-1:0] hx_turn_walk
);

  logic [WALK_N-1:0] owner;
  logic [WALK_N-1:0] waiting;
  logic [WALK_N-1:0] waiting_q;
  logic turn_valid_q;
  logic [WALK_W-1:0] turn_walk_q;
  logic new_turn;
  int unsigned passed[WALK_N];

  assign owner = hx_turn_valid ? (WALK_N'(1) << hx_turn_walk) : '0;
  assign waiting = hx_ready & ~owner;

  // A walk never gets two turns in a row, so a change of holder is a new turn
  assign new_turn = hx_turn_valid && (!turn_valid_q || (turn_walk_q != hx_turn_walk));

  // Count the turns given to other walks that were picked while a walk waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      turn_valid_q <= 1'b0;
      turn_walk_q <= '0;
      for (int w = 0; w < WALK_N; w++) passed[w] <= 0;
    end else begin
      waiting_q <= waiting;
      turn_valid_q <= hx_turn_valid;
      turn_walk_q <= hx_turn_walk;
      for (int w = 0; w < WALK_N; w++) begin
        if (!waiting[w]) passed[w] <= 0;
        else if (new_turn && waiting_q[w]) passed[w] <= passed[w] + 1;
      end
    end
  end

  // A ready hashed walk gets the turn before BOUND turns go to other walks
  for (genvar w = 0; w < WALK_N; w++) begin : gen_turn
    a_turn_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed[w] <= BOUND)
    else begin
      alb_chk_pkg::note_failure();
      $error;
    end
  end

endmodule
