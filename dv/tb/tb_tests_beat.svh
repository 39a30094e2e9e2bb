// Table-read loop tests

  // Reads by ID, and the beats of one watched line
  localparam int BT_IDS = 1 << ALB_AXI_ID_W;
  longint unsigned bt_read_line[BT_IDS];
  int unsigned bt_read_beat[BT_IDS];
  bit bt_read_table[BT_IDS];
  bit bt_watching;
  longint unsigned bt_watch_line;
  longint unsigned bt_watch_first;
  longint unsigned bt_watch_last;
  int unsigned bt_watch_reads;
  longint unsigned bt_accept[ALB_NCLI];

  // Coincidences of table first beats with other reads, counted while armed
  bit bt_counting;
  longint unsigned bt_first_beats;
  longint unsigned bt_first_with_ar;
  longint unsigned bt_first_after_last;
  longint unsigned bt_first_with_response;
  longint unsigned bt_prev_last;
  int unsigned bt_max_reads;
  int unsigned bt_reads_open;

  int unsigned bt_next_ctx;
  longint unsigned bt_host_next = 64'h0000_1000_0000_0000;

  always @(posedge clk) begin
    bit first_now;
    bit rsp_now;
    bit bt_last_now;
    first_now = 0;
    bt_last_now = 0;
    rsp_now = (cl_rsp_valid != 0);
    if (m_axi_rvalid && m_axi_rready) begin
      if (bt_read_beat[m_axi_rid] == 0 && bt_read_table[m_axi_rid]) first_now = 1;
      if (bt_watching && bt_read_line[m_axi_rid] == bt_watch_line && bt_watch_last == 0) begin
        if (bt_read_beat[m_axi_rid] == 0) bt_watch_first = cycle_now;
        if (m_axi_rlast) bt_watch_last = cycle_now;
      end
      bt_read_beat[m_axi_rid]++;
      if (m_axi_rlast && bt_reads_open != 0) bt_reads_open--;
      if (m_axi_rlast && bt_read_table[m_axi_rid]) bt_last_now = 1;
    end
    if (bt_counting && first_now) begin
      bt_first_beats++;
      if (m_axi_arvalid && m_axi_arready) bt_first_with_ar++;
      if (bt_prev_last + 1 == cycle_now) bt_first_after_last++;
      if (rsp_now) bt_first_with_response++;
    end
    if (bt_last_now) bt_prev_last = cycle_now;
    if (m_axi_arvalid && m_axi_arready) begin
      bt_read_line[m_axi_arid] = 64'(m_axi_araddr) >> 6;
      bt_read_beat[m_axi_arid] = 0;
      bt_read_table[m_axi_arid] = m_axi_arburst == ALB_AXI_BURST_WRAP;
      bt_reads_open++;
      if (bt_reads_open > bt_max_reads) bt_max_reads = bt_reads_open;
      if (bt_watching && (64'(m_axi_araddr) >> 6) == bt_watch_line) bt_watch_reads++;
    end
    for (int i = 0; i < ALB_NCLI; i++) if (cl_req_valid[i] && cl_req_ready[i]) bt_accept[i] = cycle_now;
  end

  // Watch the reads of one line from now on, with the beats of its first read
  function automatic void bt_watch(longint unsigned addr);
    bt_watch_line = addr >> 6;
    bt_watch_first = 0;
    bt_watch_last = 0;
    bt_watch_reads = 0;
    bt_watching = 1;
  endfunction

  // Memory, agent and registers, with room for one fresh context per case
  task automatic bt_bring_up(int lat);
    coh_bring_up(lat, 0, 0, 0, 0);
    u_snp.snoop_always = 1;
    apb_write(ALB_REG_CTX_NUM, 4096);
    bt_next_ctx = 0;
  endtask

  function automatic int unsigned bt_fresh_id();
    bt_next_ctx++;
    return bt_next_ctx - 1;
  endfunction

  // Host region of its own, aligned to a size
  function automatic longint unsigned bt_host_region(int unsigned size);
    longint unsigned align;
    longint unsigned base;
    align = 64'h1 << shift_of(size);
    base = (bt_host_next + align - 1) / align * align;
    bt_host_next = base + align;
    return base;
  endfunction

  // VA of a first-stage mode from its table indexes, canonical
  function automatic longint unsigned bt_va(int unsigned s1mode, int unsigned idx[5]);
    longint unsigned va;
    va = 0;
    for (int l = 0; l <= top_level(s1mode); l++) va |= 64'(idx[l] & 9'h1FF) << (12 + 9 * l);
    return canon(va, s1mode);
  endfunction

  // Level index moved to another line of its table, keeping its half of the beat
  function automatic int unsigned bt_other_line(int unsigned idx, int unsigned step);
    return (idx & 7) | ((((idx >> 3) + 1 + step) % 64) << 3);
  endfunction

  // Send one request whose result the model gives now, after checking that it is a translation
  function automatic void bt_send(int unsigned client, int unsigned id, longint unsigned va, string what);
    int unsigned fault;
    longint unsigned ppn;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    void'(alb_model_expect(id, va, ALB_ACC_READ, cycle_now, fault, ppn, size, span, perm));
    if (fault != 0)
      tb_fail($sformatf("%s: the model faults context %0d va %h with code %0d, the test built a mapping (%s)", what, id,
                        va, fault, alb_model_last_error()));
    send_expect(client, id, va, ALB_ACC_READ, fault, ppn);
  endfunction

  // Guest data page of a size in a fresh slot of the context
  function automatic longint unsigned bt_guest_page(int unsigned id, int unsigned size);
    longint unsigned gpa;
    gpa = alloc_gpa(id, ALB_SIZE_1G, 0);
    gpa |= brand64() & 64'h3FFF_FFFF & ~((64'h1 << shift_of(size)) - 1);
    return gpa >> 12;
  endfunction

  // ---------------------------------------------------------------------------
  // The PTE a walk needs in either half of its first beat, at every level, with the next line warm or cold

  task automatic bt_halves_case(int unsigned s1mode, int unsigned s2mode, int unsigned level, int unsigned half,
                                bit warm, output bit warmed);
    ctx_t c;
    int unsigned id;
    int unsigned idx[5];
    int unsigned leaf_level;
    int unsigned size;
    int unsigned top;
    longint unsigned va;
    longint unsigned ppn;
    longint unsigned slot;
    longint unsigned sibling_va;
    bit [7:0] flags;
    id = bt_fresh_id();
    c = nested_ctx(id, s1mode, s2mode, 0, 0);
    top = top_level(s1mode);
    for (int l = 0; l < 5; l++) idx[l] = brand(512);
    idx[level] = (idx[level] & ~1) | half;

    // Leaf at or below the level, a superpage leaf now and then
    leaf_level = level > 2 ? brand(3) : brand(level + 1);
    if (brand(2) == 0 || (warm && level != 0 && leaf_level == level)) leaf_level = 0;
    size = leaf_level == 2 ? ALB_SIZE_1G : leaf_level == 1 ? ALB_SIZE_2M : ALB_SIZE_4K;
    if (size == ALB_SIZE_4K && s2mode == 0 && brand(4) == 0) size = ALB_SIZE_64K;
    va = bt_va(s1mode, idx) & ~((64'h1 << shift_of(size)) - 1);
    ppn = s2mode == 0 ? rand_ppn(size) : bt_guest_page(id, size);
    flags = PTE_V | PTE_RWX | PTE_AD | (brand(2) ? PTE_G : 8'h0);
    map_page(c, va, size, ppn, flags);

    // Warm the next table's line through a sibling pointer in another line of the same table
    warmed = 0;
    if (warm && level > leaf_level) begin
      slot = s1_slot(c, va, int'(level));
      idx[level] = bt_other_line(idx[level], brand(62));
      sibling_va = bt_va(s1mode, idx) & ~((64'h1 << shift_of(size)) - 1);
      mem_write(slot - 8 * 64'(table_index(va, int'(level), int'(top), 0)) + 8 * 64'(idx[level]), mem_read(slot));
      bt_send(rr_client(), id, sibling_va | (brand64() & 64'hFF8), "beat_pte_halves sibling");
      wait_idle("beat_pte_halves sibling");
      warmed = 1;
    end
    bt_send(rr_client(), id, va | (brand64() & ((64'h1 << shift_of(size)) - 1) & ~64'h7), "beat_pte_halves");
    wait_idle($sformatf("beat_pte_halves: mode %0d over %0d, level %0d %s half, leaf level %0d, next line %s", s1mode,
                        s2mode, level, half ? "upper" : "lower", leaf_level, warmed ? "warm" : "cold"));
  endtask

  task automatic t_beat_pte_halves();
    int unsigned s2modes[$];
    int unsigned cases;
    int unsigned warm_cases;
    bit warmed;
    int unsigned sel;
    bt_bring_up(knob("LAT", 30));
    sel = knob("S2SET", int'(seed % 3));
    case (sel)
      0: s2modes = '{0, ALB_S2_SV39X4};
      1: s2modes = '{0, ALB_S2_SV48X4};
      default: s2modes = '{ALB_S2_SV57X4, ALB_S2_SV39X4};
    endcase
    cases = 0;
    warm_cases = 0;
    foreach (s2modes[m])
      for (int unsigned s1mode = ALB_S1_SV39; s1mode <= ALB_S1_SV57; s1mode++)
        for (int unsigned level = 0; level <= top_level(s1mode); level++)
          for (int unsigned half = 0; half < 2; half++)
            for (int unsigned warm = 0; warm < 2; warm++) begin
              bt_halves_case(s1mode, s2modes[m], level, half, warm, warmed);
              cases++;
              if (warmed) warm_cases++;
            end
    $display("beat_pte_halves: %0d cases, %0d with the next table's line warmed by a sibling", cases, warm_cases);
    if (warm_cases == 0) tb_fail("beat_pte_halves: no case warmed the next table's line");
  endtask

  // ---------------------------------------------------------------------------
  // Many cold walks in flight, with first beats arriving in the cycles of other walks' reads

  task automatic t_beat_busy_issue();
    int unsigned ids[$];
    int unsigned id;
    int unsigned count;
    int unsigned sent;
    int unsigned idx[5];
    longint unsigned va;
    longint unsigned ppn;
    ctx_t c;
    int unsigned modes[6][2];
    req_t r;
    int unsigned k;
    int unsigned shown;
    mem_setup(40, 1, 1, 0);
    u_mem.r_gap_pct = knob("RGAP", 10);
    bt_bring_up(u_mem.latency);
    modes = '{'{ALB_S1_SV39, 0}, '{ALB_S1_SV48, 0}, '{ALB_S1_SV57, 0}, '{ALB_S1_SV48, ALB_S2_SV48X4},
              '{ALB_S1_SV39, ALB_S2_SV39X4}, '{ALB_S1_SV57, ALB_S2_SV57X4}};
    pool_ctx.delete();
    pool_va.delete();
    pool_size.delete();

    // Pages in regions of their own, neighbours in one line now and then
    for (int m = 0; m < 6; m++) begin
      id = bt_fresh_id();
      c = nested_ctx(id, modes[m][0], modes[m][1], 0, 0);
      ctxs[id] = c;
      for (int p = 0; p < knob("PAGES", 60); p++) begin
        for (int l = 0; l < 5; l++) idx[l] = brand(512);
        va = bt_va(modes[m][0], idx);
        for (int n = 0; n < 1 + (brand(3) == 0 ? brand(4) : 0); n++) begin
          ppn = modes[m][1] == 0 ? rand_ppn(ALB_SIZE_4K) : bt_guest_page(id, ALB_SIZE_4K);
          map_page(c, va + 64'(n) * 4096, ALB_SIZE_4K, ppn, PTE_V | PTE_RWX | PTE_AD);
          pool_ctx.push_back(id);
          pool_va.push_back(va + 64'(n) * 4096);
          pool_size.push_back(ALB_SIZE_4K);
        end
      end
    end

    // Requests from every client, each queue kept short so that the walks stay many
    count = knob("N", 1500);
    sent = 0;
    shown = 0;
    bt_counting = 1;
    bt_max_reads = 0;
    while (sent < count) begin
      for (int i = 0; i < ALB_NCLI && sent < count; i++)
        if (u_cli.queue[i].size() < 2) begin
          k = brand(pool_va.size());
          r = '{default: 0};
          r.ctxid = 16'(pool_ctx[k]);
          r.va = pool_va[k] | (brand64() & 64'hFF8);
          r.acc = 2'(ALB_ACC_READ);
          u_cli.push(i, r);
          sent++;
        end
      @(posedge clk);
      if (sent / 500 != shown) begin
        shown = sent / 500;
        $display("[%0d] beat_busy_issue: %0d of %0d requests queued", cycle_now, sent, count);
      end
    end
    wait_idle("beat_busy_issue");
    bt_counting = 0;
    $display("beat_busy_issue: %0d table first beats, %0d in the cycle of another read's AR, %0d in the cycle after another line's last beat, %0d in a response cycle, at most %0d reads open",
             bt_first_beats, bt_first_with_ar, bt_first_after_last, bt_first_with_response, bt_max_reads);
    if (bt_first_with_ar == 0 || bt_first_after_last == 0)
      tb_fail("beat_busy_issue: no first beat met another read's AR or followed another line's last beat");
    if (bt_max_reads < 8) tb_fail($sformatf("beat_busy_issue: at most %0d reads open, expected many", bt_max_reads));
  endtask

  // ---------------------------------------------------------------------------
  // Second request for a line that is filling, swept over the cycles around the line's beats

  // One round: A reads the line, B needs another PTE of it and is accepted a set delay after A. For a
  // hashed round both pages sit in one bucket. A snoop kind 1 rewrites A's PTE, kind 2 B's PTE, at a
  // chosen beat and delay of the line.
  typedef struct {
    longint unsigned a_accept;
    longint unsigned b_accept;
    longint unsigned first;
    longint unsigned last;
    longint unsigned ac;
    int unsigned reads;
  } bt_round_t;

  task automatic bt_round(bit hashed, int delay, bit send_b, int unsigned snoop_kind, int unsigned snoop_beat,
                          int unsigned snoop_delay, output bt_round_t res);
    ctx_t c;
    int unsigned id;
    int unsigned ia;
    int unsigned ib;
    longint unsigned region;
    longint unsigned va_a;
    longint unsigned va_b;
    longint unsigned va_w;
    longint unsigned line;
    longint unsigned slot_a;
    longint unsigned slot_b;
    longint unsigned overflow;
    longint unsigned index;
    longint unsigned target;
    longint unsigned word;
    longint unsigned fired;
    int unsigned acs;
    int unsigned ca;
    int unsigned cb;
    int unsigned s1mode;
    res = '{default: 0};
    id = bt_fresh_id();
    ca = 2 + brand(6);
    cb = 8 + brand(6);
    if (!hashed) begin
      // Fresh radix context whose leaf-table pointer is cached by a walk to another line
      s1mode = brand(2) ? ALB_S1_SV39 : ALB_S1_SV48;
      c = nested_ctx(id, s1mode, 0, 0, 0);
      region = slot_va(s1mode, 64'(1 + brand(200))) + 64'(brand(512)) * 64'h20_0000;
      ia = brand(8);
      ib = (ia + 1 + brand(7)) % 8;
      va_a = region + 64'(ia) * 4096;
      va_b = region + 64'(ib) * 4096;
      va_w = region + 64'h10_0000;
      map_page(c, va_a, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
      map_page(c, va_b, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
      map_page(c, va_w, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
      slot_a = s1_slot(c, va_a, 0);
      slot_b = s1_slot(c, va_b, 0);
    end else begin
      // Fresh hashed context with both pages in one bucket and a third page elsewhere
      c = new_hashed_ctx(id, 4, 8, 1, 15'd0, 0, 0);
      overflow = 64'(1 << 4);
      va_a = (brand64() & 64'h0000_7FFF_FFFF_F000);
      index = hash_index(va_a, ALB_SIZE_4K, id, 4);
      do va_b = (brand64() & 64'h0000_7FFF_FFFF_F000); while (hash_index(va_b, ALB_SIZE_4K, id, 4) != index);
      do va_w = (brand64() & 64'h0000_7FFF_FFFF_F000); while (hash_index(va_w, ALB_SIZE_4K, id, 4) == index);
      hash_insert(c, id, va_a, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD, overflow);
      hash_insert(c, id, va_b, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD, overflow);
      hash_insert(c, id, va_w, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD, overflow);
      slot_a = bucket_addr(c, index);
      slot_b = bucket_addr(c, index) + 16;
    end
    ctxs[id] = c;
    line = slot_a & ~64'h3F;
    bt_send(1, id, va_w, "beat warm-up");
    wait_idle("beat warm-up");

    // Arm the snoop at a beat of the line
    if (snoop_kind != 0) begin
      target = snoop_kind == 1 ? slot_a : slot_b;
      word = mem_read(target);
      if (hashed) word = (word & ~(64'hFFF_FFFF_FFFF << 12)) | ((rand_ppn(ALB_SIZE_4K) & 64'hFFF_FFFF_FFFF) << 12);
      else word = make_pte(rand_ppn(ALB_SIZE_4K), PTE_V | PTE_RWX | PTE_AD);
      u_snp.beat_op = u_snp.make_op(line >> 6, 1);
      u_snp.beat_op.has_write = 1;
      u_snp.beat_op.addr = target;
      u_snp.beat_op.data = word;
      u_snp.beat_line = line >> 6;
      u_snp.beat_index = snoop_beat;
      u_snp.beat_delay = snoop_delay;
      u_snp.beat_armed = 1;
    end
    fired = u_snp.beat_fire_cycle;
    acs = u_snp.ac_count;

    // A, then B a set number of cycles after A's acceptance
    bt_watch(line);
    bt_accept[ca] = 0;
    bt_accept[cb] = 0;
    send(ca, id, va_a | (brand64() & 64'hFF8), ALB_ACC_READ);
    while (bt_accept[ca] == 0) @(posedge clk);
    res.a_accept = bt_accept[ca];
    if (send_b) begin
      if (delay > 0) wait_cycles(delay);
      send(cb, id, va_b | (brand64() & 64'hFF8), ALB_ACC_READ);
    end
    wait_idle(hashed ? "beat hashed round" : "beat radix round");
    if (snoop_kind != 0) begin
      if (u_snp.beat_fire_cycle == fired) u_snp.beat_armed = 0;
      agent_idle("beat round");
      if (u_snp.ac_count != acs) res.ac = u_snp.last_ac_cycle;
    end
    bt_watching = 0;
    res.b_accept = bt_accept[cb];
    res.first = bt_watch_first;
    res.last = bt_watch_last;
    res.reads = bt_watch_reads;
    if (bt_watch_reads == 0) tb_fail($sformatf("beat round: context %0d never read line %h", id, line));

    // Both pages again over the image as it stands
    bt_send(ca, id, va_a, "beat round after");
    bt_send(cb, id, va_b, "beat round after");
    wait_idle("beat round after");
  endtask

  // Offsets of B's acceptance from the line's last beat, counted per offset
  task automatic t_beat_attach_last();
    bt_round_t cal;
    bt_round_t res;
    int lo;
    int hi;
    int offset;
    int unsigned rounds;
    int unsigned hits[int];
    int unsigned near_last;
    bt_bring_up(knob("LAT", 40));
    lo = knob("LO", -14);
    hi = knob("HI", 6);
    rounds = 0;
    near_last = 0;
    for (int kind = 0; kind < 2; kind++) begin
      bt_round(kind == 1, 0, 0, 0, 0, 0, cal);
      $display("beat_attach_last: %s: A accepted at 0, line's first beat at %0d, last beat at %0d", kind ? "hashed" : "radix",
               cal.first - cal.a_accept, cal.last - cal.a_accept);
      for (int rep = 0; rep < knob("REPS", 2); rep++)
        for (int d = int'(cal.last - cal.a_accept) + lo; d <= int'(cal.last - cal.a_accept) + hi; d++) begin
          bt_round(kind == 1, d, 1, 0, 0, 0, res);
          rounds++;
          offset = int'(res.b_accept) - int'(res.last);
          if (!hits.exists(offset)) hits[offset] = 0;
          hits[offset]++;
          if (res.b_accept >= res.first && res.b_accept <= res.last + 1) near_last++;
          if (knob("SWEEP_TRACE", 0) != 0)
            $display("beat_attach_last: %s delay %0d: first beat %0d, last %0d, B accepted %0d, %0d reads of the line",
                     kind ? "hashed" : "radix", d, res.first - res.a_accept, res.last - res.a_accept,
                     res.b_accept - res.a_accept, res.reads);
        end
    end
    foreach (hits[o]) $display("beat_attach_last: B accepted %0d cycles from the line's last beat in %0d rounds", o, hits[o]);
    $display("beat_attach_last: %0d rounds, %0d with B accepted between the line's first beat and the cycle after its last",
             rounds, near_last);
    for (int o = -3; o <= 1; o++)
      if (!hits.exists(o)) tb_fail($sformatf("beat_attach_last: no round accepted B %0d cycles from the last beat", o));
  endtask

  // Invalidating rewrites of the line at every beat and small delays, with a second request now and then
  task automatic t_beat_poison_last();
    bt_round_t cal;
    bt_round_t res;
    int offset;
    int unsigned rounds;
    int unsigned hits[int];
    int unsigned replays;
    int d;
    bt_bring_up(knob("LAT", 40));
    rounds = 0;
    replays = 0;
    for (int kind = 0; kind < 2; kind++) begin
      bt_round(kind == 1, 0, 0, 0, 0, 0, cal);
      for (int rep = 0; rep < knob("REPS", 2); rep++)
        for (int unsigned beat = 0; beat < 4; beat++)
          for (int unsigned delay = 0; delay < 5; delay++) begin
            d = int'(cal.last - cal.a_accept) - 3 + brand(6);
            bt_round(kind == 1, d, brand(3) != 0, 1 + brand(2), beat, delay, res);
            rounds++;
            if (res.ac != 0) begin
              offset = int'(res.ac) - int'(res.last);
              if (!hits.exists(offset)) hits[offset] = 0;
              hits[offset]++;
            end
            if (res.reads > 1) replays++;
            if (knob("SWEEP_TRACE", 0) != 0)
              $display("beat_poison_last: %s beat %0d delay %0d: first beat %0d, last %0d, AC %0d, B %0d, %0d reads of the line",
                       kind ? "hashed" : "radix", beat, delay, res.first - res.a_accept, res.last - res.a_accept,
                       res.ac == 0 ? -1 : int'(res.ac - res.a_accept), res.b_accept == 0 ? -1 : int'(res.b_accept - res.a_accept),
                       res.reads);
          end
    end
    foreach (hits[o]) $display("beat_poison_last: AC handshake %0d cycles from the line's last beat in %0d rounds", o, hits[o]);
    $display("beat_poison_last: %0d rounds, %0d read their line again", rounds, replays);
    for (int o = -1; o <= 1; o++)
      if (!hits.exists(o)) tb_fail($sformatf("beat_poison_last: no snoop accepted %0d cycles from the last beat", o));
    if (replays == 0) tb_fail("beat_poison_last: no poisoned fill was read again");
    agent_report("beat_poison_last");
  endtask

  // ---------------------------------------------------------------------------
  // Guest tables in one second-stage superpage or Svnapot page, with decoy tables beside them

  task automatic bt_s2_case(int unsigned s1mode, int unsigned s2mode, int unsigned s2size, output int unsigned decoys_warmed);
    ctx_t c;
    int unsigned id;
    int unsigned top;
    int unsigned idx[5];
    int unsigned page[5];
    longint unsigned table_pa[5];
    longint unsigned pages;
    int unsigned page_bits;
    longint unsigned region_gpa;
    longint unsigned region_pa;
    longint unsigned va;
    longint unsigned gppn;
    longint unsigned sib_va;
    longint unsigned p;
    longint unsigned leaf_gpa;
    longint unsigned used[longint unsigned];
    longint unsigned candidates[$];
    longint unsigned warm_va[$];
    int unsigned dsize;
    int unsigned sib[5];
    bit [7:0] f1;
    bit [7:0] f2;
    decoys_warmed = 0;
    id = bt_fresh_id();
    c = nested_ctx(id, s1mode, s2mode, 0, 0);
    top = top_level(s1mode);
    f1 = PTE_V | PTE_RWX | PTE_AD;
    f2 = PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD;

    // Region of guest tables, mapped by one second-stage leaf
    page_bits = shift_of(s2size) - 12;
    pages = 64'h1 << page_bits;
    if (s2size == ALB_SIZE_512G) region_gpa = alloc_gpa(id, ALB_SIZE_512G, 1);
    else region_gpa = alloc_gpa(id, ALB_SIZE_1G, 0) | (brand64() & 64'h3FFF_FFFF & ~((64'h1 << shift_of(s2size)) - 1));
    region_pa = bt_host_region(s2size);
    s2_leaf(c, region_gpa, s2size, region_pa >> 12, f2);

    // Table pages of the walk at distinct offsets, the root among them now and then. Distinct indexes keep
    // the decoys of two levels in one page apart.
    for (int l = 0; l < 5; l++) begin
      bit clash;
      do begin
        idx[l] = brand(512);
        clash = 0;
        for (int m = 0; m < l; m++) if (idx[m] == idx[l]) clash = 1;
      end while (clash);
    end
    for (int l = 0; l <= int'(top); l++) begin
      do p = brand64() % pages; while (used.exists(p));
      used[p] = 1;
      page[l] = int'(p);
    end
    va = bt_va(s1mode, idx);
    if (brand(2)) begin
      c.s1root = (region_gpa >> 12) + 64'(page[top]);
      write_ctx(id, c);
      nctx[id] = c;
    end else begin
      used.delete(64'(page[top]));
    end
    ctxs[id] = c;
    for (int l = 0; l <= int'(top); l++) table_pa[l] = region_pa + 64'(page[l]) * 4096;
    if (!used.exists(64'(page[top]))) table_pa[top] = (c.s1root << 12) + GUEST_OFFSET;
    for (int l = int'(top); l >= 1; l--)
      mem_write(table_pa[l] + 8 * 64'(idx[l]), make_pte((region_gpa >> 12) + 64'(page[l - 1]), PTE_V));
    gppn = bt_guest_page(id, ALB_SIZE_4K);
    mem_write(region_pa + 64'(page[0]) * 4096 + 8 * 64'(idx[0]), make_pte(gppn, f1));
    s2_leaf(c, gppn << 12, ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), f2);

    // Decoys: at each level the same slot in other pages of the region holds a leaf to another page.
    // The pages are those that a compare with wrong offset bits would pick.
    for (int l = int'(top) - 1; l >= 0; l--) begin
      candidates.delete();
      candidates.push_back(0);
      candidates.push_back(8);
      candidates.push_back(pages - 1);
      for (int b = 0; b < int'(page_bits); b++) candidates.push_back(64'(page[l]) ^ (64'h1 << b));
      candidates.push_back(64'(page[l]) & ~64'h1FF);
      candidates.push_back(64'(page[l]) & 64'h1FF);
      dsize = l == 0 ? ALB_SIZE_4K : l == 1 ? ALB_SIZE_2M : l == 2 ? ALB_SIZE_1G : ALB_SIZE_512G;
      leaf_gpa = dsize == ALB_SIZE_512G ? alloc_gpa(id, ALB_SIZE_512G, 1) : alloc_gpa(id, ALB_SIZE_1G, 0);
      s2_leaf(c, leaf_gpa + (va & ((64'h1 << shift_of(dsize)) - 1) & ~64'hFFF), ALB_SIZE_4K, rand_ppn(ALB_SIZE_4K), f2);
      foreach (candidates[k]) begin
        p = candidates[k];
        if (p >= pages || used.exists(p) || p == 64'(page[l])) continue;
        mem_write(region_pa + p * 4096 + 8 * 64'(idx[l]), make_pte(leaf_gpa >> 12, f1));
      end

      // Bring some decoy lines into the line buffer through sibling pointers one level up
      for (int s = 0; s < 3; s++) begin
        p = candidates[brand(candidates.size())];
        if (p >= pages || used.exists(p) || p == 64'(page[l])) continue;
        sib = idx;
        sib[l + 1] = bt_other_line(idx[l + 1], 8 * s + brand(7));
        sib_va = bt_va(s1mode, sib);
        mem_write(table_pa[l + 1] + 8 * 64'(sib[l + 1]), make_pte((region_gpa >> 12) + p, PTE_V));
        warm_va.push_back(sib_va | 64'h18);
        decoys_warmed++;
      end

      // Warm the walk's own line at this level now and then, through a sibling in another line
      if (brand(2)) begin
        sib = idx;
        sib[l + 1] = bt_other_line(idx[l + 1], 40 + brand(7));
        sib_va = bt_va(s1mode, sib);
        mem_write(table_pa[l + 1] + 8 * 64'(sib[l + 1]), make_pte((region_gpa >> 12) + 64'(page[l]), PTE_V));
        warm_va.push_back(sib_va | 64'h28);
      end
    end
    foreach (warm_va[k]) bt_send(rr_client(), id, warm_va[k], "beat_s2_superpage warm-up");
    wait_idle("beat_s2_superpage warm-up");
    bt_send(rr_client(), id, va | (brand64() & 64'hFF8), "beat_s2_superpage");
    wait_idle($sformatf("beat_s2_superpage: mode %0d over %0d, second-stage leaf size %0d, root %s the region, table pages %0d %0d %0d from level 0",
                        s1mode, s2mode, s2size, used.exists(64'(page[top])) ? "in" : "outside", page[0], page[1], page[2]));
  endtask

  task automatic t_beat_s2_superpage();
    int unsigned s2mode;
    int unsigned s1modes[$];
    int unsigned sizes[$];
    int unsigned warmed;
    int unsigned cases;
    int unsigned decoys;
    bt_bring_up(knob("LAT", 30));
    s2mode = knob("S2MODE", 1 + int'((seed + 2) % 3));
    s1modes = s2mode == ALB_S2_SV39X4 ? '{ALB_S1_SV39, ALB_S1_SV48} : '{ALB_S1_SV39, ALB_S1_SV48, ALB_S1_SV57};
    sizes = '{ALB_SIZE_64K, ALB_SIZE_2M, ALB_SIZE_1G};
    if (s2mode != ALB_S2_SV39X4) sizes.push_back(ALB_SIZE_512G);
    cases = 0;
    decoys = 0;
    for (int rep = 0; rep < knob("REPS", 4); rep++)
      foreach (s1modes[m])
        foreach (sizes[s]) begin
          bt_s2_case(s1modes[m], s2mode, sizes[s], warmed);
          cases++;
          decoys += warmed;
        end
    $display("beat_s2_superpage: %0d cases over mode %0d, %0d decoy lines read before the walks", cases, s2mode, decoys);
    if (decoys == 0) tb_fail("beat_s2_superpage: no decoy line was read");
  endtask

  initial begin : run_beat_pte_halves
    wait (test_go);
    if (test_name == "beat_pte_halves") begin
      test_found = 1'b1;
      t_beat_pte_halves();
      test_done = 1'b1;
    end
  end

  initial begin : run_beat_busy_issue
    wait (test_go);
    if (test_name == "beat_busy_issue") begin
      test_found = 1'b1;
      t_beat_busy_issue();
      test_done = 1'b1;
    end
  end

  initial begin : run_beat_attach_last
    wait (test_go);
    if (test_name == "beat_attach_last") begin
      test_found = 1'b1;
      t_beat_attach_last();
      test_done = 1'b1;
    end
  end

  initial begin : run_beat_poison_last
    wait (test_go);
    if (test_name == "beat_poison_last") begin
      test_found = 1'b1;
      t_beat_poison_last();
      test_done = 1'b1;
    end
  end

  initial begin : run_beat_s2_superpage
    wait (test_go);
    if (test_name == "beat_s2_superpage") begin
      test_found = 1'b1;
      t_beat_s2_superpage();
      test_done = 1'b1;
    end
  end
