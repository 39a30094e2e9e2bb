// Progress of reads joined to writes whose A/D update fails

  // Bound in cycles from a read's acceptance to its response, with every AtomicCompare to the leaf
  // failing. A round is one AtomicCompare to the leaf line and the fill after it: the hold from its
  // issue to its R and B (amo_latency), the read of the line (latency and the beats), the check turn
  // (at most 8 cycles) and 28 cycles to create and issue the next AtomicCompare and to send the
  // responses. In each round one walk holding a PTE of the line sends its AtomicCompare and the
  // others drop that PTE. The walks are picked for their check in turn, so the walk that the read
  // joined sends its own AtomicCompare within one round per walk context. The read then walks alone,
  // which takes no joins and so no replays: a walk context within the starve limit of 512 cycles
  // and one round more, and one hold and one fill. The first walks also fetch the context and read
  // three levels cold, each read behind the beats of every other read ID.
  //   bound = (ALB_WALK_N + 2) x (amo_latency + latency + ALB_BEATS + 36) + 512
  //           + 4 x (latency + ALB_BEATS x ALB_RD_IDS)
  function automatic longint unsigned pa_bound(int unsigned latency, int unsigned amo_latency);
    return 64'(ALB_WALK_N + 2) * 64'(amo_latency + latency + ALB_BEATS + 36) + 64'd512 +
           64'd4 * 64'(latency + ALB_BEATS * ALB_RD_IDS);
  endfunction

  // Longest wait of a watched request still outstanding
  function automatic longint unsigned pa_oldest();
    longint unsigned oldest;
    oldest = 0;
    for (int i = 0; i < ALB_NCLI; i++)
      if (pg_watch[i])
        for (int t = 0; t < 256; t++)
          if (u_cli.out_valid[i][t] && cycle_now - u_cli.out_cycle[i][t] > oldest)
            oldest = cycle_now - u_cli.out_cycle[i][t];
    return oldest;
  endfunction

  task automatic t_progress_amo_join();
    string mode;
    bit hashed;
    bit sweep;
    int unsigned rlat;
    int unsigned alat;
    int unsigned writers;
    int unsigned every;
    longint unsigned run;
    longint unsigned va;
    longint unsigned ppn;
    longint unsigned word;
    ctx_t h;
    string what;
    string bound_text;
    what = "progress_amo_join";
    va = 64'h1234_5000;
    ppn = 64'h4_5600;
    mode = knob_s("MODE", "radix");
    hashed = mode == "hashed";
    if (!hashed && mode != "radix") tb_fail($sformatf("%s: +MODE=%s, expected radix or hashed", what, mode));

    // Draw the latencies and the writer count from the seed with +SWEEP=1, unless given
    sweep = knob("SWEEP", 0) != 0;
    rlat = sweep ? 20 + brand(81) : 54;
    alat = sweep ? 10 + brand(51) : 51;
    writers = sweep ? 4 + brand(11) : 8;
    rlat = knob("RLAT", rlat);
    alat = knob("ALAT", alat);
    writers = knob("WRITERS", writers);
    if (writers < 1 || writers >= ALB_NCLI) begin
      tb_fail($sformatf("%s: +WRITERS=%0d, expected 1 to %0d", what, writers, ALB_NCLI - 1));
      writers = 8;
    end
    run = 64'(knob("RUN", 20000));
    every = knob("EVERY", 2000);

    // Fixed latencies, every ready high, one reorderable read per ID and no gaps between beats
    pg_bring_up(rlat, 0, 1);
    u_mem.amo_latency = alat;
    u_mem.amo_latency_max = alat;

    // Fail every AtomicCompare on R, on B or on both, with SLVERR or DECERR
    u_mem.amo_err_pct = 100;
    u_mem.decerr_pct = 50;

    // Map the page with V, R, W and A set and D clear
    if (!hashed) begin
      ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, 0, 1, 0);
      map_page(ctxs[1], va, ALB_SIZE_4K, ppn, PTE_V | PTE_R | PTE_W | PTE_A);
      word = s1_slot(ctxs[1], va, 0);
    end else begin
      h = nested_hashed_ctx(1, 0, 0, 1, 1, 15'(ALB_SIZE_4K), 1, 0);
      hput(h, 1, 0, 2, va, ALB_SIZE_4K, ppn, PTE_V | PTE_R | PTE_W | PTE_A);
      word = hbucket(h, 0) + 32;
    end

    pg_bound = 64'(knob("BOUND", int'(pa_bound(rlat, alat))));
    bound_text = $sformatf("bound %0d cycles = (%0d walk contexts + 2) x (%0d AtomicCompare latency + %0d read latency + %0d beats + 36) + 512 + 4 x (%0d + %0d beats x %0d read IDs)",
                           pg_bound, ALB_WALK_N, alat, rlat, ALB_BEATS, rlat, ALB_BEATS, ALB_RD_IDS);
    for (int i = int'(writers); i < ALB_NCLI; i++) pg_watch[i] = 1;
    $display("[%0d] %s: %s, leaf word %h, writes from clients 0 to %0d, reads from %0d to %0d watched, %0d cycles, %s",
             cycle_now, what, mode, word, writers - 1, writers, ALB_NCLI - 1, run, bound_text);

    // Keep fifteen writes or reads of the page in flight per client
    pg_start = cycle_now;
    pg_on = 1;
    pg_feed = 1;
    fork
      while (pg_feed) begin
        for (int unsigned i = 0; i < ALB_NCLI; i++)
          while (pg_feed && pg_in_flight(i) < 15)
            if (i < writers) send_expect(i, 1, va, ALB_ACC_WRITE, ALB_FAULT_ACCESS, 0);
            else send_expect(i, 1, va, ALB_ACC_READ, ALB_FAULT_NONE, ppn);
        @(negedge clk);
      end
      while (pg_feed) begin
        @(posedge clk);
        if (pg_feed && (cycle_now - pg_start) % every == 0)
          $display("[%0d] %s: %0d responses, %0d AtomicCompares, the longest wait of a read %0d cycles, the oldest read waiting %0d cycles",
                   cycle_now, what, u_cli.total_answered, u_mem.amos_seen, pg_worst, pa_oldest());
      end
      pg_finish(what, run);
    join

    // Report the faults and AtomicCompares, and check every answer and the bound
    for (int k = 0; k < 8; k++)
      if (u_cli.fault_count[k] != 0) $display("%s: %0d responses with fault %0d", what, u_cli.fault_count[k], k);
    $display("%s: %0d AtomicCompares, %0d failed, %0d plain writes", what, u_mem.amos_seen, u_mem.amo_errors_sent,
             u_mem.writes_seen);
    if (u_mem.amos_seen == 0) tb_fail($sformatf("%s: no AtomicCompare was made", what));
    pg_report(what, bound_text);
  endtask

  initial begin : run_progress_amo_join
    wait (test_go);
    if (test_name == "progress_amo_join") begin
      test_found = 1'b1;
      t_progress_amo_join();
      test_done = 1'b1;
    end
  end
