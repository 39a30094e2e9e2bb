// AtomicCompare race tests

  // AtomicCompare as seen at the AXI ports, from its AW valid to its R and B
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    longint unsigned valid_cycle;
    longint unsigned aw_cycle;
    longint unsigned r_cycle;
    longint unsigned b_cycle;
  } race_amo_t;

  localparam int unsigned RACE_TABLE_IDS = 28;

  race_amo_t race_amos[$];
  bit race_amo_open[64];
  int race_amo_index[64];
  bit race_read_open[64];
  longint unsigned race_read_line[64];
  bit race_read_beat_seen[64];
  int unsigned race_reads_open;
  int unsigned race_reads_max;

  // First beat of the latest read of each line
  longint unsigned race_first_beat[longint unsigned];

  // Stretch of cycles with every table ID held by a line read
  longint unsigned race_full_start;
  longint unsigned race_full_end;

  // AtomicCompare being watched, and the stretch that held it back
  longint unsigned race_target_addr;
  bit race_target_armed;
  longint unsigned race_target_valid;
  longint unsigned race_target_full_start;
  longint unsigned race_target_full_end;

  // SYNC completions: AW valid of each completion write and each rise of irq_cmd
  longint unsigned race_sync_events[$];
  bit race_aw_wait_q;
  bit race_irq_q;

  // Two AtomicCompares to one word outstanding at once, counted where a test forbids it
  bit race_one_per_word;
  int unsigned race_amo_pairs;

  longint unsigned race_rsp_cycle[ALB_NCLI];

  // Set by the tests of this file, so that the others pay nothing for the records
  bit race_watch;

  function automatic bit race_amo_done(int k);
    return race_amos[k].r_cycle != 0 && race_amos[k].b_cycle != 0;
  endfunction

  // Latest AtomicCompare to a word whose AW valid rose after a cycle, or -1
  function automatic int race_amo_find(longint unsigned addr, longint unsigned since);
    for (int k = race_amos.size() - 1; k >= 0; k--)
      if (race_amos[k].addr == addr && race_amos[k].valid_cycle > since) return k;
    return -1;
  endfunction

  function automatic int race_amo_first(longint unsigned addr, longint unsigned since);
    foreach (race_amos[k]) if (race_amos[k].addr == addr && race_amos[k].valid_cycle > since) return k;
    return -1;
  endfunction

  // First SYNC completion after a cycle, or 0
  function automatic longint unsigned race_sync_after(longint unsigned since);
    foreach (race_sync_events[k]) if (race_sync_events[k] > since) return race_sync_events[k];
    return 0;
  endfunction

  always @(posedge clk) begin
    bit amo;
    int k;
    if (!rst_n) begin
      for (int i = 0; i < 64; i++) begin
        race_amo_open[i] = 0;
        race_read_open[i] = 0;
      end
      race_reads_open = 0;
      race_aw_wait_q = 0;
      race_irq_q = 0;
      race_full_start = 0;
    end else if (race_watch) begin
      amo = m_axi_awatop == ALB_AXI_ATOP_COMPARE;

      // AW valid rising, then its handshake
      if (m_axi_awvalid && !race_aw_wait_q) begin
        if (amo) begin
          race_amos.push_back('{m_axi_awid, 64'(m_axi_awaddr) & ~64'h7, cycle_now, 0, 0, 0});
          if (race_target_armed && (64'(m_axi_awaddr) & ~64'h7) == race_target_addr) begin
            race_target_armed = 0;
            race_target_valid = cycle_now;
            race_target_full_start = race_full_start;
            race_target_full_end = race_full_end;
          end
        end else if (64'(m_axi_awaddr) >= CMD_DONE_BASE && 64'(m_axi_awaddr) < CMD_DONE_BASE + 64'h4000) begin
          race_sync_events.push_back(cycle_now);
        end
      end
      if (m_axi_awvalid && m_axi_awready && amo) begin
        k = race_amo_find(64'(m_axi_awaddr) & ~64'h7, 0);
        if (race_one_per_word)
          foreach (race_amos[j])
            if (j != k && race_amos[j].addr == race_amos[k].addr && race_amos[j].aw_cycle != 0 && !race_amo_done(j)) begin
              race_amo_pairs++;
              tb_fail($sformatf("AtomicCompare ID %0d to %h issued while ID %0d to it (AW at %0d) awaits its responses",
                                m_axi_awid, race_amos[k].addr, race_amos[j].id, race_amos[j].aw_cycle));
            end
        race_amos[k].aw_cycle = cycle_now;
        race_amo_open[m_axi_awid] = 1;
        race_amo_index[m_axi_awid] = k;
      end
      race_aw_wait_q = m_axi_awvalid && !m_axi_awready;

      // Table line reads
      if (m_axi_arvalid && m_axi_arready && m_axi_arburst == ALB_AXI_BURST_WRAP) begin
        race_read_open[m_axi_arid] = 1;
        race_read_line[m_axi_arid] = 64'(m_axi_araddr) >> 6;
        race_read_beat_seen[m_axi_arid] = 0;
        race_reads_open++;
      end

      // Read beats and AtomicCompare responses
      if (m_axi_rvalid && m_axi_rready) begin
        if (race_amo_open[m_axi_rid] && race_amos[race_amo_index[m_axi_rid]].r_cycle == 0 &&
            race_amos[race_amo_index[m_axi_rid]].aw_cycle < cycle_now) begin
          if (m_axi_rlast) race_amos[race_amo_index[m_axi_rid]].r_cycle = cycle_now;
        end else if (race_read_open[m_axi_rid]) begin
          if (!race_read_beat_seen[m_axi_rid]) begin
            race_read_beat_seen[m_axi_rid] = 1;
            race_first_beat[race_read_line[m_axi_rid]] = cycle_now;
          end
          if (m_axi_rlast) begin
            race_read_open[m_axi_rid] = 0;
            race_reads_open--;
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready && race_amo_open[m_axi_bid])
        race_amos[race_amo_index[m_axi_bid]].b_cycle = cycle_now;
      for (int i = 0; i < 64; i++)
        if (race_amo_open[i] && race_amo_done(race_amo_index[i])) race_amo_open[i] = 0;

      // Stretch with every table ID held by a read
      if (race_reads_open > race_reads_max) race_reads_max = race_reads_open;
      if (race_reads_open >= RACE_TABLE_IDS) begin
        if (race_full_start == 0 || race_full_end + 1 != cycle_now) race_full_start = cycle_now;
        race_full_end = cycle_now;
      end

      if (irq_cmd && !race_irq_q) race_sync_events.push_back(cycle_now);
      race_irq_q = irq_cmd;

      for (int i = 0; i < ALB_NCLI; i++) if (cl_rsp_valid[i]) race_rsp_cycle[i] = cycle_now;
    end
  end

  // Request with the result over the image as it stands now, or checked by the model only
  function automatic req_t race_req(int unsigned ctxid, longint unsigned va, int unsigned acc, bit expect_now);
    req_t r;
    int unsigned fault;
    longint unsigned ppn;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    r = '{default: 0};
    r.ctxid = 16'(ctxid);
    r.va = va;
    r.acc = 2'(acc);
    if (expect_now) begin
      void'(alb_model_expect(ctxid, va, acc, cycle_now, fault, ppn, size, span, perm));
      r.check_fault = 1;
      r.exp_fault = 4'(fault);
      r.check_ppn = fault == 0;
      r.exp_ppn = 44'(ppn);
    end
    return r;
  endfunction

  // Queue a request on an idle client, which presents it at the next edge or the one after
  task automatic race_present(int unsigned client, req_t r);
    while (u_cli.req_valid[client] || u_cli.queue[client].size() != 0) @(posedge clk);
    u_cli.push(client, r);
  endtask

  // Wait for a condition with a bound, failing the test when it runs out
  task automatic race_wait_amo_valid(longint unsigned addr, longint unsigned since, int unsigned limit,
                                     string what, output int k);
    longint unsigned start;
    start = cycle_now;
    k = race_amo_find(addr, since);
    while (k < 0 && cycle_now - start < limit) begin
      @(posedge clk);
      k = race_amo_find(addr, since);
    end
    if (k < 0) tb_fail($sformatf("%s: no AtomicCompare to %h within %0d cycles", what, addr, limit));
  endtask

  task automatic race_wait_amo_aw(int k, int unsigned limit, string what);
    longint unsigned start;
    start = cycle_now;
    while (race_amos[k].aw_cycle == 0 && cycle_now - start < limit) @(posedge clk);
    if (race_amos[k].aw_cycle == 0)
      tb_fail($sformatf("%s: AtomicCompare to %h not accepted on AW within %0d cycles", what, race_amos[k].addr, limit));
  endtask

  task automatic race_wait_amo_done(int k, int unsigned limit, string what);
    longint unsigned start;
    start = cycle_now;
    while (!race_amo_done(k) && cycle_now - start < limit) @(posedge clk);
    if (!race_amo_done(k))
      tb_fail($sformatf("%s: AtomicCompare to %h without its R and B after %0d cycles", what, race_amos[k].addr, limit));
  endtask

  // Leaf of a page, with a page of the same region in another line to warm the walk cache
  function automatic longint unsigned race_warm_va(longint unsigned region);
    return region + 64'h1F_F000;
  endfunction

  task automatic race_warm(ctx_t c, int unsigned id, longint unsigned region, longint unsigned ppn);
    map_page(c, race_warm_va(region), ALB_SIZE_4K, ppn, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, id, race_warm_va(region), ALB_ACC_READ);
  endtask

  // ---------------------------------------------------------------------------
  // A read that joins a walk whose leaf came from before another walk's AtomicCompare

  task automatic t_amo_join_after_update();
    longint unsigned base;
    longint unsigned region;
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned w2_accept;
    longint unsigned r3_accept;
    longint unsigned update;
    int unsigned rounds;
    int unsigned regions;
    int unsigned hold;
    int unsigned lead;
    int unsigned gap;
    int unsigned hits;
    int unsigned near;
    int unsigned counted;
    int unsigned stall_pct;
    longint unsigned start;
    longint unsigned beat;
    bit held;
    int k;
    coh_bring_up(60, 1, 0, 0, 0);
    stall_pct = u_mem.aw_stall_pct;
    rounds = knob("ROUNDS", 48);
    regions = (rounds + 62) / 63;
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    base = slot_va(1, 2);

    // Pages with A set and D clear, one leaf line each
    for (int unsigned g = 0; g < regions; g++) begin
      region = base + 64'(g) * 64'h20_0000;
      for (int unsigned p = 0; p < 63; p++)
        map_page(coh_ctxs[0], region + 64'(p) * 64'h8000, ALB_SIZE_4K, 64'h1_0000 + 64'(g * 64 + p),
                 PTE_V | PTE_RWX | PTE_A);
      race_warm(coh_ctxs[0], 0, region, 64'h1_FF00 + 64'(g));
    end
    wait_idle("amo_join_after_update warm-up");

    hits = 0;
    near = 0;
    counted = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      region = base + 64'(r / 63) * 64'h20_0000;
      va = region + 64'(r % 63) * 64'h8000;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      hold = brand(4);
      lead = brand(10);
      gap = brand(7);
      u_mem.amo_latency = knob("AMOLAT", 4 + int'(brand(120)));
      u_mem.latency = knob("LAT", 20 + int'(brand(100)));

      // W1 writes, and in odd rounds its AtomicCompare is held on AW
      held = r % 2 == 1;
      if (held) u_mem.aw_stall_pct = 100;
      start = cycle_now;
      race_present(1, race_req(0, va, ALB_ACC_WRITE, 0));
      if (!held) begin
        // W2 reads a few cycles after the leaf's first beat, around W1's leaf check
        while ((!race_first_beat.exists(leaf >> 6) || race_first_beat[leaf >> 6] <= start) && cycle_now - start < 5000)
          @(posedge clk);
        beat = race_first_beat.exists(leaf >> 6) ? race_first_beat[leaf >> 6] : 0;
        wait_cycles(brand(6));
        race_present(2, race_req(0, va, r % 3 == 2 ? ALB_ACC_EXEC : ALB_ACC_READ, 0));
      end
      race_wait_amo_valid(leaf, start, 5000, "amo_join_after_update W1", k);
      if (k < 0) break;

      // W2 reads while the AtomicCompare waits, then memory makes the update
      if (held) begin
        wait_cycles(hold);
        race_present(2, race_req(0, va, r % 3 == 2 ? ALB_ACC_EXEC : ALB_ACC_READ, 0));
        wait_cycles(lead);
        u_mem.aw_stall_pct = stall_pct;
      end
      race_wait_amo_aw(k, 5000, "amo_join_after_update W1");
      start = cycle_now;
      while ((!amo_done_cycle.exists(leaf) || amo_done_cycle[leaf] < race_amos[k].aw_cycle) && cycle_now - start < 5000)
        @(posedge clk);
      if (!amo_done_cycle.exists(leaf) || amo_done_cycle[leaf] < race_amos[k].aw_cycle) begin
        tb_fail($sformatf("amo_join_after_update: round %0d, memory made no update of %h within 5000 cycles", r, leaf));
        break;
      end
      update = amo_done_cycle[leaf];

      // R3 reads once memory holds D, and must see it
      wait_cycles(gap);
      race_present(3, race_req(0, va | 64'h40, ALB_ACC_READ, 1));
      wait_idle("amo_join_after_update round");
      w2_accept = u_cli.last_accept_cycle[2];
      r3_accept = u_cli.last_accept_cycle[3];
      if (w2_accept > race_amos[k].valid_cycle && w2_accept <= update && r3_accept > update &&
          r3_accept < race_rsp_cycle[2])
        hits++;
      else if (!held && w2_accept > beat && w2_accept <= update && r3_accept > update &&
               r3_accept < race_rsp_cycle[2])
        near++;
      if ((mem_read(leaf) & 64'(PTE_D)) == 0)
        tb_fail($sformatf("amo_join_after_update: round %0d, PTE %h without D after the write", r, mem_read(leaf)));
      $display("[%0d] amo_join_after_update: round %0d%s, W2 at %0d, update at %0d, R3 at %0d, W2 answered at %0d, R3 at %0d%s",
               cycle_now, r, held ? " (AW held)" : "", w2_accept, update, r3_accept, race_rsp_cycle[2], race_rsp_cycle[3],
               hits + near != counted ? ", in the window" : "");
      counted = hits + near;
    end
    u_mem.aw_stall_pct = stall_pct;
    $display("amo_join_after_update: window hit in %0d of %0d rounds, and in %0d more with W2 before the AtomicCompare was raised",
             hits, rounds, near);
    if (hits == 0) tb_fail("amo_join_after_update: R3 never reached W2 while W2 was outstanding after the update");
  endtask

  // ---------------------------------------------------------------------------
  // An AtomicCompare whose success arrives after a snoop moved the page elsewhere

  task automatic t_amo_stale_response();
    longint unsigned base;
    longint unsigned region;
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned pointer;
    longint unsigned fresh;
    longint unsigned r2_accept;
    bit [7:0] flags;
    int unsigned rounds;
    int unsigned late;
    int unsigned crs;
    int k;
    coh_bring_up(60, 1, 0, 0, 0);
    rounds = knob("ROUNDS", 24);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    base = slot_va(1, 3);
    for (int unsigned r = 0; r < rounds; r++) begin
      region = base + 64'(r) * 64'h20_0000;
      map_page(coh_ctxs[0], region + 64'h5000, ALB_SIZE_4K, 64'h3000 + 64'(r),
               r % 3 == 1 ? PTE_V | PTE_RWX : PTE_V | PTE_RWX | PTE_A);
      race_warm(coh_ctxs[0], 0, region, 64'h3F00 + 64'(r));
    end
    wait_idle("amo_stale_response warm-up");

    late = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      region = base + 64'(r) * 64'h20_0000;
      va = region + 64'h5000;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      pointer = s1_slot(coh_ctxs[0], va, 1);
      case (r % 4)
        0: flags = PTE_V | PTE_RWX | PTE_AD;
        1: flags = PTE_V | PTE_RWX | PTE_A;
        2: flags = PTE_V | PTE_RWX;
        default: flags = PTE_V | PTE_R | PTE_AD;
      endcase
      fresh = fresh_leaf_table(va, 1, 64'h6000 + 64'(r), flags);
      u_mem.amo_latency = knob("AMOLAT", 150 + int'(brand(250)));

      // W1 writes and its AtomicCompare is accepted
      race_present(1, race_req(0, va, ALB_ACC_WRITE, 0));
      race_wait_amo_valid(leaf, cycle_now, 5000, "amo_stale_response W1", k);
      if (k < 0) break;
      race_wait_amo_aw(k, 5000, "amo_stale_response W1");
      wait_cycles(brand(12));

      // The other agent moves the page to a fresh leaf table
      crs = u_snp.cr_count;
      agent_write(pointer, make_pte(fresh >> 12, PTE_V));
      wait_cr(crs, "amo_stale_response rewrite");
      @(posedge clk);

      // Requests after the CR must see the new leaf
      race_present(2, race_req(0, va, r % 3 == 0 ? ALB_ACC_WRITE : ALB_ACC_READ, 1));
      if (r % 2 == 1) begin
        wait_cycles(brand(6));
        race_present(4, race_req(0, va | 64'h80, r % 4 == 1 ? ALB_ACC_EXEC : ALB_ACC_READ, 1));
      end
      wait_idle("amo_stale_response round");
      r2_accept = u_cli.last_accept_cycle[2];
      if (race_amos[k].r_cycle > r2_accept || race_amos[k].b_cycle > r2_accept) late++;
      $display("[%0d] amo_stale_response: round %0d, AtomicCompare AW at %0d R at %0d B at %0d, CR at %0d, R2 at %0d",
               cycle_now, r, race_amos[k].aw_cycle, race_amos[k].r_cycle, race_amos[k].b_cycle, u_snp.last_cr_cycle,
               r2_accept);

      // The page as it stands now, from a client that joins nothing
      race_present(5, race_req(0, va, ALB_ACC_READ, 1));
      wait_idle("amo_stale_response after the round");
    end
    $display("amo_stale_response: R2 accepted before the AtomicCompare's responses in %0d of %0d rounds", late, rounds);
    if (late == 0) tb_fail("amo_stale_response: the AtomicCompare always answered before the request after the snoop");
    agent_report("amo_stale_response");
  endtask

  // ---------------------------------------------------------------------------
  // A SYNC against an AtomicCompare that waits for an AXI ID or for AW

  task automatic t_amo_sync_no_id();
    longint unsigned base;
    longint unsigned region;
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned start;
    longint unsigned beat;
    longint unsigned published;
    longint unsigned done;
    longint unsigned answered;
    int unsigned rounds;
    int unsigned mode;
    int unsigned waited;
    int unsigned stalled;
    int unsigned id_rounds;
    int unsigned aw_rounds;
    bit wr;
    bit irq;
    int k;
    cmd_bring_up(knob("LAT", 40), 4);
    u_mem.interleave = knob("INTERLEAVE", 1) != 0;
    u_mem.tail_delay = knob("TAIL", 1200);
    rounds = knob("ROUNDS", 6);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    cctx[1] = new_radix_ctx(1, ALB_S1_SV39, 0, 1, 0);
    base = slot_va(1, 2);

    // Per round, 27 fillers and the target write in 28 leaf lines
    for (int unsigned r = 0; r < rounds; r++) begin
      region = base + 64'(r) * 64'h20_0000;
      for (int unsigned p = 0; p < RACE_TABLE_IDS; p++)
        map_page(cctx[0], region + 64'(p) * 64'h8000, ALB_SIZE_4K, 64'h2_0000 + 64'(r * 64 + p),
                 p == RACE_TABLE_IDS - 1 ? PTE_V | PTE_RWX | PTE_A : PTE_V | PTE_RWX | PTE_AD);
      race_warm(cctx[0], 0, region, 64'h2_FF00 + 64'(r));
    end
    wait_idle("amo_sync_no_id warm-up");

    waited = 0;
    stalled = 0;
    id_rounds = 0;
    aw_rounds = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      region = base + 64'(r) * 64'h20_0000;
      va = region + 64'(RACE_TABLE_IDS - 1) * 64'h8000;
      leaf = s1_slot(cctx[0], va, 0);
      mode = knob("MODE", int'(r % 3));
      if (mode != 2) id_rounds++;
      if (mode != 0) aw_rounds++;
      u_mem.amo_latency = knob("AMOLAT", 100 + int'(brand(200)));
      start = cycle_now;

      // Mode 0 holds every table ID, mode 1 also stalls AW, mode 2 only stalls AW
      if (mode != 2) begin
        for (int unsigned p = 0; p < RACE_TABLE_IDS; p++)
          u_mem.tail_delay_line[s1_slot(cctx[0], region + 64'(p) * 64'h8000, 0) >> 6] = 1;
        for (int unsigned p = 0; p < RACE_TABLE_IDS - 1; p++)
          send_now(4 + p % 7, 0, region + 64'(p) * 64'h8000, ALB_ACC_READ);
        while (race_reads_open < RACE_TABLE_IDS - 1 && cycle_now - start < 5000) @(posedge clk);
        $display("[%0d] amo_sync_no_id: round %0d, %0d table reads outstanding", cycle_now, r, race_reads_open);
      end
      if (mode != 0) u_mem.aw_stall_pct = 100;

      // The write reads its leaf and needs D
      race_target_addr = leaf;
      race_target_armed = 1;
      race_present(1, race_req(0, va, ALB_ACC_WRITE, 0));
      while ((!race_first_beat.exists(leaf >> 6) || race_first_beat[leaf >> 6] <= start) && cycle_now - start < 8000)
        @(posedge clk);
      beat = race_first_beat.exists(leaf >> 6) ? race_first_beat[leaf >> 6] : 0;
      wait_cycles(40);

      // INVAL that leaves the write's walk alone, then SYNC
      if (r % 2 == 0) cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, slot_va(1, 7));
      else cmd_inval(ALB_SCOPE_ASID, 1, cctx[1].asid, 0, 0);
      wr = r % 2 == 0 || r % 4 == 3;
      irq = !wr || r % 4 == 3;
      cmd_sync(wr, irq);
      published = cycle_now;
      cmd_publish();

      // The AtomicCompare, held on AW for a while in modes 1 and 2. A completion write raised first
      // also ends the hold, because it stands in front of the AtomicCompare on AW.
      if (mode != 0) begin
        while (race_amo_find(leaf, start) < 0 && race_sync_after(published) == 0 &&
               cycle_now - published < u_mem.tail_delay + 6000)
          @(posedge clk);
        wait_cycles(knob("AWHOLD", 300));
        u_mem.aw_stall_pct = 0;
      end
      race_wait_amo_valid(leaf, start, u_mem.tail_delay + 6000, "amo_sync_no_id", k);
      if (k < 0) begin
        $display("amo_sync_no_id: round %0d mode %0d, leaf beat at %0d, %0d table reads outstanding, %0d requests outstanding",
                 r, mode, beat, race_reads_open, u_cli.total_outstanding);
        dump_outstanding();
        break;
      end
      cmd_wait("amo_sync_no_id SYNC", 30000);
      wait_idle("amo_sync_no_id round");
      race_wait_amo_done(k, 5000, "amo_sync_no_id");
      u_mem.tail_delay_line.delete();

      // The SYNC completes after the AtomicCompare's R and B
      done = race_sync_after(published);
      answered = race_amos[k].r_cycle > race_amos[k].b_cycle ? race_amos[k].r_cycle : race_amos[k].b_cycle;
      $display("[%0d] amo_sync_no_id: round %0d mode %0d, leaf beat at %0d, tail write at %0d, AtomicCompare valid at %0d AW at %0d R at %0d B at %0d, SYNC done at %0d (%s%s)",
               cycle_now, r, mode, beat, published, race_amos[k].valid_cycle, race_amos[k].aw_cycle,
               race_amos[k].r_cycle, race_amos[k].b_cycle, done, wr ? "write" : "", irq ? " irq" : "");
      if (done == 0) tb_fail($sformatf("amo_sync_no_id: round %0d, no SYNC completion seen", r));
      else if (answered == 0 || done <= answered)
        tb_fail($sformatf("amo_sync_no_id: round %0d, SYNC completed at %0d before the R and B (%0d, %0d) of the AtomicCompare to %h",
                          r, done, race_amos[k].r_cycle, race_amos[k].b_cycle, leaf));
      if (race_amos[k].valid_cycle <= published)
        $display("amo_sync_no_id: round %0d, the AtomicCompare was raised before the tail write", r);

      // The ID wait: every table ID held from the leaf beat until the AtomicCompare was raised
      if (mode != 2) begin
        if (beat != 0 && race_target_valid == race_amos[k].valid_cycle && race_target_full_start != 0 &&
            race_target_full_start <= beat && race_target_full_end + 4 >= race_target_valid &&
            race_target_valid > beat + 100)
          waited++;
        else
          $display("amo_sync_no_id: round %0d, the AtomicCompare did not wait for an ID (28 reads from %0d to %0d)",
                   r, race_target_full_start, race_target_full_end);
      end
      if (mode != 0 && race_amos[k].aw_cycle > published) stalled++;
      u_mem.aw_stall_pct = 0;
    end
    $display("amo_sync_no_id: %0d rounds with the AtomicCompare waiting for an ID, %0d held on AW past the tail write, at most %0d table reads outstanding",
             waited, stalled, race_reads_max);
    if (id_rounds != 0 && waited == 0) tb_fail("amo_sync_no_id: the AtomicCompare never waited for a free ID");
    if (aw_rounds != 0 && stalled == 0) tb_fail("amo_sync_no_id: the AtomicCompare was never held on AW past the tail write");
  endtask

  // ---------------------------------------------------------------------------
  // A walk replayed while its AtomicCompare is outstanding, with INVAL and SYNC around it

  task automatic t_amo_replay_second();
    longint unsigned base;
    longint unsigned region;
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned pointer;
    longint unsigned published;
    longint unsigned done;
    int unsigned rounds;
    int unsigned order;
    int unsigned covered;
    int unsigned crs;
    int k;
    cmd_bring_up(knob("LAT", 50), 4);
    u_snp.seed = seed;
    u_snp.quiet = knob("AGENT_TRACE", 0) == 0;
    race_one_per_word = 1;
    rounds = knob("ROUNDS", 24);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    base = slot_va(1, 2);
    for (int unsigned r = 0; r < rounds; r++) begin
      region = base + 64'(r) * 64'h20_0000;
      map_page(cctx[0], region + 64'h3000, ALB_SIZE_4K, 64'h4000 + 64'(r),
               r % 2 == 0 ? PTE_V | PTE_RWX | PTE_A : PTE_V | PTE_RWX);
      race_warm(cctx[0], 0, region, 64'h4F00 + 64'(r));
    end
    wait_idle("amo_replay_second warm-up");

    covered = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      region = base + 64'(r) * 64'h20_0000;
      va = region + 64'h3000;
      leaf = s1_slot(cctx[0], va, 0);
      pointer = s1_slot(cctx[0], va, 1);
      order = r % 4;
      u_mem.amo_latency = knob("AMOLAT", 100 + int'(brand(300)));
      published = 0;

      // The walk's AtomicCompare goes out
      race_present(1, race_req(0, va, r % 2 == 0 ? ALB_ACC_WRITE : ALB_ACC_READ, 0));
      if (order == 3) begin
        wait_cycles(brand(40));
        cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, va);
        cmd_sync(1, 0);
        published = cycle_now;
        cmd_publish();
      end
      race_wait_amo_valid(leaf, cycle_now - 64, 5000, "amo_replay_second", k);
      if (k < 0) break;
      race_wait_amo_aw(k, 5000, "amo_replay_second");
      if (order == 0) begin
        cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, va);
        cmd_sync(1, 0);
        published = cycle_now;
        cmd_publish();
      end
      wait_cycles(brand(10));

      // The pointer line is rewritten with the same PTE, so the walk replays to the same leaf
      crs = u_snp.cr_count;
      agent_write(pointer, mem_read(pointer));
      wait_cr(crs, "amo_replay_second rewrite");
      if (order == 1) begin
        wait_cycles(brand(8));
        cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, va);
        cmd_sync(0, 1);
        published = cycle_now;
        cmd_publish();
      end
      if (order == 2) begin
        race_wait_amo_done(k, 5000, "amo_replay_second");
        cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, va);
        cmd_sync(1, 1);
        published = cycle_now;
        cmd_publish();
      end
      cmd_wait("amo_replay_second SYNC", 20000);
      wait_idle("amo_replay_second round");

      // Every AtomicCompare accepted before the tail write answered before the SYNC completed
      done = race_sync_after(published);
      if (done == 0) tb_fail($sformatf("amo_replay_second: round %0d, no SYNC completion seen", r));
      foreach (race_amos[j])
        if (race_amos[j].aw_cycle != 0 && race_amos[j].aw_cycle < published) begin
          if (!race_amo_done(j) || race_amos[j].r_cycle >= done || race_amos[j].b_cycle >= done)
            tb_fail($sformatf("amo_replay_second: round %0d, SYNC done at %0d, AtomicCompare to %h of AW %0d answered at R %0d B %0d",
                              r, done, race_amos[j].addr, race_amos[j].aw_cycle, race_amos[j].r_cycle,
                              race_amos[j].b_cycle));
          else if (race_amos[j].r_cycle > published || race_amos[j].b_cycle > published) covered++;
        end
      $display("[%0d] amo_replay_second: round %0d order %0d, AtomicCompare AW at %0d R at %0d B at %0d, CR at %0d, tail write at %0d, SYNC done at %0d, %0d AtomicCompares to the leaf",
               cycle_now, r, order, race_amos[k].aw_cycle, race_amos[k].r_cycle, race_amos[k].b_cycle,
               u_snp.last_cr_cycle, published, done, race_amos.size() - race_amo_first(leaf, 0));

      // The page after the SYNC
      race_present(2, race_req(0, va, ALB_ACC_READ, 1));
      wait_idle("amo_replay_second after the SYNC");
      if (((mem_read(leaf) & 64'(PTE_A)) == 0) || (r % 2 == 0 && (mem_read(leaf) & 64'(PTE_D)) == 0))
        tb_fail($sformatf("amo_replay_second: round %0d, leaf %h without its update", r, mem_read(leaf)));
    end
    race_one_per_word = 0;
    $display("amo_replay_second: %0d AtomicCompares outstanding at a tail write, %0d pairs to one word", covered,
             race_amo_pairs);
    if (covered == 0) tb_fail("amo_replay_second: no AtomicCompare was outstanding at the tail write of an INVAL");
    agent_report("amo_replay_second");
  endtask

  // ---------------------------------------------------------------------------
  // An AtomicCompare and the other agent's rewrite of its line, in every order

  // Rounds whose walk writes a leaf with D clear, the others read a leaf with A clear
  function automatic bit race_snoop_write(int unsigned r);
    return (r + r / 4) % 2 == 0;
  endfunction

  task automatic t_amo_vs_snoop_same_line();
    longint unsigned base;
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned start;
    longint unsigned fired;
    int unsigned rounds;
    int unsigned kind;
    int unsigned snoop_first;
    int unsigned snoop_inside;
    int unsigned snoop_last;
    int unsigned none;
    int unsigned write_first;
    int unsigned stall_pct;
    bit held;
    int k;
    coh_bring_up(40, 1, 0, 0, 0);
    stall_pct = u_mem.aw_stall_pct;
    rounds = knob("ROUNDS", 60);
    if (rounds > 63) rounds = 63;
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    base = slot_va(1, 2);
    for (int unsigned r = 0; r < rounds; r++) begin
      va = base + 64'(r) * 64'h8000;
      map_page(coh_ctxs[0], va, ALB_SIZE_4K, 64'h5000 + 64'(r),
               race_snoop_write(r) ? PTE_V | PTE_RWX | PTE_A : PTE_V | PTE_RWX);
      map_page(coh_ctxs[0], va + 64'h1000, ALB_SIZE_4K, 64'h5800 + 64'(r), PTE_V | PTE_RWX | PTE_AD);
    end
    race_warm(coh_ctxs[0], 0, base, 64'h5FFF);
    wait_idle("amo_vs_snoop_same_line warm-up");

    write_first = 0;
    snoop_first = 0;
    snoop_inside = 0;
    snoop_last = 0;
    none = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      va = base + 64'(r) * 64'h8000;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      kind = (r + r / 8) % 4;
      u_mem.amo_latency = knob("AMOLAT", 2 + int'(brand(40)));
      u_mem.latency = knob("LAT", 20 + int'(brand(60)));

      // Rewrite of the leaf's line a set time after its first beat
      addr = leaf;
      case (kind)
        0: data = make_pte(64'h5400 + 64'(r), race_snoop_write(r) ? PTE_V | PTE_RWX | PTE_A : PTE_V | PTE_RWX);
        1: data = mem_read(leaf) | 64'(PTE_AD);
        2: begin
          addr = s1_slot(coh_ctxs[0], va + 64'h1000, 0);
          data = make_pte(64'h5C00 + 64'(r), PTE_V | PTE_RWX | PTE_AD);
        end
        default: data = mem_read(leaf) & ~64'h1;
      endcase
      u_snp.beat_op = u_snp.make_op(addr >> 6, 1);
      u_snp.beat_op.has_write = 1;
      u_snp.beat_op.addr = addr;
      u_snp.beat_op.data = data;
      u_snp.beat_line = leaf >> 6;
      u_snp.beat_index = 0;
      u_snp.beat_delay = brand(30);
      fired = u_snp.beat_fire_cycle;
      u_snp.beat_armed = 1;
      start = cycle_now;

      // Every fourth round holds the AtomicCompare on AW until the rewrite is in memory
      held = r % 4 == 3;
      if (held) begin
        u_snp.beat_delay = brand(8);
        u_mem.aw_stall_pct = 100;
      end

      // The walk that sends the AtomicCompare, and sometimes a request that may join it
      race_present(1, race_req(0, va, race_snoop_write(r) ? ALB_ACC_WRITE : ALB_ACC_READ, 0));
      if (r % 3 == 0) begin
        wait_cycles(brand(6));
        race_present(2, race_req(0, va | 64'h20, ALB_ACC_READ, 0));
      end
      if (held) begin
        while ((u_snp.beat_fire_cycle == fired || u_snp.last_cr_cycle < u_snp.beat_fire_cycle) && cycle_now - start < 5000)
          @(posedge clk);
        wait_cycles(brand(4));
        u_mem.aw_stall_pct = stall_pct;
      end
      wait_idle("amo_vs_snoop_same_line round");
      agent_idle("amo_vs_snoop_same_line round");
      if (u_snp.beat_fire_cycle == fired) tb_fail($sformatf("amo_vs_snoop_same_line: round %0d, the rewrite never fired", r));

      // Order of the snoop against the first AtomicCompare of the round
      k = race_amo_first(leaf, start);
      if (k < 0) none++;
      else if (u_snp.last_cr_cycle < race_amos[k].aw_cycle) write_first++;
      else if (u_snp.last_ac_cycle <= race_amos[k].aw_cycle) snoop_first++;
      else if (u_snp.last_ac_cycle <= race_amos[k].r_cycle || u_snp.last_ac_cycle <= race_amos[k].b_cycle) snoop_inside++;
      else snoop_last++;
      $display("[%0d] amo_vs_snoop_same_line: round %0d kind %0d%s, rewrite raised at %0d, AC at %0d CR at %0d, AtomicCompare AW at %0d R at %0d B at %0d, %0d to the leaf",
               cycle_now, r, kind, held ? " (AW held)" : "", u_snp.beat_fire_cycle, u_snp.last_ac_cycle, u_snp.last_cr_cycle,
               k >= 0 ? race_amos[k].aw_cycle : 0, k >= 0 ? race_amos[k].r_cycle : 0,
               k >= 0 ? race_amos[k].b_cycle : 0, k >= 0 ? race_amos.size() - k : 0);

      // The page and its neighbour as they stand now
      race_present(3, race_req(0, va, ALB_ACC_READ, 1));
      race_present(4, race_req(0, va + 64'h1000, ALB_ACC_READ, 1));
      wait_idle("amo_vs_snoop_same_line after the round");
    end
    $display("amo_vs_snoop_same_line: rewrite in memory before the AtomicCompare in %0d rounds, snoop around its AW in %0d, while it was outstanding in %0d, after it in %0d, no AtomicCompare in %0d",
             write_first, snoop_first, snoop_inside, snoop_last, none);
    if (write_first == 0 || snoop_first == 0 || snoop_inside == 0)
      tb_fail("amo_vs_snoop_same_line: the snoop did not meet the AtomicCompare in both orders");
    agent_report("amo_vs_snoop_same_line");
  endtask

  initial begin : run_amo_join_after_update
    wait (test_go);
    if (test_name == "amo_join_after_update") begin
      test_found = 1'b1;
      race_watch = 1'b1;
      t_amo_join_after_update();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_stale_response
    wait (test_go);
    if (test_name == "amo_stale_response") begin
      test_found = 1'b1;
      race_watch = 1'b1;
      t_amo_stale_response();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_sync_no_id
    wait (test_go);
    if (test_name == "amo_sync_no_id") begin
      test_found = 1'b1;
      race_watch = 1'b1;
      t_amo_sync_no_id();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_replay_second
    wait (test_go);
    if (test_name == "amo_replay_second") begin
      test_found = 1'b1;
      race_watch = 1'b1;
      t_amo_replay_second();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_vs_snoop_same_line
    wait (test_go);
    if (test_name == "amo_vs_snoop_same_line") begin
      test_found = 1'b1;
      race_watch = 1'b1;
      t_amo_vs_snoop_same_line();
      test_done = 1'b1;
    end
  end
