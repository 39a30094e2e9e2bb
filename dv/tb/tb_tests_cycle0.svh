// Cycle-0 tests of the R beat

  // Reads by ID, beat cycles and read counts of the lines of a round
  longint unsigned c0_read_line[BT_IDS];
  int unsigned c0_first_id[longint unsigned];
  longint unsigned c0_beats[longint unsigned][$];
  int unsigned c0_reads[longint unsigned];
  longint unsigned c0_accept[ALB_NCLI];
  longint unsigned c0_aw_cycle;
  longint unsigned c0_sd_first;
  int unsigned c0_accepted;

  // Offsets reached, counted per test
  int unsigned c0_hits[int];
  int unsigned c0_rounds;
  int unsigned c0_skipped;

  always @(posedge clk) begin
    longint unsigned line;
    if (rst_n) begin
      // Beats of the first read of each tracked line
      if (m_axi_rvalid && m_axi_rready) begin
        line = c0_read_line[m_axi_rid];
        if (c0_reads.exists(line) && c0_first_id.exists(line) && c0_first_id[line] == m_axi_rid &&
            c0_beats[line].size() < 4)
          c0_beats[line].push_back(cycle_now);
      end
      if (m_axi_arvalid && m_axi_arready) begin
        line = 64'(m_axi_araddr) >> 6;
        c0_read_line[m_axi_arid] = line;
        if (c0_reads.exists(line)) begin
          c0_reads[line]++;
          if (c0_reads[line] == 1) c0_first_id[line] = m_axi_arid;
        end
      end
      if (cl_sd_valid != 0 && c0_sd_first == 0) c0_sd_first = cycle_now;
      if (m_axi_awvalid && m_axi_awready && m_axi_awatop == ALB_AXI_ATOP_COMPARE) begin
        c0_aw_cycle = cycle_now;
        c0_read_line[m_axi_awid] = '1;
      end
      for (int i = 0; i < ALB_NCLI; i++)
        if (cl_req_valid[i] && cl_req_ready[i]) begin
          c0_accept[i] = cycle_now;
          c0_accepted++;
        end
    end
  end

  // Track the reads and beats of a line from now on
  function automatic void c0_track(longint unsigned addr);
    c0_reads[addr >> 6] = 0;
    c0_beats[addr >> 6].delete();
    c0_first_id.delete(addr >> 6);
  endfunction

  function automatic void c0_hold(longint unsigned addr);
    u_mem.hold_line[addr >> 6] = 1;
    c0_track(addr);
  endfunction

  // One walk of a round: its table indexes, page and PTE slots
  typedef struct {
    int unsigned id;
    int unsigned idx[5];
    longint unsigned va;
    longint unsigned slot[4];
    ctx_t c;
  } c0_walk_t;

  // ---------------------------------------------------------------------------
  // Set-up

  task automatic c0_bring_up(int lat);
    bt_bring_up(lat);
    u_mem.sample_at_ar_pct = knob("SAMPLE", 100);
    watchdog_cycles = 64'(knob("WDOG", 4000));
    c0_hits.delete();
    c0_rounds = 0;
    c0_skipped = 0;
  endtask

  // Fresh Sv48 context whose root pointer is cached, with the level-2 line of its walks chosen
  task automatic c0_context(bit adue, output ctx_t c, output int unsigned id, output int unsigned idx3,
                            output int unsigned line2);
    int unsigned warm[5];
    longint unsigned va;
    id = bt_fresh_id();
    c = nested_ctx(id, ALB_S1_SV48, 0, adue, 0);
    ctxs[id] = c;
    idx3 = brand(512);
    line2 = brand(64);

    // Warm the root pointer through a page in the level-2 line half a table away, which other lines of
    // the round avoid
    for (int l = 0; l < 5; l++) warm[l] = brand(512);
    warm[3] = idx3;
    warm[2] = (((line2 + 32) % 64) << 3) | brand(8);
    va = bt_va(ALB_S1_SV48, warm);
    map_page(c, va, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
    bt_send(0, id, va, "cycle0 warm-up");
    wait_idle("cycle0 warm-up");
  endtask

  // Walk whose level-2 PTE sits in a set position of the context's chosen level-2 line
  function automatic c0_walk_t c0_walk(ctx_t c, int unsigned id, int unsigned idx3, int unsigned line2,
                                       int unsigned pos, bit [7:0] flags);
    c0_walk_t w;
    w.id = id;
    w.c = c;
    for (int l = 0; l < 5; l++) w.idx[l] = brand(512);
    w.idx[3] = idx3;
    w.idx[2] = (line2 << 3) | (pos & 7);
    w.va = bt_va(ALB_S1_SV48, w.idx);
    map_page(c, w.va, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), flags);
    for (int l = 0; l < 4; l++) w.slot[l] = s1_slot(c, w.va, l);
    return w;
  endfunction

  // Position in the line of the PTE that a burst beat carries, for a burst started by another position
  function automatic int unsigned c0_pos(int unsigned first_pos, int unsigned burst_beat, int unsigned half);
    return ((((first_pos >> 1) + burst_beat) % 4) << 1) | (half & 1);
  endfunction

  // Send a walk's request and return its acceptance cycle
  task automatic c0_send(int unsigned client, c0_walk_t w, string what, output longint unsigned accepted);
    c0_accept[client] = 0;
    send(client, w.id, w.va | (brand64() & 64'hFF8), ALB_ACC_READ);
    while (c0_accept[client] == 0) @(posedge clk);
    accepted = c0_accept[client];
  endtask

  // Wait for the held read of a line and stop holding the line, so that a read made again flows
  task automatic c0_wait_held(longint unsigned addr, string what);
    int unsigned waited;
    waited = 0;
    while (u_mem.held_reads(addr >> 6) == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (u_mem.held_reads(addr >> 6) == 0) tb_fail($sformatf("%s: no read of line %h within %0d cycles", what, addr & ~64'h3F, waited));
    u_mem.hold_line.delete(addr >> 6);
  endtask

  // Give the held read of a line its beats, burst beat j at a cycle and the others around it
  function automatic longint unsigned c0_release(longint unsigned addr, int unsigned j, longint unsigned at,
                                                 int unsigned stride = 1, int error_beat = -1);
    longint unsigned times[4];
    longint unsigned first;
    first = at - 64'(j * stride);
    if (first < cycle_now + 2) begin
      first = cycle_now + 2;
      c0_skipped++;
    end
    for (int k = 0; k < 4; k++) times[k] = first + 64'(k * stride);
    if (!u_mem.release_line(addr >> 6, times, error_beat))
      tb_fail($sformatf("cycle0: no held read of line %h to release", addr & ~64'h3F));
    return times[j];
  endfunction

  // Release every held read of the lines, one beat per cycle from the next cycle
  function automatic void c0_release_all(longint unsigned addrs[$]);
    longint unsigned next;
    next = cycle_now + 2;
    foreach (addrs[k])
      while (u_mem.held_reads(addrs[k] >> 6) != 0) begin
        void'(c0_release(addrs[k], 0, next));
        next += 4;
      end
    foreach (addrs[k]) u_mem.hold_line.delete(addrs[k] >> 6);
  endfunction

  // Cycle of burst beat j of a tracked line's last read, or 0
  function automatic longint unsigned c0_beat(longint unsigned addr, int unsigned j);
    if (!c0_beats.exists(addr >> 6) || c0_beats[addr >> 6].size() <= j) return 0;
    return c0_beats[addr >> 6][j];
  endfunction

  function automatic void c0_count(int offset);
    if (!c0_hits.exists(offset)) c0_hits[offset] = 0;
    c0_hits[offset]++;
    c0_rounds++;
  endfunction

  // Report the offsets reached and fail when one of the window's offsets was never reached
  function automatic void c0_report(string what, string unit, int lo, int hi, bit skip_zero = 0);
    foreach (c0_hits[o]) $display("%s: %s %0d in %0d rounds", what, unit, o, c0_hits[o]);
    $display("%s: %0d rounds, %0d moved later than planned, %0d requests accepted, %0d responses", what, c0_rounds,
             c0_skipped, c0_accepted, u_cli.total_answered);
    for (int o = lo; o <= hi; o++)
      if (!c0_hits.exists(o) && !(skip_zero && o == 0)) tb_fail($sformatf("%s: no round reached %s %0d", what, unit, o));
    if (u_cli.total_answered != c0_accepted)
      tb_fail($sformatf("%s: %0d requests accepted and %0d answered", what, c0_accepted, u_cli.total_answered));
  endfunction

  // Every page of the round again, over the image as it stands
  task automatic c0_after(c0_walk_t ws[$], string what);
    foreach (ws[k]) send_now(1 + k % (ALB_NCLI - 1), ws[k].id, ws[k].va | (brand64() & 64'hFF8), ALB_ACC_READ);
    wait_idle(what);
  endtask

  // Cycles from acceptance to the AR of a walk's first table line, which puts its line-buffer request
  // two cycles ahead of that AR
  task automatic c0_calibrate(output int cal);
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    c0_walk_t a;
    longint unsigned t;
    c0_context(0, c, id, idx3, line2);
    a = c0_walk(c, id, idx3, line2, brand(8), PTE_V | PTE_RWX | PTE_AD);
    c0_hold(a.slot[2]);
    c0_send(2, a, "cycle0 calibration", t);
    c0_wait_held(a.slot[2], "cycle0 calibration");
    cal = int'(u_mem.held_ar_cycle[a.slot[2] >> 6] - t) - 2;
    void'(c0_release(a.slot[2], 0, cycle_now + 2));
    wait_idle("cycle0 calibration");
    $display("cycle0: line-buffer request of a walk %0d cycles after its acceptance", cal);
  endtask

  // ---------------------------------------------------------------------------
  // A walk attaching to a filling line around one of its beats

  task automatic t_c0_attach();
    int cal;
    int off;
    int unsigned j;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    int unsigned pos_a;
    c0_walk_t a;
    c0_walk_t b;
    longint unsigned t;
    longint unsigned tb;
    longint unsigned beat;
    c0_bring_up(knob("LAT", 30));
    c0_calibrate(cal);
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -6); off <= knob("HI", 6); off++) begin
        j = knob("BEAT", -1) >= 0 ? knob("BEAT", 0) : brand(4);
        c0_context(0, c, id, idx3, line2);
        pos_a = brand(8);
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        b = c0_walk(c, id, idx3, line2, c0_pos(pos_a, j, j == 0 ? ~pos_a : brand(2)), PTE_V | PTE_RWX | PTE_AD);
        c0_hold(a.slot[2]);
        c0_send(2, a, "c0_attach A", t);
        c0_wait_held(a.slot[2], "c0_attach");
        c0_send(3, b, "c0_attach B", tb);
        beat = c0_release(a.slot[2], j, tb + 64'(cal - off));
        wait_idle($sformatf("c0_attach: B's request %0d cycles from burst beat %0d", off, j));
        c0_count(int'(tb + 64'(cal)) - int'(c0_beat(a.slot[2], j)));
        c0_after('{a, b}, "c0_attach after");
      end
    c0_report("c0_attach", "B's line-buffer request at beat offset", -1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Two walks waiting on one beat, and a third attaching around it

  task automatic t_c0_two_takers();
    int cal;
    int off;
    int unsigned j;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    int unsigned pos_a;
    c0_walk_t a;
    c0_walk_t b;
    c0_walk_t d;
    c0_walk_t e;
    longint unsigned t;
    longint unsigned td;
    c0_bring_up(knob("LAT", 30));
    c0_calibrate(cal);
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -6); off <= knob("HI", 6); off++) begin
        j = 1 + brand(3);
        c0_context(0, c, id, idx3, line2);
        pos_a = brand(8);
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        b = c0_walk(c, id, idx3, line2, c0_pos(pos_a, j, 0), PTE_V | PTE_RWX | PTE_AD);
        d = c0_walk(c, id, idx3, line2, c0_pos(pos_a, j, 1), PTE_V | PTE_RWX | PTE_AD);
        // The third taker of the beat is a walk of the same page as B, which the pending buffer
        // joins, or one of A's beat
        e = c0_walk(c, id, idx3, line2, c0_pos(pos_a, 0, ~pos_a), PTE_V | PTE_RWX | PTE_AD);
        c0_hold(a.slot[2]);
        c0_send(2, a, "c0_two_takers A", t);
        c0_wait_held(a.slot[2], "c0_two_takers");
        c0_send(3, b, "c0_two_takers B", t);
        c0_send(4, d, "c0_two_takers D", t);
        wait_cycles(cal + 4);
        c0_send(5, brand(2) ? e : b, "c0_two_takers third", td);
        void'(c0_release(a.slot[2], j, td + 64'(cal - off)));
        wait_idle($sformatf("c0_two_takers: burst beat %0d with two takers, third request %0d cycles from it", j, off));
        c0_count(int'(td + 64'(cal)) - int'(c0_beat(a.slot[2], j)));
        c0_after('{a, b, d, e}, "c0_two_takers after");
      end
    c0_report("c0_two_takers", "third request at beat offset", -1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // A PTE parked behind the beat's own walk, and a beat of another line in the cycles after

  task automatic t_c0_parked_beat();
    int off;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    ctx_t c2;
    int unsigned id2;
    int unsigned idx3b;
    int unsigned line2b;
    int unsigned pos_a;
    c0_walk_t a;
    c0_walk_t b;
    c0_walk_t d;
    c0_walk_t e;
    longint unsigned t;
    longint unsigned at;
    c0_bring_up(knob("LAT", 30));
    for (int rep = 0; rep < knob("REPS", 3); rep++)
      for (off = knob("LO", -3); off <= knob("HI", 4); off++) begin
        c0_context(0, c, id, idx3, line2);
        c0_context(0, c2, id2, idx3b, line2b);
        pos_a = brand(8);
        // A, B and D take the first beat or the next, E has a line of its own
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        b = c0_walk(c, id, idx3, line2, pos_a ^ 1, PTE_V | PTE_RWX | PTE_AD);
        d = c0_walk(c, id, idx3, line2, c0_pos(pos_a, 1, brand(2)), PTE_V | PTE_RWX | PTE_AD);
        e = c0_walk(c2, id2, idx3b, line2b, brand(8), PTE_V | PTE_RWX | PTE_AD);
        c0_hold(a.slot[2]);
        c0_hold(e.slot[2]);
        c0_send(2, a, "c0_parked_beat A", t);
        c0_wait_held(a.slot[2], "c0_parked_beat");
        c0_send(3, b, "c0_parked_beat B", t);
        c0_send(4, d, "c0_parked_beat D", t);
        c0_send(5, e, "c0_parked_beat E", t);
        c0_wait_held(e.slot[2], "c0_parked_beat E");
        wait_cycles(40);
        at = c0_release(a.slot[2], 0, cycle_now + 8);
        void'(c0_release(e.slot[2], 0, at + 64'(off)));
        wait_idle($sformatf("c0_parked_beat: E's beat %0d cycles after the beat of two takers", off));
        c0_count(int'(c0_beat(e.slot[2], 0)) - int'(c0_beat(a.slot[2], 0)));
        c0_after('{a, b, d, e}, "c0_parked_beat after");
      end
    c0_report("c0_parked_beat", "other line's beat at offset", 1, 2);
  endtask

  // ---------------------------------------------------------------------------
  // An invalidating rewrite of a level-2 PTE, with its AC around the beat that carries it. The lower
  // lines stay held until a request of the same page, accepted after the CR, has joined.

  // New level-1 and leaf tables that map a walk's page to another page
  function automatic longint unsigned c0_new_l1(c0_walk_t w);
    return make_pte(fresh_pointer_table(w.va, 1, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD) >> 12, PTE_V);
  endfunction

  // Raise an invalidating snoop that rewrites one word at its CR, with its AC handshake in a chosen cycle.
  // UNSNOOPED makes the rewrite in that cycle without a snoop, which shows what the checks see of a block
  // that keeps the old line.
  function automatic void c0_snoop_at(longint unsigned addr, longint unsigned data, longint unsigned at);
    if (knob("UNSNOOPED", 0) != 0) begin
      c0_late_addr.push_back(addr & ~64'h7);
      c0_late_data.push_back(data);
      c0_late_at.push_back(at);
      return;
    end
    u_snp.beat_op = u_snp.make_op(addr >> 6, 1);
    u_snp.beat_op.has_write = 1;
    u_snp.beat_op.addr = addr & ~64'h7;
    u_snp.beat_op.data = data;
    u_snp.timed_op.push_back(u_snp.beat_op);
    u_snp.timed_at.push_back(at - 1);
  endfunction

  longint unsigned c0_late_addr[$];
  longint unsigned c0_late_data[$];
  longint unsigned c0_late_at[$];

  always @(negedge clk)
    while (c0_late_at.size() != 0 && c0_late_at[0] <= cycle_now) begin
      mem_write(c0_late_addr.pop_front(), c0_late_data.pop_front());
      void'(c0_late_at.pop_front());
    end

  // Requests of the pages accepted after the snoop's CR, then the lower lines
  task automatic c0_join_after_cr(int unsigned crs, c0_walk_t ws[$], longint unsigned lower[$], string what);
    longint unsigned t;
    if (knob("UNSNOOPED", 0) != 0) while (c0_late_at.size() != 0) @(posedge clk);
    else wait_cr(crs, what);
    foreach (ws[k]) c0_send(8 + k, ws[k], what, t);
    wait_cycles(12);
    c0_release_all(lower);
  endtask

  task automatic t_c0_snoop_poison();
    int off;
    int unsigned j;
    int unsigned takers;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    int unsigned pos_a;
    c0_walk_t a;
    c0_walk_t b;
    c0_walk_t d;
    c0_walk_t victim;
    longint unsigned lower[$];
    longint unsigned t;
    longint unsigned at;
    int unsigned crs;
    int unsigned replays;
    c0_bring_up(knob("LAT", 30));
    replays = 0;
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -6); off <= knob("HI", 6); off++) begin
        j = knob("BEAT", -1) >= 0 ? knob("BEAT", 0) : brand(4);
        takers = knob("TAKERS", 1 + brand(2));
        c0_context(0, c, id, idx3, line2);
        pos_a = brand(8);
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        b = c0_walk(c, id, idx3, line2, j == 0 ? pos_a ^ 1 : c0_pos(pos_a, j, 0), PTE_V | PTE_RWX | PTE_AD);
        d = c0_walk(c, id, idx3, line2, j == 0 ? pos_a ^ 1 : c0_pos(pos_a, j, 1), PTE_V | PTE_RWX | PTE_AD);
        if (j == 0) d = a;
        victim = brand(2) ? b : (j == 0 ? a : d);
        lower = '{a.slot[1], b.slot[1], d.slot[1]};
        c0_hold(a.slot[2]);
        foreach (lower[k]) c0_hold(lower[k]);
        c0_send(2, a, "c0_snoop_poison A", t);
        c0_wait_held(a.slot[2], "c0_snoop_poison");
        c0_send(3, b, "c0_snoop_poison B", t);
        if (takers > 1 && j != 0) c0_send(4, d, "c0_snoop_poison D", t);
        wait_cycles(30);

        // The AC of the rewrite of one taker's level-2 PTE, the beat that carries it off cycles later
        crs = u_snp.cr_count;
        at = cycle_now + 12;
        c0_snoop_at(victim.slot[2], c0_new_l1(victim), at);
        void'(c0_release(a.slot[2], j, at - 64'(off)));
        c0_join_after_cr(crs, '{a, b, d}, lower, "c0_snoop_poison join");
        wait_idle($sformatf("c0_snoop_poison: %0d takers of burst beat %0d, AC %0d cycles from it", takers, j, off));
        agent_idle("c0_snoop_poison");
        if (c0_reads[a.slot[2] >> 6] > 1) replays++;
        c0_count(int'(u_snp.last_ac_cycle) - int'(c0_beat(a.slot[2], j)));
        c0_after('{a, b, d}, "c0_snoop_poison after");
      end
    $display("c0_snoop_poison: %0d rounds read the level-2 line again", replays);
    if (replays == 0) tb_fail("c0_snoop_poison: no round read the poisoned line again");
    c0_report("c0_snoop_poison", "AC at beat offset", -1, 1);
    agent_report("c0_snoop_poison");
  endtask

  // ---------------------------------------------------------------------------
  // A restart of the walk granted by a beat. KIND 0 rewrites the root PTE of its region through a snoop,
  // which replays every walk that used that pointer. KIND 1 points the context at a new root and sends
  // INVAL of the context and SYNC, with the fetch of the INVAL's ring line timed against the beat.

  task automatic t_c0_restart();
    int off;
    int unsigned j;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    int unsigned pos_a;
    c0_walk_t a;
    c0_walk_t b;
    c0_walk_t granted;
    longint unsigned lower[$];
    longint unsigned t;
    longint unsigned at;
    longint unsigned l2_table;
    longint unsigned word;
    int unsigned crs;
    bit inval;
    int exec;
    c0_bring_up(knob("LAT", 30));
    inval = knob("KIND", 0) == 1;
    exec = -1000;
    if (inval) begin
      for (int i = 0; i < ALB_NCLI; i++) begin
        u_cli.sd_delay_min[i] = knob("SDMIN", 0);
        u_cli.sd_delay_max[i] = knob("SDMAX", 4);
      end
      cmdq_setup(4);
      u_cli.quiet = knob("QUIET", 1) != 0;
    end
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -6); off <= knob("HI", 6); off++) begin
        j = knob("BEAT", -1) >= 0 ? knob("BEAT", 0) : brand(4);
        c0_context(0, c, id, idx3, line2);
        pos_a = brand(8);
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        b = c0_walk(c, id, idx3, line2, j == 0 ? pos_a ^ 1 : c0_pos(pos_a, j, brand(2)), PTE_V | PTE_RWX | PTE_AD);
        granted = j == 0 ? a : b;
        if (inval) begin
          c0_inval_round(c, a, b, granted, j, off, exec);
          continue;
        end

        // New level-2 table for the region, with the granted walk's page mapped elsewhere
        l2_table = alloc_pages(1, 1);
        mem_write(l2_table + 8 * 64'(granted.idx[2]), c0_new_l1(granted));
        word = make_pte(l2_table >> 12, PTE_V);
        lower = '{a.slot[1], b.slot[1]};
        c0_hold(a.slot[2]);
        foreach (lower[k]) c0_hold(lower[k]);
        c0_send(2, a, "c0_restart A", t);
        c0_wait_held(a.slot[2], "c0_restart");
        if (j != 0) c0_send(3, b, "c0_restart B", t);
        wait_cycles(30);

        // The root line's rewrite replays every walk that used its pointer
        crs = u_snp.cr_count;
        at = cycle_now + 12;
        c0_snoop_at(a.slot[3], word, at);
        void'(c0_release(a.slot[2], j, at - 64'(off)));
        c0_join_after_cr(crs, '{a, b}, lower, "c0_restart join");
        wait_idle($sformatf("c0_restart: granted walk at burst beat %0d, AC %0d cycles from its beat", j, off));
        agent_idle("c0_restart");
        c0_count(int'(u_snp.last_ac_cycle) - int'(c0_beat(a.slot[2], j)));
        c0_after('{a, b}, "c0_restart after");
      end
    if (inval) c0_report("c0_restart", "INVAL's shootdown at the granted beat's offset", -1, 1);
    else c0_report("c0_restart", "AC at the granted beat's offset", -1, 1);
    agent_report("c0_restart");
  endtask

  // One INVAL round of c0_restart. The context is pointed at a new root that maps only the granted
  // walk's page, elsewhere, before the INVAL is fetched.
  task automatic c0_inval_round(ctx_t c, c0_walk_t a, c0_walk_t b, c0_walk_t granted, int unsigned j, int off,
                                inout int exec);
    ctx_t alt;
    longint unsigned ring_line;
    longint unsigned lower[$];
    longint unsigned t;
    longint unsigned last;
    alt = c;
    alt.s1root = alloc_root(0, 0);
    map_page(alt, granted.va, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
    lower = '{a.slot[1], b.slot[1]};
    c0_hold(a.slot[2]);
    foreach (lower[k]) c0_hold(lower[k]);
    c0_send(2, a, "c0_restart A", t);
    c0_wait_held(a.slot[2], "c0_restart");
    if (j != 0) c0_send(3, b, "c0_restart B", t);
    wait_cycles(30);

    // New root, then INVAL and SYNC with the INVAL's ring line held
    write_ctx(a.id, alt);
    ctxs[a.id] = alt;
    ring_line = ring_base + 16 * 64'(ring_tail_sw);
    c0_hold(ring_line);
    cmd_inval(ALB_SCOPE_CTX, a.id, alt.asid, 0, 0);
    cmd_sync(1, 0);
    cmd_publish();
    c0_wait_held(ring_line, "c0_restart INVAL fetch");

    // The ring line's beats first, to learn when its INVAL reaches the clients
    c0_sd_first = 0;
    if (exec == -1000) begin
      last = c0_release(ring_line, 3, cycle_now + 6);
      while (c0_sd_first == 0) @(posedge clk);
      exec = int'(c0_sd_first - last);
      $display("c0_restart: shootdown %0d cycles after the last beat of the INVAL's ring line", exec);
      void'(c0_release(a.slot[2], j, cycle_now + 4));
    end else begin
      last = c0_release(ring_line, 3, cycle_now + 8);
      void'(c0_release(a.slot[2], j, last + 64'(exec - off)));
      while (c0_sd_first == 0) @(posedge clk);
    end
    wait_cycles(4);
    c0_send(8, granted, "c0_restart join", t);
    c0_send(9, j == 0 ? b : a, "c0_restart join", t);
    wait_cycles(12);
    c0_release_all(lower);
    cmd_wait("c0_restart INVAL and SYNC");
    wait_idle($sformatf("c0_restart: INVAL, granted walk at burst beat %0d, shootdown %0d cycles from its beat", j, off));
    c0_count(int'(c0_sd_first) - int'(c0_beat(a.slot[2], j)));
    c0_after('{a, b}, "c0_restart after");
  endtask

  // ---------------------------------------------------------------------------
  // An AtomicCompare of one leaf poisoning its line while the line fills for other walks

  task automatic t_c0_amo_poison();
    int off;
    int unsigned j;
    ctx_t c;
    int unsigned id;
    int unsigned idx[5];
    int unsigned line0;
    int unsigned pos_x;
    int unsigned pos_y;
    longint unsigned va_x;
    longint unsigned va_y;
    longint unsigned va_z;
    longint unsigned va_w;
    longint unsigned leaf_x;
    longint unsigned t;
    longint unsigned ta;
    longint unsigned times[4];
    int unsigned waited;
    int unsigned amos;
    int unsigned mismatches;
    c0_bring_up(knob("LAT", 30));
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -6); off <= knob("HI", 6); off++) begin
        j = knob("BEAT", -1) >= 0 ? knob("BEAT", 1) : 1 + brand(3);
        id = bt_fresh_id();
        c = nested_ctx(id, ALB_S1_SV39, 0, 1, 0);
        ctxs[id] = c;

        // X has A clear, Y and Z wait on one later beat of the same leaf line
        for (int l = 0; l < 5; l++) idx[l] = brand(512);
        line0 = brand(64);
        pos_x = brand(8);
        pos_y = c0_pos(pos_x, j, 0);
        idx[0] = (line0 << 3) | pos_x;
        va_x = bt_va(ALB_S1_SV39, idx);
        idx[0] = (line0 << 3) | pos_y;
        va_y = bt_va(ALB_S1_SV39, idx);
        idx[0] = (line0 << 3) | (pos_y ^ 1);
        va_z = bt_va(ALB_S1_SV39, idx);
        idx[0] = bt_other_line((line0 << 3) | pos_x, brand(62));
        va_w = bt_va(ALB_S1_SV39, idx);
        map_page(c, va_x, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX);
        map_page(c, va_y, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
        map_page(c, va_z, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
        map_page(c, va_w, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
        leaf_x = s1_slot(c, va_x, 0);
        bt_send(0, id, va_w, "c0_amo_poison warm-up");
        wait_idle("c0_amo_poison warm-up");

        // X's first beat now, the later beats held, and X's AtomicCompare held at AW
        c0_hold(leaf_x);
        u_mem.aw_hold = 1;
        c0_accept[2] = 0;
        send(2, id, va_x, ALB_ACC_READ);
        c0_wait_held(leaf_x, "c0_amo_poison");
        send(3, id, va_y, ALB_ACC_READ);
        if (brand(2)) send(4, id, va_z, ALB_ACC_READ);
        wait_cycles(30);
        times = '{cycle_now + 2, 64'hFFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF};
        if (!u_mem.release_line(leaf_x >> 6, times)) tb_fail("c0_amo_poison: no held read of X's line");
        waited = 0;
        while (!(m_axi_awvalid && m_axi_awatop == ALB_AXI_ATOP_COMPARE) && waited < 300) begin
          @(posedge clk);
          waited++;
        end
        if (!(m_axi_awvalid && m_axi_awatop == ALB_AXI_ATOP_COMPARE))
          tb_fail("c0_amo_poison: no AtomicCompare offered while its line was filling");

        // AW handshake at ta, the beat of Y off cycles after the AtomicCompare's invalidation
        ta = cycle_now + 14;
        for (int k = 1; k < 4; k++) times[k] = ta + 1 + 64'(off) + 64'(k) - 64'(j);
        u_mem.retime_line(leaf_x >> 6, times);
        while (cycle_now < ta - 2) @(posedge clk);
        u_mem.aw_hold = 0;
        wait_idle($sformatf("c0_amo_poison: Y at burst beat %0d, %0d cycles after the AtomicCompare", j, off));
        c0_count(int'(c0_beat(leaf_x, j)) - int'(c0_aw_cycle) - 1);

        // A write of X compares against the line as the block now holds it
        mismatches = u_mem.amo_mismatches;
        amos = u_mem.amos_seen;
        send_now(5, id, va_x, ALB_ACC_WRITE);
        send_now(6, id, va_y, ALB_ACC_READ);
        wait_idle("c0_amo_poison after");
        if (u_mem.amo_mismatches != mismatches)
          tb_fail($sformatf("c0_amo_poison: X's write compared against a stale PTE (%0d cycles from the beat)", off));
        if ((mem_read(leaf_x) & 64'hC0) != 64'hC0)
          tb_fail($sformatf("c0_amo_poison: X's PTE %h after a write, A and D expected", mem_read(leaf_x)));
      end
    u_mem.aw_hold = 0;
    $display("c0_amo_poison: %0d AtomicCompares, %0d failed their compare", u_mem.amos_seen, u_mem.amo_mismatches);
    if (u_mem.amos_seen < 2 * c0_rounds) tb_fail("c0_amo_poison: a round made no AtomicCompare");
    c0_report("c0_amo_poison", "beat after the AtomicCompare's invalidation at offset", -1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // A read whose beats carry an error from one beat on, with a walk attaching around it

  task automatic t_c0_error_beat();
    int cal;
    int off;
    int unsigned e;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    int unsigned pos_a;
    c0_walk_t a;
    c0_walk_t b;
    c0_walk_t d;
    longint unsigned t;
    longint unsigned td;
    c0_bring_up(knob("LAT", 30));
    u_mem.err_junk = 1;
    c0_calibrate(cal);
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -4); off <= knob("HI", 4); off++) begin
        e = knob("BEAT", -1) >= 0 ? knob("BEAT", 0) : brand(4);
        c0_context(0, c, id, idx3, line2);
        pos_a = brand(8);
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        b = c0_walk(c, id, idx3, line2, c0_pos(pos_a, e, brand(2)), PTE_V | PTE_RWX | PTE_AD);
        d = c0_walk(c, id, idx3, line2, c0_pos(pos_a, brand(4), brand(2)), PTE_V | PTE_RWX | PTE_AD);
        c0_hold(a.slot[2]);
        c0_send(2, a, "c0_error_beat A", t);
        c0_wait_held(a.slot[2], "c0_error_beat");
        c0_send(3, b, "c0_error_beat B", t);
        wait_cycles(cal + 4);
        c0_send(4, d, "c0_error_beat D", td);
        void'(c0_release(a.slot[2], e, td + 64'(cal - off), 1, int'(e)));
        wait_idle($sformatf("c0_error_beat: error from burst beat %0d, D's request %0d cycles from it", e, off));
        c0_count(int'(td + 64'(cal)) - int'(c0_beat(a.slot[2], e)));
        c0_after('{a, b, d}, "c0_error_beat after");
      end
    u_mem.err_junk = 0;
    $display("c0_error_beat: %0d error beats sent", u_mem.read_errors_sent);
    if (u_mem.read_errors_sent < c0_rounds) tb_fail("c0_error_beat: a round sent no error beat");
    c0_report("c0_error_beat", "D's request at the error beat's offset", -1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Beats of two level-2 lines interleaved beat by beat. SHARE points both walks' level-2 PTEs at one
  // level-1 table and puts their level-1 PTEs in one line, which they then probe a cycle apart.
  // Otherwise a later rewrite of one walk's PTE must replay that walk from its record slot.

  task automatic t_c0_interleave();
    int phase;
    bit share;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    int unsigned line2b;
    int unsigned pos_a;
    int unsigned pos_e;
    c0_walk_t a;
    c0_walk_t e;
    c0_walk_t victim;
    longint unsigned lower[$];
    longint unsigned t;
    longint unsigned at;
    longint unsigned a_l1;
    int unsigned crs;
    int unsigned double_reads;
    c0_bring_up(knob("LAT", 30));
    share = knob("SHARE", 0) != 0;
    double_reads = 0;
    for (int rep = 0; rep < knob("REPS", 3); rep++)
      for (phase = knob("LO", -3); phase <= knob("HI", 3); phase++) begin
        c0_context(0, c, id, idx3, line2);
        line2b = (line2 + 1 + brand(30)) % 64;
        pos_a = brand(8);
        pos_e = brand(8);
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        if (share) begin
          // E's level-2 PTE points at A's level-1 table, and its level-1 PTE sits in A's line
          e.id = id;
          e.c = c;
          e.idx = a.idx;
          e.idx[2] = (line2b << 3) | pos_e;
          e.idx[1] = (a.idx[1] & ~7) | ((a.idx[1] + 1 + brand(7)) & 7);
          e.idx[0] = brand(512);
          e.va = bt_va(ALB_S1_SV48, e.idx);
          mem_write(s1_slot(c, e.va, 2), mem_read(a.slot[2]));
          map_page(c, e.va, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
          for (int l = 0; l < 4; l++) e.slot[l] = s1_slot(c, e.va, l);
        end else begin
          e = c0_walk(c, id, idx3, line2b, pos_e, PTE_V | PTE_RWX | PTE_AD);
        end
        a_l1 = a.slot[1];
        lower = share ? '{a.slot[1]} : '{a.slot[1], e.slot[1]};
        c0_hold(a.slot[2]);
        c0_hold(e.slot[2]);
        foreach (lower[k]) c0_hold(lower[k]);
        c0_send(2, a, "c0_interleave A", t);
        c0_send(3, e, "c0_interleave E", t);
        c0_wait_held(a.slot[2], "c0_interleave A");
        c0_wait_held(e.slot[2], "c0_interleave E");

        // A's beats every other cycle, E's beats phase cycles after A's
        at = cycle_now + 8;
        void'(c0_release(a.slot[2], 0, at, 2));
        void'(c0_release(e.slot[2], 0, at + 64'(phase), 2));
        wait_cycles(20);
        if (share) begin
          if (c0_reads[a_l1 >> 6] > 1) double_reads++;
          if (c0_reads[a_l1 >> 6] > 1)
            tb_fail($sformatf("c0_interleave: level-1 line %h read %0d times by two walks a cycle apart", a_l1 & ~64'h3F,
                              c0_reads[a_l1 >> 6]));
          c0_release_all(lower);
        end else begin
          // Rewrite one walk's level-2 PTE after both took their beats
          victim = brand(2) ? a : e;
          crs = u_snp.cr_count;
          c0_snoop_at(victim.slot[2], c0_new_l1(victim), cycle_now + 2);
          c0_join_after_cr(crs, '{a, e}, lower, "c0_interleave join");
        end
        wait_idle($sformatf("c0_interleave: second line's beats %0d cycles after the first's", phase));
        agent_idle("c0_interleave");
        c0_count(int'(c0_beat(e.slot[2], 0)) - int'(c0_beat(a.slot[2], 0)));
        c0_after('{a, e}, "c0_interleave after");
      end
    c0_report("c0_interleave", "second line's beats at offset", -1, 1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // A walk whose line-buffer request is picked a cycle ahead, preempted by the check stage's request
  // of a beat's walk for the same absent level-1 line

  task automatic t_c0_preempt();
    int cal;
    int off;
    ctx_t c;
    int unsigned id;
    int unsigned idx3;
    int unsigned line2;
    int unsigned pos_a;
    c0_walk_t a;
    c0_walk_t f;
    int unsigned warm[5];
    longint unsigned va;
    longint unsigned t;
    longint unsigned tf;
    longint unsigned a_l1;
    longint unsigned beat;
    c0_bring_up(knob("LAT", 30));
    cal = -1000;
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -5); off <= knob("HI", 5); off++) begin
        c0_context(0, c, id, idx3, line2);
        pos_a = brand(8);
        a = c0_walk(c, id, idx3, line2, pos_a, PTE_V | PTE_RWX | PTE_AD);
        a_l1 = a.slot[1];

        // F's region shares A's level-1 table, and its pointer is cached through a page in another line
        f.id = id;
        f.c = c;
        f.idx = a.idx;
        f.idx[2] = (((line2 + 1 + brand(30)) % 64) << 3) | brand(8);
        f.idx[1] = (a.idx[1] & ~7) | ((a.idx[1] + 1 + brand(7)) & 7);
        f.idx[0] = brand(512);
        f.va = bt_va(ALB_S1_SV48, f.idx);
        mem_write(s1_slot(c, f.va, 2), mem_read(a.slot[2]));
        map_page(c, f.va, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
        for (int l = 0; l < 4; l++) f.slot[l] = s1_slot(c, f.va, l);
        warm = f.idx;
        warm[1] = bt_other_line(f.idx[1], brand(62));
        va = bt_va(ALB_S1_SV48, warm);
        map_page(c, va, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
        bt_send(0, id, va, "c0_preempt warm-up");
        wait_idle("c0_preempt warm-up");

        // Cycles from F's acceptance to its request, measured once on a walk of F's kind
        if (cal == -1000) begin
          c0_track(f.slot[1]);
          c0_hold(f.slot[1]);
          c0_send(2, f, "c0_preempt calibration", t);
          c0_wait_held(f.slot[1], "c0_preempt calibration");
          cal = int'(u_mem.held_ar_cycle[f.slot[1] >> 6] - t) - 2;
          void'(c0_release(f.slot[1], 0, cycle_now + 2));
          wait_idle("c0_preempt calibration");
          $display("c0_preempt: request of a walk that hits at level 2 %0d cycles after its acceptance", cal);
          continue;
        end
        c0_hold(a.slot[2]);
        c0_track(a_l1);
        c0_send(2, a, "c0_preempt A", t);
        c0_wait_held(a.slot[2], "c0_preempt");
        c0_send(3, f, "c0_preempt F", tf);

        // A's check stage requests the level-1 line in the cycle after its beat
        beat = c0_release(a.slot[2], 0, tf + 64'(cal - 1 - off));
        wait_idle($sformatf("c0_preempt: F's request %0d cycles from A's check", off));
        c0_count(int'(tf + 64'(cal)) - int'(c0_beat(a.slot[2], 0)) - 1);
        if (c0_reads[a_l1 >> 6] > 1)
          tb_fail($sformatf("c0_preempt: level-1 line %h read %0d times, %0d cycles apart", a_l1 & ~64'h3F,
                            c0_reads[a_l1 >> 6], off));
        c0_after('{a, f}, "c0_preempt after");
      end
    c0_report("c0_preempt", "F's request at the check stage's offset", -1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // A bucket request attaching to its filling bucket line around the line's last beat

  task automatic t_c0_bucket_last();
    int cal;
    int off;
    ctx_t c;
    int unsigned id;
    longint unsigned overflow;
    longint unsigned index;
    longint unsigned va_a;
    longint unsigned va_b;
    longint unsigned va_w;
    longint unsigned bucket;
    longint unsigned t;
    longint unsigned tb;
    c0_bring_up(knob("LAT", 30));
    cal = -1000;
    for (int rep = 0; rep < knob("REPS", 2); rep++)
      for (off = knob("LO", -6); off <= knob("HI", 6); off++) begin
        id = bt_fresh_id();
        c = new_hashed_ctx(id, 4, 8, 1, 15'd0, 0, 0);
        ctxs[id] = c;
        overflow = 64'(1 << 4);
        va_a = brand64() & 64'h0000_7FFF_FFFF_F000;
        index = hash_index(va_a, ALB_SIZE_4K, id, 4);
        do va_b = brand64() & 64'h0000_7FFF_FFFF_F000; while (hash_index(va_b, ALB_SIZE_4K, id, 4) != index);
        do va_w = brand64() & 64'h0000_7FFF_FFFF_F000; while (hash_index(va_w, ALB_SIZE_4K, id, 4) == index);
        hash_insert(c, id, va_a, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD, overflow);
        hash_insert(c, id, va_b, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD, overflow);
        hash_insert(c, id, va_w, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD, overflow);
        bucket = bucket_addr(c, index);
        bt_send(0, id, va_w, "c0_bucket_last warm-up");
        wait_idle("c0_bucket_last warm-up");
        c0_hold(bucket);
        c0_accept[2] = 0;
        bt_send(2, id, va_a, "c0_bucket_last A");
        while (c0_accept[2] == 0) @(posedge clk);
        t = c0_accept[2];
        c0_wait_held(bucket, "c0_bucket_last");
        if (cal == -1000) begin
          cal = int'(u_mem.held_ar_cycle[bucket >> 6] - t) - 2;
          $display("c0_bucket_last: bucket request %0d cycles after acceptance", cal);
        end
        c0_accept[3] = 0;
        bt_send(3, id, va_b, "c0_bucket_last B");
        while (c0_accept[3] == 0) @(posedge clk);
        tb = c0_accept[3];
        void'(c0_release(bucket, 3, tb + 64'(cal - off)));
        wait_idle($sformatf("c0_bucket_last: B's bucket request %0d cycles from the last beat", off));
        c0_count(int'(tb + 64'(cal)) - int'(c0_beat(bucket, 3)));
        bt_send(4, id, va_a, "c0_bucket_last after");
        bt_send(5, id, va_b, "c0_bucket_last after");
        wait_idle("c0_bucket_last after");
      end
    c0_report("c0_bucket_last", "B's bucket request at the last beat's offset", -1, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Many walks with beats of many IDs back to back, the IDs of finished reads taken again at once

  task automatic t_c0_port_path();
    t_beat_busy_issue();
    if (u_mem.interleave == 0) tb_fail("c0_port_path: the memory must interleave for this test");
    if (u_cli.total_answered != c0_accepted)
      tb_fail($sformatf("c0_port_path: %0d requests accepted and %0d answered", c0_accepted, u_cli.total_answered));
  endtask

  initial begin : run_c0
    wait (test_go);
    if (test_name.substr(0, 2) == "c0_") begin
      test_found = 1'b1;
      case (test_name)
        "c0_attach": t_c0_attach();
        "c0_two_takers": t_c0_two_takers();
        "c0_parked_beat": t_c0_parked_beat();
        "c0_snoop_poison": t_c0_snoop_poison();
        "c0_restart": t_c0_restart();
        "c0_amo_poison": t_c0_amo_poison();
        "c0_error_beat": t_c0_error_beat();
        "c0_interleave": t_c0_interleave();
        "c0_preempt": t_c0_preempt();
        "c0_bucket_last": t_c0_bucket_last();
        "c0_port_path": t_c0_port_path();
        default: tb_fail($sformatf("unknown test %s", test_name));
      endcase
      test_done = 1'b1;
    end
  end
