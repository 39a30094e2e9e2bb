// Read-ID copy checker

module alb_beat_id_chk #(
    parameter int TAG_W  = 5,
    parameter int LB_W   = 5,
    parameter int BEAT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic ax_lb_r_valid,
    input logic [TAG_W-1:0] ax_lb_r_tag,
    input logic [BEAT_W-1:0] ax_lb_r_beat,
    input logic ax_lb_r_err,
    input logic lb_r_valid_s0,
    input logic [LB_W-1:0] lb_r_line_q,
    input logic [BEAT_W-1:0] lb_r_beat_q,
    input logic lb_r_err_q
);

  // The line buffer places every beat as the memory master's ID table routes it
  a_id_copy_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ax_lb_r_valid == $past(lb_r_valid_s0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_id_copy_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_lb_r_valid |-> (lb_r_line_q == ax_lb_r_tag) && (lb_r_beat_q == ax_lb_r_beat) &&
          (lb_r_err_q == ax_lb_r_err))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

endmodule
