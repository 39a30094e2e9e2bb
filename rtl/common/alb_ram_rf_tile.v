// Register-file macro tile

module alb_ram_rf_tile (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  // Macro kind, as numbered by alb_ram_1r1w, and its address and data widths
  parameter KIND = 0;
  parameter ADDR_W = 5;
  parameter WIDTH = 46;

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

  // Write whole words
  wire [WIDTH-1:0] tile_mask = {WIDTH{1'b1}};

  generate
    if (KIND == 0) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (tile_mask)
      );
    end else if (KIND == 1) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (tile_mask)
      );
    end else begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .rdata_out(rd_data),
          .wen_in   (wr_en),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (tile_mask)
      );
    end
  endgenerate

endmodule
