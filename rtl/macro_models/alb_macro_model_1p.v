// One-port RAM macro model

module alb_macro_model_1p (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  parameter DEPTH = 64;
  parameter ADDR_W = 6;
  parameter WIDTH = 64;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_W-1:0] addr_in;
  input wire [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // Access the array
  // The kit defines the read data only after a read, so the model drives X after a write or an
  // idle cycle, and an unknown control or address corrupts the whole array.
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
    end else if ((ce_in !== 1'b1) || (^we_in === 1'bx) || (^addr_in === 1'bx)) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        mem[i] <= {WIDTH{1'bx}};
      end
      rd_out <= {WIDTH{1'bx}};
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {WIDTH{1'bx}};
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
