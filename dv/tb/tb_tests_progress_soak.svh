// Random soak of progress beside disturbed work

  // Contexts of the soak
  int unsigned ps_ids[$];
  bit ps_disturbed[int unsigned];
  int unsigned ps_reads[int unsigned];
  bit ps_amo[int unsigned];
  longint unsigned ps_bound[int unsigned];
  longint unsigned ps_walk[int unsigned];
  string ps_mode[int unsigned];

  // Pages of the soak: context, VA, size, and whether a write can pass
  int unsigned ps_page_ctx[$];
  longint unsigned ps_page_va[$];
  int unsigned ps_page_size[$];
  bit ps_page_write[$];
  int unsigned ps_quiet_pages[$];
  int unsigned ps_busy_pages[$];

  // Clients: watched ones send only requests of quiet contexts
  bit ps_quiet_client[ALB_NCLI];
  int unsigned ps_depth[ALB_NCLI];

  // Disturbance and command state
  bit ps_on;
  int unsigned ps_gaps[$];
  int unsigned ps_phases;
  int unsigned ps_batches;
  int unsigned ps_invals;
  longint unsigned ps_late_at[ALB_NCLI][256];
  int unsigned ps_late;
  int unsigned ps_weight[ALB_NCLI];

  localparam int unsigned PS_PAUSE = 32'hFFFF_FFFF;

  // Read levels of a radix stage, root to 4 KiB leaf
  function automatic int unsigned ps_levels(int unsigned top);
    return top + 1;
  endfunction

  // Second-stage leaves and the tables above them of one guest page
  function automatic void ps_s2_words(ctx_t c, longint unsigned gpa, int unsigned leaf_level);
    for (int level = top_level(c.s2mode); level >= int'(leaf_level); level--) begin
      pg_word.push_back(s2_slot(c, gpa & ~64'hFFF, level));
    end
  endfunction

  // Sizes of a hashed context, shuffled, with 4 KiB among the probed ones
  function automatic bit [14:0] ps_horder(int unsigned probes);
    int unsigned codes[5];
    int unsigned pick;
    int unsigned swap;
    bit [14:0] order;
    for (int k = 0; k < 5; k++) codes[k] = k;
    for (int k = 4; k > 0; k--) begin
      pick = brand(k + 1);
      swap = codes[k];
      codes[k] = codes[pick];
      codes[pick] = swap;
    end
    for (int k = 0; k < 5; k++)
      if (codes[k] == ALB_SIZE_4K && k >= int'(probes)) begin
        pick = brand(probes);
        codes[k] = codes[pick];
        codes[pick] = ALB_SIZE_4K;
      end
    order = 0;
    for (int k = 0; k < 5; k++) order |= 15'(codes[k]) << (3 * k);
    return order;
  endfunction

  // Leaf flags: quiet leaves pass or take a successful A/D update, disturbed writable leaves fail it
  function automatic bit [7:0] ps_flags(bit disturbed, bit adue, output bit writable, output bit needs_amo,
                                        output bit fails_amo);
    int unsigned roll;
    roll = brand(100);
    needs_amo = 0;
    fails_amo = 0;
    writable = 1;
    if (disturbed) begin
      if (roll < 45 && adue) begin
        fails_amo = 1;
        return PTE_V | PTE_R | PTE_W | PTE_X | PTE_A;
      end
      return PTE_V | PTE_RWX | PTE_AD;
    end
    if (roll < 25 && adue) begin
      needs_amo = 1;
      return PTE_V | PTE_RWX | (brand(2) ? PTE_A : 8'h0);
    end
    if (roll < 35) begin
      writable = 0;
      return PTE_V | PTE_R | PTE_X | PTE_AD;
    end
    return PTE_V | PTE_RWX | PTE_AD;
  endfunction

  // Build one context with its pages, and note the words that the disturbance rewrites
  function automatic void ps_build_ctx(int unsigned id, int unsigned s1mode, int unsigned s2mode, bit disturbed);
    ctx_t c;
    bit adue;
    int unsigned pages;
    int unsigned size;
    int unsigned n1;
    int unsigned n2;
    int unsigned probes;
    int unsigned chain;
    int unsigned hlog2;
    int unsigned fillers;
    longint unsigned va;
    longint unsigned gppn;
    longint unsigned host_ppn;
    longint unsigned slot;
    longint unsigned overflow;
    longint unsigned entry;
    bit [7:0] flags;
    bit writable;
    bit needs_amo;
    bit fails_amo;
    adue = brand(100) < 85;
    pages = 2 + brand(5);
    n2 = s2mode != 0 ? ps_levels(top_level(s2mode)) : 0;
    ps_amo[id] = 0;
    if (s1mode == ALB_S1_HASHED) begin
      hlog2 = disturbed && brand(2) ? 0 : brand(4);
      probes = disturbed ? 1 + brand(5) : 1 + brand(3);
      chain = disturbed ? 1 + brand(8) : 1 + brand(3);
      c = hs_ctx(id, s2mode, hlog2, chain, probes, ps_horder(probes), adue, 0);
      overflow = 64'h1 << hlog2;

      // Lengthen the chains of a disturbed table with entries that no request looks up
      fillers = disturbed ? brand(24) : 0;
      for (int unsigned f = 0; f < fillers; f++) begin
        va = (64'(200 + brand(50)) << 30) | (64'(brand(1 << 18)) << 12);
        entry = hs_insert(c, id, va, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_R | PTE_AD, overflow);
        pg_word.push_back(entry);
      end
      for (int unsigned p = 0; p < pages; p++) begin
        va = (64'(1 + 8 * p + brand(8)) << 30) | (64'(brand(1 << 18)) << 12);
        flags = ps_flags(disturbed, adue, writable, needs_amo, fails_amo);
        gppn = hs_guest_page(id, va, ALB_SIZE_4K, ALB_SIZE_4K, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD, host_ppn);
        entry = hs_insert(c, id, va, ALB_SIZE_4K, gppn, flags, overflow);
        if (fails_amo) u_mem.write_error[entry >> 6] = 1;
        if (needs_amo) ps_amo[id] = 1;
        ps_page_ctx.push_back(id);
        ps_page_va.push_back(va);
        ps_page_size.push_back(ALB_SIZE_4K);
        ps_page_write.push_back(writable);
        if (disturbed) begin
          pg_word.push_back(entry);
          for (int unsigned k = 0; k < probes; k++) begin
            size = (c.horder >> (3 * k)) & 3'h7;
            pg_word.push_back(hs_bucket(c, hash_index(va, size, id, hlog2)));
            if (s2mode != 0) ps_s2_words(c, hs_bucket_gpa(c, hash_index(va, size, id, hlog2)), 0);
          end
          if (s2mode != 0) ps_s2_words(c, gppn << 12, 0);
        end
      end
      ps_reads[id] = 1 + probes * chain * (1 + n2) + n2;
      ps_mode[id] = $sformatf("hashed (%0d probes, bound %0d, %0d buckets)", probes, chain, 1 << hlog2);
    end else begin
      c = nested_ctx(id, s1mode, s2mode, adue, 0);
      n1 = ps_levels(top_level(s1mode));
      for (int unsigned p = 0; p < pages; p++) begin
        size = brand(100) < 60 ? ALB_SIZE_4K : brand(100) < 60 ? ALB_SIZE_2M : ALB_SIZE_1G;
        va = (64'(1 + 8 * p + brand(8)) << 30) | ((brand64() & 64'h3FFF_FFFF) & ~((64'h1 << shift_of(size)) - 1));
        flags = ps_flags(disturbed, adue, writable, needs_amo, fails_amo);
        gppn = s2mode != 0 ? alloc_gpa(id, size, 0) >> 12 : rand_ppn(size);
        map_page(c, va, size, gppn, flags);
        slot = s1_slot(c, va, int'(level_of_size(size)));
        if (fails_amo) u_mem.write_error[slot >> 6] = 1;
        if (needs_amo) ps_amo[id] = 1;
        ps_page_ctx.push_back(id);
        ps_page_va.push_back(va);
        ps_page_size.push_back(size);
        ps_page_write.push_back(writable);
        if (disturbed) begin
          for (int level = top_level(s1mode); level >= int'(level_of_size(size)); level--)
            pg_word.push_back(s1_slot(c, va, level));
          if (s2mode != 0) begin
            ps_s2_words(c, gppn << 12, level_of_size(size));
            ps_s2_words(c, slot - GUEST_OFFSET, 0);
          end
        end
      end
      ps_reads[id] = 1 + n1 * (1 + n2) + n2;
      ps_mode[id] = s1mode == ALB_S1_SV39 ? "Sv39" : s1mode == ALB_S1_SV48 ? "Sv48" : "Sv57";
    end

    // A first-stage update under a second stage walks the leaf's page again as a write
    if (ps_amo[id]) ps_reads[id] += n2;
    if (s2mode != 0) ps_mode[id] = {ps_mode[id], s2mode == ALB_S2_SV39X4 ? " over Sv39x4" :
                                    s2mode == ALB_S2_SV48X4 ? " over Sv48x4" : " over Sv57x4"};
    if (disturbed) pg_word.push_back(CTX_TABLE_BASE + 64 * 64'(id));
    ps_disturbed[id] = disturbed;
    ctxs[id] = c;
    ps_ids.push_back(id);
  endfunction

  // Queue one random request of a client
  function automatic void ps_send(int unsigned client);
    int unsigned k;
    int unsigned acc;
    longint unsigned va;
    if (ps_quiet_client[client] || brand(100) < 10) k = ps_quiet_pages[brand(ps_quiet_pages.size())];
    else k = ps_busy_pages[brand(ps_busy_pages.size())];
    va = ps_page_va[k] | (brand64() & ((64'h1 << shift_of(ps_page_size[k])) - 1));
    if (brand(100) < 4) va = 64'(brand(1 << 26)) << 12;
    case (brand(10))
      0, 1: acc = ALB_ACC_EXEC;
      2, 3, 4: acc = ps_page_write[k] || ps_disturbed[ps_page_ctx[k]] ? ALB_ACC_WRITE : ALB_ACC_READ;
      default: acc = ALB_ACC_READ;
    endcase
    send(client, ps_page_ctx[k], va, acc);
  endfunction

  // Rewrite random disturbed words, at a gap between rewrites that changes from phase to phase. A gap
  // of 0 keeps the agent fed, so that it raises one AC per cycle while the block takes them.
  task automatic ps_rewriter();
    int unsigned gap;
    int unsigned k;
    longint unsigned phase_end;
    longint unsigned next_at;
    phase_end = 0;
    next_at = 0;
    gap = 0;
    while (pg_rewrite) begin
      if (cycle_now >= phase_end) begin
        gap = ps_gaps[brand(ps_gaps.size())];
        phase_end = cycle_now + 64'(300 + brand(3000));
        ps_phases++;
        $display("[%0d] progress_soak: %s until %0d, %0d rewrites and %0d responses so far", cycle_now,
                 gap == PS_PAUSE ? "no rewrites" : $sformatf("a rewrite every %0d cycles", gap), phase_end,
                 pg_rewrites, u_cli.total_answered);
      end
      if (gap != PS_PAUSE && cycle_now >= next_at && u_snp.pending.size() < 2) begin
        k = brand(pg_word.size());
        u_snp.rewrite(pg_word[k], pg_value[k]);
        pg_rewrites++;
        next_at = cycle_now + 64'(gap);
      end
      @(posedge clk);
    end
  endtask

  // Keep each client's own number of requests in flight
  task automatic ps_feeder();
    while (pg_feed) begin
      @(negedge clk);
      for (int unsigned i = 0; i < ALB_NCLI; i++)
        while (pg_feed && pg_in_flight(i) < ps_depth[i]) ps_send(i);
    end
  endtask

  // INVALs of disturbed contexts and a SYNC, in batches spaced at least the given gap apart. Each
  // batch must complete while the disturbance goes on.
  task automatic ps_commands(longint unsigned spacing);
    int unsigned id;
    int unsigned scope;
    int unsigned count;
    ctx_t c;
    wait_cycles(int'(spacing / 2));
    while (pg_rewrite) begin
      count = 1 + brand(3);
      for (int unsigned k = 0; k < count; k++) begin
        do id = ps_ids[brand(ps_ids.size())]; while (!ps_disturbed[id]);
        c = ctxs[id];
        case (brand(c.s2mode != 0 ? 4 : 3))
          0: scope = ALB_SCOPE_CTX;
          1: scope = ALB_SCOPE_ASID;
          2: scope = ALB_SCOPE_VA;
          default: scope = ALB_SCOPE_VMID;
        endcase
        cmd_inval(scope, id, c.asid, c.s2mode != 0 ? c.vmid : 0,
                  ps_page_va[brand(ps_page_va.size())]);
        ps_invals++;
      end
      cmd_sync(brand(2), 0);
      cmd_publish();
      ps_batches++;
      cmd_wait("progress_soak commands", 20000);
      wait_cycles(int'(spacing) + brand(int'(spacing)));
    end
  endtask

  // Flag each request of a quiet context still unanswered past its context's bound
  always @(posedge clk) begin
    if (ps_on && cycle_now % 32 == 0)
      for (int i = 0; i < ALB_NCLI; i++)
        for (int t = 0; t < 256; t++)
          if (u_cli.out_valid[i][t] && ps_bound.exists(u_cli.out_req[i][t].ctxid) &&
              !ps_disturbed[u_cli.out_req[i][t].ctxid] && ps_late_at[i][t] != u_cli.out_cycle[i][t] &&
              cycle_now - u_cli.out_cycle[i][t] > ps_bound[u_cli.out_req[i][t].ctxid]) begin
            ps_late_at[i][t] = u_cli.out_cycle[i][t];
            ps_late++;
            tb_fail_kind("progress_soak bound",
                         $sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: unanswered after %0d cycles, bound of the context %0d",
                                   i, t, u_cli.out_req[i][t].ctxid, u_cli.out_req[i][t].va, u_cli.out_req[i][t].acc,
                                   u_cli.out_cycle[i][t], cycle_now - u_cli.out_cycle[i][t],
                                   ps_bound[u_cli.out_req[i][t].ctxid]));
          end
  end

  // ---------------------------------------------------------------------------
  // Random contexts, disturbance and traffic, with a bound on every request of a quiet context

  task automatic t_progress_soak();
    int unsigned n;
    int unsigned n_quiet;
    int unsigned lat;
    int unsigned lat_max;
    int unsigned reorder;
    int unsigned amo_max;
    int unsigned read_time;
    int unsigned quiet_clients;
    int unsigned gaps;
    int unsigned budget;
    int unsigned limit;
    int unsigned weight;
    int unsigned s1mode;
    int unsigned s2mode;
    bit commands;
    bit disturbed;
    longint unsigned bound;
    longint unsigned spacing;
    longint unsigned longest;
    longint unsigned run;
    string bound_text;

    // Memory: in-order or reordered R, a latency range, AtomicCompare latencies of their own
    lat = 20 + brand(100);
    lat_max = lat + brand(120);
    reorder = brand(2);
    pg_bring_up(lat, lat_max, reorder);
    lat_max = u_mem.latency_max > u_mem.latency ? u_mem.latency_max : u_mem.latency;
    u_mem.amo_latency = knob("AMOLAT", 10 + brand(40));
    u_mem.amo_latency_max = knob("AMOLATMAX", u_mem.amo_latency + brand(60));
    u_mem.amo_error_resp = 2'(1 + brand(3));
    amo_max = u_mem.amo_latency_max > u_mem.amo_latency ? u_mem.amo_latency_max : u_mem.amo_latency;
    commands = knob("CMDS", brand(2)) != 0;
    if (commands) cmdq_setup(6);

    // Contexts of random modes, at least one of them quiet and one disturbed
    n = knob("CTXS", 4 + brand(7));
    n_quiet = 1 + brand(n - 1);
    for (int unsigned k = 0; k < n; k++) begin
      case (brand(4))
        0: s1mode = ALB_S1_SV39;
        1: s1mode = ALB_S1_SV48;
        2: s1mode = ALB_S1_SV57;
        default: s1mode = ALB_S1_HASHED;
      endcase
      s2mode = brand(2) ? 0 : 1 + brand(3);
      disturbed = k >= n_quiet;
      ps_build_ctx(100 + k, s1mode, s2mode, disturbed);
    end
    foreach (ps_page_ctx[k]) begin
      if (ps_disturbed[ps_page_ctx[k]]) ps_busy_pages.push_back(k);
      else ps_quiet_pages.push_back(k);
    end
    foreach (pg_word[k]) pg_value.push_back(mem_read(pg_word[k]));

    // Clients: a few watched ones with quiet traffic, random credit limits and weights. The limits
    // add up to at most the 64 pending entries, because requests of disturbed contexts may never be
    // answered and must not keep the quiet ones out.
    quiet_clients = 1 + brand(4);
    budget = ALB_PEND_N;
    for (int i = ALB_NCLI - 1; i >= 0; i--) begin
      ps_quiet_client[i] = i >= ALB_NCLI - quiet_clients;
      pg_watch[i] = ps_quiet_client[i];
      limit = 1 + brand(ALB_RSP_CRED_MAX);
      if (limit > budget - i) limit = budget - i;
      budget -= limit;
      weight = 1 + brand(15);
      client_cfg(i, limit, weight);
      ps_weight[i] = weight;
      ps_depth[i] = 1 + brand(limit);
      for (int t = 0; t < 256; t++) ps_late_at[i][t] = 64'hFFFF_FFFF_FFFF_FFFF;
    end

    // Rewrite gaps of this seed: fed, short, medium, long, or none for a while
    gaps = 2 + brand(3);
    for (int unsigned g = 0; g < gaps; g++)
      case (brand(5))
        0: ps_gaps.push_back(0);
        1: ps_gaps.push_back(1 + brand(8));
        2: ps_gaps.push_back(10 + brand(50));
        3: ps_gaps.push_back(100 + brand(300));
        default: ps_gaps.push_back(PS_PAUSE);
      endcase
    if (knob("QUIET", 0) != 0) begin
      ps_gaps.delete();
      ps_gaps.push_back(PS_PAUSE);
    end
    if (knob("RWGAP", -1) >= 0) begin
      ps_gaps.delete();
      ps_gaps.push_back(knob("RWGAP", 0));
    end

    // Bound of each quiet context, in cycles from acceptance to response. R is the time of one read:
    // the latest latency of the run and the beats of every other read ID that can come first on R.
    // Each dependent read (the context fetch counted) is allowed 2R, one R for a read ID or line to
    // come free and one for the read, and a walk whose leaf takes an A/D update adds the longest
    // AtomicCompare latency and one R to read the line again. That is the walk time W of a context.
    // Before its walk, a request waits for a walk context. Every walk in flight ends or replays
    // within its own W, and once the head of dispatch has waited 512 cycles a replaying walk gives
    // its context up, so the wait is at most 512 cycles and the longest W of the run. A context-fetch
    // slot, the next that frees, comes within one R more, and the response waits behind at most the
    // client's 15 credits.
    read_time = lat_max + ALB_BEATS * ALB_RD_IDS;
    longest = 0;
    foreach (ps_ids[k]) begin
      int unsigned id;
      id = ps_ids[k];
      ps_walk[id] = 64'(ps_reads[id]) * 2 * 64'(read_time) + (ps_amo[id] ? 64'(amo_max + read_time) : 64'h0);
      if (ps_walk[id] > longest) longest = ps_walk[id];
    end
    spacing = 0;
    foreach (ps_ids[k]) begin
      int unsigned id;
      id = ps_ids[k];
      ps_bound[id] = 512 + longest + 64'(read_time) + ps_walk[id] + ALB_RSP_CRED_MAX;
      if (!ps_disturbed[id] && ps_bound[id] > spacing) spacing = ps_bound[id];
    end

    // The block may replay more than an INVAL's scope, so a quiet walk can restart from its context
    // lookup at a batch of commands. Batches come at least the largest bound above apart, which is
    // longer than any quiet walk, so a restarted walk ends before the next batch. Two restarts are
    // allowed, each one walk again.
    bound = 0;
    foreach (ps_ids[k]) begin
      int unsigned id;
      id = ps_ids[k];
      if (commands) ps_bound[id] += 2 * ps_walk[id];
      if (!ps_disturbed[id] && ps_bound[id] > bound) bound = ps_bound[id];
      $display("[%0d] progress_soak: context %0d %s, %s, %0d dependent reads, %s", cycle_now, id, ps_mode[id],
               ps_disturbed[id] ? "disturbed" : "quiet", ps_reads[id],
               ps_disturbed[id] ? "no bound" : $sformatf("bound %0d cycles", ps_bound[id]));
    end
    pg_bound = 64'(knob("BOUND", int'(bound)));
    if (knob("BOUND", 0) != 0)
      foreach (ps_ids[k]) ps_bound[ps_ids[k]] = pg_bound;
    bound_text = $sformatf("bound %0d cycles, the largest of the quiet contexts, with R = %0d latency + %0d x %0d beats and the longest W %0d",
                           pg_bound, lat_max, ALB_BEATS, ALB_RD_IDS, longest);
    run = 64'(knob("RUN", 20000));
    $display("[%0d] progress_soak: %0d contexts (%0d quiet), %0d pages, %0d words rewritten, %0d clients watched, latency %0d to %0d%s, AtomicCompare %0d to %0d (errors on %0d: 1 R, 2 B, 3 both), %s",
             cycle_now, n, n_quiet, ps_page_ctx.size(), pg_word.size(), quiet_clients, u_mem.latency, lat_max,
             u_mem.reorder ? " reordered" : " in order", u_mem.amo_latency, amo_max, u_mem.amo_error_resp,
             commands ? "INVALs and SYNCs" : "no commands");
    for (int unsigned i = 0; i < ALB_NCLI; i++)
      $display("progress_soak: client %0d %s, limit %0d, weight %0d, %0d in flight", i,
               ps_quiet_client[i] ? "quiet, watched" : "mostly disturbed", u_cli.limit[i], ps_weight[i], ps_depth[i]);

    // Disturb and send until the run ends, then let every request be answered
    pg_start = cycle_now;
    pg_on = 1;
    ps_on = 1;
    pg_rewrite = 1;
    pg_feed = 1;
    fork
      ps_rewriter();
      ps_feeder();
      if (commands) ps_commands(spacing);
      pg_finish("progress_soak", run);
    join
    if (commands) cmd_wait("progress_soak final commands", 20000);
    ps_on = 0;

    // Every quiet context within its bound, every accepted request answered once
    foreach (ps_ids[k]) begin
      int unsigned id;
      id = ps_ids[k];
      if (ps_disturbed[id]) continue;
      if (!u_cli.ctx_answered.exists(id)) begin
        tb_fail($sformatf("progress_soak: quiet context %0d got no response", id));
        continue;
      end
      $display("progress_soak: quiet context %0d: the longest wait %0d cycles, bound %0d", id, u_cli.ctx_worst[id],
               ps_bound[id]);
      if (u_cli.ctx_worst[id] > ps_bound[id])
        tb_fail($sformatf("progress_soak: quiet context %0d waited up to %0d cycles, bound %0d", id,
                          u_cli.ctx_worst[id], ps_bound[id]));
    end
    $display("progress_soak: %0d phases, %0d rewrites, %0d failed AtomicCompares, %0d INVALs in %0d batches, %0d SYNCs completed, %0d requests of quiet contexts over their bound",
             ps_phases, pg_rewrites, u_mem.amo_errors_sent, ps_invals, ps_batches, syncs_done, ps_late);
    pg_report("progress_soak", bound_text);
    agent_report("progress_soak");
  endtask

  initial begin : run_progress_soak
    wait (test_go);
    if (test_name == "progress_soak") begin
      test_found = 1'b1;
      t_progress_soak();
      test_done = 1'b1;
    end
  end
