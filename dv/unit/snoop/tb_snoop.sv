// Snoop unit test

module tb_snoop;

  localparam int PA_W = 56;
  localparam int LINE_W = 50;
  localparam int LINE_SHIFT = 6;
  localparam int HOLD_N = 4;
  localparam int CASCADE_CYCLES = 11;
  localparam int CR_LATEST = CASCADE_CYCLES + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic snp_ac_valid;
  logic snp_ac_ready;
  logic [PA_W-1:0] snp_ac_addr;
  logic snp_ac_kind;
  logic snp_cr_valid;
  logic snp_cr_ready;
  logic wc_busy;
  logic sn_lb_inv_valid;
  logic [LINE_W-1:0] sn_lb_inv_line;
  logic sn_cc_inv_valid;
  logic [LINE_W-1:0] sn_cc_inv_line;
  logic sn_wc_inv_valid;
  logic [LINE_W-1:0] sn_wc_inv_line;
  logic sn_we_inv_valid;
  logic [LINE_W-1:0] sn_we_inv_line;
  logic sn_pb_inv_valid;
  logic [15:0] sn_pb_inv_ctxid;
  logic [PA_W-1:0] rg_cc_base;
  logic [HOLD_N-1:0] sn_ax_win_valid;
  logic [HOLD_N*LINE_W-1:0] sn_ax_win_line;

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  always #5 clk = ~clk;

  alb_snoop u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .snp_ac_valid   (snp_ac_valid),
      .snp_ac_ready   (snp_ac_ready),
      .snp_ac_addr    (snp_ac_addr),
      .snp_ac_kind    (snp_ac_kind),
      .snp_cr_valid   (snp_cr_valid),
      .snp_cr_ready   (snp_cr_ready),
      .wc_busy        (wc_busy),
      .rg_cc_base     (rg_cc_base),
      .sn_lb_inv_valid(sn_lb_inv_valid),
      .sn_lb_inv_line (sn_lb_inv_line),
      .sn_cc_inv_valid(sn_cc_inv_valid),
      .sn_cc_inv_line (sn_cc_inv_line),
      .sn_wc_inv_valid(sn_wc_inv_valid),
      .sn_wc_inv_line (sn_wc_inv_line),
      .sn_we_inv_valid(sn_we_inv_valid),
      .sn_we_inv_line (sn_we_inv_line),
      .sn_pb_inv_valid(sn_pb_inv_valid),
      .sn_pb_inv_ctxid(sn_pb_inv_ctxid),
      .sn_ax_win_valid(sn_ax_win_valid),
      .sn_ax_win_line (sn_ax_win_line)
  );

  // The checker sees no read port here
  alb_snoop_chk u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .ac_valid    (snp_ac_valid),
      .ac_ready    (snp_ac_ready),
      .ac_addr     (snp_ac_addr),
      .ac_kind     (snp_ac_kind),
      .cr_valid    (snp_cr_valid),
      .cr_ready    (snp_cr_ready),
      .wc_busy     (wc_busy),
      .inv_valid   (sn_we_inv_valid),
      .inv_line    (sn_we_inv_line),
      .cc_base     (rg_cc_base),
      .pb_inv_valid(sn_pb_inv_valid),
      .pb_inv_ctxid(sn_pb_inv_ctxid),
      .win_valid   (sn_ax_win_valid),
      .win_line    (sn_ax_win_line),
      .ar_valid    (1'b0),
      .ar_ready    (1'b0),
      .ar_addr     ('0)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t cycle %0d: %s", $time, cycle, what);
    end
  endtask

  // Stimulus settings
  int ac_rate = 50;
  int inv_rate = 70;
  int cr_rate = 100;
  int busy_max = 8;
  bit busy_stuck = 1'b0;
  bit traffic_on = 1'b0;
  int line_pool = 6;

  // Scoreboard
  typedef struct {
    bit inv;
    logic [LINE_W-1:0] line;
    int ac_cycle;
    bit applied;
    bit idle_seen;
  } snoop_t;

  snoop_t sb_q[$];
  int busy_until = 0;
  int total_ac = 0;
  int total_inv = 0;
  int total_cr = 0;
  int max_held = 0;
  int ready_full_seen = 0;
  bit reset_seen = 1'b0;
  int pb_applied = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Walk-cache model: busy for a while after each application
  always @(posedge clk) begin
    if (!rst_n) begin
      wc_busy <= 1'b0;
      busy_until = 0;
    end else begin
      if (sn_wc_inv_valid) begin
        int end_at;
        end_at = cycle + 3 + $urandom_range(0, busy_max);
        if (end_at > busy_until) busy_until = end_at;
      end
      wc_busy <= busy_stuck || ((cycle + 1 <= busy_until) && (cycle + 1 >= busy_until - busy_max)) ||
                 ($urandom_range(0, 99) < 5);
    end
  end

  function automatic int held_count();
    int n = 0;
    foreach (sb_q[i]) if (sb_q[i].inv) n++;
    return n;
  endfunction

  function automatic logic [PA_W-1:0] pick_addr();
    logic [LINE_W-1:0] line;
    line = LINE_W'(64'h0000_1234_5000 + $urandom_range(0, line_pool - 1));
    return {line, LINE_SHIFT'($urandom)};
  endfunction

  // Port model and checks
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      if (reset_seen) begin
        check(!snp_ac_ready && !snp_cr_valid && (sn_ax_win_valid == '0) && !sn_we_inv_valid,
              "outputs idle in reset");
      end
      sb_q.delete();
    end else begin
      bit ac_fire;
      bit cr_fire;
      snoop_t s;
      int held;

      ac_fire = snp_ac_valid && snp_ac_ready;
      cr_fire = snp_cr_valid && snp_cr_ready;
      held = held_count();

      // Every holder gets the same application, one cycle after its AC
      check((sn_lb_inv_valid == sn_we_inv_valid) && (sn_cc_inv_valid == sn_we_inv_valid) &&
            (sn_wc_inv_valid == sn_we_inv_valid), "holders applied together");
      check(!sn_pb_inv_valid || sn_we_inv_valid, "pending buffer applied with the holders");
      if (sn_we_inv_valid) begin
        bit found;
        found = 1'b0;
        check((sn_lb_inv_line == sn_we_inv_line) && (sn_cc_inv_line == sn_we_inv_line) &&
              (sn_wc_inv_line == sn_we_inv_line), "holders see one line");
        begin
          logic [LINE_W-1:0] offset;
          offset = sn_we_inv_line - rg_cc_base[PA_W-1:LINE_SHIFT];
          check(sn_pb_inv_valid == (offset < 65536), "context entry found in the table only");
          if (sn_pb_inv_valid) check(sn_pb_inv_ctxid == offset[15:0], "context ID of the line");
          if (sn_pb_inv_valid) pb_applied++;
        end
        foreach (sb_q[i]) begin
          if (!found && sb_q[i].inv && !sb_q[i].applied) begin
            found = 1'b1;
            sb_q[i].applied = 1'b1;
            check(sb_q[i].line == sn_we_inv_line, "applied line");
            check(sb_q[i].ac_cycle + 1 == cycle, "applied in the cycle after AC");
          end
        end
        check(found, "application of a snoop");
      end

      // The walk cache counts as idle for a snoop from the third cycle after application
      foreach (sb_q[i]) begin
        if (sb_q[i].inv && sb_q[i].applied && !wc_busy && (cycle >= sb_q[i].ac_cycle + 4)) begin
          sb_q[i].idle_seen = 1'b1;
        end
      end

      // Held lines and their windows, from the cycle after the AC handshake
      begin
        logic [LINE_W-1:0] want[$];
        int win_n;
        win_n = 0;
        foreach (sb_q[i]) if (sb_q[i].inv) want.push_back(sb_q[i].line);
        for (int w = 0; w < HOLD_N; w++) begin
          if (sn_ax_win_valid[w]) begin
            int k[$];
            win_n++;
            k = want.find_first_index(x) with (x == sn_ax_win_line[w*LINE_W+:LINE_W]);
            check(k.size() > 0, "window names a held line");
            if (k.size() > 0) want.delete(k[0]);
          end
        end
        check(want.size() == 0, "every held line has a window");
        check(win_n <= HOLD_N, "at most four windows");
      end

      // Ready only with room for another snoop
      if (held >= HOLD_N) begin
        check(!snp_ac_ready, "AC refused while four lines are held");
        ready_full_seen++;
      end
      check(!snp_ac_ready || (sb_q.size() < HOLD_N), "ready with room");

      // The head gets its CR within the bound
      if (sb_q.size() > 0) begin
        int due;
        due = sb_q[0].inv ? sb_q[0].ac_cycle + 1 + CR_LATEST : sb_q[0].ac_cycle + 1;
        if (cycle >= due) check(snp_cr_valid, "CR within the bound");
      end

      // CR only for an outstanding snoop, in AC order, after application and the cascade
      check(!snp_cr_valid || (sb_q.size() > 0), "CR with a snoop outstanding");
      if (cr_fire && sb_q.size() > 0) begin
        s = sb_q.pop_front();
        total_cr++;
        if (s.inv) begin
          check(s.applied, "CR after application");
          check(cycle >= s.ac_cycle + 5, "CR at least five cycles after AC");
          check(s.idle_seen || (cycle >= s.ac_cycle + 1 + CR_LATEST),
                "CR after the walk cache went idle or the cascade bound");
        end
      end

      if (ac_fire) begin
        s.inv = snp_ac_kind;
        s.line = snp_ac_addr[PA_W-1:LINE_SHIFT];
        s.ac_cycle = cycle;
        s.applied = 1'b0;
        s.idle_seen = 1'b0;
        sb_q.push_back(s);
        total_ac++;
        if (snp_ac_kind) total_inv++;
      end
      if (held_count() > max_held) max_held = held_count();

      // Keep AC until taken, then maybe offer another
      if (ac_fire || !snp_ac_valid) begin
        if (traffic_on && ($urandom_range(1, 100) <= ac_rate)) begin
          snp_ac_valid <= 1'b1;
          snp_ac_addr  <= pick_addr();
          snp_ac_kind  <= ($urandom_range(1, 100) <= inv_rate);
        end else begin
          snp_ac_valid <= 1'b0;
        end
      end
      snp_cr_ready <= ($urandom_range(1, 100) <= cr_rate);
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    cr_rate = 100;
    busy_stuck = 1'b0;
    wait_cycles(60);
    check(sb_q.size() == 0, "every snoop answered");
  endtask

  // Reset with an AC in the first cycle after it
  task automatic reset_with_ac(int low_cycles);
    int ready_seen_at;
    @(negedge clk);
    rst_n = 1'b0;
    snp_ac_valid = 1'b0;
    repeat (low_cycles) @(negedge clk);
    check(!snp_ac_ready && !snp_cr_valid, "ports idle in reset");
    rst_n = 1'b1;
    snp_ac_valid = 1'b1;
    snp_ac_kind = 1'b1;
    snp_ac_addr = pick_addr();
    snp_cr_ready = 1'b1;
    @(posedge clk);
    check(!snp_ac_ready, "ready low up to the first edge after reset");
    @(negedge clk);
    check(snp_ac_ready, "ready high before the second edge after reset");
    ready_seen_at = cycle;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_snoop: seed %0d", seed);
    snp_ac_valid = 1'b0;
    snp_ac_addr = '0;
    snp_ac_kind = 1'b0;
    snp_cr_ready = 1'b0;
    // The table starts two lines into the pool of snooped lines
    rg_cc_base = {LINE_W'(64'h0000_1234_5002), 6'h0};

    // Leave reset with a snoop waiting
    $display("tb_snoop: AC in the first cycle after reset");
    wait_cycles(3);
    reset_with_ac(2);
    wait_cycles(30);
    check(total_ac == 1 && total_cr == 1, "first snoop answered");

    // Random traffic with CR backpressure
    $display("tb_snoop: random traffic, CR backpressure");
    traffic_on = 1'b1;
    ac_rate = 70;
    cr_rate = 40;
    wait_cycles(3000);
    drain();

    // Slow CR fills the four places
    $display("tb_snoop: four held lines");
    traffic_on = 1'b1;
    ac_rate = 100;
    inv_rate = 100;
    cr_rate = 5;
    wait_cycles(1500);
    drain();
    check(max_held == HOLD_N, "four lines held at once");
    check(ready_full_seen > 0, "AC refused while full");

    // A walk cache that stays busy answers at the cascade bound
    $display("tb_snoop: walk cache busy, cascade bound");
    traffic_on = 1'b1;
    ac_rate = 30;
    inv_rate = 80;
    busy_stuck = 1'b1;
    wait_cycles(1500);
    drain();

    // Observe snoops only, same lines, long cascades
    $display("tb_snoop: mixed kinds on two lines");
    traffic_on = 1'b1;
    line_pool = 2;
    inv_rate = 50;
    busy_max = 12;
    cr_rate = 70;
    wait_cycles(2000);
    drain();

    // A table whose base sits below a 64 Ki-line boundary
    $display("tb_snoop: context table across a 64 Ki-line boundary");
    rg_cc_base = {LINE_W'(64'h0000_1233_FFFE), 6'h0};
    traffic_on = 1'b1;
    line_pool = 6;
    cr_rate = 80;
    wait_cycles(1000);
    drain();
    rg_cc_base = {LINE_W'(64'h0000_1234_5002), 6'h0};

    // Reset in the middle of traffic, then an AC at once
    $display("tb_snoop: reset in mid traffic");
    for (int r = 0; r < 8; r++) begin
      traffic_on = 1'b1;
      ac_rate = 80;
      cr_rate = 30;
      line_pool = 4;
      wait_cycles($urandom_range(5, 60));
      traffic_on = 1'b0;
      reset_with_ac($urandom_range(1, 4));
      wait_cycles(2);
    end
    drain();

    $display("tb_snoop: %0d snoops, %0d invalidating, %0d CRs, %0d in the context table", total_ac,
             total_inv, total_cr, pb_applied);
    check(pb_applied > 0, "snoops of context-table lines seen");
    // Count the failed assertions of the bound checkers
    failed += alb_chk_pkg::failures();
    if (failed == 0) $display("PASS tb_snoop: %0d checks", passed);
    else $display("FAIL tb_snoop: %0d of %0d checks failed", failed, passed + failed);
    if (failed != 0) $fatal(1, "tb_snoop failed");
    $finish;
  end

endmodule
