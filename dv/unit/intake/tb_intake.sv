// Request intake unit test

module tb_intake;

  localparam int NCLI = 16;
  localparam int CLI_W = 4;
  localparam int CRED_W = 4;
  localparam int WEIGHT_W = 4;
  localparam int CTXID_W = 16;
  localparam int VA_W = 64;
  localparam int ACC_W = 2;
  localparam int TAG_W = 8;
  localparam int PEND_N = 64;
  localparam int SHARED = 48;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NCLI-1:0] cl_req_valid;
  logic [NCLI-1:0] cl_req_ready;
  logic [NCLI*CTXID_W-1:0] cl_req_ctxid;
  logic [NCLI*VA_W-1:0] cl_req_va;
  logic [NCLI*ACC_W-1:0] cl_req_acc;
  logic [NCLI*TAG_W-1:0] cl_req_tag;
  logic [NCLI*CRED_W-1:0] rg_in_limit;
  logic [NCLI*WEIGHT_W-1:0] rg_in_weight;
  logic in_pb_valid;
  logic [CLI_W-1:0] in_pb_client;
  logic [CTXID_W-1:0] in_pb_ctxid;
  logic [VA_W-1:0] in_pb_va;
  logic [ACC_W-1:0] in_pb_acc;
  logic [TAG_W-1:0] in_pb_tag;
  logic pb_in_full;
  logic [NCLI-1:0] pb_in_rsp_sent;

  int passed = 0;
  int failed = 0;

  always #5 clk = ~clk;

  alb_intake u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cl_req_valid  (cl_req_valid),
      .cl_req_ready  (cl_req_ready),
      .cl_req_ctxid  (cl_req_ctxid),
      .cl_req_va     (cl_req_va),
      .cl_req_acc    (cl_req_acc),
      .cl_req_tag    (cl_req_tag),
      .rg_in_limit   (rg_in_limit),
      .rg_in_weight  (rg_in_weight),
      .in_pb_valid   (in_pb_valid),
      .in_pb_client  (in_pb_client),
      .in_pb_ctxid   (in_pb_ctxid),
      .in_pb_va      (in_pb_va),
      .in_pb_acc     (in_pb_acc),
      .in_pb_tag     (in_pb_tag),
      .pb_in_full    (pb_in_full),
      .pb_in_rsp_sent(pb_in_rsp_sent)
  );


  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Client model: hold a request until it is taken
  int req_rate = 100;
  bit req_on[NCLI];
  int out_model[NCLI];
  int accepted[NCLI];
  logic [CTXID_W+VA_W+ACC_W+TAG_W-1:0] taken_q;
  int taken_client;

  task automatic new_request(int c);
    cl_req_ctxid[c*CTXID_W+:CTXID_W] <= CTXID_W'($urandom);
    cl_req_va[c*VA_W+:VA_W] <= {$urandom, $urandom};
    cl_req_acc[c*ACC_W+:ACC_W] <= ACC_W'($urandom_range(0, 2));
    cl_req_tag[c*TAG_W+:TAG_W] <= TAG_W'($urandom);
  endtask

  // Pending-buffer model: hold an entry from the cycle after the handshake, free it a cycle
  // before its response, and raise the full flag as the pending buffer does
  int rsp_delay_max = 0;
  bit hold_rsp = 1'b0;
  logic [NCLI-1:0] hold_client = '0;
  int pend_q[$];
  int pend_due[$];
  int free_count;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check(cl_req_ready == '0, "no acceptance in reset");
      cl_req_valid   <= '0;
      pb_in_rsp_sent <= '0;
      taken_client   <= -1;
      pb_in_full     <= 1'b0;
      free_count = PEND_N;
      pend_q.delete();
      pend_due.delete();
      for (int c = 0; c < NCLI; c++) out_model[c] = 0;
    end else begin
      logic [NCLI-1:0] valid_next;
      logic [NCLI-1:0] sent;
      int which;

      // Check the registered request against the one taken, and give it an entry
      if (in_pb_valid) begin
        check(free_count > 0, "allocation finds a free entry");
        free_count--;
        check(taken_client >= 0 && in_pb_client == CLI_W'(taken_client), "in_pb_client");
        check({in_pb_ctxid, in_pb_va, in_pb_acc, in_pb_tag} == taken_q, "in_pb payload");
        pend_q.push_back(int'(in_pb_client));
        pend_due.push_back(cycle + $urandom_range(0, rsp_delay_max));
      end

      // Record the handshake and count outstanding requests
      which = -1;
      for (int c = 0; c < NCLI; c++) begin
        if (cl_req_valid[c] && cl_req_ready[c]) begin
          check(which < 0, "one acceptance a cycle");
          which = c;
          check(out_model[c] < int'(rg_in_limit[c*CRED_W+:CRED_W]), "acceptance within limit");
          out_model[c]++;
          accepted[c]++;
        end
      end
      taken_client <= which;
      if (which >= 0) begin
        taken_q <= {
          cl_req_ctxid[which*CTXID_W+:CTXID_W],
          cl_req_va[which*VA_W+:VA_W],
          cl_req_acc[which*ACC_W+:ACC_W],
          cl_req_tag[which*TAG_W+:TAG_W]
        };
      end

      // Return one request credit per client per cycle, freeing each entry a cycle ahead
      sent = '0;
      if (!hold_rsp) begin
        for (int i = 0; i < pend_q.size(); i++) begin
          if (pend_due[i] <= cycle && !sent[pend_q[i]] && !hold_client[pend_q[i]]) begin
            sent[pend_q[i]] = 1'b1;
            out_model[pend_q[i]]--;
            free_count++;
            pend_q.delete(i);
            pend_due.delete(i);
            i--;
          end
        end
      end
      pb_in_rsp_sent <= sent;
      pb_in_full <= pb_in_full ? free_count == 0 : free_count < 2;

      // Keep each request until taken, then maybe offer another
      valid_next = cl_req_valid;
      for (int c = 0; c < NCLI; c++) begin
        if (cl_req_valid[c] && cl_req_ready[c]) valid_next[c] = 1'b0;
        if (!valid_next[c] && req_on[c] && ($urandom_range(1, 100) <= req_rate)) begin
          valid_next[c] = 1'b1;
          new_request(c);
        end
      end
      cl_req_valid <= valid_next;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_all(int limit, int weight);
    for (int c = 0; c < NCLI; c++) begin
      rg_in_limit[c*CRED_W+:CRED_W] <= CRED_W'(limit);
      rg_in_weight[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_W'(weight);
    end
  endtask

  task automatic clients_on(bit on);
    for (int c = 0; c < NCLI; c++) req_on[c] = on;
  endtask

  task automatic drain();
    clients_on(1'b0);
    hold_rsp = 1'b0;
    wait_cycles(200);
  endtask

  task automatic clear_counts();
    for (int c = 0; c < NCLI; c++) accepted[c] = 0;
  endtask

  // Weighted shares with every client requesting
  task automatic test_shares(input int w[NCLI]);
    int total_w;
    int rounds;
    int total;
    set_all(15, 1);
    for (int c = 0; c < NCLI; c++) rg_in_weight[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_W'(w[c]);
    @(posedge clk);
    total_w = 0;
    for (int c = 0; c < NCLI; c++) total_w += (w[c] == 0) ? 1 : w[c];
    rounds = 20;
    rsp_delay_max = 2;
    clear_counts();
    clients_on(1'b1);
    wait_cycles(rounds * total_w);
    clients_on(1'b0);
    total = 0;
    for (int c = 0; c < NCLI; c++) total += accepted[c];
    check(total >= rounds * total_w - NCLI, $sformatf(
          "one grant a cycle (%0d of %0d)", total, rounds * total_w));
    for (int c = 0; c < NCLI; c++) begin
      int expect_n;
      int weight;
      weight   = (w[c] == 0) ? 1 : w[c];
      expect_n = total * weight / total_w;
      check(accepted[c] >= expect_n - weight && accepted[c] <= expect_n + weight, $sformatf(
            "client %0d weight %0d share %0d expected %0d", c, w[c], accepted[c], expect_n));
    end
    drain();
  endtask

  initial begin
    int seed;
    int w[NCLI];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cl_req_valid = '0;
    cl_req_ctxid = '0;
    cl_req_va = '0;
    cl_req_acc = '0;
    cl_req_tag = '0;
    pb_in_full = 1'b0;
    pb_in_rsp_sent = '0;
    for (int c = 0; c < NCLI; c++) req_on[c] = 1'b0;
    set_all(4, 1);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(2);

    $display("intake: equal weights");
    for (int c = 0; c < NCLI; c++) w[c] = 1;
    test_shares(w);

    $display("intake: weights 1 to 15 and 0");
    for (int c = 0; c < NCLI; c++) w[c] = c;
    test_shares(w);

    $display("intake: random weights");
    for (int c = 0; c < NCLI; c++) w[c] = $urandom_range(0, 15);
    test_shares(w);

    $display("intake: credit limits with responses held");
    set_all(4, 1);
    for (int c = 0; c < NCLI; c++) rg_in_limit[c*CRED_W+:CRED_W] <= CRED_W'(c % 6);
    @(posedge clk);
    hold_rsp = 1'b1;
    clear_counts();
    clients_on(1'b1);
    wait_cycles(300);
    for (int c = 0; c < NCLI; c++) begin
      check(accepted[c] == c % 6, $sformatf("client %0d limit %0d took %0d", c, c % 6, accepted[c]
            ));
    end
    hold_rsp = 1'b0;
    wait_cycles(100);
    for (int c = 0; c < NCLI; c++) begin
      check(c % 6 == 0 ? accepted[c] == 0 : accepted[c] > c % 6, $sformatf(
            "client %0d takes more after credits return (%0d)", c, accepted[c]));
    end
    drain();

    $display("intake: shared entries with responses held");
    set_all(15, 2);
    @(posedge clk);
    hold_rsp = 1'b1;
    clear_counts();
    clients_on(1'b1);
    wait_cycles(300);
    begin
      int total;
      total = 0;
      for (int c = 0; c < NCLI; c++) begin
        total += accepted[c];
        check(accepted[c] >= 1, $sformatf("client %0d holds its first request", c));
      end
      check(total == PEND_N, $sformatf("requests held %0d, expected %0d", total, PEND_N));
    end
    drain();

    $display("intake: first request beside 64 held requests");
    set_all(15, 1);
    @(posedge clk);
    hold_client = 16'h7fff;
    rsp_delay_max = 10;
    clear_counts();
    for (int c = 0; c < NCLI - 1; c++) req_on[c] = 1'b1;
    wait_cycles(300);
    begin
      int total;
      total = 0;
      for (int c = 0; c < NCLI - 1; c++) total += accepted[c];
      check(total == PEND_N - 1, $sformatf("clients 0 to 14 hold %0d, expected %0d", total,
            PEND_N - 1));
    end
    req_on[NCLI-1] = 1'b1;
    wait_cycles(NCLI);
    check(accepted[NCLI-1] >= 1, "client 15 gets its first request in within its turn");
    wait_cycles(2000);
    check(accepted[NCLI-1] >= 100, $sformatf("client 15 keeps going (%0d accepted)",
          accepted[NCLI-1]));
    hold_client = '0;
    drain();
    for (int c = 0; c < NCLI; c++) check(out_model[c] == 0, "all requests returned");

    $display("intake: shared entries under load");
    set_all(15, 1);
    for (int c = 0; c < NCLI; c++) begin
      rg_in_weight[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_W'($urandom_range(0, 15));
    end
    req_rate = 70;
    rsp_delay_max = 80;
    clear_counts();
    clients_on(1'b1);
    wait_cycles(4000);
    for (int c = 0; c < NCLI; c++) check(accepted[c] > 0, $sformatf("client %0d served", c));
    drain();
    for (int c = 0; c < NCLI; c++) check(out_model[c] == 0, "all requests returned");

    $display("intake: random traffic");
    set_all(4, 1);
    for (int c = 0; c < NCLI; c++) begin
      rg_in_limit[c*CRED_W+:CRED_W] <= CRED_W'($urandom_range(1, 15));
      rg_in_weight[c*WEIGHT_W+:WEIGHT_W] <= WEIGHT_W'($urandom_range(0, 15));
    end
    req_rate = 30;
    rsp_delay_max = 40;
    clients_on(1'b1);
    wait_cycles(4000);
    drain();
    for (int c = 0; c < NCLI; c++) check(out_model[c] == 0, "all requests returned");

    $display("intake: reset in mid-traffic");
    req_rate = 60;
    rsp_delay_max = 30;
    set_all(3, 2);
    clients_on(1'b1);
    wait_cycles(300);
    rst_n <= 1'b0;
    wait_cycles(3);
    // Offer a request in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    cl_req_valid = 16'h0001;
    clear_counts();
    wait_cycles(300);
    check(accepted[0] > 0, "request offered at reset release is taken");
    drain();
    for (int c = 0; c < NCLI; c++) check(out_model[c] == 0, "all requests returned after reset");

    // Count the failed assertions of the bound checkers
    failed += alb_chk_pkg::failures();
    $display("intake: %0d checks passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "intake: failures");
    $finish;
  end

endmodule
