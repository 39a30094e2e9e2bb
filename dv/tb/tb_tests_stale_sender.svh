// Stale sender and walk-end restart tests

  // Latest rise of any shootdown valid, the first sign at the ports that an INVAL was applied
  longint unsigned ss_sd_rise;
  bit ss_sd_q;

  // First beat of the first read of a watched line after it was armed
  longint unsigned ss_line_of_id[64];
  longint unsigned ss_watch_line;
  longint unsigned ss_watch_beat;

  // Permissions of the latest response on each client
  bit [ALB_PERM_W-1:0] ss_rsp_perm[ALB_NCLI];

  always @(posedge clk) begin
    if (!rst_n) begin
      ss_sd_q = 0;
    end else begin
      if (|cl_sd_valid && !ss_sd_q) ss_sd_rise = cycle_now;
      ss_sd_q = |cl_sd_valid;
      for (int i = 0; i < ALB_NCLI; i++) if (cl_rsp_valid[i]) ss_rsp_perm[i] = cl_rsp_perm[i*ALB_PERM_W+:ALB_PERM_W];
      if (m_axi_arvalid && m_axi_arready) ss_line_of_id[m_axi_arid] = 64'(m_axi_araddr) >> 6;
      if (m_axi_rvalid && m_axi_rready && ss_watch_beat == 0 && ss_line_of_id[m_axi_rid] == ss_watch_line)
        ss_watch_beat = cycle_now;
    end
  end

  task automatic ss_wait_shootdown(longint unsigned since, int unsigned limit, string what);
    longint unsigned start;
    start = cycle_now;
    while (ss_sd_rise <= since && cycle_now - start < limit) @(posedge clk);
    if (ss_sd_rise <= since) tb_fail($sformatf("%s: no shootdown within %0d cycles of the tail write", what, limit));
  endtask

  // ---------------------------------------------------------------------------
  // Filler walks of context 1, whose leaf lines answer late so that they hold walk contexts

  localparam int unsigned SS_FILL_CTX = 1;
  localparam int unsigned SS_FILL_MAX = 16;
  localparam int unsigned SS_FILL_CLIENT = 6;

  function automatic longint unsigned ss_fill_va(int unsigned round, int unsigned k);
    return slot_va(ALB_S1_SV39, 5) + 64'(round) * 64'h20_0000 + 64'(k) * 64'h8000;
  endfunction

  function automatic longint unsigned ss_fill_line(int unsigned round, int unsigned k);
    return s1_slot(cctx[SS_FILL_CTX], ss_fill_va(round, k), 0) >> 6;
  endfunction

  function automatic void ss_fill_build(int unsigned rounds);
    for (int unsigned r = 0; r < rounds; r++)
      for (int unsigned k = 0; k < SS_FILL_MAX; k++)
        map_page(cctx[SS_FILL_CTX], ss_fill_va(r, k), ALB_SIZE_4K, 64'h5_0000 + 64'(r * 32 + k),
                 PTE_V | PTE_RWX | PTE_AD);
  endfunction

  // Filler leaf reads still outstanding
  function automatic int unsigned ss_fill_open(int unsigned round, int unsigned n);
    int unsigned open;
    open = 0;
    for (int i = 0; i < 64; i++)
      if (race_read_open[i])
        for (int unsigned k = 0; k < n; k++) if (race_read_line[i] == ss_fill_line(round, k)) open++;
    return open;
  endfunction

  // Start n filler walks and wait until their leaf reads are out
  task automatic ss_fill(int unsigned round, int unsigned n, int unsigned slow, string what);
    longint unsigned start;
    for (int unsigned k = 0; k < n; k++) begin
      u_mem.line_latency[ss_fill_line(round, k)] = slow;
      send(SS_FILL_CLIENT + k % (ALB_NCLI - SS_FILL_CLIENT), SS_FILL_CTX, ss_fill_va(round, k), ALB_ACC_READ);
    end
    start = cycle_now;
    while (ss_fill_open(round, n) < n && cycle_now - start < 3000) @(posedge clk);
    if (ss_fill_open(round, n) < n)
      $display("[%0d] %s: only %0d of %0d filler leaf reads outstanding", cycle_now, what, ss_fill_open(round, n), n);
  endtask

  function automatic void ss_fill_clear(int unsigned round);
    for (int unsigned k = 0; k < SS_FILL_MAX; k++) u_mem.line_latency.delete(ss_fill_line(round, k));
  endfunction

  // ---------------------------------------------------------------------------
  // A stale AtomicCompare against a walk that may have taken its sender's walk context

  function automatic longint unsigned ss_leaf_va(int unsigned round);
    return slot_va(ALB_S1_SV39, 2) + 64'(round) * 8 * 64'h20_0000;
  endfunction

  function automatic longint unsigned ss_block_va(int unsigned round);
    return slot_va(ALB_S1_SV39, 6) + 64'(round) * 64'h20_0000;
  endfunction

  task automatic t_amo_stale_sender();
    longint unsigned leaf_va;
    longint unsigned x;
    longint unsigned y;
    longint unsigned leaf;
    longint unsigned block_leaf;
    longint unsigned start;
    longint unsigned published;
    longint unsigned applied;
    longint unsigned update;
    longint unsigned rr_accept;
    longint unsigned rn_accept;
    longint unsigned rr_answer;
    int unsigned rounds;
    int unsigned slow;
    int unsigned fill;
    int unsigned others;
    int unsigned stale;
    int unsigned hits;
    int unsigned hold;
    int unsigned rr_clear;
    bit scope_ctx;
    int kb;
    int k;
    cmd_bring_up(knob("LAT", 40), 4);
    u_mem.sample_at_ar_pct = knob("SAMPLE", 0);
    rounds = knob("ROUNDS", 24);
    if (rounds > 60) rounds = 60;
    slow = knob("SLOW", 1500);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    cctx[SS_FILL_CTX] = new_radix_ctx(SS_FILL_CTX, ALB_S1_SV39, 0, 1, 0);

    // Per round a 2 MiB leaf with A set and D clear in a level 1 line of its own, and a blocker page
    for (int unsigned r = 0; r < rounds; r++) begin
      map_page(cctx[0], ss_leaf_va(r), ALB_SIZE_2M, 64'h4_0000 + 64'(r) * 64'h200, PTE_V | PTE_R | PTE_W | PTE_A);
      map_page(cctx[SS_FILL_CTX], ss_block_va(r), ALB_SIZE_4K, 64'h6_0000 + 64'(r), PTE_V | PTE_RWX | PTE_A);
    end
    ss_fill_build(rounds);
    map_page(cctx[0], slot_va(ALB_S1_SV39, 2) + 64'h3F_E0_0000, ALB_SIZE_2M, 64'h7_0000, PTE_V | PTE_RWX | PTE_AD);
    map_page(cctx[SS_FILL_CTX], slot_va(ALB_S1_SV39, 7), ALB_SIZE_4K, 64'h7_1000, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, 0, slot_va(ALB_S1_SV39, 2) + 64'h3F_E0_0000, ALB_ACC_READ);
    send_now(1, SS_FILL_CTX, slot_va(ALB_S1_SV39, 7), ALB_ACC_READ);
    wait_idle("amo_stale_sender warm-up");

    stale = 0;
    hits = 0;
    rr_clear = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      leaf_va = ss_leaf_va(r);
      x = leaf_va + 64'h1000 * (1 + brand(200));
      y = leaf_va + 64'h1000 * (256 + brand(200));
      leaf = s1_slot(cctx[0], leaf_va, 1);
      block_leaf = s1_slot(cctx[SS_FILL_CTX], ss_block_va(r), 0);
      fill = knob("FILL", 11 + int'(r % 4));
      if (fill > SS_FILL_MAX) fill = SS_FILL_MAX;
      others = r % 3;
      scope_ctx = r % 2 == 1;
      hold = brand(knob("HOLD", 16));
      u_mem.amo_latency = knob("AMOLAT", 2 + int'(brand(30)));
      start = cycle_now;

      // Hold most walk contexts with slow walks of the other context
      ss_fill(r, fill, slow, "amo_stale_sender");

      // The blocker's AtomicCompare takes the write channel and is held there
      u_mem.aw_stall_pct = 100;
      race_present(0, race_req(SS_FILL_CTX, ss_block_va(r), ALB_ACC_WRITE, 0));
      race_wait_amo_valid(block_leaf, start, 5000, "amo_stale_sender blocker", kb);
      if (kb < 0) break;

      // Rw reaches the leaf, and its AtomicCompare waits behind the blocker
      race_present(1, race_req(0, x, ALB_ACC_WRITE, 0));
      while ((!race_first_beat.exists(leaf >> 6) || race_first_beat[leaf >> 6] <= start) && cycle_now - start < 8000)
        @(posedge clk);
      wait_cycles(20 + brand(20));
      if (race_amo_find(leaf, start) >= 0)
        $display("amo_stale_sender: round %0d, the AtomicCompare was raised before the INVAL", r);

      // INVAL of context 0 by ASID or by context, so Rw's walk restarts and its AtomicCompare turns stale
      if (scope_ctx) cmd_inval(ALB_SCOPE_CTX, 0, cctx[0].asid, 0, 0);
      else cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
      published = cycle_now;
      cmd_publish();
      ss_wait_shootdown(published, 5000, "amo_stale_sender");
      applied = ss_sd_rise;

      // Rr and other reads of the leaf start walks in the free walk contexts
      wait_cycles(brand(4));
      race_present(2, race_req(0, y, ALB_ACC_READ, 0));
      for (int unsigned o = 0; o < others; o++)
        race_present(4 + o, race_req(0, leaf_va + 64'h1000 * (460 + 64'(o) * 20 + brand(20)), ALB_ACC_READ, 0));

      // Release the write channel, and Rn reads Y once memory holds D
      wait_cycles(hold);
      u_mem.aw_stall_pct = 0;
      race_wait_amo_valid(leaf, start, 5000, "amo_stale_sender Rw", k);
      if (k < 0) break;
      race_wait_amo_aw(k, 5000, "amo_stale_sender Rw");
      while ((!amo_done_cycle.exists(leaf) || amo_done_cycle[leaf] < race_amos[k].aw_cycle) &&
             cycle_now - race_amos[k].aw_cycle < 5000)
        @(posedge clk);
      if (!amo_done_cycle.exists(leaf) || amo_done_cycle[leaf] < race_amos[k].aw_cycle) begin
        tb_fail($sformatf("amo_stale_sender: round %0d, memory made no update of %h", r, leaf));
        break;
      end
      update = amo_done_cycle[leaf];
      wait_cycles(brand(4));
      race_present(3, race_req(0, y | 64'h40, ALB_ACC_READ, 0));
      wait_idle("amo_stale_sender round");
      cmd_wait("amo_stale_sender INVAL");
      ss_fill_clear(r);

      // Count the rounds that reached the case
      rr_accept = u_cli.last_accept_cycle[2];
      rr_answer = race_rsp_cycle[2];
      rn_accept = u_cli.last_accept_cycle[3];
      if (race_amos[k].valid_cycle > applied) stale++;
      if (race_amos[k].valid_cycle > applied && rn_accept > update && rn_accept < rr_answer) hits++;
      if (race_amos[k].valid_cycle > applied && rn_accept > update && rn_accept < rr_answer && ss_rsp_perm[2][7] == 0)
        rr_clear++;
      if ((mem_read(leaf) & 64'(PTE_D)) == 0)
        tb_fail($sformatf("amo_stale_sender: round %0d, PTE %h without D after the write", r, mem_read(leaf)));
      $display("[%0d] amo_stale_sender: round %0d, %0d fillers, %0d other reads, scope %s, INVAL applied by %0d, Rr at %0d, AtomicCompare valid at %0d AW at %0d, update at %0d, Rn at %0d, Rr answered at %0d with D %0d, Rn at %0d%s",
               cycle_now, r, fill, others, scope_ctx ? "context" : "ASID", applied, rr_accept,
               race_amos[k].valid_cycle, race_amos[k].aw_cycle, update, rn_accept, rr_answer, ss_rsp_perm[2][7],
               race_rsp_cycle[3],
               rn_accept > update && rn_accept < rr_answer ? ", Rn while Rr outstanding" : "");
    end
    u_mem.aw_stall_pct = 0;
    $display("amo_stale_sender: AtomicCompare stale at its issue in %0d of %0d rounds, Rn accepted after the update while Rr was outstanding in %0d, and of these Rr was answered with D clear in %0d",
             stale, rounds, hits, rr_clear);
    if (stale == 0) tb_fail("amo_stale_sender: the AtomicCompare was never issued after the INVAL");
    if (hits == 0) tb_fail("amo_stale_sender: Rn never arrived after the update while Rr was outstanding");
  endtask

  // ---------------------------------------------------------------------------
  // A snoop match and an INVAL in the cycle in which a walk takes its leaf

  function automatic longint unsigned we_va(int unsigned round);
    return slot_va(ALB_S1_SV39, 3) + 64'(round) * 64'h20_0000 + 64'h1000 * 64'(1 + round % 500);
  endfunction

  task automatic t_walk_end_restart();
    longint unsigned va;
    longint unsigned leaf_line;
    longint unsigned snoop_addr;
    longint unsigned snoop_data;
    longint unsigned fresh;
    longint unsigned t0;
    longint unsigned t_present;
    longint unsigned t_publish;
    longint unsigned t_agent;
    longint unsigned beat;
    longint unsigned ac;
    longint unsigned sd;
    longint unsigned lo;
    longint unsigned hi;
    int est_beat;
    int est_sd;
    int est_ac;
    int d_publish;
    int d_agent;
    int d_present;
    int low;
    int spread;
    int unsigned rounds;
    int unsigned slow;
    int unsigned fill;
    int unsigned kind;
    int unsigned near;
    int unsigned crs;
    string kind_name;
    cmd_bring_up(knob("LAT", 40), 4);
    u_mem.sample_at_ar_pct = knob("SAMPLE", 0);
    u_snp.cr_ready_pct = knob("CRRDY", 100);
    u_snp.cr_stall_max = knob("CRSTALL", 0);
    u_snp.seed = seed;
    u_snp.quiet = knob("AGENT_TRACE", 0) == 0;
    u_snp.snoop_always = 1;
    race_watch = 1;
    rounds = knob("ROUNDS", 48);
    if (rounds > 60) rounds = 60;
    slow = knob("SLOW", 600);
    spread = knob("SPREAD", 4);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    cctx[SS_FILL_CTX] = new_radix_ctx(SS_FILL_CTX, ALB_S1_SV39, 0, 0, 0);
    for (int unsigned r = 0; r < rounds; r++)
      map_page(cctx[0], we_va(r), ALB_SIZE_4K, 64'h8_0000 + 64'(r), PTE_V | PTE_RWX | PTE_AD);
    ss_fill_build(rounds + 1);
    map_page(cctx[SS_FILL_CTX], slot_va(ALB_S1_SV39, 7), ALB_SIZE_4K, 64'h7_1000, PTE_V | PTE_RWX | PTE_AD);
    map_page(cctx[0], slot_va(ALB_S1_SV39, 3) + 64'h3F_E0_0000, ALB_SIZE_4K, 64'h7_2000, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, 0, slot_va(ALB_S1_SV39, 3) + 64'h3F_E0_0000, ALB_ACC_READ);
    send_now(1, SS_FILL_CTX, slot_va(ALB_S1_SV39, 7), ALB_ACC_READ);
    wait_idle("walk_end_restart warm-up");

    // Measure the leaf beat, the snoop and the INVAL alone to place them in the rounds
    va = slot_va(ALB_S1_SV39, 3) + 64'h3F_E0_0000;
    map_page(cctx[0], va + 64'h8000, ALB_SIZE_4K, 64'h7_3000, PTE_V | PTE_RWX | PTE_AD);
    t_present = cycle_now;
    race_present(0, race_req(0, va + 64'h8000, ALB_ACC_READ, 1));
    wait_idle("walk_end_restart calibration walk");
    est_beat = race_first_beat.exists(s1_slot(cctx[0], va + 64'h8000, 0) >> 6) ?
        int'(race_first_beat[s1_slot(cctx[0], va + 64'h8000, 0) >> 6] - t_present) : 60;
    ss_watch_beat = 1;
    crs = u_snp.cr_count;
    t_agent = cycle_now;
    agent_write(s1_slot(cctx[0], va, 1), mem_read(s1_slot(cctx[0], va, 1)));
    wait_cr(crs, "walk_end_restart calibration snoop");
    est_ac = int'(u_snp.last_ac_cycle - t_agent);
    cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
    t_publish = cycle_now;
    cmd_publish();
    ss_wait_shootdown(t_publish, 5000, "walk_end_restart calibration");
    est_sd = int'(ss_sd_rise - t_publish);
    cmd_wait("walk_end_restart calibration INVAL");
    $display("[%0d] walk_end_restart: leaf beat %0d cycles after the request, AC %0d after the rewrite, shootdown %0d after the tail write",
             cycle_now, est_beat, est_ac, est_sd);

    near = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      va = we_va(r);
      leaf_line = s1_slot(cctx[0], va, 0) >> 6;
      fill = knob("FILL", 12 + int'(r % 4));
      if (fill > SS_FILL_MAX) fill = SS_FILL_MAX;

      // The snooped line and what the rewrite writes
      kind = knob("KIND", int'(r % 3));
      case (kind)
        0: begin
          snoop_addr = s1_slot(cctx[0], va, 1);
          snoop_data = mem_read(snoop_addr);
          kind_name = "level 1 kept";
        end
        1: begin
          snoop_addr = s1_slot(cctx[0], va, 1);
          fresh = fresh_leaf_table(va, 1, 64'h9_0000 + 64'(r), PTE_V | PTE_RWX | PTE_AD);
          snoop_data = make_pte(fresh >> 12, PTE_V);
          kind_name = "level 1 moved";
        end
        default: begin
          snoop_addr = s1_slot(cctx[0], va, 2);
          snoop_data = mem_read(snoop_addr);
          kind_name = "root kept";
        end
      endcase

      // Start the fillers, then place the request, the rewrite and the tail write around the leaf beat
      ss_fill(r, fill, slow, "walk_end_restart");
      d_present = 0;
      d_agent = est_beat - est_ac + int'(brand(2 * spread + 1)) - spread;
      d_publish = est_beat - est_sd + int'(brand(2 * spread + 1)) - spread;
      low = d_present;
      if (d_agent < low) low = d_agent;
      if (d_publish < low) low = d_publish;
      d_present -= low;
      d_agent -= low;
      d_publish -= low;
      if (r % 2 == 0) cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
      else cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, va);
      crs = u_snp.cr_count;
      t0 = cycle_now;
      ss_watch_line = leaf_line;
      ss_watch_beat = 0;
      fork
        begin
          wait_cycles(d_present);
          t_present = cycle_now;
          race_present(0, race_req(0, va, ALB_ACC_READ, 0));
        end
        begin
          wait_cycles(d_agent);
          t_agent = cycle_now;
          agent_write(snoop_addr, snoop_data);
        end
        begin
          wait_cycles(d_publish);
          t_publish = cycle_now;
          cmd_publish();
        end
      join

      // A second request of the context follows at once
      if (r % 4 == 3) race_present(2, race_req(0, va | 64'h80, ALB_ACC_READ, 0));
      wait_cr(crs, "walk_end_restart rewrite");
      ss_wait_shootdown(t_publish, 5000, "walk_end_restart");
      wait_idle("walk_end_restart round");
      agent_idle("walk_end_restart round");
      cmd_wait("walk_end_restart INVAL");
      ss_fill_clear(r);

      // How close the three came, and the placement for the next round
      beat = ss_watch_beat;
      ss_watch_beat = 1;
      ac = u_snp.last_ac_cycle;
      sd = ss_sd_rise;
      lo = beat;
      hi = beat;
      if (ac < lo) lo = ac;
      if (ac > hi) hi = ac;
      if (sd < lo) lo = sd;
      if (sd > hi) hi = sd;
      if (beat != 0 && hi - lo <= 3) near++;
      $display("[%0d] walk_end_restart: round %0d, %s, %0d fillers, INVAL by %s, request at %0d, leaf beat at %0d, AC at %0d, shootdown at %0d%s",
               cycle_now, r, kind_name, fill, r % 2 == 0 ? "ASID" : "VA", t_present, beat, ac, sd,
               beat != 0 && hi - lo <= 3 ? ", within 3 cycles" : "");
      // Follow drifts of a few cycles, and ignore a round that the fillers or a replay held back
      if (beat != 0 && beat - t_present < 64'(est_beat + 8) && beat - t_present + 8 > 64'(est_beat))
        est_beat = int'(beat - t_present);
      if (ac - t_agent < 64'(est_ac + 8) && ac - t_agent + 8 > 64'(est_ac)) est_ac = int'(ac - t_agent);
      if (sd - t_publish < 64'(est_sd + 8) && sd - t_publish + 8 > 64'(est_sd)) est_sd = int'(sd - t_publish);
    end
    $display("walk_end_restart: snoop, leaf beat and INVAL within 3 cycles in %0d of %0d rounds", near, rounds);
    if (near == 0) tb_fail("walk_end_restart: the snoop, the leaf beat and the INVAL never met");
    agent_report("walk_end_restart");
  endtask

  initial begin : run_amo_stale_sender
    wait (test_go);
    if (test_name == "amo_stale_sender") begin
      test_found = 1'b1;
      race_watch = 1'b1;
      t_amo_stale_sender();
      test_done = 1'b1;
    end
  end

  initial begin : run_walk_end_restart
    wait (test_go);
    if (test_name == "walk_end_restart") begin
      test_found = 1'b1;
      race_watch = 1'b1;
      t_walk_end_restart();
      test_done = 1'b1;
    end
  end
