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

  // Requests overtaken by an INVAL of their context: those accepted up to the end of the window
  // and answered after its start
  longint unsigned pg_inval_bound;
  longint unsigned pg_inval_from = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned pg_inval_to;
  int unsigned pg_after_sync;

  // Disturbance and traffic
  bit pg_rewrite;
  bit pg_feed;
  longint unsigned pg_start;
  longint unsigned pg_word[$];
  longint unsigned pg_value[$];
  int unsigned pg_rewrites;
  int unsigned pg_fetches[int unsigned];
  int unsigned pg_depth;
  int unsigned pg_answered_at_start;

  // Cycles between the invalidating snoops of one rewritten line
  longint unsigned pg_line_ac[longint unsigned];
  longint unsigned pg_gap_sum;
  int unsigned pg_gap_count;
  longint unsigned pg_gap_min;
  longint unsigned pg_gap_max;
  int unsigned pg_line_reads;
  int unsigned pg_other_reads;

  // Disturbed clients, their contexts and pages, and the pages of context 77
  int unsigned pg_ctx_of[ALB_NCLI];
  longint unsigned pg_va_of[ALB_NCLI];
  longint unsigned pg_quiet_base;
  int unsigned pg_quiet_pages;
  longint unsigned pg_quiet_stride;

  // Bound in cycles for a request whose walk makes a number of dependent reads with every cache
  // cold. Each read waits at most for the latency and the beats of every other read ID ahead of it
  // on R, and one more such read time is allowed for a shared resource to come free (a walk context,
  // a fetch slot, a check turn, a record slot or a line-buffer line).
  function automatic longint unsigned pg_walk_bound(int unsigned reads, int unsigned latency,
                                                    int unsigned amo_latency);
    return 64'(reads + 1) * 64'(latency + ALB_BEATS * ALB_RD_IDS) + 64'(amo_latency);
  endfunction

  function automatic string pg_bound_text(int unsigned reads, int unsigned latency, int unsigned amo_latency);
    return $sformatf("bound %0d cycles = (%0d dependent reads + 1) x (%0d latency + %0d beats x %0d read IDs) + %0d AtomicCompare latency",
                     pg_bound, reads, latency, ALB_BEATS, ALB_RD_IDS, amo_latency);
  endfunction

  // Bound of a request accepted and answered (or still waiting) at the given cycles
  function automatic longint unsigned pg_bound_for(longint unsigned accepted, longint unsigned now);
    if (accepted <= pg_inval_to && now >= pg_inval_from) return pg_inval_bound;
    return pg_bound;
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
                cycle_now - u_cli.out_cycle[i][t] > pg_bound_for(u_cli.out_cycle[i][t], cycle_now)) begin
              pg_late_at[i][t] = u_cli.out_cycle[i][t];
              pg_late++;
              tb_fail_kind("progress bound",
                           $sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: unanswered after %0d cycles, bound %0d",
                                     i, t, u_cli.out_req[i][t].ctxid, u_cli.out_req[i][t].va, u_cli.out_req[i][t].acc,
                                     u_cli.out_cycle[i][t], cycle_now - u_cli.out_cycle[i][t],
                                     pg_bound_for(u_cli.out_cycle[i][t], cycle_now)));
            end
  end

  // Take the wait of each watched response, at most one per client and cycle
  always @(negedge clk) begin
    for (int i = 0; i < ALB_NCLI; i++)
      if (pg_watch[i] && u_cli.answered[i] != pg_seen[i]) begin
        pg_seen[i] = u_cli.answered[i];
        if (pg_rewrite || pg_feed) pg_during++;
        if ((pg_rewrite || pg_feed) && pg_inval_to != 0 && cycle_now - u_cli.last_latency[i] > pg_inval_to)
          pg_after_sync++;
        if (u_cli.last_latency[i] > pg_worst) pg_worst = u_cli.last_latency[i];
        if (u_cli.last_latency[i] > pg_bound_for(cycle_now - u_cli.last_latency[i], cycle_now))
          tb_fail_kind("progress bound answered",
                       $sformatf("client %0d: answered %0d cycles after acceptance, bound %0d", i,
                                 u_cli.last_latency[i], pg_bound_for(cycle_now - u_cli.last_latency[i], cycle_now)));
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

  // Take the gap since the last invalidating snoop of each rewritten line
  always @(posedge clk) begin
    longint unsigned line;
    longint unsigned gap;
    if (rst_n && pg_rewrite && snp_ac_valid && snp_ac_ready && snp_ac_kind) begin
      line = 64'(snp_ac_addr) >> 6;
      if (pg_line_ac.exists(line)) begin
        if (pg_line_ac[line] != 0) begin
          gap = cycle_now - pg_line_ac[line];
          pg_gap_sum += gap;
          pg_gap_count++;
          if (gap < pg_gap_min) pg_gap_min = gap;
          if (gap > pg_gap_max) pg_gap_max = gap;
        end
        pg_line_ac[line] = cycle_now;
      end
    end
    if (rst_n && pg_rewrite && m_axi_arvalid && m_axi_arready && m_axi_arburst == ALB_AXI_BURST_WRAP) begin
      if (pg_line_ac.exists(64'(m_axi_araddr) >> 6)) pg_line_reads++;
      else pg_other_reads++;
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
    pg_depth = knob("SNOOP_DEPTH", 2);
    pg_line_ac.delete();
    pg_gap_sum = 0;
    pg_gap_count = 0;
    pg_gap_min = 64'hFFFF_FFFF_FFFF_FFFF;
    pg_gap_max = 0;
    pg_line_reads = 0;
    pg_other_reads = 0;
    pg_inval_from = 64'hFFFF_FFFF_FFFF_FFFF;
    pg_inval_to = 0;
    pg_after_sync = 0;
    pg_quiet_base = 64'h5000_0000;
    pg_quiet_pages = 1;
    pg_quiet_stride = 64'h1000;
    bring_up(512);
    for (int i = 0; i < ALB_NCLI; i++) client_cfg(i, 15, 1);
  endtask

  // Rewrite the chosen words round robin with their values, each through an invalidating snoop.
  // The agent is kept fed with up to +SNOOP_DEPTH rewrites waiting for the AC channel, so that it
  // raises one AC per cycle while the block takes them.
  task automatic pg_rewriter();
    int unsigned k;
    k = 0;
    foreach (pg_word[w]) pg_line_ac[pg_word[w] >> 6] = 0;
    pg_answered_at_start = u_cli.total_answered;
    while (pg_rewrite) begin
      if (u_snp.pending.size() < pg_depth) begin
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
    if (pg_rewrites != 0) begin
      $display("[%0d] %s: %0d reads of rewritten lines and %0d of other table lines during it", cycle_now, what,
               pg_line_reads, pg_other_reads);
      $display("[%0d] %s: %0d other responses during it, each of %0d rewritten lines snooped every %0d cycles on average (%0d to %0d over %0d gaps), up to %0d rewrites waiting in the agent",
               cycle_now, what, u_cli.total_answered - pg_answered_at_start - pg_during, pg_line_ac.num(),
               pg_gap_count != 0 ? pg_gap_sum / pg_gap_count : 0, pg_gap_count != 0 ? pg_gap_min : 0, pg_gap_max,
               pg_gap_count, pg_depth);
      agent_idle(what);
    end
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

  // Add one word of a line to the rewritten words, once per line
  function automatic void pg_add_word(longint unsigned addr);
    foreach (pg_word[k]) if (pg_word[k] >> 6 == addr >> 6) return;
    pg_word.push_back(addr);
    pg_value.push_back(mem_read(addr));
  endfunction

  // Add lines that no walk reads, to stretch the time between rewrites of the others
  function automatic void pg_pad(int unsigned lines);
    for (int unsigned k = 0; k < lines; k++) begin
      mem_write(64'h7F00_0000 + 64 * 64'(k), 0);
      pg_add_word(64'h7F00_0000 + 64 * 64'(k));
    end
  endfunction

  // Add every line that a cold walk of the VA reads, the second-stage lines of a nested walk included
  function automatic void pg_add_walk(ctx_t c, longint unsigned va);
    longint unsigned slot;
    longint unsigned gpa;
    for (int level = top_level(c.s1mode); level >= 0; level--) begin
      slot = s1_slot(c, va, level);
      pg_add_word(slot);
      if (c.s2mode != 0) begin
        gpa = (slot - GUEST_OFFSET) & ~64'hFFF;
        for (int l = top_level(c.s2mode); l >= 0; l--) pg_add_word(s2_slot(c, gpa, l));
      end
    end
    if (c.s2mode != 0) begin
      gpa = ((mem_read(s1_slot(c, va, 0)) >> 10) & 64'hFFF_FFFF_FFFF) << 12;
      for (int l = top_level(c.s2mode); l >= 0; l--) pg_add_word(s2_slot(c, gpa, l));
    end
  endfunction

  // Context 77, Sv39 alone or over Sv39x4, whose lines are never rewritten, with pages spread by a
  // stride
  function automatic void pg_quiet_radix(int unsigned pages, longint unsigned stride, int unsigned s2mode = 0);
    ctxs[77] = new_radix_ctx(77, ALB_S1_SV39, s2mode, 1, 0);
    pg_quiet_pages = pages;
    pg_quiet_stride = stride;
    for (int unsigned j = 0; j < pages; j++)
      map_page(ctxs[77], pg_quiet_base + 64'(j) * stride, ALB_SIZE_4K, 64'h7_7000 + 64'(j), PTE_V | PTE_RWX | PTE_AD);
  endfunction

  function automatic longint unsigned pg_quiet_va();
    return pg_quiet_base + 64'(brand(pg_quiet_pages)) * pg_quiet_stride + 64'(brand(4096));
  endfunction

  // One Sv39 context per rewritten context (IDs from 200), each with its own three tables, whose
  // three table lines are rewritten, and context 77 apart
  function automatic void pg_radix_world(int unsigned n);
    int unsigned id;
    longint unsigned va;
    for (int unsigned k = 0; k < n; k++) begin
      id = 200 + k;
      va = 64'h6000_0000 + 64'(k) * 64'h20_0000;
      ctxs[id] = new_radix_ctx(id, ALB_S1_SV39, 0, 1, 0);
      map_page(ctxs[id], va, ALB_SIZE_4K, 64'h5_0000 + 64'(k), PTE_V | PTE_RWX | PTE_AD);
      pg_add_walk(ctxs[id], va);
    end
    pg_quiet_radix(1, 64'h1000);
  endfunction

  // Send one read per rewritten context but the last at the start. From cycle 200 keep four reads
  // per client and two of context 77 in flight. Each client alternates between its two contexts,
  // starting with the later one, so that every rewritten context has a walk.
  task automatic pg_radix_traffic(int unsigned n);
    int unsigned id;
    for (int unsigned i = 0; i + 1 < n; i++)
      send(i, 200 + i, 64'h6000_0000 + 64'(i) * 64'h20_0000 + 64'h123, ALB_ACC_READ);
    wait_cycles(200);
    while (pg_feed) begin
      @(negedge clk);
      for (int unsigned i = 0; i + 1 < n; i++)
        while (pg_feed && pg_in_flight(i) < 4) begin
          id = i + (u_cli.accepted[i] + u_cli.queue[i].size() + (u_cli.req_valid[i] ? 1 : 0)) % 2;
          send(i, 200 + id, 64'h6000_0000 + 64'(id) * 64'h20_0000 + 64'(brand(4096)), ALB_ACC_READ);
        end
      while (pg_feed && pg_in_flight(ALB_NCLI - 1) < 2) send(ALB_NCLI - 1, 77, pg_quiet_va(), ALB_ACC_READ);
    end
  endtask

  // Sixteen rewritten contexts at either size, as in the case first reported. +CONTEXTS sets another
  // count, from 2 to 16.
  // Cycles that the quiet context's request can wait at the head of dispatch before the rewritten
  // walks give up their walk contexts. The specification's starve limit applies only when the
  // rewritten contexts can hold every walk context.
  function automatic longint unsigned pg_starve_wait(int unsigned rewritten);
    return (rewritten >= ALB_WALK_N) ? 64'd512 : 64'd0;
  endfunction

  function automatic int unsigned pg_contexts();
    int unsigned n;
    n = knob("CONTEXTS", ALB_NCLI);
    if (n < 2 || n > ALB_NCLI) begin
      tb_fail($sformatf("+CONTEXTS=%0d, expected 2 to %0d", n, ALB_NCLI));
      n = ALB_NCLI;
    end
    return n;
  endfunction

  task automatic t_progress_walk_ctx();
    int unsigned n;
    longint unsigned run;
    string bound_text;
    n = pg_contexts();
    pg_bring_up(60, 0, 0);
    pg_radix_world(n);
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(4, u_mem.latency, 0) + pg_starve_wait(n))));
    bound_text = $sformatf("%s, + %0d cycles of the starve limit", pg_bound_text(4, u_mem.latency, 0),
                           pg_starve_wait(n));
    run = 64'(knob("RUN", int'(pg_bound * 4)));
    pg_watch[ALB_NCLI-1] = 1;
    $display("[%0d] progress_walk_ctx: %0d contexts with %0d table lines rewritten, %0d walk contexts, context 77 watched, %s",
             cycle_now, n, pg_word.size(), ALB_WALK_N, bound_text);

    pg_start = cycle_now;
    pg_on = 1;
    pg_rewrite = 1;
    pg_feed = 1;
    fork
      pg_rewriter();
      pg_radix_traffic(n);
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

  // ---------------------------------------------------------------------------
  // Disturbed clients with a context each, beside context 77

  // Send one read per disturbed client at the start. From cycle 200 keep a number of reads of each
  // disturbed client's own page and two of context 77 in flight.
  task automatic pg_traffic(int unsigned clients, int unsigned depth);
    for (int unsigned i = 0; i < clients; i++) send(i, pg_ctx_of[i], pg_va_of[i] | 64'h123, ALB_ACC_READ);
    wait_cycles(200);
    while (pg_feed) begin
      @(negedge clk);
      for (int unsigned i = 0; i < clients; i++)
        while (pg_feed && pg_in_flight(i) < depth)
          send(i, pg_ctx_of[i], pg_va_of[i] | 64'(brand(4096)), ALB_ACC_READ);
      while (pg_feed && pg_in_flight(ALB_NCLI - 1) < 2) send(ALB_NCLI - 1, 77, pg_quiet_va(), ALB_ACC_READ);
    end
  endtask

  // Disturbed walks on every walk context but two, so that the two reads of context 77 never wait
  // for one
  function automatic int unsigned pg_walks(int unsigned dflt);
    int unsigned n;
    n = knob("WALKS", dflt);
    if (n < 1 || n > ALB_NCLI - 1) begin
      tb_fail($sformatf("+WALKS=%0d, expected 1 to %0d", n, ALB_NCLI - 1));
      n = 1;
    end
    return n;
  endfunction

  // Run a test's disturbance and report it
  task automatic pg_run(string what, int unsigned clients, int unsigned depth, longint unsigned run,
                        string bound_text);
    pg_watch[ALB_NCLI-1] = 1;
    pg_start = cycle_now;
    pg_on = 1;
    pg_rewrite = 1;
    pg_feed = 1;
    fork
      pg_rewriter();
      pg_traffic(clients, depth);
      pg_finish(what, run);
    join
    pg_report(what, bound_text);
    agent_report(what);
  endtask

  // Hashed context whose probes each run down a chain of buckets, the last probe hitting in its
  // last bucket. Each overflow bucket lies in a page of its own, so that under a second stage each
  // needs a sub-walk. The first buckets of each of the last probes given are added to the
  // rewritten words. Returns the VA.
  function automatic longint unsigned pg_hashed(int unsigned id, int unsigned s2mode, int unsigned probes,
                                                int unsigned chain, int unsigned rewritten,
                                                int unsigned buckets = 8);
    ctx_t c;
    longint unsigned va;
    longint unsigned head[5];
    longint unsigned index;
    longint unsigned overflow;
    longint unsigned gppn;
    longint unsigned host_ppn;
    int unsigned rot;
    bit distinct;
    rot = id % 5;
    c = hs_ctx(id, s2mode, 4, chain, probes, hs_rotated(rot), 0, 0, probes * chain + 2);
    distinct = 0;
    for (int tries = 0; tries < 1000 && !distinct; tries++) begin
      va = brand64() & 64'h00FF_FFFF_FFFF_F000;
      distinct = 1;
      for (int unsigned p = 0; p < probes; p++) begin
        head[p] = hash_index(va, (rot + p) % 5, id, c.hlog2);
        for (int unsigned q = 0; q < p; q++) if (head[q] == head[p]) distinct = 0;
      end
    end
    if (!distinct) tb_fail($sformatf("progress: no VA with %0d distinct head buckets for context %0d", probes, id));
    overflow = 64'h1 << c.hlog2;
    for (int unsigned p = 0; p < probes; p++) begin
      index = head[p];
      if (p + rewritten >= probes && buckets != 0) pg_add_word(hs_bucket(c, index));
      for (int unsigned b = 1; b < chain; b++) begin
        hs_set_next(c, index, overflow | (64'h1 << 31));
        index = overflow;
        overflow += 64;
        if (p + rewritten >= probes && b < buckets) pg_add_word(hs_bucket(c, index));
      end
    end
    gppn = hs_guest_page(id, va, (rot + probes - 1) % 5, ALB_SIZE_4K, PTE_V | PTE_RWX | PTE_U | PTE_AD, host_ppn);
    void'(hs_put(c, id, index, 0, va, (rot + probes - 1) % 5, gppn, PTE_V | PTE_RWX | PTE_AD));
    // The rewrites keep the words, so take their values after the chain is complete
    foreach (pg_word[k]) pg_value[k] = mem_read(pg_word[k]);
    return va;
  endfunction

  // ---------------------------------------------------------------------------
  // Check turns held by older hashed walks whose buckets are rewritten

  task automatic t_progress_hash_check();
    int unsigned walks;
    int unsigned chain;
    int unsigned buckets;
    int unsigned quiet_chain;
    longint unsigned run;
    string bound_text;
    walks = pg_walks(ALB_WALK_N - 2);
    chain = knob("CHAIN", 8);
    buckets = knob("BUCKETS", chain);
    quiet_chain = knob("QUIET_CHAIN", 4);
    pg_bring_up(60, 0, 0);

    // Disturbed walks from 300 on, one probe down a chain whose first +BUCKETS lines are rewritten
    for (int unsigned i = 0; i < walks; i++) begin
      pg_ctx_of[i] = 300 + i;
      pg_va_of[i] = pg_hashed(300 + i, 0, 1, chain, 1, buckets);
    end
    pg_quiet_base = pg_hashed(77, 0, 1, quiet_chain, 0);
    pg_pad(knob("PAD", 0));

    // Context fetch and one read per bucket of the quiet chain
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(1 + quiet_chain, u_mem.latency, 0))));
    bound_text = pg_bound_text(1 + quiet_chain, u_mem.latency, 0);
    run = 64'(knob("RUN", int'(pg_bound * 4)));
    $display("[%0d] progress_hash_check: %0d hashed walks down chains of %0d with %0d bucket lines rewritten (the first %0d of each chain), context 77 hashed with a chain of %0d and watched, %s",
             cycle_now, walks, chain, pg_word.size(), buckets, quiet_chain, bound_text);
    pg_run("progress_hash_check", walks, 1, run, bound_text);
  endtask

  // ---------------------------------------------------------------------------
  // Record slots held by hashed walks over a second stage whose buckets are rewritten

  task automatic t_progress_record_pool();
    int unsigned walks;
    int unsigned reads;
    bit quiet_s2;
    int unsigned rewritten;
    longint unsigned run;
    string bound_text;
    walks = pg_walks(ALB_REC_POOL_N / 32);
    rewritten = knob("PROBES_REWRITTEN", 1);
    pg_bring_up(60, 0, 0);

    // Five probes over Sv57x4 with chains of eight. Only the buckets of the last probes are
    // rewritten, so that each walk keeps the record slots of the earlier probes while it replays.
    for (int unsigned i = 0; i < walks; i++) begin
      pg_ctx_of[i] = 320 + i;
      pg_va_of[i] = pg_hashed(320 + i, ALB_S2_SV57X4, 5, 8, rewritten);
    end
    // With +QUIET_S2=1 context 77 runs over Sv39x4, so that its walks need more slots
    quiet_s2 = knob("QUIET_S2", 0) != 0;
    pg_quiet_radix(64, 64'h1000, quiet_s2 ? ALB_S2_SV39X4 : 0);

    // Context fetch and three levels, every cache cold, and over Sv39x4 a sub-walk of three reads
    // before each level and the final page
    reads = quiet_s2 ? 16 : 4;
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(reads, u_mem.latency, 0))));
    bound_text = pg_bound_text(reads, u_mem.latency, 0);
    // The walks need some thousands of cycles to reach their last probe. Once the rewrites stop they
    // finish one by one, and a pool short of slots replays them from their start, so the watchdog
    // is raised as in record_pool_exhaust.
    run = 64'(knob("RUN", 20000));
    watchdog_cycles = 64'(knob("WDOG", 400000));
    $display("[%0d] progress_record_pool: %0d hashed walks over Sv57x4 with %0d bucket lines of the last %0d probes rewritten, %0d pooled record slots, context 77 watched over %0d pages, %s",
             cycle_now, walks, pg_word.size(), rewritten, ALB_REC_POOL_N, pg_quiet_pages, bound_text);
    pg_run("progress_record_pool", walks, 1, run, bound_text);
  endtask

  // ---------------------------------------------------------------------------
  // Line-buffer lines held by fills that rewrites keep poisoning

  task automatic t_progress_line_buffer();
    int unsigned walks;
    int unsigned s2mode;
    int unsigned slow;
    longint unsigned run;
    string bound_text;
    walks = pg_walks(ALB_WALK_N - 2);
    // A walk of its own tables per disturbed client. Sv39 gives three lines a walk, and over Sv39x4
    // the sub-walks add about four, so the nested walks are taken when single-stage ones give fewer
    // lines than the line buffer holds.
    s2mode = knob("S2MODE", walks * 3 < ALB_LB_N + 8 ? ALB_S2_SV39X4 : 0);
    slow = knob("SLOW", 200);
    // Reads return in any order, so that a slow fill holds up no other read
    pg_bring_up(60, 0, 1);

    for (int unsigned i = 0; i < walks; i++) begin
      pg_ctx_of[i] = 500 + i;
      pg_va_of[i] = 64'h6000_0000 + 64'(i) * 64'h4000_0000;
      ctxs[500 + i] = new_radix_ctx(500 + i, ALB_S1_SV39, s2mode, 1, 0);
      map_page(ctxs[500 + i], pg_va_of[i], ALB_SIZE_4K, 64'h5_8000 + 64'(i), PTE_V | PTE_RWX | PTE_AD);
      pg_add_walk(ctxs[500 + i], pg_va_of[i]);
    end

    // Slow the rewritten lines, so that every fill of them is poisoned at least once
    foreach (pg_word[k]) u_mem.line_latency[pg_word[k] >> 6] = slow;

    // Context 77 reads 64 leaf lines, twice the line buffer. The bound takes the slow latency,
    // because the reads of context 77 can wait for read IDs that slow reads hold.
    pg_quiet_radix(64, 64'h8000);
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(4, u_mem.latency + slow, 0))));
    bound_text = pg_bound_text(4, u_mem.latency + slow, 0);
    run = 64'(knob("RUN", int'(pg_bound * 4)));
    $display("[%0d] progress_line_buffer: %0d walks%s with %0d table lines rewritten and %0d cycles slower, %0d line-buffer lines, context 77 watched over %0d leaf lines, %s",
             cycle_now, walks, s2mode != 0 ? " over Sv39x4" : "", pg_word.size(), slow, ALB_LB_N, pg_quiet_pages,
             bound_text);
    pg_run("progress_line_buffer", walks, 1, run, bound_text);
    u_mem.line_latency.delete();
  endtask

  // ---------------------------------------------------------------------------
  // INVAL of the quiet context and SYNC during the rewrites of progress_walk_ctx

  task automatic t_progress_sync();
    int unsigned n;
    int unsigned syncs;
    int unsigned done;
    longint unsigned run;
    longint unsigned sync_bound;
    longint unsigned tail;
    longint unsigned to_write;
    longint unsigned from_ack;
    longint unsigned worst_write;
    longint unsigned worst_ack;
    string bound_text;
    n = pg_contexts();
    syncs = knob("SYNCS", 4);
    pg_bring_up(60, 0, 0);
    cmdq_setup(3);
    u_cli.sd_ready_pct = 100;
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.sd_delay_min[i] = 0;
      u_cli.sd_delay_max[i] = 0;
    end
    pg_radix_world(n);
    pg_bound = 64'(knob("BOUND", int'(pg_walk_bound(4, u_mem.latency, 0) + pg_starve_wait(n))));
    bound_text = $sformatf("%s, + %0d cycles of the starve limit", pg_bound_text(4, u_mem.latency, 0),
                           pg_starve_wait(n));

    // A request of context 77 that the INVAL overtakes may walk once more from its context lookup
    pg_inval_bound = pg_bound + pg_walk_bound(4, u_mem.latency, 0);

    // The command fetch is one read, and one more read time covers the INVAL's application and the
    // shootdowns, which the clients take and ack at once. The SYNC must then complete within the
    // 64 cycles of the SYNC latency target, counted from the last ack. The target is measured with
    // no walks in flight, but nothing that a SYNC waits for depends on walks whose tables need no
    // A/D update.
    sync_bound = 64'(knob("SYNC_BOUND", int'(pg_walk_bound(1, u_mem.latency, 0) + 64)));
    run = 64'(knob("RUN", int'(pg_bound * 4 > 1000 * (syncs + 1) ? pg_bound * 4 : 1000 * (syncs + 1))));
    pg_watch[ALB_NCLI-1] = 1;
    $display("[%0d] progress_sync: %0d contexts with %0d table lines rewritten, %0d INVALs of context 77 each followed by a SYNC, each SYNC within %0d cycles of its tail write and 64 of the last ack, context 77 watched, %s, %0d for a request that an INVAL overtakes",
             cycle_now, n, pg_word.size(), syncs, sync_bound, bound_text, pg_inval_bound);

    pg_start = cycle_now;
    pg_on = 1;
    pg_rewrite = 1;
    pg_feed = 1;
    done = 0;
    worst_write = 0;
    worst_ack = 0;
    fork
      pg_rewriter();
      pg_radix_traffic(n);
      begin
        for (int unsigned r = 0; r < syncs; r++) begin
          wait_cycles(int'(run / (syncs + 1)));
          if (!pg_rewrite) break;
          cmd_inval(ALB_SCOPE_CTX, 77, ctxs[77].asid, 0, 0);
          cmd_sync(1, 0);
          mon_sync_w_count = 0;
          cmd_publish();
          tail = cycle_now;
          pg_inval_from = tail;
          pg_inval_to = 64'hFFFF_FFFF_FFFF_FFFF;
          while (mon_sync_w_count == 0 && cycle_now - tail < 20 * sync_bound) @(posedge clk);
          if (mon_sync_w_count == 0) begin
            pg_inval_to = cycle_now;
            tb_fail($sformatf("progress_sync: SYNC %0d: no completion write %0d cycles after its tail write", r,
                              cycle_now - tail));
            break;
          end
          pg_inval_to = mon_sync_w_cycle;
          to_write = mon_sync_w_cycle - tail;
          from_ack = mon_last_ack_edge > tail ? mon_sync_w_cycle - mon_last_ack_edge : 0;
          if (to_write > worst_write) worst_write = to_write;
          if (from_ack > worst_ack) worst_ack = from_ack;
          done++;
          $display("[%0d] progress_sync: SYNC %0d: completion write's last W beat %0d cycles after the tail write, %0d after the last ack",
                   cycle_now, r, to_write, from_ack);
          if (mon_last_ack_edge <= tail)
            tb_fail($sformatf("progress_sync: SYNC %0d completed with no shootdown acked after its tail write", r));
          if (from_ack > 64)
            tb_fail($sformatf("progress_sync: SYNC %0d completed %0d cycles after the last ack, target 64", r, from_ack));
          if (to_write > sync_bound)
            tb_fail($sformatf("progress_sync: SYNC %0d completed %0d cycles after its tail write, bound %0d", r,
                              to_write, sync_bound));
          cmd_wait("progress_sync", 5000);
        end
      end
      pg_finish("progress_sync", run);
    join
    pg_report("progress_sync", bound_text);
    $display("progress_sync: %0d of %0d SYNCs completed during the rewrites, the longest %0d cycles from the tail write and %0d from the last ack, %0d watched responses to requests accepted after a SYNC",
             done, syncs, worst_write, worst_ack, pg_after_sync);
    if (done != syncs)
      tb_fail($sformatf("progress_sync: %0d of %0d SYNCs completed during the rewrites", done, syncs));
    if (syncs != 0 && pg_after_sync == 0)
      tb_fail("progress_sync: no request of context 77 accepted after a SYNC was answered during the rewrites");
    agent_report("progress_sync");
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

  initial begin : run_progress_hash_check
    wait (test_go);
    if (test_name == "progress_hash_check") begin
      test_found = 1'b1;
      t_progress_hash_check();
      test_done = 1'b1;
    end
  end

  initial begin : run_progress_record_pool
    wait (test_go);
    if (test_name == "progress_record_pool") begin
      test_found = 1'b1;
      t_progress_record_pool();
      test_done = 1'b1;
    end
  end

  initial begin : run_progress_line_buffer
    wait (test_go);
    if (test_name == "progress_line_buffer") begin
      test_found = 1'b1;
      t_progress_line_buffer();
      test_done = 1'b1;
    end
  end

  initial begin : run_progress_sync
    wait (test_go);
    if (test_name == "progress_sync") begin
      test_found = 1'b1;
      t_progress_sync();
      test_done = 1'b1;
    end
  end
