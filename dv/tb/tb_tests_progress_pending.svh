// Progress of a client beside a full pending buffer

  // Cycles that a request of the quiet client may wait for acceptance, and its own state
  longint unsigned pp_accept_bound;
  bit pp_on;
  bit pp_valid_q;
  bit pp_handshake_q;
  longint unsigned pp_rise;
  bit pp_flagged;
  longint unsigned pp_accept_worst;
  int unsigned pp_accepted;
  int unsigned pp_late;
  longint unsigned pp_full_from;
  longint unsigned pp_full_cycles;

  // Take the cycle at which each request of the quiet client is first presented, and check the
  // cycles to its handshake while the rewrites go on
  always @(posedge clk) begin
    int unsigned client;
    longint unsigned waited;
    client = ALB_NCLI - 1;
    if (!rst_n) begin
      pp_valid_q = 0;
      pp_handshake_q = 0;
    end else begin
      if (cl_req_valid[client] && (!pp_valid_q || pp_handshake_q)) begin
        pp_rise = cycle_now;
        pp_flagged = 0;
      end
      waited = cycle_now - pp_rise;
      if (pp_on && pg_rewrite && cl_req_valid[client] && cl_req_ready[client]) begin
        pp_accepted++;
        if (waited > pp_accept_worst) pp_accept_worst = waited;
        if (waited > pp_accept_bound && !pp_flagged) begin
          pp_late++;
          tb_fail_kind("acceptance bound",
                       $sformatf("client %0d: request presented at run cycle %0d accepted %0d cycles later, bound %0d",
                                 client, pp_rise - pg_start, waited, pp_accept_bound));
        end
      end else if (pp_on && pg_rewrite && cl_req_valid[client] && waited > pp_accept_bound && !pp_flagged) begin
        pp_flagged = 1;
        pp_late++;
        tb_fail_kind("acceptance bound",
                     $sformatf("client %0d ctx %0d va %h: presented at run cycle %0d (request %0d of the client), not accepted after %0d cycles with %0d outstanding in the block (%0d of its own), bound %0d",
                               client, cl_req_ctxid[client*ALB_CTXID_W+:ALB_CTXID_W],
                               cl_req_va[client*ALB_VA_W+:ALB_VA_W], pp_rise - pg_start, u_cli.accepted[client] + 1, waited, u_cli.total_outstanding,
                               u_cli.out_count[client], pp_accept_bound));
      end
      pp_valid_q = cl_req_valid[client];
      pp_handshake_q = cl_req_valid[client] && cl_req_ready[client];
    end
  end

  // Count the cycles with every pending entry taken
  always @(negedge clk) begin
    if (pp_on && pg_rewrite && u_cli.total_outstanding >= ALB_PEND_N) begin
      if (pp_full_from == 0) pp_full_from = cycle_now;
      pp_full_cycles++;
    end
  end

  // Send one read per rewritten context but the last at the start. From cycle 200 keep up to
  // +DEPTH reads of each rewritten client in flight, alternating between its two contexts as in
  // progress_walk_ctx, and two of context 77 from the quiet client.
  task automatic pp_traffic(int unsigned n, int unsigned depth);
    int unsigned id;
    for (int unsigned i = 0; i + 1 < n; i++)
      send(i, 200 + i, 64'h6000_0000 + 64'(i) * 64'h20_0000 + 64'h123, ALB_ACC_READ);
    wait_cycles(200);
    while (pg_feed) begin
      @(negedge clk);
      for (int unsigned i = 0; i + 1 < n; i++)
        while (pg_feed && pg_in_flight(i) < depth) begin
          id = i + (u_cli.accepted[i] + u_cli.queue[i].size() + (u_cli.req_valid[i] ? 1 : 0)) % 2;
          send(i, 200 + id, 64'h6000_0000 + 64'(id) * 64'h20_0000 + 64'(brand(4096)), ALB_ACC_READ);
        end
      while (pg_feed && pg_in_flight(ALB_NCLI - 1) < 2) send(ALB_NCLI - 1, 77, pg_quiet_va(), ALB_ACC_READ);
    end
  endtask

  // Report the quiet client's answers and waits every +EVERY cycles while the rewrites go on
  task automatic pp_monitor(longint unsigned every);
    longint unsigned next;
    next = cycle_now + every;
    while (pg_rewrite) begin
      @(posedge clk);
      if (cycle_now >= next && pg_rewrite) begin
        next += every;
        $display("[%0d] progress_pending: run cycle %0d: client %0d answered %0d (longest %0d cycles), accepted %0d (longest wait %0d cycles%s), %0d outstanding in the block, %0d of its own",
                 cycle_now, cycle_now - pg_start, ALB_NCLI - 1, u_cli.answered[ALB_NCLI-1], pg_worst, pp_accepted,
                 pp_accept_worst, cl_req_valid[ALB_NCLI-1] ?
                 $sformatf(", one presented for %0d", cycle_now - pp_rise) : "",
                 u_cli.total_outstanding, u_cli.out_count[ALB_NCLI-1]);
      end
    end
  endtask

  task automatic t_progress_pending();
    int unsigned n;
    int unsigned depth;
    longint unsigned run;
    string bound_text;
    n = pg_contexts();
    depth = knob("DEPTH", 15);
    pg_bring_up(60, 0, 0);
    pg_radix_world(n);

    // Answer bound: a cold walk of context 77 makes 4 dependent reads (its context fetch and three
    // levels), each within the latency and the beats of every read ID ahead of it, with one more
    // read time for a shared resource. While the rewritten walks hold every walk context, the head
    // of dispatch waits up to 512 cycles of the starve limit and the walk contexts are handed over
    // during the 512 cycles after it, so both are added:
    //   answer = (4 + 1) x (latency + ALB_BEATS x ALB_RD_IDS) + 2 x 512
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(4, u_mem.latency, 0) + 2 * pg_starve_wait(n))));

    // Acceptance bound: the quiet client keeps two requests in flight, so a presented one has at
    // most one of its own outstanding. Once that one is answered, the client holds none and must
    // have its request accepted within one turn of the weight-1 round-robin over every client:
    //   accept = answer + ALB_NCLI
    pp_accept_bound = 64'(knob("ACCEPT_BOUND", int'(pg_bound + ALB_NCLI)));
    bound_text = $sformatf("%s, + %0d cycles of the starve limit and its window", pg_bound_text(4, u_mem.latency, 0),
                           2 * pg_starve_wait(n));
    run = 64'(knob("RUN", 10000));
    pg_watch[ALB_NCLI-1] = 1;
    $display("[%0d] progress_pending: %0d contexts with %0d table lines rewritten, %0d walk contexts, %0d pending entries, clients 0 to %0d with up to %0d reads in flight, client %0d with two of context 77",
             cycle_now, n, pg_word.size(), ALB_WALK_N, ALB_PEND_N, n - 2, depth, ALB_NCLI - 1);
    $display("[%0d] progress_pending: answer %s", cycle_now, bound_text);
    $display("[%0d] progress_pending: acceptance bound %0d cycles from valid = answer bound %0d + %0d cycles of one round-robin turn",
             cycle_now, pp_accept_bound, pg_bound, ALB_NCLI);

    pp_accept_worst = 0;
    pp_accepted = 0;
    pp_late = 0;
    pp_full_from = 0;
    pp_full_cycles = 0;
    pg_start = cycle_now;
    pg_on = 1;
    pp_on = 1;
    pg_rewrite = 1;
    pg_feed = 1;
    fork
      pg_rewriter();
      pp_traffic(n, depth);
      pp_monitor(64'(knob("EVERY", 2000)));
      pg_finish("progress_pending", run);
    join
    pp_on = 0;
    pg_report("progress_pending", bound_text);
    $display("progress_pending: every pending entry taken from run cycle %0d for %0d cycles of the disturbance",
             pp_full_from != 0 ? pp_full_from - pg_start : 0, pp_full_cycles);
    $display("progress_pending: client %0d had %0d requests accepted, the longest wait for acceptance %0d cycles, %0d over the bound of %0d",
             ALB_NCLI - 1, pp_accepted, pp_accept_worst, pp_late, pp_accept_bound);
    agent_report("progress_pending");
  endtask

  initial begin : run_progress_pending
    wait (test_go);
    if (test_name == "progress_pending") begin
      test_found = 1'b1;
      t_progress_pending();
      test_done = 1'b1;
    end
  end
