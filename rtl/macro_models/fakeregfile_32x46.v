// fakeregfile_32x46 register-file macro model

module fakeregfile_32x46 (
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
  output wire [45:0] rdata_out;
  input wire wen_in;
  input wire ren_in;
  input wire [4:0] raddr_in;
  input wire [4:0] waddr_in;
  input wire [45:0] wdata_in;
  input wire [45:0] wmask_in;

  alb_macro_model_1r1w #(
      .DEPTH (32),
      .ADDR_W(5),
      .WIDTH (46)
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
