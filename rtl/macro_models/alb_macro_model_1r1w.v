// One-read one-write register-file macro model

module alb_macro_model_1r1w (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  parameter DEPTH = 64;
  parameter ADDR_W = 6;
  parameter WIDTH = 64;

  input wire rclk;
  input wire ren_in;
  input wire [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [WIDTH-1:0] wdata_in;
  input wire [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer i;

  // Write the masked bits
  // An unknown enable or address corrupts the whole array.
  always @(posedge wclk) begin
    if ((wen_in === 1'b1) && (^waddr_in !== 1'bx)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        mem[i] <= {WIDTH{1'bx}};
      end
    end
  end

  // Read
  // The kit defines the read data only after a read of a word that is not written in the same
  // cycle, so the model drives X otherwise. The collision check assumes one clock on both ports.
  always @(posedge rclk) begin
    if ((ren_in === 1'b1) && (^raddr_in !== 1'bx)) begin
      if ((wen_in !== 1'b0) && ((waddr_in == raddr_in) || (^waddr_in === 1'bx))) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
