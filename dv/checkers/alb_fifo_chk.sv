// FIFO checker

module alb_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int DEPTH_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic pop_valid,
    input logic pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [DEPTH_W:0] count
);

  logic [WIDTH-1:0] chk_q[$];
  logic [WIDTH-1:0] chk_front;
  logic chk_push;
  logic chk_pop;

  assign chk_push = push_valid && push_ready;
  assign chk_pop  = pop_valid && pop_ready;

  // Keep the pushed items in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_q.delete();
    end else begin
      if (chk_pop && chk_q.size() != 0) void'(chk_q.pop_front());
      if (chk_push) chk_q.push_back(push_data);
    end
  end

  always_comb begin
    chk_front = '0;
    if (chk_q.size() != 0) chk_front = chk_q[0];
  end

  // Count pushes less pops, within the depth
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == chk_q.size() && chk_q.size() <= DEPTH)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Take a push exactly while there is room, offer a pop exactly while an item is held
  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (chk_q.size() < DEPTH))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (chk_q.size() != 0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Pop every item once, in push order, with its data
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) chk_pop |-> pop_data == chk_front)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

endmodule
