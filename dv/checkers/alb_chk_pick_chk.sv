// Check-stage pick checker

module alb_chk_pick_chk #(
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int SLOT_N = 272
) (
    input logic clk,
    input logic rst_n,
    input logic [WALK_N-1:0] lb_we_take_s0,
    input logic [WALK_N-1:0] lb_we_beat_walks,
    input logic [WALK_N-1:0] pick_beat,
    input logic [WALK_N-1:0] pick_park,
    input logic park_due,
    input logic [WALK_N-1:0] pick_grant,
    input logic pick_any,
    input logic [WALK_N-1:0] chk_pick_q,
    input logic [WALK_N-1:0] chk_sel,
    input logic chk_hit_now,
    input logic chk_beat_q,
    input logic [WALK_N-1:0] chk_req,
    input logic [WALK_N-1:0] chk_grant,
    input logic chk_fire,
    input logic [WALK_W-1:0] chk_idx,
    input logic [WALK_N-1:0] wk_rs_valid,
    input logic step_held,
    input logic lk_held,
    input logic step_fire,
    input logic chk_spec,
    input logic [WALK_N-1:0] step_req,
    input logic [WALK_N-1:0] step_grant,
    input logic rec_alloc_valid,
    input logic [SLOT_N-1:0] alloc_onehot,
    input logic [SLOT_N-1:0] slot_valid,
    input logic last_valid_q,
    input logic [SLOT_N-1:0] last_onehot_q
);

  // One walk is picked, or else the walk of a HIT answer, and the check serves only that walk
  // while it still asks
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chk_sel))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_fire_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fire |-> chk_sel[chk_idx] && chk_req[chk_idx] && (chk_grant == chk_sel))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A restart of the picked walk in the cycle of the pick or of the check wins over the check
  a_restart_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_grant & wk_rs_valid) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // The walks of the next beat go first, and a walk picked for its beat checks that beat
  a_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pick_beat != '0) && !park_due |-> pick_any && ((pick_grant & pick_beat) != '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Beats hold off the parked walks for at most 7 picks in a row
  int unsigned park_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) park_lost <= 0;
    else if ((pick_park != '0) && ((pick_grant & pick_park) == '0)) park_lost <= park_lost + 1;
    else park_lost <= 0;
  end

  a_park_bound :
  assert property (@(posedge clk) disable iff (!rst_n) park_lost <= 7)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fire && chk_beat_q |-> lb_we_beat_walks[chk_idx])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A line-buffer request picked a cycle ahead leaves only for the picked walk that still asks,
  // and never beside the check stage's own request
  a_step_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_fire |-> !chk_spec && $onehot(step_grant) && ((step_req & step_grant) != '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A record slot offered a cycle ahead is free and is not the one written from the last offer
  a_slot_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(alloc_onehot) && ((alloc_onehot & slot_valid) == '0) &&
          !(last_valid_q && ((alloc_onehot & last_onehot_q) != '0)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Record what happened
  logic [WALK_N-1:0] rs_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rs_valid_q <= '0;
    else rs_valid_q <= wk_rs_valid;
  end

  c_restart_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) (chk_pick_q & wk_rs_valid & ~rs_valid_q) != '0);
  c_pick_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) (chk_pick_q != '0) && !chk_fire);
  c_park_and_beat :
  cover property (@(posedge clk) disable iff (!rst_n) (pick_beat != '0) && (pick_park != '0));
  c_two_on_beat :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(pick_beat));
  c_hit_now :
  cover property (@(posedge clk) disable iff (!rst_n) chk_fire && chk_hit_now);
  c_beat_checked :
  cover property (@(posedge clk) disable iff (!rst_n) chk_fire && chk_beat_q);
  c_step_pick_held :
  cover property (@(posedge clk) disable iff (!rst_n) step_held);
  c_lk_pick_held :
  cover property (@(posedge clk) disable iff (!rst_n) lk_held);
  c_alloc_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rec_alloc_valid && $past(rec_alloc_valid));

endmodule
