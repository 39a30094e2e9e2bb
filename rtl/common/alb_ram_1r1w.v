// One-read one-write RAM wrapper

module alb_ram_1r1w (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter DEPTH = 64;
  parameter ADDR_W = 6;
  parameter WIDTH = 64;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  // Write port
  always @(posedge clk) begin
    if (wr_en) begin
      ram_mem[wr_addr] <= wr_data;
    end
  end

  // Read port, old data on a same-cycle write
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= ram_mem[rd_addr];
    end
  end

endmodule
