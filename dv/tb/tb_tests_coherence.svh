// Snoop and coherence tests

  ctx_t coh_ctxs[int unsigned];

  // Leaves that the rewriting agent may change, with their original words
  longint unsigned coh_slot[$];
  longint unsigned coh_word[$];

  // Memory, agent and block set up for a coherence test
  task automatic coh_bring_up(int lat, int reorder, int interleave, int stall_pct, int sample_pct);
    mem_setup(lat, reorder, interleave, stall_pct);
    u_mem.sample_at_ar_pct = knob("SAMPLE", sample_pct);
    u_snp.seed = seed;
    u_snp.cr_ready_pct = knob("CRRDY", 100);
    u_snp.cr_stall_max = knob("CRSTALL", 0);
    u_snp.observe_pct = knob("OBSERVE", 0);
    u_snp.quiet = knob("AGENT_TRACE", 0) == 0;
    bring_up();
  endtask

  task automatic agent_idle(string what);
    int unsigned waited;
    waited = 0;
    while (u_snp.busy() != 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (u_snp.busy() != 0) tb_fail($sformatf("%s: the agent still has %0d snoops or writes after %0d cycles", what,
                                             u_snp.busy(), waited));
  endtask

  // Rewrite one word through the agent
  function automatic void agent_write(longint unsigned addr, longint unsigned data);
    u_snp.rewrite(addr, data);
  endfunction

  function automatic void agent_report(string what);
    int unsigned typical;
    int unsigned worst;
    real mean;
    u_snp.latency_figures(typical, worst, mean);
    $display("%s: agent sent %0d invalidating and %0d observe snoops (%0d to unused lines), %0d writes snooped, %0d written directly, %0d CRs",
             what, u_snp.invalidates_sent, u_snp.observes_sent, u_snp.stream_sent, u_snp.writes_snooped,
             u_snp.writes_direct, u_snp.cr_count);
    $display("%s: AC handshake to CR valid %0d cycles typical, %0d worst, %.2f mean over %0d snoops", what,
             typical, worst, mean, u_snp.latency.size());
    $display("%s: at most %0d reads outstanding", what, u_mem.max_reads_outstanding);
    if (u_snp.ac_count != u_snp.cr_count + u_snp.held.size() + u_snp.dropped_by_reset)
      tb_fail($sformatf("%s: %0d snoops accepted, %0d answered", what, u_snp.ac_count, u_snp.cr_count));
  endfunction

  // Queue a request whose result the model gives over the image as it stands now
  function automatic void send_now(int unsigned client, int unsigned ctxid, longint unsigned va,
                                   int unsigned acc);
    int unsigned fault;
    longint unsigned ppn;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    void'(alb_model_expect(ctxid, va, acc, cycle_now, fault, ppn, size, span, perm));
    send_expect(client, ctxid, va, acc, fault, ppn);
  endfunction

  // Leaf table in a fresh page, which the block has never read
  function automatic longint unsigned fresh_leaf_table(longint unsigned va, int unsigned count,
                                                       longint unsigned ppn, bit [7:0] flags);
    longint unsigned table_pa;
    table_pa = alloc_pages(1, 1);
    for (int unsigned k = 0; k < count; k++)
      mem_write(table_pa + 8 * 64'(((va >> 12) + k) & 64'h1FF), make_pte(ppn + k, flags));
    return table_pa;
  endfunction

  // Pointer table in a fresh page, with one leaf table for each region a stride apart
  function automatic longint unsigned fresh_pointer_table(longint unsigned va, int unsigned regions,
                                                          longint unsigned ppn, bit [7:0] flags,
                                                          longint unsigned stride = 64'h20_0000);
    longint unsigned table_pa;
    longint unsigned leaf_pa;
    longint unsigned region_va;
    table_pa = alloc_pages(1, 1);
    for (int unsigned r = 0; r < regions; r++) begin
      region_va = va + 64'(r) * stride;
      leaf_pa = fresh_leaf_table(region_va, 1, ppn + 64'(r) * 16, flags);
      mem_write(table_pa + 8 * 64'((region_va >> 21) & 64'h1FF), make_pte(leaf_pa >> 12, PTE_V));
    end
    return table_pa;
  endfunction

  // Wait until a snoop is held between its AC and its CR
  task automatic wait_ac(string what);
    int unsigned waited;
    waited = 0;
    while (u_snp.held.size() == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (u_snp.held.size() == 0) tb_fail($sformatf("%s: no snoop accepted within %0d cycles", what, waited));
  endtask

  // Wait for the CR count to pass a value
  task automatic wait_cr(int unsigned count, string what);
    int unsigned waited;
    waited = 0;
    while (u_snp.cr_count <= count && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (u_snp.cr_count <= count) tb_fail($sformatf("%s: no CR within %0d cycles", what, waited));
  endtask

  // ---------------------------------------------------------------------------
  // DR-1: reads issued before the CR return the old line

  task automatic t_snoop_window_read();
    longint unsigned base;
    longint unsigned slot[8];
    longint unsigned pte;
    int unsigned k;
    int unsigned crs;
    int unsigned rounds;
    coh_bring_up(100, 1, 0, 0, 100);
    u_snp.snoop_always = 1;
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    base = slot_va(1, 2);
    for (int p = 0; p < 8; p++) begin
      map_page(coh_ctxs[0], base + 64'(p) * 4096, ALB_SIZE_4K, 64'h100 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
      slot[p] = s1_slot(coh_ctxs[0], base + 64'(p) * 4096, 0);
    end
    // Cold leaf lines for the fill-in-flight rounds
    for (int p = 0; p < 24; p++)
      map_page(coh_ctxs[0], slot_va(1, 3) + 64'(p) * 64'h8000, ALB_SIZE_4K, 64'h200 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
    for (int p = 0; p < 8; p++) send_now(rr_client(), 0, base + 64'(p) * 4096, ALB_ACC_READ);
    send_now(rr_client(), 0, slot_va(1, 3) + 64'h8000 * 23, ALB_ACC_READ);
    wait_idle("snoop_window_read warm-up");

    // A valid line snooped, with its CR held back while walks miss on it
    rounds = knob("ROUNDS", 16);
    for (int r = 0; r < int'(rounds); r++) begin
      k = brand(8);
      pte = make_pte(64'h1000 + 64'(r), PTE_V | PTE_RWX | PTE_AD);
      u_snp.cr_ready_pct = 0;
      crs = u_snp.cr_count;
      agent_write(slot[k], pte);
      wait_ac("snoop_window_read");
      for (int p = 0; p < 8; p++) send(rr_client(), 0, base + 64'(p) * 4096 + 64'(brand(4096)), brand(3));
      wait_cycles(brand(300));
      u_snp.cr_ready_pct = 100;
      wait_cr(crs, "snoop_window_read");
      @(posedge clk);
      for (int p = 0; p < 8; p++) send_now(rr_client(), 0, base + 64'(p) * 4096, brand(3));
      wait_idle("snoop_window_read round");
    end

    // A fill in flight snooped at a chosen delay after its AR
    for (int p = 0; p < 23; p++) begin
      longint unsigned va;
      longint unsigned leaf;
      va = slot_va(1, 3) + 64'(p) * 64'h8000;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      u_snp.ar_op = u_snp.make_op(leaf >> 6, 1);
      u_snp.ar_op.has_write = 1;
      u_snp.ar_op.addr = leaf;
      u_snp.ar_op.data = make_pte(64'h3000 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
      u_snp.ar_line = leaf >> 6;
      u_snp.ar_delay = (p * 7) % 120;
      u_snp.ar_armed = 1;
      crs = u_snp.cr_count;
      send(rr_client(), 0, va, ALB_ACC_READ);
      wait_cr(crs, test_name);
      @(posedge clk);
      send_now(rr_client(), 0, va, ALB_ACC_READ);
      wait_idle("snoop_window_read fill in flight");
    end

    // A context entry rewritten while its fetch is in flight: the new root maps the page elsewhere
    for (int p = 0; p < 12; p++) begin
      int unsigned id;
      longint unsigned va;
      ctx_t moved;
      id = 1 + p;
      coh_ctxs[id] = new_radix_ctx(id, ALB_S1_SV39, 0, 1, 0);
      va = slot_va(1, 5);
      map_page(coh_ctxs[id], va, ALB_SIZE_4K, 64'h5000 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
      moved = coh_ctxs[id];
      moved.s1root = alloc_root(0, 0);
      map_page(moved, va, ALB_SIZE_4K, 64'h5100 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
      u_snp.ar_op = u_snp.make_op((CTX_TABLE_BASE + 64 * 64'(id)) >> 6, 1);
      u_snp.ar_op.has_write = 1;
      u_snp.ar_op.addr = CTX_TABLE_BASE + 64 * 64'(id);
      u_snp.ar_op.data = (mem_read(CTX_TABLE_BASE + 64 * 64'(id)) & 64'h3F_FFFF_FFFF) | (moved.s1root << 38);
      if ((moved.s1root >> 26) != (coh_ctxs[id].s1root >> 26))
        tb_fail("snoop_window_read: the new root differs above bit 25 of its PPN, in the second word");
      u_snp.ar_line = (CTX_TABLE_BASE + 64 * 64'(id)) >> 6;
      u_snp.ar_delay = (p * 11) % 110;
      u_snp.ar_armed = 1;
      crs = u_snp.cr_count;
      send(rr_client(), id, va, ALB_ACC_READ);
      send(rr_client(), id, va, ALB_ACC_WRITE);
      wait_cr(crs, "snoop_window_read context");
      @(posedge clk);
      send_now(rr_client(), id, va, ALB_ACC_READ);
      wait_idle("snoop_window_read context fetch in flight");
    end
    agent_report("snoop_window_read");
  endtask

  // ---------------------------------------------------------------------------
  // DR-2: a fill of a line reordered around the block's AtomicCompare to it

  task automatic t_amo_fill_race();
    longint unsigned va[16];
    longint unsigned leaf[16];
    coh_bring_up(100, 1, 1, 0, 100);
    u_mem.tail_delay = knob("TAIL", 300);
    u_mem.amo_latency = knob("AMOLAT", 8);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < 16; p++) begin
      va[p] = slot_va(1, 2) + 64'(p) * 64'h8000;
      map_page(coh_ctxs[0], va[p], ALB_SIZE_4K, 64'h400 + 64'(p), PTE_V | PTE_RWX);
      map_page(coh_ctxs[0], va[p] + 64'h1000, ALB_SIZE_4K, 64'h500 + 64'(p), PTE_V | PTE_RWX);
      leaf[p] = s1_slot(coh_ctxs[0], va[p], 0);
    end
    // Warm the walk cache down to the leaf table through a page in another line
    map_page(coh_ctxs[0], slot_va(1, 2) + 64'h1F_0000, ALB_SIZE_4K, 64'h4FF, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, 0, slot_va(1, 2) + 64'h1F_0000, ALB_ACC_READ);
    wait_idle("amo_fill_race warm-up");
    for (int p = 0; p < 16; p++) u_mem.tail_delay_line[leaf[p] >> 6] = 1;

    // The read's first beat, the AtomicCompare and its response, then the rest of the line
    for (int p = 0; p < 16; p++) begin
      send(0, 0, va[p], p % 2 == 0 ? ALB_ACC_READ : ALB_ACC_EXEC);
      if (p % 4 == 1) begin
        wait_cycles(2);
        send(1, 0, va[p] + 64'h1000, ALB_ACC_READ);
      end
      wait_idle("amo_fill_race first access");
      // A write needs D, and compares against the PTE as the block holds it
      send_now(2, 0, va[p], ALB_ACC_WRITE);
      send_now(3, 0, va[p] + 64'h1000, ALB_ACC_READ);
      wait_idle("amo_fill_race second access");
      if ((mem_read(leaf[p]) & 64'hC0) != 64'hC0)
        tb_fail($sformatf("page %0d: PTE %h after a write, A and D expected", p, mem_read(leaf[p])));
    end
    $display("amo_fill_race: %0d AtomicCompares, %0d failed their compare", u_mem.amos_seen, u_mem.amo_mismatches);
    if (u_mem.amo_mismatches != 0)
      tb_fail($sformatf("%0d AtomicCompares compared against a stale PTE", u_mem.amo_mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // An AtomicCompare issued while its line fills from a read issued before it

  task automatic t_amo_filling_line();
    longint unsigned va_x;
    longint unsigned va_y;
    longint unsigned va_z;
    longint unsigned leaf_x;
    longint unsigned leaf_z;
    longint unsigned table_base;
    int unsigned reads;
    int unsigned amos;
    int unsigned sample;
    int unsigned tail;
    coh_bring_up(100, 1, 1, 0, 0);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    table_base = slot_va(1, 2);
    map_page(coh_ctxs[0], table_base + 64'h1F_F000, ALB_SIZE_4K, 64'hBFF, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, 0, table_base + 64'h1F_F000, ALB_ACC_READ);
    wait_idle("amo_filling_line warm-up");

    for (int round = 0; round < int'(knob("ROUNDS", 8)); round++) begin
      // Read sampled at its AR or at its beats, and the beat of X before or after the response
      sample = (round % 2 == 0) ? 100 : 0;
      tail = (round % 4 < 2) ? 0 : knob("TAIL", 600);
      // X and Z share a line (X in beat 0, Z in beat 3), and Y has a line of its own
      va_x = table_base + 64'(16 * round + 1) * 4096;
      va_z = table_base + 64'(16 * round + 6) * 4096;
      va_y = table_base + 64'(16 * round + 8) * 4096;
      map_page(coh_ctxs[0], va_x, ALB_SIZE_4K, 64'hB00 + 64'(round), PTE_V | PTE_RWX | PTE_A);
      map_page(coh_ctxs[0], va_z, ALB_SIZE_4K, 64'hB40 + 64'(round), PTE_V | PTE_RWX | PTE_AD);
      map_page(coh_ctxs[0], va_y, ALB_SIZE_4K, 64'hB80 + 64'(round), PTE_V | PTE_RWX | PTE_A);
      leaf_x = s1_slot(coh_ctxs[0], va_x, 0);
      leaf_z = s1_slot(coh_ctxs[0], va_z, 0);
      for (int p = 0; p < 3; p++) send_now(rr_client(), 0, p == 0 ? va_x : p == 1 ? va_y : va_z, ALB_ACC_READ);
      wait_idle("amo_filling_line lines in");

      // Keep the write stage busy with Y's AtomicCompare while its AW is refused
      u_mem.sample_at_ar_pct = sample;
      u_mem.tail_delay = tail;
      u_mem.tail_delay_line[leaf_x >> 6] = 1;
      u_mem.amo_latency = knob("AMOLAT", 400);
      u_mem.aw_stall_pct = 100;
      amos = u_mem.amos_seen;
      send(1, 0, va_y, ALB_ACC_WRITE);
      while (!u_mem.awvalid) @(posedge clk);
      // X's AtomicCompare waits behind it, on the PTE from the valid line
      send(2, 0, va_x, ALB_ACC_WRITE);
      wait_cycles(40);
      // Another agent rewrites Z, which drops the line and replays the walk of X
      agent_write(leaf_z, make_pte(64'hBC0 + 64'(round), PTE_V | PTE_RWX | PTE_AD));
      agent_idle("amo_filling_line rewrite");
      // A walk of Z reads the line again before X's AtomicCompare leaves
      reads = u_mem.reads_seen;
      send(3, 0, va_z, ALB_ACC_READ);
      while (u_mem.reads_seen == reads) @(posedge clk);
      u_mem.aw_stall_pct = 0;
      while (u_mem.amos_seen < amos + 2) @(posedge clk);
      if ((mem_read(leaf_x) & 64'(PTE_D)) == 0)
        tb_fail($sformatf("amo_filling_line: round %0d, X's AtomicCompare left D clear", round));
      // A read of X accepted now must see D, whatever the fill in flight carries
      send(4, 0, va_x, ALB_ACC_READ);
      wait_idle("amo_filling_line");
      u_mem.tail_delay_line.delete();
      $display("[%0d] amo_filling_line: round %0d, read sampled %s, tail %0d cycles, AtomicCompare response at %0d cycles",
               cycle_now, round, sample == 100 ? "at its AR" : "at its beats", tail, u_mem.amo_latency);
    end
    u_mem.sample_at_ar_pct = 0;
    $display("amo_filling_line: %0d AtomicCompares, %0d failed their compare", u_mem.amos_seen, u_mem.amo_mismatches);
    agent_report("amo_filling_line");
  endtask

  // ---------------------------------------------------------------------------
  // DR-4: snoops to lines that no walk uses

  task automatic t_snoop_unrelated_stream();
    coh_bring_up(100, 1, 1, 10, 50);
    for (int i = 0; i < ALB_NCLI; i++) u_cli.gap_max[i] = knob("GAP", 3);
    build_random_world(40, 1);
    u_snp.stream_pct = knob("STREAM", 40);
    random_traffic(knob("N", 4000), 5, "snoop_unrelated_stream");
    u_snp.stream_pct = 0;
    agent_idle("snoop_unrelated_stream");
    agent_report("snoop_unrelated_stream");
    if (u_snp.stream_sent < 100) tb_fail("snoop_unrelated_stream: fewer than 100 snoops sent");
  endtask

  // Cold walks one at a time, with and without the stream: equal reads mean no replays
  task automatic t_replay_count();
    longint unsigned va[$];
    int unsigned ctx_of[$];
    int unsigned reads[2][$];
    int unsigned reads_before;
    int unsigned differ;
    coh_bring_up(100, 0, 0, 0, 0);
    for (int unsigned m = 1; m <= 3; m++) begin
      coh_ctxs[m] = new_radix_ctx(m, m, 0, 1, 0);
      for (int p = 0; p < 12; p++) begin
        va.push_back(slot_va(m, 64'(1 + p * 37)) + 64'(brand(512)) * 4096);
        ctx_of.push_back(m);
        map_page(coh_ctxs[m], va[va.size() - 1], ALB_SIZE_4K, 64'h700 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      reset_block(4);
      configure(64, 1);
      u_snp.stream_pct = pass == 0 ? 0 : knob("STREAM", 50);
      foreach (va[k]) begin
        reads_before = u_mem.reads_seen;
        send_now(0, ctx_of[k], va[k], ALB_ACC_READ);
        wait_idle("replay_count walk");
        reads[pass].push_back(u_mem.reads_seen - reads_before);
      end
      u_snp.stream_pct = 0;
      agent_idle("replay_count");
    end
    differ = 0;
    foreach (va[k])
      if (reads[0][k] != reads[1][k]) begin
        differ++;
        tb_fail($sformatf("walk %0d (ctx %0d va %h): %0d reads cold, %0d under unrelated snoops", k, ctx_of[k], va[k],
                          reads[0][k], reads[1][k]));
      end
    $display("replay_count: %0d walks, %0d with extra reads under %0d unrelated snoops", va.size(), differ,
             u_snp.stream_sent);
    agent_report("replay_count");
  endtask

  // ---------------------------------------------------------------------------
  // DR-9: every table fill snooped while in flight

  task automatic t_poison_all_fills();
    longint unsigned va;
    longint unsigned accept;
    longint unsigned first_ar;
    longint unsigned sync_at;
    int unsigned in_flight;
    int unsigned sync_fills;
    int unsigned syncs_before;
    coh_bring_up(knob("LAT", 300), 1, 1, 0, 50);
    cmdq_setup(4);
    for (int unsigned id = 0; id < 12; id++) coh_ctxs[id] = new_radix_ctx(id, ALB_S1_SV48, 0, 1, 0);
    // Every walk in its own 512 GiB region, so that no two share a table line below the root
    for (int p = 0; p < 15 * 4; p++)
      map_page(coh_ctxs[p % 4], canon(64'(1 + p) << 39, ALB_S1_SV48) + 64'(p) * 64'h20_1000, ALB_SIZE_4K,
               64'h800 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
    for (int unsigned id = 4; id < 12; id++) map_page(coh_ctxs[id], slot_va(2, 3), ALB_SIZE_4K, 64'h8F0 + 64'(id), PTE_V | PTE_RWX | PTE_AD);
    u_snp.poison_max = knob("POISON", 2);
    for (int round = 0; round < 4; round++) begin
      // Fifteen cold walks, every table fill snooped while in flight
      for (int p = 0; p < 15; p++)
        send_now(p, (round * 15 + p) % 4, canon(64'(1 + round * 15 + p) << 39, ALB_S1_SV48) +
                 64'(round * 15 + p) * 64'h20_1000, brand(3));

      // A request on an unfetched context, whose fetch must find a read ID, once most fills are in flight
      for (int waited = 0; waited < 3000 && u_mem.reads_outstanding() < knob("FILLS", 14); waited++) @(posedge clk);
      wait_cycles(brand(knob("CTX_AT", 40)));
      accept = u_snp.invalidates_sent;
      in_flight = u_mem.reads_outstanding();
      // Snoop the context entry's line while its fetch is in flight, so that the fetch is poisoned too
      u_snp.ar_op = u_snp.make_op((CTX_TABLE_BASE + 64 * 64'(4 + round)) >> 6, 1);
      u_snp.ar_line = (CTX_TABLE_BASE + 64 * 64'(4 + round)) >> 6;
      u_snp.ar_delay = 2;
      u_snp.ar_armed = 1;
      send_now(15, 4 + round, slot_va(2, 3), ALB_ACC_READ);

      // An INVAL of walks in flight and a SYNC, made visible while the poisoned fills are outstanding
      cmd_inval(ALB_SCOPE_ASID, 0, coh_ctxs[round % 4].asid, 0, 0);
      cmd_sync(1, 1);
      cmd_publish();
      sync_at = cycle_now;
      syncs_before = syncs_done;
      sync_fills = 0;
      while (u_cli.answered[15] == u_cli.accepted[15] - 1 || u_cli.accepted[15] != round + 1) begin
        @(posedge clk);
        if (syncs_done != syncs_before && sync_fills == 0) begin
          sync_fills = u_mem.reads_outstanding() + 1;
          sync_at = cycle_now - sync_at;
        end
      end
      first_ar = 0;
      foreach (u_snp.fetch_raised[i])
        if (first_ar == 0 && u_snp.fetch_raised[i] >= u_cli.last_accept_cycle[15] &&
            u_snp.fetch_addr[i] == CTX_TABLE_BASE + 64 * 64'(4 + round))
          first_ar = u_snp.fetch_raised[i];
      $display("poison_all_fills: %0d reads outstanding, context fetch raised %0d cycles after the request handshake, answered after %0d cycles, %0d fills snooped meanwhile",
               in_flight, first_ar - u_cli.last_accept_cycle[15], u_cli.last_latency[15], u_snp.invalidates_sent - accept);
      if (first_ar == 0) tb_fail("poison_all_fills: no fetch of the unfetched context seen");
      else if (first_ar - u_cli.last_accept_cycle[15] > 32)
        tb_fail("poison_all_fills: the context fetch waited more than 32 cycles with walk contexts free");
      if (u_snp.ar_armed) tb_fail("poison_all_fills: the context fetch was not snooped in flight");
      cmd_wait("poison_all_fills SYNC", 20000);
      // The SYNC waits for no fill, so it completes while the poisoned fills are outstanding
      if (sync_fills == 0) tb_fail("poison_all_fills: the SYNC completed only after the context fetch");
      else if (sync_fills == 1) tb_fail("poison_all_fills: no fill was outstanding when the SYNC completed");
      else $display("poison_all_fills: SYNC completed %0d cycles after its tail write with %0d reads outstanding",
                    sync_at, sync_fills - 1);
      wait_idle("poison_all_fills");
    end
    if (u_mem.max_reads_outstanding > 32)
      tb_fail($sformatf("%0d reads outstanding, at most 32 allowed", u_mem.max_reads_outstanding));
    agent_report("poison_all_fills");
    if (u_snp.invalidates_sent < 60) tb_fail("poison_all_fills: fewer fills snooped than walks");
  endtask

  // ---------------------------------------------------------------------------
  // DR-10: rewrite of a walk-cache parent after it was evicted

  // The CR time of a lone invalidating snoop shows whether the walk cache held an entry from the
  // line with a child: 5 cycles with none, one more per depth of the cascade
  task automatic snoop_cr_time(longint unsigned addr, longint unsigned data, bit write, output int unsigned cycles);
    u_snp.snoop_always = 1;
    if (write) agent_write(addr, data);
    else u_snp.snoop(addr, 1);
    agent_idle("lone snoop");
    cycles = u_snp.latency[u_snp.latency.size() - 1];
    u_snp.snoop_always = 0;
  endtask

  task automatic t_evicted_parent_rewrite();
    longint unsigned target[8];
    longint unsigned parent[8];
    longint unsigned control[2];
    longint unsigned line_seen[$];
    int unsigned churn;
    int unsigned cycles;
    int unsigned base_cycles;
    longint unsigned fresh;
    bit first;
    coh_bring_up(20, 1, 0, 0, 50);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV48, 0, 1, 0);
    churn = knob("CHURN", 600);
    for (int j = 0; j < 8; j++) begin
      target[j] = slot_va(2, 64'(3 + j)) + 64'h345_6000;
      map_page(coh_ctxs[0], target[j], ALB_SIZE_4K, 64'h900 + 64'(j), PTE_V | PTE_RWX | PTE_AD);
      // Level-2 parents for even chains, level-1 parents for odd ones
      parent[j] = s1_slot(coh_ctxs[0], target[j], j % 2 == 0 ? 2 : 1);
    end
    // Two control pages whose level-2 pointers share a line with no other walk's
    for (int k = 0; k < 2; k++) begin
      control[k] = slot_va(2, 64'(700 + 8 * k)) + 64'h345_6000;
      map_page(coh_ctxs[0], control[k], ALB_SIZE_4K, 64'hB00 + 64'(k), PTE_V | PTE_RWX | PTE_AD);
    end
    for (int c = 0; c < int'(churn); c++)
      map_page(coh_ctxs[0], slot_va(2, 64'(20 + c)) + (64'(c % 512) << 21), ALB_SIZE_4K, 64'hA000 + 64'(c),
               PTE_V | PTE_RWX | PTE_AD);
    for (int round = 0; round < 2; round++) begin
      for (int j = 0; j < 8; j++) send_now(rr_client(), 0, target[j], ALB_ACC_READ);
      if (round == 0) for (int k = 0; k < 2; k++) send_now(rr_client(), 0, control[k], ALB_ACC_READ);
      wait_idle("evicted_parent_rewrite warm-up");

      // Control: a line whose level-2 pointer and its level-1 child were just cached
      if (round == 0) begin
        snoop_cr_time(s1_slot(coh_ctxs[0], control[0], 2), 0, 0, base_cycles);
        snoop_cr_time(s1_slot(coh_ctxs[0], control[1], 2), 0, 0, cycles);
        $display("evicted_parent_rewrite: snoops of cached level-2 pointer lines took %0d and %0d cycles to CR",
                 base_cycles, cycles);
        if (base_cycles < 6 || cycles < 6)
          tb_fail("evicted_parent_rewrite: a snoop of a cached pointer's line took under 6 cycles, so the CR time cannot show an eviction");
        for (int k = 0; k < 2; k++) send_now(rr_client(), 0, control[k], ALB_ACC_READ);
        wait_idle("evicted_parent_rewrite control");
      end

      // Evict the parents with walks through other pointers
      for (int c = 0; c < int'(churn); c++)
        send(rr_client(), 0, slot_va(2, 64'(20 + c)) + (64'(c % 512) << 21), ALB_ACC_READ);
      wait_idle("evicted_parent_rewrite churn");

      // Point every parent at fresh tables that map the target elsewhere. The first rewrite of each
      // level-2 line is alone with the walk cache idle, and 5 cycles to its CR show that no
      // pointer of the line, and so no parent, was still cached.
      line_seen.delete();
      for (int j = 0; j < 8; j++) begin
        if (j % 2 == 0) fresh = fresh_pointer_table(target[j], 1, 64'h10000 * 64'(round + 1) + 64'(j) * 256,
                                                    PTE_V | PTE_RWX | PTE_AD);
        else fresh = fresh_leaf_table(target[j], 1, 64'h20000 * 64'(round + 1) + 64'(j), PTE_V | PTE_RWX | PTE_AD);
        first = j % 2 == 0;
        foreach (line_seen[k]) if (line_seen[k] == parent[j] >> 6) first = 0;
        snoop_cr_time(parent[j], make_pte(fresh >> 12, PTE_V), 1, cycles);
        if (first) begin
          line_seen.push_back(parent[j] >> 6);
          $display("evicted_parent_rewrite: round %0d, rewrite of level-2 parent %0d took %0d cycles to CR", round, j,
                   cycles);
          if (cycles > 5)
            tb_fail($sformatf("evicted_parent_rewrite: round %0d, the line of parent %0d still held a cached pointer (%0d cycles to CR)",
                              round, j, cycles));
        end
      end
      for (int j = 0; j < 8; j++) send_now(rr_client(), 0, target[j], brand(3));
      wait_idle("evicted_parent_rewrite check");
    end
    agent_report("evicted_parent_rewrite");
  endtask

  // ---------------------------------------------------------------------------
  // DR-13: many cold deep walks at once, their lines snooped

  task automatic t_record_pool_full();
    longint unsigned va;
    coh_bring_up(knob("LAT", 150), 1, 1, 0, 50);
    for (int unsigned id = 0; id < 4; id++) coh_ctxs[id] = new_radix_ctx(id, ALB_S1_SV57, 0, 1, 0);
    u_snp.poison_max = knob("POISON", 1);
    for (int round = 0; round < knob("ROUNDS", 3); round++)
      for (int p = 0; p < 64; p++) begin
        va = canon((64'(round * 64 + p + 1) << 48) | (64'(p) << 39) | (64'(p) << 30) | (64'(p) << 21), ALB_S1_SV57);
        map_page(coh_ctxs[p % 4], va, ALB_SIZE_4K, 64'hB00 + 64'(p), PTE_V | PTE_RWX | (p % 3 == 0 ? 8'h0 : PTE_AD));
      end
    for (int round = 0; round < knob("ROUNDS", 3); round++) begin
      for (int p = 0; p < 64; p++) begin
        va = canon((64'(round * 64 + p + 1) << 48) | (64'(p) << 39) | (64'(p) << 30) | (64'(p) << 21), ALB_S1_SV57);
        send_now(p % ALB_NCLI, p % 4, va, brand(3));
      end
      wait_idle("record_pool_full");
    end
    agent_report("record_pool_full");
  endtask

  // ---------------------------------------------------------------------------
  // A leaf's V cleared by the other agent between its read and its AtomicCompare

  task automatic t_snoop_pte_before_amo();
    longint unsigned va;
    longint unsigned leaf;
    int unsigned crs;
    coh_bring_up(100, 1, 0, 0, 100);
    u_mem.amo_latency = knob("AMOLAT", 30);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < 40; p++)
      map_page(coh_ctxs[0], slot_va(1, 2) + 64'(p) * 64'h8000, ALB_SIZE_4K, 64'hC00 + 64'(p), PTE_V | PTE_RWX);
    map_page(coh_ctxs[0], slot_va(1, 2) + 64'h1F_F000, ALB_SIZE_4K, 64'hCFF, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, 0, slot_va(1, 2) + 64'h1F_F000, ALB_ACC_READ);
    wait_idle("snoop_pte_before_amo warm-up");
    for (int p = 0; p < 40; p++) begin
      va = slot_va(1, 2) + 64'(p) * 64'h8000;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      u_snp.ar_op = u_snp.make_op(leaf >> 6, 1);
      u_snp.ar_op.has_write = 1;
      u_snp.ar_op.addr = leaf;
      u_snp.ar_op.data = mem_read(leaf) & ~64'h1;
      u_snp.ar_line = leaf >> 6;
      u_snp.ar_delay = 90 + (p * 3) % 60;
      u_snp.ar_armed = 1;
      crs = u_snp.cr_count;
      send(1, 0, va, p % 3 == 0 ? ALB_ACC_READ : ALB_ACC_WRITE);
      wait_idle("snoop_pte_before_amo");
      wait_cr(crs, test_name);
      @(posedge clk);
      send_now(2, 0, va, ALB_ACC_READ);
      wait_idle("snoop_pte_before_amo after the CR");
    end
    $display("snoop_pte_before_amo: %0d translations and %0d page faults, %0d AtomicCompares (%0d failed)",
             u_cli.fault_count[0], u_cli.fault_count[ALB_FAULT_PAGE], u_mem.amos_seen, u_mem.amo_mismatches);
    agent_report("snoop_pte_before_amo");
  endtask

  // ---------------------------------------------------------------------------
  // A request accepted after memory made an AtomicCompare, before its response reaches the block

  task automatic t_amo_hit_window();
    longint unsigned va;
    int unsigned amos;
    coh_bring_up(100, 1, 0, 0, 100);
    u_mem.amo_latency = knob("AMOLAT", 200);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < 8; p++)
      map_page(coh_ctxs[0], slot_va(1, 2) + 64'(p) * 64'h8000, ALB_SIZE_4K, 64'hA00 + 64'(p), PTE_V | PTE_RWX | PTE_A);
    for (int p = 0; p < 8; p++) begin
      va = slot_va(1, 2) + 64'(p) * 64'h8000;
      // Bring the line in with a read, which needs no update
      send_now(0, 0, va, ALB_ACC_READ);
      wait_idle("amo_hit_window warm-up");
      // A write sets D, and a read is accepted once memory holds D
      amos = u_mem.amos_seen;
      send(1, 0, va, ALB_ACC_WRITE);
      while (u_mem.amos_seen == amos) @(posedge clk);
      wait_cycles(p * 4);
      send_now(2, 0, va, ALB_ACC_READ);
      wait_idle("amo_hit_window");
    end
  endtask

  // ---------------------------------------------------------------------------
  // A request joins a walk after its last read while the line is rewritten

  task automatic t_join_after_last_read();
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned fired;
    coh_bring_up(100, 1, 0, 0, 100);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < 48; p++)
      map_page(coh_ctxs[0], slot_va(1, 2) + 64'(p) * 64'h8000, ALB_SIZE_4K, 64'hD00 + 64'(p),
               PTE_V | PTE_RWX | (p % 2 == 0 ? PTE_AD : 8'h0));
    map_page(coh_ctxs[0], slot_va(1, 2) + 64'h1F_F000, ALB_SIZE_4K, 64'hDFF, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, 0, slot_va(1, 2) + 64'h1F_F000, ALB_ACC_READ);
    wait_idle("join_after_last_read warm-up");
    for (int p = 0; p < 48; p++) begin
      va = slot_va(1, 2) + 64'(p) * 64'h8000;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      u_snp.beat_op = u_snp.make_op(leaf >> 6, 1);
      u_snp.beat_op.has_write = 1;
      u_snp.beat_op.addr = leaf;
      u_snp.beat_op.data = make_pte(64'hE00 + 64'(p), PTE_V | PTE_RWX | (p % 2 == 0 ? PTE_AD : 8'h0));
      u_snp.beat_line = leaf >> 6;
      u_snp.beat_index = 0;
      u_snp.beat_delay = 0;
      fired = u_snp.beat_fire_cycle;
      u_snp.beat_armed = 1;
      send(3, 0, va, ALB_ACC_READ);
      while (u_snp.beat_fire_cycle == fired) @(posedge clk);
      wait_cycles((p / 2) % 12);
      send(4, 0, va + 64'h10, p % 4 < 2 ? ALB_ACC_READ : ALB_ACC_WRITE);
      wait_idle("join_after_last_read");
      send_now(5, 0, va, ALB_ACC_READ);
      wait_idle("join_after_last_read after the rewrite");
    end
    agent_report("join_after_last_read");
  endtask

  // ---------------------------------------------------------------------------
  // Counterexamples of the protocol models

  // Two snoops to one pointer line back to back, with walks sent at each CR
  task automatic t_snoop_same_line_pair();
    longint unsigned target[8];
    longint unsigned pointer[8];
    longint unsigned fresh;
    int unsigned crs;
    coh_bring_up(30, 1, 0, 0, 50);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV48, 0, 1, 0);
    // Level-2 pointers 16 to 23 share one line of the level-2 table
    for (int j = 0; j < 8; j++) begin
      target[j] = slot_va(2, 64'(16 + j)) + 64'h123_4000;
      map_page(coh_ctxs[0], target[j], ALB_SIZE_4K, 64'hF00 + 64'(j), PTE_V | PTE_RWX | PTE_AD);
      pointer[j] = s1_slot(coh_ctxs[0], target[j], 2);
    end
    for (int round = 0; round < knob("ROUNDS", 8); round++) begin
      for (int j = 0; j < 8; j++) send_now(rr_client(), 0, target[j], ALB_ACC_READ);
      wait_idle("snoop_same_line_pair warm-up");
      crs = u_snp.cr_count;
      for (int s = 0; s < 2; s++) begin
        int unsigned j;
        j = (round + 3 * s) % 8;
        fresh = fresh_pointer_table(target[j], 1, 64'h30000 + 64'(round * 2 + s) * 64'h100 + 64'(j),
                                    PTE_V | PTE_RWX | PTE_AD);
        agent_write(pointer[j], make_pte(fresh >> 12, PTE_V));
      end
      // Walks through every pointer of the line right after each CR, checked by the model alone after the first
      for (int s = 0; s < 2; s++) begin
        wait_cr(crs + s, "snoop_same_line_pair");
        for (int j = 0; j < 8; j++)
          if (s == 0) send(j, 0, target[j], ALB_ACC_READ);
          else send_now(j, 0, target[j], ALB_ACC_READ);
      end
      wait_idle("snoop_same_line_pair");
    end
    agent_report("snoop_same_line_pair");
  endtask

  // A child filled in the walk cache around the cycle its parent is snooped
  task automatic t_wc_fill_during_cascade();
    longint unsigned base;
    longint unsigned parent;
    longint unsigned fresh;
    longint unsigned child_line;
    longint unsigned fired;
    int unsigned crs;
    int unsigned version;
    coh_bring_up(40, 1, 0, 0, 50);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV48, 0, 1, 0);
    base = slot_va(2, 5);
    version = 0;
    parent = s1_slot(coh_ctxs[0], base, 2);
    fresh = fresh_pointer_table(base, 8, 64'h40000, PTE_V | PTE_RWX | PTE_AD, 64'h100_0000);
    mem_write(parent, make_pte(fresh >> 12, PTE_V));
    for (int it = 0; it < knob("ROUNDS", 32); it++) begin
      int unsigned region;
      region = 1 + it % 7;
      // Warm the parent through region 0 only
      send_now(0, 0, base, ALB_ACC_READ);
      wait_idle("wc_fill_during_cascade warm-up");
      child_line = (fresh + 64 * 64'(region)) >> 6;
      version++;
      fresh = fresh_pointer_table(base, 8, 64'h40000 + 64'(version) * 64'h1000, PTE_V | PTE_RWX | PTE_AD,
                                  64'h100_0000);
      u_snp.beat_op = u_snp.make_op(parent >> 6, 1);
      u_snp.beat_op.has_write = 1;
      u_snp.beat_op.addr = parent;
      u_snp.beat_op.data = make_pte(fresh >> 12, PTE_V);
      u_snp.beat_line = child_line;
      u_snp.beat_index = 0;
      u_snp.beat_delay = it / 7 % 5;
      fired = u_snp.beat_fire_cycle;
      crs = u_snp.cr_count;
      u_snp.beat_armed = 1;
      send(1, 0, base + 64'(region) * 64'h100_0000, ALB_ACC_READ);
      wait_cr(crs, test_name);
      @(posedge clk);
      // Walk the new tables only where the next round leaves a child cold
      send_now(2, 0, base, ALB_ACC_READ);
      send_now(3, 0, base + 64'(region) * 64'h100_0000, ALB_ACC_READ);
      wait_idle("wc_fill_during_cascade");
    end
    agent_report("wc_fill_during_cascade");
  endtask

  // Walk-cache lookups in the cycles around a cascade
  task automatic t_wc_lookup_during_cascade();
    longint unsigned base;
    longint unsigned parent;
    longint unsigned fresh;
    int unsigned version;
    coh_bring_up(40, 1, 0, 0, 50);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV48, 0, 1, 0);
    base = slot_va(2, 6);
    version = 0;
    parent = s1_slot(coh_ctxs[0], base, 2);
    fresh = fresh_pointer_table(base, 8, 64'h50000, PTE_V | PTE_RWX | PTE_AD, 64'h100_0000);
    mem_write(parent, make_pte(fresh >> 12, PTE_V));
    for (int it = 0; it < knob("ROUNDS", 24); it++) begin
      for (int r = 0; r < 8; r++) send_now(r, 0, base + 64'(r) * 64'h100_0000, ALB_ACC_READ);
      wait_idle("wc_lookup_during_cascade warm-up");
      version++;
      fresh = fresh_pointer_table(base, 8, 64'h50000 + 64'(version) * 64'h1000, PTE_V | PTE_RWX | PTE_AD,
                                  64'h100_0000);
      agent_write(parent, make_pte(fresh >> 12, PTE_V));
      wait_ac("wc_lookup_during_cascade");
      // Requests land on lookups from the AC on, one per cycle
      for (int d = 0; d < 8; d++) begin
        if (d >= it % 4) send(d, 0, base + 64'((d + it) % 8) * 64'h100_0000 + 64'(brand(4096)), ALB_ACC_READ);
        @(posedge clk);
      end
      agent_idle("wc_lookup_during_cascade");
      for (int r = 0; r < 8; r++) send_now(8 + r, 0, base + 64'(r) * 64'h100_0000, ALB_ACC_READ);
      wait_idle("wc_lookup_during_cascade");
    end
    agent_report("wc_lookup_during_cascade");
  endtask

  // A pointer line snooped while a walk takes a pointer from it in the step pipeline
  task automatic t_snoop_vs_step_lookup();
    longint unsigned base;
    longint unsigned child;
    longint unsigned fresh;
    longint unsigned accepted;
    int unsigned acs;
    coh_bring_up(40, 1, 0, 0, 50);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV48, 0, 1, 0);
    for (int g = 0; g < 8; g++)
      for (int r = 0; r < 8; r++)
        map_page(coh_ctxs[0], slot_va(2, 7) + (64'(g * 8 + r) << 21), ALB_SIZE_4K, 64'h6000 + 64'(g * 8 + r),
                 PTE_V | PTE_RWX | PTE_AD);
    for (int it = 0; it < knob("ROUNDS", 56); it++) begin
      int unsigned g;
      int unsigned r;
      g = it / 7;
      r = 1 + it % 7;
      // Region 0 of the group brings the pointer line into the line buffer
      send_now(0, 0, slot_va(2, 7) + (64'(g * 8) << 21), ALB_ACC_READ);
      wait_idle("snoop_vs_step_lookup warm-up");
      child = s1_slot(coh_ctxs[0], slot_va(2, 7) + (64'(g * 8 + r) << 21), 1);
      fresh = fresh_leaf_table(slot_va(2, 7) + (64'(g * 8 + r) << 21), 1, 64'h7000 + 64'(it) * 16, PTE_V | PTE_RWX | PTE_AD);
      send(1, 0, slot_va(2, 7) + (64'(g * 8 + r) << 21), ALB_ACC_READ);
      accepted = u_cli.last_accept_cycle[1];
      while (u_cli.last_accept_cycle[1] == accepted) @(posedge clk);
      wait_cycles(it % 9);
      agent_write(child, make_pte(fresh >> 12, PTE_V));
      agent_idle("snoop_vs_step_lookup");
      wait_idle("snoop_vs_step_lookup walk");
      send_now(2, 0, slot_va(2, 7) + (64'(g * 8 + r) << 21), ALB_ACC_READ);
      wait_idle("snoop_vs_step_lookup");
    end
    agent_report("snoop_vs_step_lookup");
  endtask

  // A snoop applied around the cycle in which a fill's last beat arrives, with walks waiting on the line
  task automatic t_fill_last_beat_at_snoop();
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned fired;
    int unsigned combo;
    coh_bring_up(60, 0, 0, 0, 50);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < 60; p++)
      for (int k = 0; k < 3; k++)
        map_page(coh_ctxs[0], slot_va(1, 2) + 64'(p) * 64'h8000 + 64'(k * 3) * 4096, ALB_SIZE_4K,
                 64'h8000 + 64'(p * 4 + k), PTE_V | PTE_RWX | PTE_AD);
    map_page(coh_ctxs[0], slot_va(1, 2) + 64'h1F_F000, ALB_SIZE_4K, 64'h8FFF, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, 0, slot_va(1, 2) + 64'h1F_F000, ALB_ACC_READ);
    wait_idle("fill_last_beat_at_snoop warm-up");
    for (int p = 0; p < 60; p++) begin
      combo = p % 15;
      va = slot_va(1, 2) + 64'(p) * 64'h8000;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      u_snp.beat_op = u_snp.make_op(leaf >> 6, 1);
      if (p % 2 == 1) begin
        u_snp.beat_op.has_write = 1;
        u_snp.beat_op.addr = leaf;
        u_snp.beat_op.data = make_pte(64'h9000 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
      end
      u_snp.beat_line = leaf >> 6;
      u_snp.beat_index = 1 + combo / 5;
      u_snp.beat_delay = combo % 5;
      fired = u_snp.beat_fire_cycle;
      u_snp.beat_armed = 1;
      send(1, 0, va, ALB_ACC_READ);
      wait_cycles(3);
      send(2, 0, va + 64'h3000, ALB_ACC_READ);
      send(3, 0, va + 64'h6000, ALB_ACC_WRITE);
      wait_idle("fill_last_beat_at_snoop");
      if (u_snp.beat_fire_cycle == fired) u_snp.beat_armed = 0;
      agent_idle("fill_last_beat_at_snoop");
      send_now(4, 0, va, ALB_ACC_READ);
      wait_idle("fill_last_beat_at_snoop after the CR");
    end
    agent_report("fill_last_beat_at_snoop");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with the second agent rewriting leaves, pointers and context entries

  // Note the words that the agent may rewrite, before any traffic reads them
  function automatic void coh_collect_targets();
    longint unsigned addr;
    coh_slot.delete();
    coh_word.delete();
    for (int k = 0; k < tb.pool_va.size(); k++) begin
      int unsigned id;
      int unsigned mode;
      id = tb.pool_ctx[k];
      mode = tb.ctxs[id].s1mode;
      if (mode < ALB_S1_SV39 || mode > ALB_S1_SV57) continue;
      addr = s1_slot(tb.ctxs[id], tb.pool_va[k], int'(level_of_size(tb.pool_size[k])));
      coh_slot.push_back(addr);
      coh_word.push_back(mem_read(addr));
      if (level_of_size(tb.pool_size[k]) + 1 < top_level(mode) + 1 && brand(4) == 0) begin
        addr = s1_slot(tb.ctxs[id], tb.pool_va[k], int'(level_of_size(tb.pool_size[k])) + 1);
        coh_slot.push_back(addr);
        coh_word.push_back(mem_read(addr));
      end
    end
    for (int unsigned id = 0; id < 4; id++) begin
      coh_slot.push_back(CTX_TABLE_BASE + 64 * 64'(id));
      coh_word.push_back(mem_read(CTX_TABLE_BASE + 64 * 64'(id)));
    end
  endfunction

  bit coh_done;

  // End of the rewrite phase (0 while rewrites run until the last request is accepted), and its
  // rewrites
  longint unsigned rw_stop_cycle;
  longint unsigned rw_stopped_at;
  int unsigned rw_count;

  function automatic bit rw_over();
    return rw_stop_cycle != 0 && cycle_now >= rw_stop_cycle;
  endfunction

  // Start the rewrite phase, which ends +RWSTOP cycles later when that is set. The watchdog is held
  // off until then, because a walk whose lines keep being rewritten has no progress guarantee.
  function automatic void rw_start();
    rw_stop_cycle = knob("RWSTOP", 0) != 0 ? cycle_now + 64'(knob("RWSTOP", 0)) : 0;
    rw_stopped_at = 0;
    rw_count = 0;
    watchdog_hold = rw_stop_cycle != 0;
  endfunction

  // Mark the settle point once the rewriters have stopped and the agent has made its last write,
  // from which every request must be answered within +SETTLE cycles
  task automatic rw_settle(string what);
    int unsigned answered;
    wait (rw_stopped_at != 0);
    while (u_snp.writes_waiting() != 0) @(posedge clk);
    answered = u_cli.total_answered;
    u_cli.settle_worst = 0;
    u_cli.settle_answered = 0;
    u_cli.settle_bound = 64'(knob("SETTLE", 10000));
    u_cli.settle_from = cycle_now;
    u_cli.last_progress = cycle_now;
    watchdog_hold = 0;
    $display("[%0d] %s: settle point, %0d rewrites made until %0d, %0d requests answered during them, %0d outstanding, %0d waiting",
             cycle_now, what, rw_count, rw_stopped_at, answered, u_cli.total_outstanding,
             u_cli.pending_requests());
  endtask

  function automatic void rw_report(string what);
    $display("%s: %0d responses after the settle point at %0d, the longest %0d cycles after it or after acceptance (bound %0d)",
             what, u_cli.settle_answered, u_cli.settle_from, u_cli.settle_worst, u_cli.settle_bound);
  endfunction

  bit coh_broken[$];
  int unsigned coh_broken_list[$];

  // Rewrites that last: a new PPN or new flags of a leaf, and V or a context field cleared until a later pick
  task automatic coh_rewriter(int unsigned gap_max);
    int unsigned k;
    longint unsigned word;
    longint unsigned changed;
    coh_broken.delete();
    coh_broken_list.delete();
    while (coh_broken.size() < coh_slot.size()) coh_broken.push_back(0);
    while (!coh_done && !rw_over()) begin
      wait_cycles(1 + brand(gap_max));
      while (u_snp.pending.size() > 8 && !coh_done) @(posedge clk);
      if (coh_done || rw_over()) break;
      // Put back the oldest broken word half of the time
      if (coh_broken_list.size() != 0 && brand(2) == 0) begin
        k = coh_broken_list.pop_front();
        coh_broken[k] = 0;
        agent_write(coh_slot[k], coh_word[k]);
        rw_count++;
        continue;
      end
      k = brand(coh_slot.size());
      if (coh_broken[k]) continue;
      word = coh_word[k];
      if (coh_slot[k] >= CTX_TABLE_BASE && coh_slot[k] < CTX_TABLE_END) begin
        // Update enable, ASID, mode or V of a context
        case (brand(8))
          0, 1, 2: changed = word ^ (64'h1 << ALB_CTX_S1ADUE);
          3, 4, 5: changed = word ^ (64'h1 << ALB_CTX_ASID_LO);
          6: changed = (word & ~64'hE) | (64'(1 + brand(3)) << 1);
          default: changed = word & ~64'h1;
        endcase
        coh_broken[k] = 1;
      end else if ((word & 64'hE) == 0) begin
        changed = word & ~64'h1;
        coh_broken[k] = 1;
      end else begin
        changed = word;
        case (brand(5))
          0: begin
            changed = word & ~64'h1;
            coh_broken[k] = 1;
          end
          // PPN bits 34:27, which keep every page size aligned
          1: changed = word ^ (64'(1 + brand(255)) << 37);
          2: changed = word & ~64'(PTE_AD);
          3: changed = word ^ 64'(PTE_X);
          default: changed = word | 64'(PTE_AD);
        endcase
        if (!coh_broken[k]) coh_word[k] = changed;
      end
      if (coh_broken[k]) coh_broken_list.push_back(k);
      agent_write(coh_slot[k], changed);
      rw_count++;
    end
    if (rw_stopped_at == 0) rw_stopped_at = cycle_now;
  endtask

  // Queue random requests over the pool, returning once the last is accepted, so that the rewrites
  // stop before the walks still in flight must finish
  task automatic coh_traffic(int unsigned count, string what);
    int unsigned sent;
    sent = 0;
    while (sent < count || u_cli.pending_requests() != 0) begin
      for (int i = 0; i < ALB_NCLI && sent < count; i++) begin
        if (u_cli.queue[i].size() < 4) begin
          u_cli.push(i, pool_request(5));
          sent++;
          if (sent % 1000 == 0) $display("[%0d] %s: %0d of %0d requests queued", cycle_now, what, sent, count);
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic coh_soak(string what, int unsigned count, int unsigned gap_max);
    coh_done = 0;
    coh_collect_targets();
    rw_start();
    fork
      begin
        coh_traffic(count, what);
        coh_done = 1;
      end
      coh_rewriter(gap_max);
      rw_settle(what);
    join
    wait_idle(what);
    rw_report(what);
    u_snp.stream_pct = 0;
    u_snp.observe_pct = 0;
    agent_idle(what);
    for (int k = 0; k < 8; k++) $display("%s: %0d responses with fault %0d", what, u_cli.fault_count[k], k);
    agent_report(what);
  endtask

  task automatic t_snoop_soak();
    coh_bring_up(knob("LAT", 100), 1, 1, 10, 50);
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 3);
      u_cli.drain_pct[i] = 50 + brand(50);
    end
    u_snp.observe_pct = knob("OBSERVE", 3);
    build_random_world(knob("PAGES", 12), 1);
    coh_soak("snoop_soak", knob("N", 6000), knob("RWGAP", 40));
  endtask

  // CR held back at random, in runs
  task automatic t_cr_backpressure();
    coh_bring_up(100, 1, 1, 10, 50);
    u_snp.cr_ready_pct = knob("CRRDY", 30);
    u_snp.cr_stall_max = knob("CRSTALL", 40);
    u_snp.observe_pct = knob("OBSERVE", 5);
    u_snp.stream_pct = knob("STREAM", 10);
    for (int i = 0; i < ALB_NCLI; i++) u_cli.gap_max[i] = knob("GAP", 4);
    build_random_world(40, 1);
    coh_soak("cr_backpressure", knob("N", 3000), knob("RWGAP", 20));
    if (u_snp.latency.size() == 0) tb_fail("cr_backpressure: no snoop answered");
  endtask

  // Reset of the block with snoops, rewrites and walks in flight
  task automatic t_reset_snoop();
    coh_bring_up(100, 1, 1, 0, 50);
    u_snp.observe_pct = 3;
    u_snp.stream_pct = 10;
    build_random_world(30, 0);
    coh_collect_targets();
    for (int round = 0; round < knob("ROUNDS", 3); round++) begin
      coh_done = 0;
      fork
        begin
          for (int k = 0; k < 600; k++) u_cli.push(k % ALB_NCLI, pool_request(5));
          wait_cycles(200 + brand(600));
          coh_done = 1;
        end
        coh_rewriter(15);
      join
      $display("[%0d] reset with %0d requests and %0d snoops outstanding", cycle_now, u_cli.total_outstanding,
               u_snp.held.size());
      for (int i = 0; i < ALB_NCLI; i++) u_cli.queue[i].delete();
      reset_block(3 + brand(5));
      configure(64, 1);
      random_traffic(500, 5, "traffic after reset");
      agent_idle("reset_snoop");
    end
    u_snp.stream_pct = 0;
    agent_report("reset_snoop");
    if (u_snp.dropped_by_reset == 0) $display("reset_snoop: no snoop was outstanding at a reset");
  endtask

  // A snoop raised in the first cycle after reset is accepted at the second edge
  task automatic t_snoop_first_cycle();
    longint unsigned line;
    coh_bring_up(100, 1, 0, 0, 50);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    map_page(coh_ctxs[0], slot_va(1, 1), ALB_SIZE_4K, 64'h123, PTE_V | PTE_RWX | PTE_AD);
    line = s1_slot(coh_ctxs[0], slot_va(1, 1), 0) >> 6;
    for (int round = 0; round < 4; round++) begin
      send_now(0, 0, slot_va(1, 1), ALB_ACC_READ);
      wait_idle("snoop_first_cycle traffic");
      #2;
      rst_n = 1'b0;
      alb_model_dut_reset(cycle_now);
      repeat (2 + brand(3)) @(posedge clk);
      @(negedge clk);
      u_snp.first_op = u_snp.make_op(line, round % 2 == 0);
      u_snp.first_armed = 1;
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (snp_ac_valid !== 1'b1) tb_fail("snoop_first_cycle: AC valid not raised in the first cycle after reset");
      wait_cycles(20);
      if (u_snp.first_ac_after_reset != u_snp.reset_release + 1)
        tb_fail($sformatf("snoop_first_cycle: snoop accepted at %0d, reset released at %0d, expected the second edge",
                          u_snp.first_ac_after_reset, u_snp.reset_release));
      else
        $display("[%0d] snoop_first_cycle: snoop accepted at the second edge after reset (%0d)", cycle_now,
                 u_snp.first_ac_after_reset);
      agent_idle("snoop_first_cycle");
      configure(64, 1);
    end
    agent_report("snoop_first_cycle");
  endtask

  // AC-to-CR latency, idle and under traffic
  task automatic t_perf_snoop();
    int unsigned typical;
    int unsigned worst;
    real mean;
    coh_bring_up(100, 1, 1, 0, 50);
    build_random_world(40, 0);
    for (int k = 0; k < 200; k++) begin
      u_snp.snoop((64'h0000_0070_0000_0000 + 64'(k) * 64), k % 4 != 0);
      wait_cycles(brand(8));
    end
    agent_idle("perf_snoop idle");
    u_snp.latency_figures(typical, worst, mean);
    $display("perf_snoop: idle block, AC handshake to CR valid %0d cycles typical, %0d worst, %.2f mean over %0d snoops",
             typical, worst, mean, u_snp.latency.size());
    u_snp.latency.delete();
    u_snp.stream_pct = knob("STREAM", 10);
    u_snp.observe_pct = 3;
    coh_soak("perf_snoop", knob("N", 3000), 10);
    u_snp.latency_figures(typical, worst, mean);
    $display("perf_snoop: under traffic, AC handshake to CR valid %0d cycles typical, %0d worst, %.2f mean over %0d snoops",
             typical, worst, mean, u_snp.latency.size());

    // Snoops with no earlier CR to wait for, against the response time of the specification
    u_snp.figures_of(u_snp.alone_observe, typical, worst, mean);
    $display("perf_snoop: observe with no CR ahead, %0d cycles typical, %0d worst, %.2f mean over %0d",
             typical, worst, mean, u_snp.alone_observe.size());
    if (worst > 1) tb_fail($sformatf("perf_snoop: observe snoop answered after %0d cycles, 1 expected", worst));
    u_snp.figures_of(u_snp.alone_invalidate, typical, worst, mean);
    $display("perf_snoop: invalidating with no CR ahead, %0d cycles typical, %0d worst, %.2f mean over %0d",
             typical, worst, mean, u_snp.alone_invalidate.size());
    if (worst > 13) tb_fail($sformatf("perf_snoop: invalidating snoop answered after %0d cycles, at most 13 expected", worst));
  endtask

  // Start each test from an initial block of its own, so that every test is compiled as a
  // separate coroutine rather than inlined into one
  initial begin : run_snoop_window_read
    wait (test_go);
    if (test_name == "snoop_window_read") begin
      test_found = 1'b1;
      t_snoop_window_read();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_fill_race
    wait (test_go);
    if (test_name == "amo_fill_race") begin
      test_found = 1'b1;
      t_amo_fill_race();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_filling_line
    wait (test_go);
    if (test_name == "amo_filling_line") begin
      test_found = 1'b1;
      t_amo_filling_line();
      test_done = 1'b1;
    end
  end

  initial begin : run_snoop_unrelated_stream
    wait (test_go);
    if (test_name == "snoop_unrelated_stream") begin
      test_found = 1'b1;
      t_snoop_unrelated_stream();
      test_done = 1'b1;
    end
  end

  initial begin : run_replay_count
    wait (test_go);
    if (test_name == "replay_count") begin
      test_found = 1'b1;
      t_replay_count();
      test_done = 1'b1;
    end
  end

  initial begin : run_poison_all_fills
    wait (test_go);
    if (test_name == "poison_all_fills") begin
      test_found = 1'b1;
      t_poison_all_fills();
      test_done = 1'b1;
    end
  end

  initial begin : run_evicted_parent_rewrite
    wait (test_go);
    if (test_name == "evicted_parent_rewrite") begin
      test_found = 1'b1;
      t_evicted_parent_rewrite();
      test_done = 1'b1;
    end
  end

  initial begin : run_record_pool_full
    wait (test_go);
    if (test_name == "record_pool_full") begin
      test_found = 1'b1;
      t_record_pool_full();
      test_done = 1'b1;
    end
  end

  initial begin : run_snoop_pte_before_amo
    wait (test_go);
    if (test_name == "snoop_pte_before_amo") begin
      test_found = 1'b1;
      t_snoop_pte_before_amo();
      test_done = 1'b1;
    end
  end

  initial begin : run_join_after_last_read
    wait (test_go);
    if (test_name == "join_after_last_read") begin
      test_found = 1'b1;
      t_join_after_last_read();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_hit_window
    wait (test_go);
    if (test_name == "amo_hit_window") begin
      test_found = 1'b1;
      t_amo_hit_window();
      test_done = 1'b1;
    end
  end

  initial begin : run_snoop_same_line_pair
    wait (test_go);
    if (test_name == "snoop_same_line_pair") begin
      test_found = 1'b1;
      t_snoop_same_line_pair();
      test_done = 1'b1;
    end
  end

  initial begin : run_wc_fill_during_cascade
    wait (test_go);
    if (test_name == "wc_fill_during_cascade") begin
      test_found = 1'b1;
      t_wc_fill_during_cascade();
      test_done = 1'b1;
    end
  end

  initial begin : run_wc_lookup_during_cascade
    wait (test_go);
    if (test_name == "wc_lookup_during_cascade") begin
      test_found = 1'b1;
      t_wc_lookup_during_cascade();
      test_done = 1'b1;
    end
  end

  initial begin : run_snoop_vs_step_lookup
    wait (test_go);
    if (test_name == "snoop_vs_step_lookup") begin
      test_found = 1'b1;
      t_snoop_vs_step_lookup();
      test_done = 1'b1;
    end
  end

  initial begin : run_fill_last_beat_at_snoop
    wait (test_go);
    if (test_name == "fill_last_beat_at_snoop") begin
      test_found = 1'b1;
      t_fill_last_beat_at_snoop();
      test_done = 1'b1;
    end
  end

  initial begin : run_snoop_soak
    wait (test_go);
    if (test_name == "snoop_soak") begin
      test_found = 1'b1;
      t_snoop_soak();
      test_done = 1'b1;
    end
  end

  initial begin : run_cr_backpressure
    wait (test_go);
    if (test_name == "cr_backpressure") begin
      test_found = 1'b1;
      t_cr_backpressure();
      test_done = 1'b1;
    end
  end

  initial begin : run_reset_snoop
    wait (test_go);
    if (test_name == "reset_snoop") begin
      test_found = 1'b1;
      t_reset_snoop();
      test_done = 1'b1;
    end
  end

  initial begin : run_snoop_first_cycle
    wait (test_go);
    if (test_name == "snoop_first_cycle") begin
      test_found = 1'b1;
      t_snoop_first_cycle();
      test_done = 1'b1;
    end
  end

  initial begin : run_perf_snoop
    wait (test_go);
    if (test_name == "perf_snoop") begin
      test_found = 1'b1;
      t_perf_snoop();
      test_done = 1'b1;
    end
  end
