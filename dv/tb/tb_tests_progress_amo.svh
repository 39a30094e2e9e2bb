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
  // Over a second stage (+MODE=nested) a round reads round_reads lines one after another (the
  // first-stage leaf line, and with the guest leaf table's D clear the second-stage leaf line that
  // its AtomicCompare goes to as well), and the cold reads are the context, the three first-stage
  // levels each behind the second-stage walk of its table, and the final second-stage walk, which
  // the read walking alone also makes, with a second-stage walk of the leaf table again as a write
  // when its D is clear.
  //   bound = (ALB_WALK_N + 2) x (amo_latency + round_reads x (latency + ALB_BEATS) + 36) + 512
  //           + (cold_reads + 1) x (latency + ALB_BEATS x ALB_RD_IDS)
  function automatic longint unsigned pa_bound(int unsigned latency, int unsigned amo_latency,
                                               int unsigned round_reads = 1, int unsigned cold_reads = 3);
    return 64'(ALB_WALK_N + 2) * 64'(amo_latency + round_reads * (latency + ALB_BEATS) + 36) + 64'd512 +
           64'(cold_reads + 1) * 64'(latency + ALB_BEATS * ALB_RD_IDS);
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
    bit nested;
    bit sweep;
    int unsigned s2d;
    int unsigned round_reads;
    int unsigned cold_reads;
    longint unsigned rsp_ppn;
    longint unsigned gpa;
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
    nested = mode == "nested";
    if (!hashed && !nested && mode != "radix")
      tb_fail($sformatf("%s: +MODE=%s, expected radix, hashed or nested", what, mode));
    // Under +MODE=nested, +S2D=1 clears D of the guest leaf table's second-stage leaf, so that the
    // update of the first-stage leaf needs a D update of that leaf first, and +S2D=2 clears D of the
    // final page's second-stage leaf
    s2d = knob("S2D", 0);
    if (s2d > 2 || (s2d != 0 && !nested)) begin
      tb_fail($sformatf("%s: +S2D=%0d, expected 0, or 1 or 2 with +MODE=nested", what, s2d));
      s2d = 0;
    end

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

    // Map the page with V, R, W and A set and D clear. Over a second stage the page and the leaf
    // table have their second-stage leaves with A and D set, but for the D that +S2D clears.
    round_reads = 1;
    cold_reads = 3;
    rsp_ppn = ppn;
    if (nested) begin
      ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, knob("S2MODE", ALB_S2_SV39X4), 1, 0);
      map_page(ctxs[1], va, ALB_SIZE_4K, ppn, PTE_V | PTE_R | PTE_W | PTE_A);
      word = s1_slot(ctxs[1], va, 0);
      rsp_ppn = ppn + (GUEST_OFFSET >> 12);
      cold_reads = 3 * (top_level(ctxs[1].s2mode) + 2) + top_level(ctxs[1].s2mode) + 1;
      if (s2d == 1) begin
        gpa = (word - GUEST_OFFSET) & ~64'hFFF;
        mem_write(s2_slot(ctxs[1], gpa, 0), make_pte((gpa + GUEST_OFFSET) >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A));
        round_reads = 2;
        cold_reads += top_level(ctxs[1].s2mode) + 1;
      end else if (s2d == 2) begin
        mem_write(s2_slot(ctxs[1], ppn << 12, 0), make_pte(rsp_ppn, PTE_V | PTE_RWX | PTE_U | PTE_A));
      end
    end else if (!hashed) begin
      ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, 0, 1, 0);
      map_page(ctxs[1], va, ALB_SIZE_4K, ppn, PTE_V | PTE_R | PTE_W | PTE_A);
      word = s1_slot(ctxs[1], va, 0);
    end else begin
      h = nested_hashed_ctx(1, 0, 0, 1, 1, 15'(ALB_SIZE_4K), 1, 0);
      hput(h, 1, 0, 2, va, ALB_SIZE_4K, ppn, PTE_V | PTE_R | PTE_W | PTE_A);
      word = hbucket(h, 0) + 32;
    end

    pg_bound = 64'(knob("BOUND", int'(pa_bound(rlat, alat, round_reads, cold_reads))));
    if (round_reads == 1 && cold_reads == 3)
      bound_text = $sformatf("bound %0d cycles = (%0d walk contexts + 2) x (%0d AtomicCompare latency + %0d read latency + %0d beats + 36) + 512 + 4 x (%0d + %0d beats x %0d read IDs)",
                             pg_bound, ALB_WALK_N, alat, rlat, ALB_BEATS, rlat, ALB_BEATS, ALB_RD_IDS);
    else
      bound_text = $sformatf("bound %0d cycles = (%0d walk contexts + 2) x (%0d AtomicCompare latency + %0d x (%0d read latency + %0d beats) + 36) + 512 + (%0d cold reads + 1) x (%0d + %0d beats x %0d read IDs)",
                             pg_bound, ALB_WALK_N, alat, round_reads, rlat, ALB_BEATS, cold_reads, rlat, ALB_BEATS,
                             ALB_RD_IDS);
    for (int i = int'(writers); i < ALB_NCLI; i++) pg_watch[i] = 1;
    if (nested) $display("[%0d] %s: Sv39 over %s, second-stage D clear %s", cycle_now, what,
                         ctxs[1].s2mode == ALB_S2_SV39X4 ? "Sv39x4" : ctxs[1].s2mode == ALB_S2_SV48X4 ? "Sv48x4" : "Sv57x4",
                         s2d == 1 ? "on the leaf table's page" : s2d == 2 ? "on the final page" : "nowhere");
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
            else send_expect(i, 1, va, ALB_ACC_READ, ALB_FAULT_NONE, rsp_ppn);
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
