// Progress of requests beside disturbed walks

  // Clients whose every request must be answered within the bound while the disturbance goes on
  bit pg_watch[ALB_NCLI];
  longint unsigned pg_bound;
  bit pg_on;
  longint unsigned pg_late_at[ALB_NCLI][256];
  int unsigned pg_late;
  int unsigned pg_seen[ALB_NCLI];
  int unsigned pg_during;
  longint unsigned pg_worst;

  // Disturbance and traffic
  bit pg_rewrite;
  bit pg_feed;
  longint unsigned pg_start;
  longint unsigned pg_word[$];
  longint unsigned pg_value[$];
  int unsigned pg_rewrites;
  int unsigned pg_fetches[int unsigned];

  // Bound in cycles for a request whose walk makes a number of dependent reads with every cache
  // cold. Each read waits at most for the latency and the beats of every other read ID ahead of it
  // on R, and one more such read time is allowed for a walk context or fetch slot to come free.
  function automatic longint unsigned pg_walk_bound(int unsigned reads, int unsigned latency,
                                                    int unsigned amo_latency);
    return 64'(reads + 1) * 64'(latency + ALB_BEATS * ALB_RD_IDS) + 64'(amo_latency);
  endfunction

  function automatic string pg_bound_text(int unsigned reads, int unsigned latency, int unsigned amo_latency);
    return $sformatf("bound %0d cycles = (%0d dependent reads + 1) x (%0d latency + %0d beats x %0d read IDs) + %0d AtomicCompare latency",
                     pg_bound, reads, latency, ALB_BEATS, ALB_RD_IDS, amo_latency);
  endfunction

  // Requests of a client queued, presented or outstanding
  function automatic int unsigned pg_in_flight(int unsigned client);
    return u_cli.out_count[client] + u_cli.queue[client].size() + (u_cli.req_valid[client] ? 1 : 0);
  endfunction

  // Flag each watched request still unanswered past the bound
  always @(posedge clk) begin
    if (pg_on && cycle_now % 16 == 0)
      for (int i = 0; i < ALB_NCLI; i++)
        if (pg_watch[i])
          for (int t = 0; t < 256; t++)
            if (u_cli.out_valid[i][t] && pg_late_at[i][t] != u_cli.out_cycle[i][t] &&
                cycle_now - u_cli.out_cycle[i][t] > pg_bound) begin
              pg_late_at[i][t] = u_cli.out_cycle[i][t];
              pg_late++;
              tb_fail_kind("progress bound",
                           $sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: unanswered after %0d cycles, bound %0d",
                                     i, t, u_cli.out_req[i][t].ctxid, u_cli.out_req[i][t].va, u_cli.out_req[i][t].acc,
                                     u_cli.out_cycle[i][t], cycle_now - u_cli.out_cycle[i][t], pg_bound));
            end
  end

  // Take the wait of each watched response, at most one per client and cycle
  always @(negedge clk) begin
    for (int i = 0; i < ALB_NCLI; i++)
      if (pg_watch[i] && u_cli.answered[i] != pg_seen[i]) begin
        pg_seen[i] = u_cli.answered[i];
        if (pg_rewrite || pg_feed) pg_during++;
        if (u_cli.last_latency[i] > pg_worst) pg_worst = u_cli.last_latency[i];
        if (u_cli.last_latency[i] > pg_bound)
          tb_fail_kind("progress bound answered",
                       $sformatf("client %0d: answered %0d cycles after acceptance, bound %0d", i,
                                 u_cli.last_latency[i], pg_bound));
      end
  end

  // Count context fetches by context ID
  always @(posedge clk) begin
    longint unsigned address;
    address = 64'(m_axi_araddr);
    if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_arburst == ALB_AXI_BURST_INCR &&
        address >= CTX_TABLE_BASE && address < CTX_TABLE_END) begin
      if (!pg_fetches.exists(int'((address - CTX_TABLE_BASE) >> 6))) pg_fetches[int'((address - CTX_TABLE_BASE) >> 6)] = 0;
      pg_fetches[int'((address - CTX_TABLE_BASE) >> 6)]++;
    end
  end

  // Memory, clients and block for a progress test: every ready high, credits back at once
  task automatic pg_bring_up(int lat, int lat_max, int reorder);
    mem_setup(lat, reorder, 0, 0);
    u_mem.latency_max = knob("LATMAX", lat_max);
    u_mem.sample_at_ar_pct = 0;
    u_snp.seed = seed;
    u_snp.snoop_always = 1;
    u_snp.quiet = knob("AGENT_TRACE", 0) == 0;
    u_cli.quiet = 1;
    for (int i = 0; i < ALB_NCLI; i++) begin
      pg_watch[i] = 0;
      pg_seen[i] = 0;
      for (int t = 0; t < 256; t++) pg_late_at[i][t] = 64'hFFFF_FFFF_FFFF_FFFF;
    end
    pg_late = 0;
    pg_during = 0;
    pg_worst = 0;
    pg_rewrites = 0;
    pg_word.delete();
    pg_value.delete();
    bring_up(512);
    for (int i = 0; i < ALB_NCLI; i++) client_cfg(i, 15, 1);
  endtask

  // Rewrite the chosen words round robin with their values, each through an invalidating snoop.
  // The agent is kept fed, so that it raises one AC per cycle while the block takes them.
  task automatic pg_rewriter();
    int unsigned k;
    k = 0;
    while (pg_rewrite) begin
      if (u_snp.pending.size() < 2) begin
        u_snp.rewrite(pg_word[k], pg_value[k]);
        pg_rewrites++;
        k = (k + 1) % pg_word.size();
      end
      @(posedge clk);
    end
  endtask

  // Run the disturbance for a number of cycles, then stop it and wait for every answer
  task automatic pg_finish(string what, longint unsigned run);
    wait_cycles(int'(run));
    pg_feed = 0;
    pg_rewrite = 0;
    $display("[%0d] %s: disturbance stopped after %0d cycles, %0d rewrites, %0d watched responses during it, the longest wait %0d cycles",
             cycle_now, what, cycle_now - pg_start, pg_rewrites, pg_during, pg_worst);
    if (pg_rewrites != 0) agent_idle(what);
    wait_idle(what);
    pg_on = 0;
  endtask

  // Report answered requests per context, and check that each accepted one was answered once
  function automatic void pg_report(string what, string bound_text);
    foreach (u_cli.ctx_accepted[id]) begin
      int unsigned answered;
      answered = u_cli.ctx_answered.exists(id) ? u_cli.ctx_answered[id] : 0;
      $display("%s: context %0d: %0d accepted, %0d answered, the longest wait %0d cycles%s", what, id,
               u_cli.ctx_accepted[id], answered, u_cli.ctx_answered.exists(id) ? u_cli.ctx_worst[id] : 0,
               pg_fetches.exists(id) ? $sformatf(", %0d context fetches", pg_fetches[id]) : "");
      if (answered != u_cli.ctx_accepted[id])
        tb_fail($sformatf("%s: context %0d: %0d requests accepted, %0d answered", what, id,
                          u_cli.ctx_accepted[id], answered));
    end
    if (pg_during == 0) tb_fail($sformatf("%s: no watched request answered during the disturbance", what));
    $display("%s: %0d watched responses during the disturbance, the longest wait %0d cycles, %0d over the %s",
             what, pg_during, pg_worst, pg_late, bound_text);
  endfunction

  // ---------------------------------------------------------------------------
  // Walk contexts held by walks whose own lines are rewritten

  task automatic t_progress_walk_ctx();
    int unsigned n;
    int unsigned id;
    longint unsigned va;
    longint unsigned run;
    string bound_text;
    n = ALB_WALK_N;
    pg_bring_up(60, 0, 0);

    // Build one Sv39 context per walk context, and a context apart whose lines are left alone
    for (int unsigned k = 0; k < n; k++) begin
      id = 200 + k;
      va = 64'h6000_0000 + 64'(k) * 64'h20_0000;
      ctxs[id] = new_radix_ctx(id, ALB_S1_SV39, 0, 1, 0);
      map_page(ctxs[id], va, ALB_SIZE_4K, 64'h5_0000 + 64'(k), PTE_V | PTE_RWX | PTE_AD);
      for (int level = 2; level >= 0; level--) begin
        pg_word.push_back(s1_slot(ctxs[id], va, level));
        pg_value.push_back(mem_read(pg_word[pg_word.size() - 1]));
      end
    end
    ctxs[77] = new_radix_ctx(77, ALB_S1_SV39, 0, 1, 0);
    map_page(ctxs[77], 64'h5000_0000, ALB_SIZE_4K, 64'h7_7000, PTE_V | PTE_RWX | PTE_AD);
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(4, u_mem.latency, 0))));
    bound_text = pg_bound_text(4, u_mem.latency, 0);
    run = 64'(knob("RUN", int'(pg_bound * 4)));
    pg_watch[ALB_NCLI-1] = 1;
    $display("[%0d] progress_walk_ctx: %0d contexts with %0d table lines rewritten, context 77 watched, %s",
             cycle_now, n, pg_word.size(), bound_text);

    // Start the rewrites and one read per rewritten context but the last
    pg_start = cycle_now;
    pg_on = 1;
    pg_rewrite = 1;
    pg_feed = 1;
    for (int unsigned i = 0; i + 1 < n; i++)
      send(i, 200 + i, 64'h6000_0000 + 64'(i) * 64'h20_0000 + 64'h123, ALB_ACC_READ);
    fork
      pg_rewriter();
      begin
        // Keep four reads per client and two of context 77 outstanding from cycle 200. Each client
        // alternates between its two contexts, starting with the later one, so that every rewritten
        // context has a walk.
        wait_cycles(200);
        while (pg_feed) begin
          @(negedge clk);
          for (int unsigned i = 0; i + 1 < n; i++)
            while (pg_feed && pg_in_flight(i) < 4) begin
              id = i + (u_cli.accepted[i] + u_cli.queue[i].size() + (u_cli.req_valid[i] ? 1 : 0)) % 2;
              send(i, 200 + id, 64'h6000_0000 + 64'(id) * 64'h20_0000 + 64'(brand(4096)), ALB_ACC_READ);
            end
          while (pg_feed && pg_in_flight(ALB_NCLI - 1) < 2)
            send(ALB_NCLI - 1, 77, 64'h5000_0000 + 64'(brand(4096)), ALB_ACC_READ);
        end
      end
      pg_finish("progress_walk_ctx", run);
    join
    pg_report("progress_walk_ctx", bound_text);
    agent_report("progress_walk_ctx");
  endtask

  // ---------------------------------------------------------------------------
  // Context fetches of rewritten entries

  task automatic t_progress_ctx_fetch();
    int unsigned n;
    int unsigned id;
    ctx_t c;
    longint unsigned run;
    string bound_text;
    n = 2 * ALB_CC_FETCH_N;
    pg_bring_up(60, 0, 0);

    // Build the entries over one set of tables, each in a line of its own
    c = new_radix_ctx(400, ALB_S1_SV39, 0, 1, 0);
    map_page(c, 64'h6000_0000, ALB_SIZE_4K, 64'h6_0000, PTE_V | PTE_RWX | PTE_AD);
    ctxs[400] = c;
    for (int unsigned k = 1; k < n; k++) begin
      id = 400 + k;
      c.asid = 16'(id + 1);
      write_ctx(id, c);
      ctxs[id] = c;
    end
    c.asid = 16'(77 + 1);
    write_ctx(77, c);
    ctxs[77] = c;
    for (int unsigned k = 0; k < n; k++) begin
      pg_word.push_back(CTX_TABLE_BASE + 64 * 64'(400 + k));
      pg_value.push_back(mem_read(pg_word[k]));
    end
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(4, u_mem.latency, 0))));
    bound_text = pg_bound_text(4, u_mem.latency, 0);
    run = 64'(knob("RUN", int'(pg_bound * 4)));
    pg_watch[ALB_NCLI-1] = 1;
    $display("[%0d] progress_ctx_fetch: %0d context entries rewritten, context 77 watched, %s", cycle_now, n,
             bound_text);

    // Start the rewrites and one read per rewritten context
    pg_start = cycle_now;
    pg_on = 1;
    pg_rewrite = 1;
    pg_feed = 1;
    for (int unsigned i = 0; i < n; i++) send(i, 400 + i, 64'h6000_0000 + 64'h123, ALB_ACC_READ);
    fork
      pg_rewriter();
      begin
        // Keep two reads per client and one of context 77 outstanding from cycle 200
        wait_cycles(200);
        while (pg_feed) begin
          @(negedge clk);
          for (int unsigned i = 0; i < n; i++)
            while (pg_feed && pg_in_flight(i) < 2) send(i, 400 + i, 64'h6000_0000 + 64'(brand(4096)), ALB_ACC_READ);
          while (pg_feed && pg_in_flight(ALB_NCLI - 1) < 1)
            send(ALB_NCLI - 1, 77, 64'h6000_0000 + 64'(brand(4096)), ALB_ACC_READ);
        end
      end
      pg_finish("progress_ctx_fetch", run);
    join
    pg_report("progress_ctx_fetch", bound_text);
    if (!pg_fetches.exists(77)) tb_fail("progress_ctx_fetch: the entry of context 77 was never fetched");
    agent_report("progress_ctx_fetch");
  endtask

  // ---------------------------------------------------------------------------
  // Reads and executes of a page whose writes fail

  task automatic t_progress_write_fault(bit nested);
    string what;
    longint unsigned va;
    longint unsigned slot;
    longint unsigned page;
    longint unsigned run;
    int unsigned reads;
    int unsigned amo_max;
    string bound_text;
    what = nested ? "progress_write_gpf" : "progress_amo_error";
    va = 64'h1234_5000;
    pg_bring_up(20, 100, 1);

    if (!nested) begin
      // Fail every AtomicCompare, which only the leaf gets, on R or B with SLVERR or DECERR
      ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, 0, 1, 0);
      map_page(ctxs[1], va, ALB_SIZE_4K, 64'h4_5600, PTE_V | PTE_R | PTE_W | PTE_A);
      u_mem.amo_latency = knob("AMOLAT", 10);
      u_mem.amo_latency_max = knob("AMOLATMAX", 60);
      u_mem.amo_err_pct = 100;
      u_mem.decerr_pct = 50;
      reads = 4;
      amo_max = u_mem.amo_latency_max;
    end else begin
      // Leave the guest table page of the leaf unwritable, so that no first-stage D can be set
      ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0);
      map_page(ctxs[1], va, ALB_SIZE_4K, 64'h4_5600, PTE_V | PTE_RWX | PTE_A);
      slot = s1_slot(ctxs[1], va, 0);
      page = (slot - GUEST_OFFSET) & ~64'hFFF;
      s2_map(page, 0, (page + GUEST_OFFSET) >> 12, PTE_V | PTE_R | PTE_U | PTE_AD);
      reads = 16;
      amo_max = 0;
    end
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(reads, u_mem.latency_max, amo_max))));
    bound_text = pg_bound_text(reads, u_mem.latency_max, amo_max);
    run = 64'(knob("RUN", int'(pg_bound * 2 > 4000 ? pg_bound * 2 : 4000)));
    pg_watch[ALB_NCLI-2] = 1;
    pg_watch[ALB_NCLI-1] = 1;
    $display("[%0d] %s: writes from clients 0 to %0d, reads%s from %0d and %0d watched, %s", cycle_now, what,
             ALB_NCLI - 3, nested ? " and executes" : "", ALB_NCLI - 2, ALB_NCLI - 1, bound_text);

    // Keep fifteen requests per client in flight
    pg_start = cycle_now;
    pg_on = 1;
    pg_feed = 1;
    fork
      while (pg_feed) begin
        for (int unsigned i = 0; i < ALB_NCLI; i++)
          while (pg_feed && pg_in_flight(i) < 15)
            send(i, 1, va | 64'(brand(4096)),
                 i + 2 < ALB_NCLI ? ALB_ACC_WRITE : nested && brand(2) != 0 ? ALB_ACC_EXEC : ALB_ACC_READ);
        @(negedge clk);
      end
      pg_finish(what, run);
    join
    for (int k = 0; k < 8; k++)
      if (u_cli.fault_count[k] != 0) $display("%s: %0d responses with fault %0d", what, u_cli.fault_count[k], k);
    $display("%s: %0d AtomicCompares, %0d failed", what, u_mem.amos_seen, u_mem.amo_errors_sent);
    pg_report(what, bound_text);
  endtask

  initial begin : run_progress_walk_ctx
    wait (test_go);
    if (test_name == "progress_walk_ctx") begin
      test_found = 1'b1;
      t_progress_walk_ctx();
      test_done = 1'b1;
    end
  end

  initial begin : run_progress_ctx_fetch
    wait (test_go);
    if (test_name == "progress_ctx_fetch") begin
      test_found = 1'b1;
      t_progress_ctx_fetch();
      test_done = 1'b1;
    end
  end

  initial begin : run_progress_amo_error
    wait (test_go);
    if (test_name == "progress_amo_error") begin
      test_found = 1'b1;
      t_progress_write_fault(0);
      test_done = 1'b1;
    end
  end

  initial begin : run_progress_write_gpf
    wait (test_go);
    if (test_name == "progress_write_gpf") begin
      test_found = 1'b1;
      t_progress_write_fault(1);
      test_done = 1'b1;
    end
  end
