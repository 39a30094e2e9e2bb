// fakeregfile_128x64 register-file macro model

module fakeregfile_128x64 (
    rclk,
    wclk,
    rdata_out,
    wen_in,
    ren_in,
    raddr_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  input wire rclk;
  input wire wclk;
  output wire [63:0] rdata_out;
  input wire wen_in;
  input wire ren_in;
  input wire [6:0] raddr_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  alb_macro_model_1r1w #(
      .DEPTH (128),
      .ADDR_W(7),
      .WIDTH (64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
