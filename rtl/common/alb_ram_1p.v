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

  // Arrays of up to this many bits stay in flops
  localparam FLOP_BITS_MAX = 4096;

  // One-port macros, numbered as in alb_ram_sp_tile
  localparam KINDS = 15;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output reg [WIDTH-1:0] rdata;

  // Macro words
  function integer tile_depth;
    input integer kind;
    begin
      case (kind)
        4: tile_depth = 128;
        5, 6, 7, 12, 13: tile_depth = 256;
        8: tile_depth = 2048;
        9: tile_depth = 32;
        14: tile_depth = 512;
        default: tile_depth = 64;
      endcase
    end
  endfunction

  // Macro address widths
  function integer tile_addr_w;
    input integer kind;
    begin
      case (kind)
        4: tile_addr_w = 7;
        5, 6, 7, 12, 13: tile_addr_w = 8;
        8: tile_addr_w = 11;
        9: tile_addr_w = 5;
        14: tile_addr_w = 9;
        default: tile_addr_w = 6;
      endcase
    end
  endfunction

  // Macro word widths
  function integer tile_width;
    input integer kind;
    begin
      case (kind)
        0: tile_width = 21;
        1: tile_width = 25;
        2: tile_width = 28;
        3, 7: tile_width = 256;
        4, 12: tile_width = 64;
        5: tile_width = 32;
        6: tile_width = 34;
        8: tile_width = 39;
        9: tile_width = 46;
        10: tile_width = 20;
        11: tile_width = 22;
        13: tile_width = 128;
        default: tile_width = 8;
      endcase
    end
  endfunction

  // Macro footprints with a 2 um halo, in tenths of um2
  function integer tile_cost;
    input integer kind;
    begin
      case (kind)
        0: tile_cost = 1446;
        1: tile_cost = 1711;
        2: tile_cost = 1863;
        3: tile_cost = 18923;
        4: tile_cost = 5304;
        5: tile_cost = 5686;
        6: tile_cost = 5948;
        7: tile_cost = 32780;
        8: tile_cost = 41507;
        9: tile_cost = 1532;
        10: tile_cost = 1417;
        11: tile_cost = 1503;
        12: tile_cost = 9531;
        13: tile_cost = 18234;
        default: tile_cost = 3763;
      endcase
    end
  endfunction

  // Pick the macro whose tiling of the array takes the least area
  function integer pick_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer cost;
    integer best;
    begin
      pick_kind = 0;
      best = 0;
      for (kind = 0; kind < KINDS; kind = kind + 1) begin
        cost = ((depth + tile_depth(kind) - 1) / tile_depth(kind))
            * ((width + tile_width(kind) - 1) / tile_width(kind)) * tile_cost(kind);
        if ((kind == 0) || (cost < best)) begin
          pick_kind = kind;
          best = cost;
        end
      end
    end
  endfunction

  localparam USE_MACRO = (DEPTH * WIDTH) > FLOP_BITS_MAX;
  localparam KIND = pick_kind(DEPTH, WIDTH);
  localparam T_DEPTH = tile_depth(KIND);
  localparam T_ADDR_W = tile_addr_w(KIND);
  localparam T_WIDTH = tile_width(KIND);
  localparam ROWS = (DEPTH + T_DEPTH - 1) / T_DEPTH;
  localparam COLS = (WIDTH + T_WIDTH - 1) / T_WIDTH;
  localparam ROW_W = (ADDR_W > T_ADDR_W) ? ADDR_W - T_ADDR_W : 1;
  localparam ROW_SLOTS = 1 << ROW_W;

  genvar r;
  genvar c;

  generate
    if (!USE_MACRO) begin : g_flops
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
    end else begin : g_macro
      wire [T_ADDR_W-1:0] tile_addr;
      wire [ROW_W-1:0] row;
      reg [ROW_W-1:0] rd_row_q;
      reg rd_macro_q;
      reg [WIDTH-1:0] rd_hold_q;
      wire [COLS*T_WIDTH-1:0] wdata_pad;
      wire [COLS*T_WIDTH-1:0] row_data[0:ROW_SLOTS-1];
      // Columns past the word are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*T_WIDTH-1:0] rd_row_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // Split the address into row and word
      if (ADDR_W > T_ADDR_W) begin : g_rows
        assign row = addr[ADDR_W-1:T_ADDR_W];
        assign tile_addr = addr[T_ADDR_W-1:0];
      end else if (ADDR_W == T_ADDR_W) begin : g_one_row
        assign row = 1'b0;
        assign tile_addr = addr;
      end else begin : g_short
        assign row = 1'b0;
        assign tile_addr = {{(T_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      // Pad the word to whole columns
      if (COLS * T_WIDTH > WIDTH) begin : g_pad
        assign wdata_pad = {{(COLS * T_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // Tile the array
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          alb_ram_sp_tile #(
              .KIND  (KIND),
              .ADDR_W(T_ADDR_W),
              .WIDTH (T_WIDTH)
          ) u_tile (
              .clk  (clk),
              .en   (en && (row == r)),
              .we   (we),
              .addr (tile_addr),
              .wdata(wdata_pad[c*T_WIDTH+:T_WIDTH]),
              .rdata(row_data[r][c*T_WIDTH+:T_WIDTH])
          );
        end
      end

      // Read rows that no address reaches as zero
      for (r = ROWS; r < ROW_SLOTS; r = r + 1) begin : g_no_row
        assign row_data[r] = {(COLS * T_WIDTH) {1'b0}};
      end

      // Keep the read data over writes and idle cycles, as the flop build does
      // The macro's output is defined only after a read.
      always @(posedge clk) begin
        rd_macro_q <= en && !we;
        rd_hold_q  <= rdata;
        if (en && !we) begin
          rd_row_q <= row;
        end
      end

      assign rd_row_data = row_data[rd_row_q];

      always @(*) begin
        rdata = rd_macro_q ? rd_row_data[WIDTH-1:0] : rd_hold_q;
      end
    end
  endgenerate

endmodule
