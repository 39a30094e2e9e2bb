// Issue-stage pick bound checker

module alb_pick_bound_chk #(
    parameter int WALK_N = 16,
    parameter int HOLD_LAST = 7,
    parameter int STEP_WAIT_LAST = (HOLD_LAST + 1) * (2 * WALK_N + 1) - 1,
    parameter int LK_WAIT_LAST = (HOLD_LAST + 1) * WALK_N - 1
) (
    input logic clk,
    input logic rst_n,
    input logic [WALK_N-1:0] step_req,
    input logic [WALK_N-1:0] step_grant,
    input logic step_fire,
    input logic step_held,
    input logic step_due,
    input logic oldest_step,
    input logic oldest_last,
    input logic [WALK_N-1:0] lk_req,
    input logic [WALK_N-1:0] lk_grant,
    input logic lk_fire,
    input logic lk_held,
    input logic lk_due,
    input logic rec_alloc_ready,
    input logic chk_spec,
    input logic chk_spec_lk,
    input logic start_lookup
);

  // Count the cycles of a held pick, the request pick's only while a record slot is free
  int unsigned step_hold;
  int unsigned lk_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_hold <= 0;
      lk_hold   <= 0;
    end else begin
      if (!step_held) step_hold <= 0;
      else if (rec_alloc_ready) step_hold <= step_hold + 1;
      lk_hold <= lk_held ? lk_hold + 1 : 0;
    end
  end

  // A held pick waits at most HOLD_LAST cycles, and then the check stage and starts give way
  a_step_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) step_hold <= HOLD_LAST)
  else begin
    alb_chk_pkg::note_failure();
    $error("request pick held for %0d cycles", $sampled(step_hold));
  end
  a_lk_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hold <= HOLD_LAST)
  else begin
    alb_chk_pkg::note_failure();
    $error("lookup pick held for %0d cycles", $sampled(lk_hold));
  end
  a_step_due_yields :
  assert property (@(posedge clk) disable iff (!rst_n) step_due |-> !chk_spec)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_lk_due_yields :
  assert property (@(posedge clk) disable iff (!rst_n) lk_due |-> !chk_spec_lk && !start_lookup)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Count the cycles that each walk has asked without being served, for the request only while a
  // record slot is free
  int unsigned step_wait[WALK_N];
  int unsigned lk_wait[WALK_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WALK_N; w++) begin
        step_wait[w] <= 0;
        lk_wait[w]   <= 0;
      end
    end else begin
      for (int w = 0; w < WALK_N; w++) begin
        if (!step_req[w] || (step_fire && step_grant[w])) step_wait[w] <= 0;
        else if (rec_alloc_ready) step_wait[w] <= step_wait[w] + 1;
        if (!lk_req[w] || (lk_fire && lk_grant[w])) lk_wait[w] <= 0;
        else lk_wait[w] <= lk_wait[w] + 1;
      end
    end
  end

  // A walk that keeps asking is served within the bounds of the specification
  for (genvar w = 0; w < WALK_N; w++) begin : g_wait
    a_step_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) step_wait[w] <= STEP_WAIT_LAST)
    else begin
      alb_chk_pkg::note_failure();
      $error("walk %0d asked for a line-buffer request for %0d cycles", w, $sampled(step_wait[w]));
    end
    a_lk_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) lk_wait[w] <= LK_WAIT_LAST)
    else begin
      alb_chk_pkg::note_failure();
      $error("walk %0d asked for a walk-cache lookup for %0d cycles", w, $sampled(lk_wait[w]));
    end
  end

  // The pick after an oldest-first pick goes round-robin
  a_oldest_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_last |-> !oldest_step)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Record what happened
  c_step_due :
  cover property (@(posedge clk) disable iff (!rst_n) step_due && step_fire);
  c_lk_due :
  cover property (@(posedge clk) disable iff (!rst_n) lk_due && lk_fire);

endmodule
