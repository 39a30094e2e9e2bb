// RAM wrapper unit test

module tb_ram;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int n_pass = 0;
  int n_fail = 0;
  int seed = 1;

  always #5 clk = ~clk;

  // One-read one-write shapes: the walk-cache and context-cache payloads, a 4,096-bit array in
  // flops, the line-buffer bank as one of four in a 16 Kbit array, a depth that is no power of
  // two and a word narrower than one macro
  localparam int R_N = 6;
  localparam int R_DEPTH[R_N] = '{256, 64, 32, 32, 100, 200};
  localparam int R_ADDR_W[R_N] = '{8, 6, 5, 5, 7, 8};
  localparam int R_WIDTH[R_N] = '{55, 199, 128, 128, 50, 30};
  localparam int R_ARRAY_BITS[R_N] = '{256 * 55, 64 * 199, 32 * 128, 4 * 32 * 128, 100 * 50, 200 * 30};

  // One-port shapes
  localparam int S_N = 5;
  localparam int S_DEPTH[S_N] = '{256, 64, 32, 2048, 300};
  localparam int S_ADDR_W[S_N] = '{8, 6, 5, 11, 9};
  localparam int S_WIDTH[S_N] = '{55, 199, 128, 16, 70};

  // Count one comparison of read data
  task automatic check(input string name, input int cycle, input logic [255:0] got,
                       input logic [255:0] want);
    if (got === want) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 10) $error("ram: %s cycle %0d read %h, expected %h", name, cycle, got, want);
    end
  endtask

  genvar g;

  // One-read one-write wrappers against a reference array
  for (g = 0; g < R_N; g++) begin : g_1r1w
    localparam int DEPTH = R_DEPTH[g];
    localparam int ADDR_W = R_ADDR_W[g];
    localparam int WIDTH = R_WIDTH[g];

    logic wr_en = 1'b0;
    logic [ADDR_W-1:0] wr_addr = '0;
    logic [WIDTH-1:0] wr_data = '0;
    logic rd_en = 1'b0;
    logic [ADDR_W-1:0] rd_addr = '0;
    logic [WIDTH-1:0] rd_data;
    logic [WIDTH-1:0] ref_mem[DEPTH];
    bit ref_known[DEPTH];
    logic [WIDTH-1:0] want;
    bit want_known = 1'b0;

    alb_ram_1r1w #(
        .DEPTH     (DEPTH),
        .ADDR_W    (ADDR_W),
        .WIDTH     (WIDTH),
        .ARRAY_BITS(R_ARRAY_BITS[g])
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    // Pick an address, often one of a few, so that reads meet recent writes
    function automatic logic [ADDR_W-1:0] pick();
      return (ADDR_W)'(($urandom_range(0, 3) == 0) ? $urandom_range(0, DEPTH - 1) : $urandom_range(0, 3));
    endfunction

    // Drive a random access away from the clock edge
    always @(negedge clk) begin
      wr_en <= $urandom_range(0, 2) != 0;
      wr_addr <= pick();
      wr_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      rd_en <= $urandom_range(0, 2) != 0;
      rd_addr <= pick();
    end

    // Update the reference and compare, the read seeing the old word
    always @(posedge clk) begin
      if (want_known)
        check($sformatf("1r1w %0dx%0d of %0d bits", DEPTH, WIDTH, R_ARRAY_BITS[g]), $time / 10,
              256'(rd_data), 256'(want));
      if (rd_en) begin
        want = ref_mem[rd_addr];
        want_known = ref_known[rd_addr];
      end
      if (wr_en) begin
        ref_mem[wr_addr] = wr_data;
        ref_known[wr_addr] = 1'b1;
      end
    end
  end

  // One-port wrappers against a reference array
  for (g = 0; g < S_N; g++) begin : g_1p
    localparam int DEPTH = S_DEPTH[g];
    localparam int ADDR_W = S_ADDR_W[g];
    localparam int WIDTH = S_WIDTH[g];

    logic en = 1'b0;
    logic we = 1'b0;
    logic [ADDR_W-1:0] addr = '0;
    logic [WIDTH-1:0] wdata = '0;
    logic [WIDTH-1:0] rdata;
    logic [WIDTH-1:0] ref_mem[DEPTH];
    bit ref_known[DEPTH];
    logic [WIDTH-1:0] want;
    bit want_known = 1'b0;

    alb_ram_1p #(
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W),
        .WIDTH (WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    always @(negedge clk) begin
      en <= $urandom_range(0, 3) != 0;
      we <= $urandom_range(0, 1) != 0;
      addr <= (ADDR_W)'(($urandom_range(0, 3) == 0) ? $urandom_range(0, DEPTH - 1) : $urandom_range(0, 3));
      wdata <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end

    always @(posedge clk) begin
      if (want_known) check($sformatf("1p %0dx%0d", DEPTH, WIDTH), $time / 10, 256'(rdata), 256'(want));
      if (en && we) begin
        ref_mem[addr] = wdata;
        ref_known[addr] = 1'b1;
      end else if (en) begin
        want = ref_mem[addr];
        want_known = ref_known[addr];
      end
    end
  end

  // Lane-write wrapper in the line buffer's shape, 32 lines of four 128-bit beats
  localparam int L_DEPTH = 32;
  localparam int L_ADDR_W = 5;
  localparam int L_WIDTH = 512;
  localparam int L_LANES = 4;
  localparam int L_LANE_W = L_WIDTH / L_LANES;

  logic l_wr_en = 1'b0;
  logic [L_LANES-1:0] l_wr_lane = '0;
  logic [L_ADDR_W-1:0] l_wr_addr = '0;
  logic [L_WIDTH-1:0] l_wr_data = '0;
  logic l_rd_en = 1'b0;
  logic [L_ADDR_W-1:0] l_rd_addr = '0;
  logic [L_WIDTH-1:0] l_rd_data;
  logic [L_WIDTH-1:0] l_ref_mem[L_DEPTH];
  logic [L_WIDTH-1:0] l_want;
  bit l_want_known = 1'b0;

  alb_ram_1r1w_lanes #(
      .DEPTH (L_DEPTH),
      .ADDR_W(L_ADDR_W),
      .WIDTH (L_WIDTH),
      .LANES (L_LANES)
  ) u_lanes (
      .clk    (clk),
      .wr_en  (l_wr_en),
      .wr_lane(l_wr_lane),
      .wr_addr(l_wr_addr),
      .wr_data(l_wr_data),
      .rd_en  (l_rd_en),
      .rd_addr(l_rd_addr),
      .rd_data(l_rd_data)
  );

  // Write whole lines first, then single beats and reads
  always @(negedge clk) begin
    l_wr_en <= $urandom_range(0, 2) != 0;
    l_wr_lane <= ($time < 10 * L_DEPTH) ? '1 : L_LANES'($urandom_range(1, (1 << L_LANES) - 1));
    l_wr_addr <= ($time < 10 * L_DEPTH) ? L_ADDR_W'($time / 10) : L_ADDR_W'($urandom_range(0, 3));
    for (int i = 0; i < L_WIDTH / 32; i++) l_wr_data[i*32+:32] <= $urandom;
    l_rd_en <= ($time >= 10 * L_DEPTH) && ($urandom_range(0, 2) != 0);
    l_rd_addr <= L_ADDR_W'($urandom_range(0, 3));
  end

  always @(posedge clk) begin
    if (l_want_known) check("1r1w lanes 32x512", $time / 10, l_rd_data[255:0], l_want[255:0]);
    if (l_want_known) check("1r1w lanes 32x512", $time / 10, l_rd_data[511:256], l_want[511:256]);
    if (l_rd_en) begin
      l_want = l_ref_mem[l_rd_addr];
      l_want_known = 1'b1;
    end
    if (l_wr_en) begin
      for (int i = 0; i < L_LANES; i++) begin
        if (l_wr_lane[i]) l_ref_mem[l_wr_addr][i*L_LANE_W+:L_LANE_W] = l_wr_data[i*L_LANE_W+:L_LANE_W];
      end
    end
  end

  initial begin
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("ram: %0d cycles of random reads and writes on %0d one-read one-write, %0d one-port and one lane-write shape",
             CYCLES, R_N, S_N);
    repeat (CYCLES) @(posedge clk);
    $display("ram: %0d checks passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "ram: %0d checks passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
