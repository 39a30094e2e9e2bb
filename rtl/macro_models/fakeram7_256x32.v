// fakeram7_256x32 one-port RAM macro model

module fakeram7_256x32 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  output wire [31:0] rd_out;
  input wire [7:0] addr_in;
  input wire we_in;
  input wire [31:0] wd_in;
  input wire clk;
  input wire ce_in;

  alb_macro_model_1p #(
      .DEPTH (256),
      .ADDR_W(8),
      .WIDTH (32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
