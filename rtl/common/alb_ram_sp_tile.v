// One-port RAM macro tile

module alb_ram_sp_tile (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  // Macro kind, as numbered by alb_ram_1p, and its address and data widths
  parameter KIND = 0;
  parameter ADDR_W = 6;
  parameter WIDTH = 21;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  generate
    if (KIND == 0) begin : g_ram7_64x21
      fakeram7_64x21 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 1) begin : g_ram7_64x25
      fakeram7_64x25 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 2) begin : g_ram7_64x28
      fakeram7_64x28 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 3) begin : g_ram7_64x256
      fakeram7_64x256 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 4) begin : g_ram7_128x64
      fakeram7_128x64 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 5) begin : g_ram7_256x32
      fakeram7_256x32 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 6) begin : g_ram7_256x34
      fakeram7_256x34 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 7) begin : g_ram7_256x256
      fakeram7_256x256 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 8) begin : g_ram7_2048x39
      fakeram7_2048x39 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 9) begin : g_ram_32x46
      fakeram_32x46 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 10) begin : g_ram_64x20
      fakeram_64x20 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 11) begin : g_ram_64x22
      fakeram_64x22 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 12) begin : g_ram_256x64
      fakeram_256x64 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else if (KIND == 13) begin : g_ram_256x128
      fakeram_256x128 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end else begin : g_ram_512x8
      fakeram_512x8 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (en)
      );
    end
  endgenerate

endmodule
