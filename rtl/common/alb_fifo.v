// Flop FIFO

module alb_fifo (
    clk,
    rst_n,
    push_valid,
    push_ready,
    push_data,
    pop_valid,
    pop_ready,
    pop_data,
    count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter DEPTH_W = 2;

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  output wire push_ready;
  input wire [WIDTH-1:0] push_data;
  output wire pop_valid;
  input wire pop_ready;
  output wire [WIDTH-1:0] pop_data;
  output wire [DEPTH_W:0] count;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [DEPTH_W-1:0] fifo_wr_ptr;
  reg [DEPTH_W-1:0] fifo_rd_ptr;
  reg [DEPTH_W:0] fifo_count;

  wire fifo_push;
  wire fifo_pop;

  assign push_ready = (fifo_count != DEPTH[DEPTH_W:0]);
  assign pop_valid = (fifo_count != {(DEPTH_W + 1) {1'b0}});
  assign count = fifo_count;

  // Read the head entry. Past the last entry of a depth that is not a power of two the read
  // gives zero, so the value there is defined, although the pointers never reach it.
  generate
    if (DEPTH == (1 << DEPTH_W)) begin : g_read_full
      assign pop_data = fifo_mem[fifo_rd_ptr];
    end else begin : g_read_guarded
      assign pop_data = ({{(32 - DEPTH_W) {1'b0}}, fifo_rd_ptr} < DEPTH) ? fifo_mem[fifo_rd_ptr] :
                        {WIDTH{1'b0}};
    end
  endgenerate

  assign fifo_push = push_valid && push_ready;
  assign fifo_pop = pop_valid && pop_ready;

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {DEPTH_W{1'b0}};
      fifo_rd_ptr <= {DEPTH_W{1'b0}};
      fifo_count <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == DEPTH[DEPTH_W-1:0] - 1'b1) ? {DEPTH_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == DEPTH[DEPTH_W-1:0] - 1'b1) ? {DEPTH_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // Write storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= push_data;
    end
  end

endmodule
