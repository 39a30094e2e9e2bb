// One-read one-write RAM wrapper with lane writes

module alb_ram_1r1w_lanes (
    clk,
    wr_en,
    wr_lane,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter DEPTH = 32;
  parameter ADDR_W = 5;
  parameter WIDTH = 512;
  parameter LANES = 4;

  localparam LANE_W = WIDTH / LANES;

  input wire clk;
  input wire wr_en;
  input wire [LANES-1:0] wr_lane;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  genvar l;

  // Give each lane its own RAM, so that a write touches only its lanes
  // The flop or macro build follows the size of the whole array.
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      alb_ram_1r1w #(
          .DEPTH     (DEPTH),
          .ADDR_W    (ADDR_W),
          .WIDTH     (LANE_W),
          .ARRAY_BITS(DEPTH * WIDTH)
      ) u_lane (
          .clk    (clk),
          .wr_en  (wr_en && wr_lane[l]),
          .wr_addr(wr_addr),
          .wr_data(wr_data[l*LANE_W+:LANE_W]),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data[l*LANE_W+:LANE_W])
      );
    end
  endgenerate

endmodule
