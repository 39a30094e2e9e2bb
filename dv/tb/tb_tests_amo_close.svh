// Walks closed by another walk's AtomicCompare while the lines that they read next are rewritten

  // ---------------------------------------------------------------------------
  // amo_close_reread: writers and readers of a few pages of nested radix and hashed contexts, each
  // first-stage leaf with A set and D clear and both ADUE bits set, so that the AtomicCompares of
  // the write walks hit a leaf line that the read walks of the same page consumed. Within a few
  // cycles of each AtomicCompare's issue the agent rewrites, with invalidating snoops, the
  // second-stage leaf of that page's final page (a new host PPN), the second-stage leaf of its leaf
  // table or bucket page (a copy of the table whose leaves name the other guest page) and the
  // first-stage pointer to its leaf table. Later the leaf itself is rewritten with D clear and the
  // other guest page, so that the writes update it again. A walk that went on with the leaf as it
  // was before the update and then read a rewritten line gives a translation that no instant of
  // memory gives, which the model's window check finds. Traffic runs in rewrite phases and quiet
  // phases, and in a quiet phase every request is answered within the bound.

  // One context of the test
  typedef struct {
    int unsigned id;
    bit hashed;
    ctx_t c;
    longint unsigned l1_slot;       // first-stage pointer to the leaf table (radix)
    longint unsigned tgpa[2];       // leaf table and its twin (radix), bucket page (hashed)
    longint unsigned ts2_slot[2];   // second-stage leaves of tgpa
    longint unsigned thost[3];      // hosts of tgpa[0] (two copies) and of tgpa[1]
    int unsigned first;             // first page of the context
    int unsigned pages;
  } acr_ctx_t;

  acr_ctx_t acr_ctxs[$];

  // Pages: context index, VA, the two guest pages and their second-stage leaves
  int unsigned acr_pctx[$];
  longint unsigned acr_va[$];
  longint unsigned acr_gpa0[$];
  longint unsigned acr_gpa1[$];
  longint unsigned acr_s2_slot0[$];
  longint unsigned acr_s2_slot1[$];

  // Page of a context ID and VA page, the cycle of the latest AtomicCompare issued to its leaf and
  // of the latest change of its final second-stage leaves, and the two words seen last
  int unsigned acr_page_of[longint unsigned];
  longint unsigned acr_t_amo[$];
  longint unsigned acr_t_s2[$];
  longint unsigned acr_s2_seen0[$];
  longint unsigned acr_s2_seen1[$];
  int unsigned acr_spans;

  // The page that each AtomicCompare word belongs to
  int unsigned acr_amo_page[longint unsigned];
  bit acr_amo_s2[longint unsigned];

  // Scheduled rewrites: cycle, kind (1 final page's second-stage leaf, 2 the leaf with D clear,
  // 3 the leaf table's second-stage leaf, 4 the pointer to the leaf table), page
  longint unsigned acr_at[$];
  int unsigned acr_kind[$];
  int unsigned acr_page[$];
  int unsigned acr_r1_turn;
  bit acr_r2_due[int unsigned];

  // Phases and knobs
  bit acr_on;
  bit acr_active;
  bit acr_feed;
  longint unsigned acr_quiet_from;
  longint unsigned acr_bound;
  int unsigned acr_dly;
  int unsigned acr_rearm_lo;
  int unsigned acr_rearm_hi;
  int unsigned acr_r3_pct;
  int unsigned acr_r4_pct;
  int unsigned acr_s2d_pct;

  // Statistics
  int unsigned acr_amos;
  int unsigned acr_amos_leaf;
  int unsigned acr_amos_s2;
  int unsigned acr_amos_other;
  int unsigned acr_amos_active;
  int unsigned acr_done[5];
  int unsigned acr_dropped;
  int unsigned acr_quiet_phases;
  int unsigned acr_late;
  longint unsigned acr_late_at[ALB_NCLI][256];
  longint unsigned acr_worst;
  longint unsigned acr_worst_quiet;
  int unsigned acr_quiet_answered;
  logic acr_aw_q;
  logic acr_aw_taken_q;

  function automatic longint unsigned acr_ppn(longint unsigned pte);
    return (pte >> 10) & 64'hFFF_FFFF_FFFF;
  endfunction

  // PPN field of a leaf word: bits 53:10 of a PTE, bits 55:12 of a hashed entry's low word
  function automatic int unsigned acr_ppn_lsb(int unsigned k);
    return acr_ctxs[acr_pctx[k]].hashed ? 12 : 10;
  endfunction

  // Address of the leaf word of a page as memory now maps it
  function automatic longint unsigned acr_leaf_addr(int unsigned k);
    acr_ctx_t x;
    longint unsigned tg;
    longint unsigned host;
    int unsigned e;
    x = acr_ctxs[acr_pctx[k]];
    e = k - x.first;
    if (x.hashed) return (acr_ppn(mem_read(x.ts2_slot[0])) << 12) + 16 * 64'(e);
    tg = acr_ppn(mem_read(x.l1_slot)) << 12;
    host = acr_ppn(mem_read(tg == x.tgpa[1] ? x.ts2_slot[1] : x.ts2_slot[0])) << 12;
    return host + 8 * ((acr_va[k] >> 12) & 64'h1FF);
  endfunction

  // Second-stage leaf of the page's final page as memory now maps it
  function automatic longint unsigned acr_final_slot(int unsigned k);
    longint unsigned gppn;
    gppn = (mem_read(acr_leaf_addr(k)) >> acr_ppn_lsb(k)) & 64'hFFF_FFFF_FFFF;
    return gppn == acr_gpa1[k] >> 12 ? acr_s2_slot1[k] : acr_s2_slot0[k];
  endfunction

  function automatic void acr_schedule(longint unsigned at, int unsigned kind, int unsigned k);
    acr_at.push_back(at);
    acr_kind.push_back(kind);
    acr_page.push_back(k);
  endfunction

  // An AtomicCompare issued: schedule the rewrites of its page
  function automatic void acr_amo_issue(longint unsigned addr);
    int unsigned k;
    acr_amos++;
    if (!acr_amo_page.exists(addr)) begin
      acr_amos_other++;
      return;
    end
    k = acr_amo_page[addr];
    if (acr_amo_s2[addr]) begin
      acr_amos_s2++;
    end else begin
      acr_amos_leaf++;
      acr_t_amo[k] = cycle_now;
    end
    if (!acr_active) return;
    acr_amos_active++;
    acr_schedule(cycle_now + 64'(brand(acr_dly + 1)), 1, k);
    if (brand(2) == 0) acr_schedule(cycle_now + 64'(acr_dly + 1 + brand(3 * acr_dly + 1)), 1, k);
    if (brand(100) < acr_r3_pct) acr_schedule(cycle_now + 64'(brand(acr_dly + 1)), 3, k);
    if (!acr_ctxs[acr_pctx[k]].hashed && brand(100) < acr_r4_pct)
      acr_schedule(cycle_now + 64'(brand(acr_dly + 1)), 4, k);
    if (!acr_r2_due.exists(k)) begin
      acr_r2_due[k] = 1;
      acr_schedule(cycle_now + 64'(acr_rearm_lo + brand(acr_rearm_hi - acr_rearm_lo + 1)), 2, k);
    end
  endfunction

  // Hand one rewrite to the agent, its value taken from memory as it stands now
  function automatic void acr_rewrite(int unsigned kind, int unsigned k);
    acr_ctx_t x;
    longint unsigned addr;
    longint unsigned word;
    longint unsigned swap;
    x = acr_ctxs[acr_pctx[k]];
    if (kind == 2) acr_r2_due.delete(k);
    if (u_snp.pending.size() > 12) begin
      acr_dropped++;
      return;
    end
    case (kind)
      1: begin
        // A new host page for the final page, one PPN bit of four in turn, and D cleared at times
        addr = acr_final_slot(k);
        word = mem_read(addr) ^ (64'h10_0000 << (10 + acr_r1_turn % 4));
        acr_r1_turn++;
        if (brand(100) < acr_s2d_pct) word &= ~64'(PTE_D);
      end
      2: begin
        // D cleared, A cleared at times, and the other guest page, whose second-stage leaf gets a
        // new host page too, so that its line is read again after the next update
        addr = acr_leaf_addr(k);
        word = mem_read(addr) & ~64'(PTE_D);
        if (brand(4) == 0) word &= ~64'(PTE_A);
        swap = ((acr_gpa0[k] ^ acr_gpa1[k]) >> 12) << acr_ppn_lsb(k);
        word ^= swap;
        u_snp.rewrite(addr, word);
        acr_done[kind]++;
        addr = acr_final_slot(k) == acr_s2_slot0[k] ? acr_s2_slot1[k] : acr_s2_slot0[k];
        word = mem_read(addr) ^ (64'h10_0000 << (10 + acr_r1_turn % 4));
        acr_r1_turn++;
        if (brand(100) < acr_s2d_pct) word &= ~64'(PTE_D);
        kind = 1;
      end
      3: begin
        // The other copy of the leaf table or bucket page
        addr = x.ts2_slot[0];
        word = mem_read(addr) ^ (((x.thost[0] ^ x.thost[1]) >> 12) << 10);
      end
      default: begin
        // The twin leaf table
        addr = x.l1_slot;
        word = mem_read(addr) ^ (((x.tgpa[0] ^ x.tgpa[1]) >> 12) << 10);
      end
    endcase
    u_snp.rewrite(addr, word);
    acr_done[kind]++;
  endfunction

  // Watch the AtomicCompares as they issue (AWVALID first presented)
  always @(posedge clk) begin
    if (!rst_n) begin
      acr_aw_q <= 1'b0;
      acr_aw_taken_q <= 1'b0;
    end else begin
      if (acr_on && m_axi_awvalid && (!acr_aw_q || acr_aw_taken_q) && m_axi_awatop == ALB_AXI_ATOP_COMPARE)
        acr_amo_issue(64'(m_axi_awaddr) & ~64'h7);
      acr_aw_q <= m_axi_awvalid;
      acr_aw_taken_q <= m_axi_awvalid && m_axi_awready;
    end
  end

  // Make the rewrites that are due, and note each change of a final second-stage leaf
  always @(negedge clk) begin
    if (acr_on)
      foreach (acr_va[k])
        if (mem_read(acr_s2_slot0[k]) != acr_s2_seen0[k] || mem_read(acr_s2_slot1[k]) != acr_s2_seen1[k]) begin
          acr_s2_seen0[k] = mem_read(acr_s2_slot0[k]);
          acr_s2_seen1[k] = mem_read(acr_s2_slot1[k]);
          acr_t_s2[k] = cycle_now;
        end
    if (acr_on)
      for (int i = 0; i < acr_at.size(); i++)
        if (acr_at[i] <= cycle_now) begin
          acr_rewrite(acr_kind[i], acr_page[i]);
          acr_at.delete(i);
          acr_kind.delete(i);
          acr_page.delete(i);
          i--;
        end
  end

  // Wait of a request in the current quiet phase
  function automatic longint unsigned acr_quiet_wait(longint unsigned accepted);
    return cycle_now - (accepted > acr_quiet_from ? accepted : acr_quiet_from);
  endfunction

  // In a quiet phase, flag each request still unanswered past the bound
  always @(posedge clk) begin
    if (acr_on && acr_quiet_from != 0 && cycle_now % 16 == 0)
      for (int i = 0; i < ALB_NCLI; i++)
        for (int t = 0; t < 256; t++)
          if (u_cli.out_valid[i][t] && acr_late_at[i][t] != u_cli.out_cycle[i][t] &&
              acr_quiet_wait(u_cli.out_cycle[i][t]) > acr_bound) begin
            acr_late_at[i][t] = u_cli.out_cycle[i][t];
            acr_late++;
            tb_fail_kind("amo_close_reread bound",
                         $sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: unanswered %0d cycles into the quiet phase from %0d, bound %0d",
                                   i, t, u_cli.out_req[i][t].ctxid, u_cli.out_req[i][t].va, u_cli.out_req[i][t].acc,
                                   u_cli.out_cycle[i][t], acr_quiet_wait(u_cli.out_cycle[i][t]), acr_quiet_from,
                                   acr_bound));
          end
  end

  function automatic longint unsigned acr_key(int unsigned ctxid, longint unsigned va);
    return (64'(ctxid) << 48) ^ (va >> 12);
  endfunction

  // Take the wait of each response as it is sent
  always @(posedge clk) begin
    int unsigned tag;
    longint unsigned accepted;
    longint unsigned k;
    if (acr_on && rst_n)
      for (int i = 0; i < ALB_NCLI; i++)
        if (cl_rsp_valid[i]) begin
          tag = int'(cl_rsp_tag[i*ALB_TAG_W+:ALB_TAG_W]);
          accepted = u_cli.out_cycle[i][tag];
          if (cycle_now - accepted > acr_worst) acr_worst = cycle_now - accepted;
          // A read accepted before an AtomicCompare to its leaf and answered after its final page
          // changed later
          k = acr_key(u_cli.out_req[i][tag].ctxid, u_cli.out_req[i][tag].va);
          if (u_cli.out_req[i][tag].acc == ALB_ACC_READ && acr_page_of.exists(k) &&
              accepted < acr_t_amo[acr_page_of[k]] && acr_t_amo[acr_page_of[k]] < acr_t_s2[acr_page_of[k]])
            acr_spans++;
          if (acr_quiet_from != 0) begin
            acr_quiet_answered++;
            if (acr_quiet_wait(accepted) > acr_worst_quiet) acr_worst_quiet = acr_quiet_wait(accepted);
            if (acr_quiet_wait(accepted) > acr_bound && acr_late_at[i][tag] != accepted) begin
              acr_late_at[i][tag] = accepted;
              acr_late++;
              tb_fail_kind("amo_close_reread bound",
                           $sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: answered %0d cycles into the quiet phase from %0d, bound %0d",
                                     i, tag, u_cli.out_req[i][tag].ctxid, u_cli.out_req[i][tag].va,
                                     u_cli.out_req[i][tag].acc, accepted, acr_quiet_wait(accepted), acr_quiet_from,
                                     acr_bound));
            end
          end
        end
  end

  // Copy a 4 KiB page word by word
  function automatic void acr_copy_page(longint unsigned from, longint unsigned to);
    for (int unsigned w = 0; w < 512; w++) mem_write(to + 8 * w, mem_read(from + 8 * w));
  endfunction

  // Guest pages, their second-stage leaves and the AtomicCompare words of one page
  function automatic void acr_add_page(int unsigned xi, longint unsigned va, longint unsigned gbase, int unsigned p,
                                       int unsigned s2flags);
    acr_ctx_t x;
    longint unsigned g[2];
    longint unsigned s[2];
    x = acr_ctxs[xi];
    g[0] = gbase + 64'(p) * 4096;
    g[1] = gbase + 64'h20_0000 + 64'(p) * 4096;
    for (int h = 0; h < 2; h++) begin
      s2_leaf(x.c, g[h], ALB_SIZE_4K, 64'h60_0000 + 64'(x.id) * 64'h100 + 64'(h) * 64'h80 + 64'(p), 8'(s2flags));
      s[h] = s2_slot(x.c, g[h], 0);
      acr_amo_page[s[h]] = acr_va.size();
      acr_amo_s2[s[h]] = 1;
    end
    acr_page_of[acr_key(x.id, va)] = acr_va.size();
    acr_t_amo.push_back(0);
    acr_t_s2.push_back(0);
    acr_s2_seen0.push_back(mem_read(s[0]));
    acr_s2_seen1.push_back(mem_read(s[1]));
    if (knob("SLOWS2", 0) != 0)
      for (int h = 0; h < 2; h++) u_mem.line_latency[s[h] >> 6] = knob("SLOWS2", 0);
    acr_pctx.push_back(xi);
    acr_va.push_back(va);
    acr_gpa0.push_back(g[0]);
    acr_gpa1.push_back(g[1]);
    acr_s2_slot0.push_back(s[0]);
    acr_s2_slot1.push_back(s[1]);
  endfunction

  // Nested radix context: pages in one leaf line and one leaf table, a second copy of that table in
  // another host page and a twin table in another guest page, both naming the other guest pages
  function automatic void acr_radix_ctx(int unsigned id, int unsigned s1mode, int unsigned s2mode, int unsigned pages,
                                        int unsigned s2flags);
    acr_ctx_t x;
    ctx_t c;
    longint unsigned base;
    longint unsigned gbase;
    longint unsigned slot;
    longint unsigned twin;
    int unsigned xi;
    c = nested_ctx(id, s1mode, s2mode, 1, 0);
    ctxs[id] = c;
    xi = acr_ctxs.size();
    x = '{default: 0};
    x.id = id;
    x.c = c;
    x.first = acr_va.size();
    x.pages = pages;
    acr_ctxs.push_back(x);
    base = canon((64'(brand(1 << 16)) << 21) | (64'(brand(64)) << 15), s1mode);
    gbase = alloc_gpa(id, ALB_SIZE_1G, 0);
    for (int unsigned p = 0; p < pages; p++) begin
      acr_add_page(xi, base + 64'(p) * 4096, gbase, p, s2flags);
      s1_leaf(c, base + 64'(p) * 4096, ALB_SIZE_4K, gbase >> 12 | 64'(p), PTE_V | PTE_RWX | PTE_A);
    end
    slot = s1_slot(c, base, 0);
    x.l1_slot = s1_slot(c, base, 1);
    x.tgpa[0] = (slot - GUEST_OFFSET) & ~64'hFFF;
    x.thost[0] = x.tgpa[0] + GUEST_OFFSET;
    x.ts2_slot[0] = s2_slot(c, x.tgpa[0], 0);
    x.thost[1] = alloc_pages(1, 1);
    use_ctx(c);
    x.tgpa[1] = alloc_guest_table();
    x.thost[2] = x.tgpa[1] + GUEST_OFFSET;
    x.ts2_slot[1] = s2_slot(c, x.tgpa[1], 0);
    acr_copy_page(x.thost[0], x.thost[1]);
    acr_copy_page(x.thost[0], x.thost[2]);
    for (int unsigned p = 0; p < pages; p++) begin
      twin = 8 * (((base >> 12) + 64'(p)) & 64'h1FF);
      mem_write(x.thost[1] + twin, make_pte((gbase + 64'h20_0000) >> 12 | 64'(p), PTE_V | PTE_RWX | PTE_A));
      mem_write(x.thost[2] + twin, make_pte((gbase + 64'h20_0000) >> 12 | 64'(p), PTE_V | PTE_RWX | PTE_A));
      for (int h = 0; h < 3; h++) begin
        acr_amo_page[x.thost[h] + twin] = x.first + p;
        acr_amo_s2[x.thost[h] + twin] = 0;
      end
    end
    acr_ctxs[xi] = x;
  endfunction

  // Hashed context over a second stage: one bucket holding every page, and a second host copy of
  // its page whose entries name the other guest pages
  function automatic void acr_hashed_ctx(int unsigned id, int unsigned s2mode, int unsigned pages, int unsigned s2flags);
    acr_ctx_t x;
    ctx_t c;
    longint unsigned base;
    longint unsigned gbase;
    int unsigned xi;
    c = nested_hashed_ctx(id, s2mode, 0, 1, 1, 15'(ALB_SIZE_4K), 1, 0);
    ctxs[id] = c;
    xi = acr_ctxs.size();
    x = '{default: 0};
    x.id = id;
    x.hashed = 1;
    x.c = c;
    x.first = acr_va.size();
    x.pages = pages;
    acr_ctxs.push_back(x);
    base = (brand64() & 64'h00FF_FFFF_FFFF_F000) & ~64'h7FFF;
    gbase = alloc_gpa(id, ALB_SIZE_1G, 0);
    for (int unsigned p = 0; p < pages; p++) begin
      acr_add_page(xi, base + 64'(p) * 4096, gbase, p, s2flags);
      hput(c, id, 0, int'(p), base + 64'(p) * 4096, ALB_SIZE_4K, gbase >> 12 | 64'(p), PTE_V | PTE_RWX | PTE_A);
    end
    x.tgpa[0] = c.hbase << 12;
    x.thost[0] = hbucket(c, 0);
    x.ts2_slot[0] = s2_slot(c, x.tgpa[0], 0);
    x.thost[1] = alloc_pages(1, 1);
    acr_copy_page(x.thost[0], x.thost[1]);
    for (int unsigned p = 0; p < pages; p++) begin
      mem_write(x.thost[1] + 16 * 64'(p), mem_read(x.thost[0] + 16 * 64'(p)) ^
                (((gbase ^ (gbase + 64'h20_0000)) >> 12) << 12));
      for (int h = 0; h < 2; h++) begin
        acr_amo_page[x.thost[h] + 16 * 64'(p)] = x.first + p;
        acr_amo_s2[x.thost[h] + 16 * 64'(p)] = 0;
      end
    end
    acr_ctxs[xi] = x;
  endfunction

  // Keep DEPTH requests in flight per client: writes from the first clients, reads from the others
  task automatic acr_traffic(int unsigned writers, int unsigned depth);
    int unsigned k;
    while (acr_feed) begin
      @(negedge clk);
      for (int unsigned i = 0; i < ALB_NCLI; i++)
        while (acr_feed && u_cli.out_count[i] + u_cli.queue[i].size() + (u_cli.req_valid[i] ? 1 : 0) < depth) begin
          k = brand(acr_va.size());
          send(i, acr_ctxs[acr_pctx[k]].id, acr_va[k] + 64'(brand(4096)), i < writers ? ALB_ACC_WRITE : ALB_ACC_READ);
        end
    end
  endtask

  // Rewrite phases of RWON cycles, each followed by a quiet phase of RWOFF cycles once the last
  // rewrite is made. Each rewrite phase starts with every leaf set to need its update again.
  task automatic acr_phases(int unsigned on_cycles, int unsigned off_cycles, string what);
    while (acr_feed) begin
      acr_active = 1;
      foreach (acr_va[k])
        if (!acr_r2_due.exists(k)) begin
          acr_r2_due[k] = 1;
          acr_schedule(cycle_now + 64'(brand(64)), 2, k);
        end
      for (int unsigned n = 0; n < on_cycles && acr_feed; n++) @(posedge clk);
      acr_active = 0;
      while (acr_at.size() != 0 || u_snp.writes_waiting() != 0) @(posedge clk);
      if (!acr_feed) break;
      acr_quiet_from = cycle_now;
      acr_quiet_phases++;
      $display("[%0d] %s: quiet phase %0d, %0d AtomicCompares so far (%0d in rewrite phases), %0d responses",
               cycle_now, what, acr_quiet_phases, acr_amos, acr_amos_active, u_cli.total_answered);
      for (int unsigned n = 0; n < off_cycles && acr_feed; n++) @(posedge clk);
      acr_quiet_from = 0;
    end
  endtask

  task automatic t_amo_close_reread();
    string what;
    string mode;
    int unsigned s2mode;
    int unsigned hs2mode;
    int unsigned pages;
    int unsigned writers;
    int unsigned depth;
    int unsigned lat;
    int unsigned reads;
    int unsigned s2flags;
    longint unsigned run;
    string bound_text;
    what = "amo_close_reread";
    mode = knob_s("MODE", "mix");
    if (mode != "mix" && mode != "sv39" && mode != "sv48" && mode != "hashed") begin
      tb_fail($sformatf("%s: +MODE=%s, expected mix, sv39, sv48 or hashed", what, mode));
      mode = "mix";
    end
    lat = knob("LAT", 30);
    coh_bring_up(lat, 1, 1, knob("BP", 5), 10);
    u_snp.snoop_always = 1;
    u_mem.amo_latency = knob("AMOLAT", 40);
    u_mem.amo_latency_max = knob("AMOLATMAX", 80);
    u_cli.quiet = 1;
    for (int i = 0; i < ALB_NCLI; i++) begin
      client_cfg(i, 8, 1);
      for (int t = 0; t < 256; t++) acr_late_at[i][t] = 64'hFFFF_FFFF_FFFF_FFFF;
    end
    pages = knob("PAGES", 3);
    if (pages < 1 || pages > 4) begin
      tb_fail($sformatf("%s: +PAGES=%0d, expected 1 to 4", what, pages));
      pages = 3;
    end
    writers = knob("WRITERS", 3);
    if (writers < 1 || writers >= ALB_NCLI) begin
      tb_fail($sformatf("%s: +WRITERS=%0d, expected 1 to %0d", what, writers, ALB_NCLI - 1));
      writers = 3;
    end
    depth = knob("DEPTH", 4);
    acr_dly = knob("DLY", 12);
    acr_rearm_lo = acr_dly + knob("REARM_LO", 150);
    acr_rearm_hi = acr_rearm_lo + knob("REARM_SPAN", 250);
    acr_r3_pct = knob("R3PCT", 20);
    acr_r4_pct = knob("R4PCT", 15);
    // With +S2D=0 the final pages' second-stage leaves start with D clear and lose D again
    s2flags = PTE_V | PTE_RWX | PTE_U | PTE_A | (knob("S2D", 1) != 0 ? PTE_D : 8'h0);
    acr_s2d_pct = knob("S2D", 1) != 0 ? 0 : 50;
    hs2mode = knob("HS2MODE", ALB_S2_SV39X4);
    run = 64'(knob("RUN", 30000));

    // The contexts
    if (mode == "mix" || mode == "sv39") acr_radix_ctx(1, ALB_S1_SV39, ALB_S2_SV39X4, pages, s2flags);
    if (mode == "mix" || mode == "sv48") acr_radix_ctx(2, ALB_S1_SV48, ALB_S2_SV48X4, pages, s2flags);
    if (mode == "mix" || mode == "hashed") acr_hashed_ctx(3, hs2mode, pages, s2flags);

    // Bound: a cold walk of the deepest context, every read waiting for the latency and the beats
    // of every read ID, plus the walk of a leaf table page again as a write, one AtomicCompare per
    // stage and the starve limit of 512 cycles for a walk context
    s2mode = (mode == "sv48" || mode == "mix") ? ALB_S2_SV48X4 : (mode == "hashed" ? hs2mode : ALB_S2_SV39X4);
    reads = (mode == "hashed" ? 1 : top_level(mode == "sv39" ? ALB_S1_SV39 : ALB_S1_SV48) + 1) *
            (top_level(s2mode) + 2) + 2 * (top_level(s2mode) + 1) + 1;
    acr_bound = 64'(knob("BOUND", int'(64'(reads + 1) * 64'(lat + ALB_BEATS * ALB_RD_IDS) +
                                       64'(2 * knob("AMOLATMAX", 80)) + 64'd512)));
    bound_text = $sformatf("bound %0d cycles = (%0d reads + 1) x (%0d latency + %0d beats x %0d read IDs) + 2 x %0d AtomicCompare latency + 512",
                           acr_bound, reads, lat, ALB_BEATS, ALB_RD_IDS, knob("AMOLATMAX", 80));
    $display("[%0d] %s: %s, %0d pages per context, %0d writers, %0d requests in flight per client, rewrites within %0d cycles of an AtomicCompare, leaf rewritten %0d to %0d cycles after it, quiet-phase %s",
             cycle_now, what, mode, pages, writers, depth, acr_dly, acr_rearm_lo, acr_rearm_hi, bound_text);

    // Traffic, with rewrite and quiet phases, then the drain
    acr_on = 1;
    acr_feed = 1;
    fork
      acr_traffic(writers, depth);
      acr_phases(knob("RWON", 5000), knob("RWOFF", int'(acr_bound) + 2000), what);
      begin
        wait_cycles(int'(run));
        acr_feed = 0;
      end
    join
    acr_active = 0;
    while (acr_at.size() != 0) @(posedge clk);
    agent_idle(what);
    acr_quiet_from = cycle_now;
    wait_idle(what);
    acr_quiet_from = 0;
    acr_on = 0;

    // Report and check that the stimulus happened
    for (int k = 0; k < 8; k++)
      if (u_cli.fault_count[k] != 0) $display("%s: %0d responses with fault %0d", what, u_cli.fault_count[k], k);
    $display("%s: %0d AtomicCompares issued (%0d to leaves, %0d to second-stage leaves, %0d others), %0d in rewrite phases, %0d mismatched, %0d failed",
             what, acr_amos, acr_amos_leaf, acr_amos_s2, acr_amos_other, acr_amos_active, u_mem.amo_mismatches,
             u_mem.amo_errors_sent);
    $display("%s: rewrites of final second-stage leaves %0d, of leaves %0d, of leaf-table second-stage leaves %0d, of pointers %0d, %0d dropped with the agent busy",
             what, acr_done[1], acr_done[2], acr_done[3], acr_done[4], acr_dropped);
    $display("%s: %0d reads accepted before an AtomicCompare to their leaf and answered after a later change of its final page",
             what, acr_spans);
    $display("%s: %0d quiet phases, %0d responses in them, the longest wait %0d cycles into one, %0d over the %s; the longest wait of any response %0d cycles",
             what, acr_quiet_phases, acr_quiet_answered, acr_worst_quiet, acr_late, bound_text, acr_worst);
    foreach (u_cli.ctx_accepted[id])
      if (!u_cli.ctx_answered.exists(id) || u_cli.ctx_answered[id] != u_cli.ctx_accepted[id])
        tb_fail($sformatf("%s: context %0d: %0d requests accepted, %0d answered", what, id, u_cli.ctx_accepted[id],
                          u_cli.ctx_answered.exists(id) ? u_cli.ctx_answered[id] : 0));
    if (acr_amos_active == 0) tb_fail($sformatf("%s: no AtomicCompare issued in a rewrite phase", what));
    if (acr_done[1] == 0 || acr_done[2] == 0) tb_fail($sformatf("%s: no rewrite of a final page or a leaf was made", what));
    if (acr_quiet_phases == 0) tb_fail($sformatf("%s: no quiet phase, raise +RUN", what));
    agent_report(what);
  endtask

  initial begin : run_amo_close_reread
    wait (test_go);
    if (test_name == "amo_close_reread") begin
      test_found = 1'b1;
      t_amo_close_reread();
      test_done = 1'b1;
    end
  end
