// One-read one-write RAM wrapper

module alb_ram_1r1w (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  parameter DEPTH = 64;
  parameter ADDR_W = 6;
  parameter WIDTH = 64;
  // Bits of the whole array, when this wrapper is one lane of a wider one
  parameter ARRAY_BITS = DEPTH * WIDTH;

  // Arrays of up to this many bits stay in flops
  localparam FLOP_BITS_MAX = 4096;

  // Register-file macros: 0 is 32x46, 1 is 64x64, 2 is 128x64
  localparam KINDS = 3;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [WIDTH-1:0] rd_data;

  // Macro words
  function integer tile_depth;
    input integer kind;
    begin
      tile_depth = (kind == 0) ? 32 : (kind == 1) ? 64 : 128;
    end
  endfunction

  // Macro address widths
  function integer tile_addr_w;
    input integer kind;
    begin
      tile_addr_w = (kind == 0) ? 5 : (kind == 1) ? 6 : 7;
    end
  endfunction

  // Macro word widths
  function integer tile_width;
    input integer kind;
    begin
      tile_width = (kind == 0) ? 46 : 64;
    end
  endfunction

  // Macro footprints with a 2 um halo, in tenths of um2
  function integer tile_cost;
    input integer kind;
    begin
      tile_cost = (kind == 0) ? 2097 : (kind == 1) ? 3955 : 4647;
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

  localparam USE_MACRO = ARRAY_BITS > FLOP_BITS_MAX;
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

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          ram_mem[wr_addr] <= wr_data;
        end
      end

      // Read port, old data on a same-cycle write
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= ram_mem[rd_addr];
        end
      end
    end else begin : g_macro
      reg wb_valid_q;
      reg [ADDR_W-1:0] wb_addr_q;
      reg [WIDTH-1:0] wb_data_q;
      wire rd_bypass;
      reg rd_macro_q;
      reg [WIDTH-1:0] rd_hold_q;
      wire [T_ADDR_W-1:0] wb_tile_addr;
      wire [T_ADDR_W-1:0] rd_tile_addr;
      wire [ROW_W-1:0] wb_row;
      wire [ROW_W-1:0] rd_row;
      reg [ROW_W-1:0] rd_row_q;
      wire [COLS*T_WIDTH-1:0] wb_data_pad;
      wire [COLS*T_WIDTH-1:0] row_data[0:ROW_SLOTS-1];
      // Columns past the word are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*T_WIDTH-1:0] rd_row_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // Hold each write for one cycle
      // The macro's read of a word written in the same cycle is undefined, so the write reaches
      // the macro a cycle late and a read of that word takes the held data instead. A read in
      // the cycle of the write still gets the old word. The wrapper has no reset, and the valid
      // bit follows wr_en, which is low in reset.
      always @(posedge clk) begin
        wb_valid_q <= wr_en;
        if (wr_en) begin
          wb_addr_q <= wr_addr;
          wb_data_q <= wr_data;
        end
      end

      assign rd_bypass = wb_valid_q && (wb_addr_q == rd_addr);

      // Split the addresses into row and word
      if (ADDR_W > T_ADDR_W) begin : g_rows
        assign wb_row = wb_addr_q[ADDR_W-1:T_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:T_ADDR_W];
        assign wb_tile_addr = wb_addr_q[T_ADDR_W-1:0];
        assign rd_tile_addr = rd_addr[T_ADDR_W-1:0];
      end else if (ADDR_W == T_ADDR_W) begin : g_one_row
        assign wb_row = 1'b0;
        assign rd_row = 1'b0;
        assign wb_tile_addr = wb_addr_q;
        assign rd_tile_addr = rd_addr;
      end else begin : g_short
        assign wb_row = 1'b0;
        assign rd_row = 1'b0;
        assign wb_tile_addr = {{(T_ADDR_W - ADDR_W) {1'b0}}, wb_addr_q};
        assign rd_tile_addr = {{(T_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end

      // Pad the word to whole columns
      if (COLS * T_WIDTH > WIDTH) begin : g_pad
        assign wb_data_pad = {{(COLS * T_WIDTH - WIDTH) {1'b0}}, wb_data_q};
      end else begin : g_no_pad
        assign wb_data_pad = wb_data_q;
      end

      // Tile the array
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          alb_ram_rf_tile #(
              .KIND  (KIND),
              .ADDR_W(T_ADDR_W),
              .WIDTH (T_WIDTH)
          ) u_tile (
              .clk    (clk),
              .rd_en  (rd_en && (rd_row == r)),
              .rd_addr(rd_tile_addr),
              .rd_data(row_data[r][c*T_WIDTH+:T_WIDTH]),
              .wr_en  (wb_valid_q && (wb_row == r)),
              .wr_addr(wb_tile_addr),
              .wr_data(wb_data_pad[c*T_WIDTH+:T_WIDTH])
          );
        end
      end

      // Read rows that no address reaches as zero
      for (r = ROWS; r < ROW_SLOTS; r = r + 1) begin : g_no_row
        assign row_data[r] = {(COLS * T_WIDTH) {1'b0}};
      end

      // Keep the read data until the next read, as the flop build does
      always @(posedge clk) begin
        rd_macro_q <= rd_en && !rd_bypass;
        rd_hold_q  <= rd_en ? wb_data_q : rd_data;
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_row_data = row_data[rd_row_q];

      always @(*) begin
        rd_data = rd_macro_q ? rd_row_data[WIDTH-1:0] : rd_hold_q;
      end
    end
  endgenerate

endmodule
