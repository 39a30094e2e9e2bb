// fakeram_512x8 one-port RAM macro model

module fakeram_512x8 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  output wire [7:0] rd_out;
  input wire [8:0] addr_in;
  input wire we_in;
  input wire [7:0] wd_in;
  input wire clk;
  input wire ce_in;

  alb_macro_model_1p #(
      .DEPTH (512),
      .ADDR_W(9),
      .WIDTH (8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
