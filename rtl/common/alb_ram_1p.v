// Single-port RAM wrapper

module alb_ram_1p (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 64;
  parameter ADDR_W = 6;
  parameter WIDTH = 64;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output reg [WIDTH-1:0] rdata;

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];

  // Access the array, read data registered
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        ram_mem[addr] <= wdata;
      end else begin
        rdata <= ram_mem[addr];
      end
    end
  end

endmodule
