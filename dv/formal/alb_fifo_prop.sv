// FIFO proof properties

module alb_fifo_prop #(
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
    input logic [DEPTH_W:0] count,
    input logic [DEPTH_W-1:0] rd_ptr,
    input logic [DEPTH_W-1:0] wr_ptr,
    input logic [WIDTH-1:0] mem[0:DEPTH-1]
);

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  // Track one push, picked by a free input, to its pop
  logic f_pick;
  logic f_push;
  logic f_pop;
  logic f_tracked_q;
  logic f_done_q;
  logic [DEPTH_W:0] f_ahead_q;
  logic [DEPTH_W:0] f_count_q;
  logic [WIDTH-1:0] f_data_q;
  logic [DEPTH_W:0] f_slot;

  assign f_push = push_valid && push_ready;
  assign f_pop  = pop_valid && pop_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_count_q   <= '0;
      f_tracked_q <= 1'b0;
      f_done_q    <= 1'b0;
      f_ahead_q   <= '0;
      f_data_q    <= '0;
    end else begin
      f_count_q <= f_count_q + f_push - f_pop;
      if (f_push && f_pick && !f_tracked_q && !f_done_q) begin
        f_tracked_q <= 1'b1;
        f_data_q    <= push_data;
        f_ahead_q   <= f_count_q - f_pop;
      end else if (f_tracked_q && f_pop) begin
        if (f_ahead_q == '0) begin
          f_tracked_q <= 1'b0;
          f_done_q    <= 1'b1;
        end else begin
          f_ahead_q <= f_ahead_q - 1'b1;
        end
      end
    end
  end

  // Count pushes less pops, within the depth
  a_count :
  assert property (@(posedge clk) !rst_n || (count == f_count_q && f_count_q <= DEPTH));

  // Take a push exactly while there is room
  a_push_ready :
  assert property (@(posedge clk) !rst_n || (push_ready == (f_count_q < DEPTH)));

  // Offer a pop exactly while an item is held, so nothing is lost or popped twice
  a_pop_valid :
  assert property (@(posedge clk) !rst_n || (pop_valid == (f_count_q != '0)));

  // Pop the tracked item in push order with its data
  a_order :
  assert property (@(posedge clk)
      !rst_n || !(f_tracked_q && f_pop && f_ahead_q == '0) || pop_data == f_data_q);

  // Keep the tracked item inside the FIFO
  a_inside :
  assert property (@(posedge clk) !rst_n || !f_tracked_q || f_ahead_q < f_count_q);

  // Relate the pointers and storage to the tracked item, for the induction step
  assign f_slot = rd_ptr + f_ahead_q;

  a_ptrs :
  assert property (@(posedge clk) !rst_n ||
      wr_ptr == ((rd_ptr + count) % DEPTH) && rd_ptr < DEPTH && wr_ptr < DEPTH);
  a_slot :
  assert property (@(posedge clk) !rst_n || !f_tracked_q || mem[f_slot % DEPTH] == f_data_q);

endmodule

bind alb_fifo alb_fifo_prop #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W)
) u_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .rd_ptr    (fifo_rd_ptr),
    .wr_ptr    (fifo_wr_ptr),
    .mem       (fifo_mem)
);
