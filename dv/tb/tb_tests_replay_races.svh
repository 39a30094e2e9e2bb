// Replay point, restart race, pin and record capacity tests

  // Reads, first beats, snoops and the response of client 0 while a case is armed
  localparam int RR_IDS = 1 << ALB_AXI_ID_W;
  bit rr_armed;
  longint unsigned rr_ar_cycle[$];
  longint unsigned rr_ar_line[$];
  longint unsigned rr_beat_cycle[$];
  longint unsigned rr_beat_line[$];
  longint unsigned rr_ac_cycle[$];
  longint unsigned rr_ac_line[$];
  longint unsigned rr_cr_cycle[$];
  longint unsigned rr_read_line[RR_IDS];
  int unsigned rr_read_beats[RR_IDS];
  longint unsigned rr_rsp_ppn;
  int unsigned rr_rsp_fault;
  longint unsigned rr_rsp_cycle;
  longint unsigned rr_acc_cycle;
  string rr_name[longint unsigned];

  always @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready) begin
      rr_read_line[m_axi_arid] = 64'(m_axi_araddr) >> 6;
      rr_read_beats[m_axi_arid] = 0;
      if (rr_armed) begin
        rr_ar_cycle.push_back(cycle_now);
        rr_ar_line.push_back(64'(m_axi_araddr) >> 6);
      end
    end
    if (m_axi_rvalid && m_axi_rready) begin
      if (rr_armed && rr_read_beats[m_axi_rid] == 0) begin
        rr_beat_cycle.push_back(cycle_now);
        rr_beat_line.push_back(rr_read_line[m_axi_rid]);
      end
      rr_read_beats[m_axi_rid]++;
    end
    if (rr_armed && snp_ac_valid && snp_ac_ready) begin
      rr_ac_cycle.push_back(cycle_now);
      rr_ac_line.push_back(64'(snp_ac_addr) >> 6);
    end
    if (rr_armed && snp_cr_valid && snp_cr_ready) rr_cr_cycle.push_back(cycle_now);
    if (rr_armed && cl_req_valid[0] && cl_req_ready[0]) rr_acc_cycle = cycle_now;
    if (rr_armed && cl_rsp_valid[0]) begin
      rr_rsp_ppn = 64'(cl_rsp_ppn[0+:ALB_PPN_W]);
      rr_rsp_fault = int'(cl_rsp_fault[0+:ALB_FAULT_W]);
      rr_rsp_cycle = cycle_now;
    end
  end

  // Start recording one case
  function automatic void rr_arm();
    rr_ar_cycle.delete();
    rr_ar_line.delete();
    rr_beat_cycle.delete();
    rr_beat_line.delete();
    rr_ac_cycle.delete();
    rr_ac_line.delete();
    rr_cr_cycle.delete();
    rr_rsp_cycle = 0;
    rr_acc_cycle = 0;
    rr_armed = 1;
  endfunction

  function automatic string rr_line_name(longint unsigned line);
    return rr_name.exists(line) ? rr_name[line] : "other";
  endfunction

  // Reads of a line at or after a cycle
  function automatic int unsigned rr_reads_after(longint unsigned line, longint unsigned from);
    int unsigned n;
    n = 0;
    foreach (rr_ar_line[k]) if (rr_ar_line[k] == line && rr_ar_cycle[k] >= from) n++;
    return n;
  endfunction

  // Wait for a read of a line, at most a number of cycles
  task automatic rr_wait_read(longint unsigned line, longint unsigned from, int unsigned limit, string what);
    longint unsigned start;
    start = cycle_now;
    while (rr_reads_after(line, from) == 0 && cycle_now - start < limit) @(posedge clk);
    if (rr_reads_after(line, from) == 0)
      tb_fail($sformatf("%s: no read of line %h (%s) within %0d cycles", what, line << 6, rr_line_name(line), limit));
  endtask

  // ---------------------------------------------------------------------------
  // Radix paths whose every table (and, under a second stage, every guest table page and final
  // page) has a 4 TiB guest-physical region of its own, so that each sub-walk reads second-stage
  // lines that no other sub-walk reads

  int unsigned rr_region;
  localparam bit [7:0] RR_F2_TABLE = PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD;
  localparam bit [7:0] RR_F2_PAGE = PTE_V | PTE_RWX | PTE_U | PTE_AD;
  localparam bit [7:0] RR_LEAF = PTE_V | PTE_RWX | PTE_AD;

  // Table page: its address in the first stage's space, and the host page that holds it
  function automatic longint unsigned rr_table(ctx_t c, bit nested, output longint unsigned host);
    longint unsigned gpa;
    host = alloc_pages(1, 1);
    if (!nested) return host;
    rr_region++;
    gpa = (64'(rr_region) << 42) | ((brand64() & 64'h3FFF_FFFF) << 12);
    s2_leaf(c, gpa, ALB_SIZE_4K, host >> 12, RR_F2_TABLE);
    return gpa;
  endfunction

  // Final page: the PPN that the first-stage leaf carries for a host page
  function automatic longint unsigned rr_page(ctx_t c, bit nested, longint unsigned host_ppn);
    longint unsigned gpa;
    if (!nested) return host_ppn;
    rr_region++;
    gpa = (64'(rr_region) << 42) | ((brand64() & 64'h3FFF_FFFF) << 12);
    s2_leaf(c, gpa, ALB_SIZE_4K, host_ppn, RR_F2_PAGE);
    return gpa >> 12;
  endfunction

  function automatic longint unsigned rr_slot(longint unsigned host, longint unsigned va, int level, int top);
    return host + 8 * 64'(table_index(va, level, top, 0));
  endfunction

  // Tables of the path being built, by level
  longint unsigned rr_tbl[5];
  longint unsigned rr_host[5];

  // Path below the table of level from: fresh tables for the levels under it and a 4 KiB leaf.
  // With link clear the PTE in the table of level from is left for the test to write.
  function automatic void rr_path_below(ctx_t c, bit nested, longint unsigned va, int from, int top,
                                        longint unsigned leaf_ppn, bit link);
    for (int l = from - 1; l >= 0; l--) begin
      rr_tbl[l] = rr_table(c, nested, rr_host[l]);
      if (link || l + 1 < from) mem_write(rr_slot(rr_host[l+1], va, l + 1, top), make_pte(rr_tbl[l] >> 12, PTE_V));
    end
    mem_write(rr_slot(rr_host[0], va, 0, top), make_pte(leaf_ppn, RR_LEAF));
  endfunction

  // Context of a radix case with its own root table
  function automatic ctx_t rr_radix_ctx(int unsigned id, int unsigned mode, bit nested);
    ctx_t c;
    c = nested ? nested_ctx(id, mode, ALB_S2_SV48X4, 0, 0) : new_radix_ctx(id, mode, 0, 0, 0);
    rr_region = 0;
    rr_tbl[top_level(mode)] = rr_table(c, nested, rr_host[top_level(mode)]);
    c.s1root = rr_tbl[top_level(mode)] >> 12;
    write_ctx(id, c);
    coh_ctxs[id] = c;
    if (nested) nctx[id] = c;
    return c;
  endfunction

  // Name the lines of a radix path and of its sub-walks
  function automatic void rr_name_path(ctx_t c, bit nested, longint unsigned va, int top, longint unsigned final_gppn,
                                       string tag);
    for (int l = 0; l <= top; l++) begin
      rr_name[rr_slot(rr_host[l], va, l, top) >> 6] = $sformatf("%sfirst-stage level %0d", tag, l);
      if (nested)
        for (int s = 0; s < 4; s++)
          rr_name[s2_slot(c, rr_tbl[l], s) >> 6] = $sformatf("%ssub-walk of the level %0d table, level %0d", tag, l, s);
    end
    if (nested)
      for (int s = 0; s < 4; s++) rr_name[s2_slot(c, final_gppn << 12, s) >> 6] = $sformatf("%sfinal sub-walk level %0d", tag, s);
  endfunction

  // ---------------------------------------------------------------------------
  // Walk-cache and line-buffer flood: walks of one Sv39 context over fresh leaf tables 2 MiB
  // apart, each of which makes a walk-cache entry of its own

  localparam int unsigned RR_FLOOD_CTX = 1000;
  int unsigned rr_flood_pages;
  int unsigned rr_flood_next;

  function automatic longint unsigned rr_flood_va(int unsigned round, int unsigned k);
    return slot_va(ALB_S1_SV39, 64'(16 + round)) + 64'(k) * 64'h20_0000;
  endfunction

  function automatic void rr_flood_build(int unsigned rounds, int unsigned pages);
    coh_ctxs[RR_FLOOD_CTX] = new_radix_ctx(RR_FLOOD_CTX, ALB_S1_SV39, 0, 0, 0);
    for (int unsigned r = 0; r < rounds; r++)
      for (int unsigned k = 0; k < pages; k++)
        map_page(coh_ctxs[RR_FLOOD_CTX], rr_flood_va(r, k), ALB_SIZE_4K, 64'hA_0000 + 64'(r * pages + k), RR_LEAF);
    rr_flood_pages = pages;
    rr_flood_next = 0;
  endfunction

  // Send flood walks until they are all sent or the budget of cycles is spent, and wait for them
  task automatic rr_flood(longint unsigned budget, output int unsigned sent);
    longint unsigned start;
    int unsigned client;
    start = cycle_now;
    sent = 0;
    while (sent < rr_flood_pages && cycle_now - start < budget) begin
      client = 1 + sent % (ALB_NCLI - 1);
      if (u_cli.queue[client].size() < 2) begin
        send(client, RR_FLOOD_CTX, rr_flood_va(rr_flood_next, sent), ALB_ACC_READ);
        sent++;
      end else begin
        @(posedge clk);
      end
    end
    rr_flood_next++;
    @(posedge clk);
    while (rp_others_busy()) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reads after a snoop of the level 1 line (or of the third bucket of a chain)

  int unsigned lr_cases;
  int unsigned lr_failed;

  // Snoop one consumed line by a rewrite that keeps every word, while the walk waits at the slow line,
  // and check the reads that follow: none of a line above the restart point, one of the snooped line
  task automatic lr_case(string what, int unsigned id, longint unsigned va, longint unsigned expect_ppn,
                         longint unsigned snoop_addr, longint unsigned slow_line, longint unsigned above[$]);
    longint unsigned ac;
    longint unsigned snoop_line;
    int unsigned answered;
    int unsigned count[longint unsigned];
    int unsigned crs;
    int unsigned bad;
    int unsigned flooded;
    longint unsigned first;
    int errors_before;
    errors_before = errors;
    snoop_line = snoop_addr >> 6;
    rr_arm();
    u_mem.line_latency[slow_line] = knob("SLOW", 18000);
    answered = u_cli.answered[0];
    send(0, id, va, ALB_ACC_READ);
    rr_wait_read(slow_line, 0, 20000, what);

    // Push the walk's lines out of the line buffer and its unpinned entries out of the walk cache
    rr_flood(64'(knob("SLOW", 18000) * 2 / 3), flooded);
    $display("[%0d] %s: the walk waits at %h (%s), %0d flood walks done", cycle_now, what, slow_line << 6,
             rr_line_name(slow_line), flooded);
    if (u_cli.answered[0] != answered) tb_fail($sformatf("%s: the walk ended before the snoop, raise +SLOW", what));

    // The rewrite keeps the word, so every image maps the page the same way
    crs = u_snp.cr_count;
    agent_write(snoop_addr, mem_read(snoop_addr));
    wait_cr(crs, what);
    ac = u_snp.last_ac_cycle;
    wait_idle(what);
    agent_idle(what);
    rr_armed = 0;
    u_mem.line_latency.delete(slow_line);

    // Reads per line after the AC
    foreach (rr_ar_line[k]) begin
      if (rr_ar_cycle[k] < ac) continue;
      if (!count.exists(rr_ar_line[k])) count[rr_ar_line[k]] = 0;
      count[rr_ar_line[k]]++;
    end
    bad = 0;
    foreach (above[a])
      if (count.exists(above[a])) begin
        bad++;
        first = 0;
        foreach (rr_ar_line[k]) if (rr_ar_line[k] == above[a] && rr_ar_cycle[k] >= ac && first == 0) first = rr_ar_cycle[k];
        tb_fail($sformatf("%s: %0d reads of line %h (%s) from %0d on, after the snoop of %h (%s) at %0d, above the restart point",
                          what, count[above[a]], above[a] << 6, rr_line_name(above[a]), first, snoop_line << 6,
                          rr_line_name(snoop_line), ac));
      end
    if (!count.exists(snoop_line))
      tb_fail($sformatf("%s: no read of the snooped line %h after its snoop, so the walk did not replay", what,
                        snoop_line << 6));
    if (rr_rsp_cycle == 0 || rr_rsp_fault != 0 || rr_rsp_ppn != expect_ppn)
      tb_fail($sformatf("%s: response at %0d fault %0d ppn %h, expected ppn %h", what, rr_rsp_cycle, rr_rsp_fault,
                        rr_rsp_ppn, expect_ppn));
    $display("%s: snoop of %h (%s) at %0d, response at %0d ppn %h, %0d lines above the restart point read again",
             what, snoop_line << 6, rr_line_name(snoop_line), ac, rr_rsp_cycle, rr_rsp_ppn, bad);
    foreach (count[line])
      if (rr_name.exists(line)) $display("%s:   %0d reads of %h (%s)", what, count[line], line << 6, rr_line_name(line));
    lr_cases++;
    if (errors != errors_before) lr_failed++;
  endtask

  // Sv48, alone or over Sv48x4, held at its level 0 PTE with the level 1 line snooped
  task automatic lr_radix(int unsigned id, bit nested);
    ctx_t c;
    string what;
    longint unsigned va;
    longint unsigned final_ppn;
    longint unsigned host_ppn;
    longint unsigned above[$];
    what = nested ? "replay_level_reads Sv48 over Sv48x4" : "replay_level_reads Sv48";
    c = rr_radix_ctx(id, ALB_S1_SV48, nested);
    va = canon((brand64() & 64'h0000_7FFF_FFFF_F000) | (64'(id % 200 + 1) << 39), ALB_S1_SV48);
    host_ppn = 64'hB_0000 + 64'(id);
    final_ppn = rr_page(c, nested, host_ppn);
    rr_path_below(c, nested, va, 3, 3, final_ppn, 1);
    rr_name_path(c, nested, va, 3, final_ppn, "");
    above.push_back(rr_slot(rr_host[3], va, 3, 3) >> 6);
    above.push_back(rr_slot(rr_host[2], va, 2, 3) >> 6);
    // Under a second stage the sub-walks of the root, level 2 and level 1 table pages come before
    // the read of the level 1 PTE
    if (nested)
      for (int l = 1; l <= 3; l++)
        for (int s = 0; s < 4; s++) above.push_back(s2_slot(c, rr_tbl[l], s) >> 6);
    lr_case(what, id, va, host_ppn, rr_slot(rr_host[1], va, 1, 3), rr_slot(rr_host[0], va, 0, 3) >> 6, above);
  endtask

  // Hashed, a 2 MiB probe over a chain of two that misses, then a 4 KiB probe over a chain of four
  // that hits in its last bucket, with the third bucket of the chain snooped
  task automatic lr_hashed(int unsigned id);
    ctx_t c;
    longint unsigned va;
    longint unsigned head[2];
    longint unsigned chain[4];
    longint unsigned gppn;
    longint unsigned host_ppn;
    longint unsigned above[$];
    bit distinct;
    c = hs_ctx(id, 0, 8, 8, 2, 15'(ALB_SIZE_2M) | (15'(ALB_SIZE_4K) << 3), 0, 0);
    coh_ctxs[id] = c;
    distinct = 0;
    for (int tries = 0; tries < 1000 && !distinct; tries++) begin
      va = brand64() & 64'h00FF_FFFF_FFFF_F000;
      head[0] = hash_index(va, ALB_SIZE_2M, id, c.hlog2);
      head[1] = hash_index(va, ALB_SIZE_4K, id, c.hlog2);
      distinct = head[0] != head[1];
    end
    hs_set_next(c, head[0], 64'h130 | (64'h1 << 31));
    rr_name[hs_bucket(c, head[0]) >> 6] = "2 MiB probe, bucket 0";
    rr_name[hs_bucket(c, 64'h130) >> 6] = "2 MiB probe, bucket 1";
    above.push_back(hs_bucket(c, head[0]) >> 6);
    above.push_back(hs_bucket(c, 64'h130) >> 6);
    chain = '{head[1], 64'h110, 64'h111, 64'h112};
    for (int b = 0; b < 4; b++) begin
      if (b < 3) hs_set_next(c, chain[b], chain[b+1] | (64'h1 << 31));
      rr_name[hs_bucket(c, chain[b]) >> 6] = $sformatf("4 KiB probe, bucket %0d", b);
    end
    above.push_back(hs_bucket(c, chain[0]) >> 6);
    above.push_back(hs_bucket(c, chain[1]) >> 6);
    gppn = hs_guest_page(id, va, ALB_SIZE_4K, ALB_SIZE_4K, RR_F2_PAGE, host_ppn);
    void'(hs_put(c, id, chain[3], 2, va, ALB_SIZE_4K, gppn, RR_LEAF));
    lr_case("replay_level_reads hashed", id, va, host_ppn, hs_bucket(c, chain[2]) + 16,
            hs_bucket(c, chain[3]) >> 6, above);
  endtask

  // +KIND=0 single-stage, 1 nested, 2 hashed, all three by default
  task automatic t_replay_level_reads();
    int only;
    int unsigned id;
    only = knob("KIND", -1);
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    apb_write(ALB_REG_CTX_NUM, 1024);
    rr_flood_build(3, knob("FLOOD", 320));
    id = 1;
    for (int kind = 0; kind < 3; kind++) begin
      if (only >= 0 && kind != only) continue;
      case (kind)
        0: lr_radix(id, 0);
        1: lr_radix(id, 1);
        default: lr_hashed(id);
      endcase
      id++;
    end
    $display("replay_level_reads: %0d cases, %0d failed", lr_cases, lr_failed);
    agent_report("replay_level_reads");
  endtask

  initial begin : run_replay_level_reads
    wait (test_go);
    if (test_name == "replay_level_reads") begin
      test_found = 1'b1;
      t_replay_level_reads();
      test_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Two rewrites of one walk's path snooped one to three cycles apart. The upper one moves the path
  // to fresh tables that map the page to B, the lower one makes the old path below it map to C.
  // Memory holds A until the first CR and B after it, never C.

  localparam int SR_SV48 = 0;
  localparam int SR_NESTED = 1;
  localparam int SR_HASHED = 2;
  localparam int SR_HASHED_S2 = 3;

  int unsigned sr_cases[4];
  int unsigned sr_failed[4];
  int unsigned sr_upper_in_flight[4];
  int unsigned sr_both_in_flight[4];
  int unsigned sr_new_page[4];
  int unsigned sr_mixed[4];

  // The case under construction
  longint unsigned sr_va;
  longint unsigned sr_ppn[3];
  longint unsigned sr_addr[2];
  longint unsigned sr_data[2];
  string sr_where[2];
  int unsigned sr_reads;

  function automatic string sr_kind_name(int kind);
    case (kind)
      SR_SV48: return "Sv48";
      SR_NESTED: return "Sv48 over Sv48x4";
      SR_HASHED: return "hashed";
      default: return "hashed over Sv48x4";
    endcase
  endfunction

  // Radix path and its rewrites
  function automatic void sr_build_radix(int unsigned id, bit nested);
    ctx_t c;
    longint unsigned old_tbl[5];
    longint unsigned old_host[5];
    longint unsigned final_ppn[3];
    longint unsigned copy;
    longint unsigned ct_tbl;
    longint unsigned ct_host;
    int upper;
    int lower;
    c = rr_radix_ctx(id, ALB_S1_SV48, nested);
    sr_va = canon(brand64() & 64'h0000_FFFF_FFFF_F000, ALB_S1_SV48);
    for (int k = 0; k < 3; k++) begin
      sr_ppn[k] = 64'h7_0000 + 64'(id) * 4 + 64'(k);
      final_ppn[k] = rr_page(c, nested, sr_ppn[k]);
    end
    rr_path_below(c, nested, sr_va, 3, 3, final_ppn[0], 1);
    old_tbl = rr_tbl;
    old_host = rr_host;

    // Upper: the PTE of level 3 or 2 moved to a fresh path to B
    upper = 2 + int'(brand(2));
    rr_path_below(c, nested, sr_va, upper, 3, final_ppn[1], 0);
    sr_addr[0] = rr_slot(old_host[upper], sr_va, upper, 3);
    sr_data[0] = make_pte(rr_tbl[upper-1] >> 12, PTE_V);
    sr_where[0] = $sformatf("first-stage level %0d PTE", upper);

    // Lower: the old level 1 PTE to a leaf table for C, the old leaf to C, or under a second stage the
    // leaf of the old level 0 table page to a copy that maps C, or the leaf of the old final page to C
    lower = int'(brand(nested ? 4 : 2));
    case (lower)
      0: begin
        ct_tbl = rr_table(c, nested, ct_host);
        mem_write(rr_slot(ct_host, sr_va, 0, 3), make_pte(final_ppn[2], RR_LEAF));
        sr_addr[1] = rr_slot(old_host[1], sr_va, 1, 3);
        sr_data[1] = make_pte(ct_tbl >> 12, PTE_V);
        sr_where[1] = "first-stage level 1 PTE";
      end
      1: begin
        sr_addr[1] = rr_slot(old_host[0], sr_va, 0, 3);
        sr_data[1] = make_pte(final_ppn[2], RR_LEAF);
        sr_where[1] = "first-stage leaf";
      end
      2: begin
        copy = alloc_pages(1, 1);
        for (int unsigned i = 0; i < 512; i++) mem_write(copy + 8 * i, mem_read(old_host[0] + 8 * i));
        mem_write(rr_slot(copy, sr_va, 0, 3), make_pte(final_ppn[2], RR_LEAF));
        sr_addr[1] = s2_slot(c, old_tbl[0], 0);
        sr_data[1] = make_pte(copy >> 12, RR_F2_TABLE);
        sr_where[1] = "second-stage leaf of the level 0 table page";
      end
      default: begin
        sr_addr[1] = s2_slot(c, final_ppn[0] << 12, 0);
        sr_data[1] = make_pte(sr_ppn[2], RR_F2_PAGE);
        sr_where[1] = "second-stage leaf of the final page";
      end
    endcase
    sr_reads = nested ? 25 : 5;
  endfunction

  // Hashed: a 2 MiB probe over a chain of two that misses, then a 4 KiB probe whose chain H, O1, O2
  // hits A in O2. The upper rewrite makes the 2 MiB probe hit B, or turns the chain at H or O1 to
  // buckets that hit B. The lower rewrite makes O2's entry map C.
  function automatic void sr_build_hashed(int unsigned id, bit nested);
    ctx_t c;
    longint unsigned head[2];
    longint unsigned gppn[3];
    longint unsigned addr;
    bit distinct;
    int upper;
    c = hs_ctx(id, nested ? ALB_S2_SV48X4 : 0, 8, 8, 2, 15'(ALB_SIZE_2M) | (15'(ALB_SIZE_4K) << 3), 0, 0);
    coh_ctxs[id] = c;
    distinct = 0;
    for (int tries = 0; tries < 1000 && !distinct; tries++) begin
      sr_va = brand64() & 64'h00FF_FFFF_FFFF_F000;
      head[0] = hash_index(sr_va, ALB_SIZE_2M, id, c.hlog2);
      head[1] = hash_index(sr_va, ALB_SIZE_4K, id, c.hlog2);
      distinct = head[0] != head[1];
    end
    hs_set_next(c, head[0], 64'h130 | (64'h1 << 31));
    hs_set_next(c, head[1], 64'h110 | (64'h1 << 31));
    hs_set_next(c, 64'h110, 64'h111 | (64'h1 << 31));
    hs_set_next(c, 64'h120, 64'h121 | (64'h1 << 31));
    gppn[0] = hs_guest_page(id, sr_va, ALB_SIZE_4K, ALB_SIZE_4K, RR_F2_PAGE, sr_ppn[0]);
    void'(hs_put(c, id, 64'h111, 2, sr_va, ALB_SIZE_4K, gppn[0], RR_LEAF));
    gppn[2] = hs_guest_page(id, sr_va, ALB_SIZE_4K, ALB_SIZE_4K, RR_F2_PAGE, sr_ppn[2]);
    addr = hs_bucket(c, 64'h111) + 32;
    sr_addr[1] = addr;
    sr_data[1] = (mem_read(addr) & 64'hFF00_0000_0000_0000) | hs_low(gppn[2], ALB_SIZE_4K, RR_LEAF);
    sr_where[1] = "4 KiB probe, entry of bucket 2";

    // Each NEXT change lies in the low byte of the index, so it is one word of entry 0
    upper = int'(brand(3));
    case (upper)
      0: begin
        gppn[1] = hs_guest_page(id, sr_va, ALB_SIZE_2M, ALB_SIZE_4K, RR_F2_PAGE, sr_ppn[1]);
        addr = hs_put(c, id, head[0], 1, sr_va, ALB_SIZE_2M, gppn[1], RR_LEAF & ~PTE_V);
        sr_addr[0] = addr;
        sr_data[0] = mem_read(addr) | 64'(PTE_V);
        sr_where[0] = "2 MiB probe, entry of bucket 0";
      end
      1: begin
        gppn[1] = hs_guest_page(id, sr_va, ALB_SIZE_4K, ALB_SIZE_4K, RR_F2_PAGE, sr_ppn[1]);
        void'(hs_put(c, id, 64'h121, 1, sr_va, ALB_SIZE_4K, gppn[1], RR_LEAF));
        addr = hs_bucket(c, head[1]);
        sr_addr[0] = addr;
        sr_data[0] = (mem_read(addr) & 64'h00FF_FFFF_FFFF_FFFF) | (64'h20 << 56);
        sr_where[0] = "4 KiB probe, chain pointer of bucket 0";
      end
      default: begin
        gppn[1] = hs_guest_page(id, sr_va, ALB_SIZE_4K, ALB_SIZE_4K, RR_F2_PAGE, sr_ppn[1]);
        void'(hs_put(c, id, 64'h121, 1, sr_va, ALB_SIZE_4K, gppn[1], RR_LEAF));
        addr = hs_bucket(c, 64'h110);
        sr_addr[0] = addr;
        sr_data[0] = (mem_read(addr) & 64'h00FF_FFFF_FFFF_FFFF) | (64'h21 << 56);
        sr_where[0] = "4 KiB probe, chain pointer of bucket 1";
      end
    endcase
    sr_reads = nested ? 14 : 6;
  endfunction

  // One case: the upper rewrite d cycles after the walk's read number n, the lower one gap cycles later
  task automatic sr_case(int unsigned id, int kind, int gap);
    string what;
    longint unsigned start;
    longint unsigned exp_ppn[2];
    int unsigned exp_fault[2];
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    int unsigned n;
    int unsigned d;
    int unsigned crs;
    int errors_before;
    bit in_flight[2];
    errors_before = errors;
    if (kind == SR_SV48 || kind == SR_NESTED) sr_build_radix(id, kind == SR_NESTED);
    else sr_build_hashed(id, kind == SR_HASHED_S2);
    n = 1 + brand(sr_reads);
    d = brand(knob("LAT", 100) + 20);
    what = $sformatf("replay_snoop_pair %s ctx %0d, %s then %s %0d cycles later, after read %0d plus %0d cycles",
                     sr_kind_name(kind), id, sr_where[0], sr_where[1], gap, n, d);
    void'(alb_model_expect(id, sr_va, ALB_ACC_READ, cycle_now, exp_fault[0], exp_ppn[0], size, span, perm));

    // Start the walk and wait for the chosen point
    rr_arm();
    send(0, id, sr_va, ALB_ACC_READ);
    start = cycle_now;
    while (rr_rsp_cycle == 0 && cycle_now - start < 20000 &&
           (rr_ar_line.size() < n || cycle_now < rr_ar_cycle[n-1] + 64'(d)))
      @(posedge clk);

    // Two rewrites whose snoops are accepted gap cycles apart
    crs = u_snp.cr_count;
    @(negedge clk);
    agent_write(sr_addr[0], sr_data[0]);
    repeat (gap) @(negedge clk);
    agent_write(sr_addr[1], sr_data[1]);
    wait_cr(crs + 1, what);
    wait_idle(what);
    agent_idle(what);
    rr_armed = 0;
    void'(alb_model_expect(id, sr_va, ALB_ACC_READ, cycle_now, exp_fault[1], exp_ppn[1], size, span, perm));

    // Check the stimulus: the images before and after, and the snoop spacing
    if (exp_fault[0] != 0 || exp_ppn[0] != sr_ppn[0] || exp_fault[1] != 0 || exp_ppn[1] != sr_ppn[1])
      tb_fail($sformatf("%s: the model gives %h (fault %0d) before and %h (fault %0d) after, the case was built for %h and %h",
                        what, exp_ppn[0], exp_fault[0], exp_ppn[1], exp_fault[1], sr_ppn[0], sr_ppn[1]));
    if (rr_ac_cycle.size() != 2 || rr_ac_line[0] != sr_addr[0] >> 6 || rr_ac_line[1] != sr_addr[1] >> 6)
      tb_fail($sformatf("%s: %0d snoops accepted, two expected, of %h and %h", what, rr_ac_cycle.size(),
                        sr_addr[0] >> 6 << 6, sr_addr[1] >> 6 << 6));
    else if (rr_ac_cycle[1] - rr_ac_cycle[0] != 64'(gap))
      tb_fail($sformatf("%s: snoops accepted at %0d and %0d, not %0d cycles apart", what, rr_ac_cycle[0],
                        rr_ac_cycle[1], gap));

    // The response must carry A or B
    for (int k = 0; k < 2; k++)
      in_flight[k] = rr_ac_cycle.size() > k && rr_ac_cycle[k] > rr_acc_cycle && rr_ac_cycle[k] < rr_rsp_cycle;
    if (rr_rsp_cycle == 0) begin
      tb_fail($sformatf("%s: no response seen", what));
    end else if (rr_rsp_fault != 0 || (rr_rsp_ppn != sr_ppn[0] && rr_rsp_ppn != sr_ppn[1])) begin
      if (rr_rsp_fault == 0 && rr_rsp_ppn == sr_ppn[2]) sr_mixed[kind]++;
      tb_fail($sformatf("%s: response at %0d fault %0d ppn %h, legal %h or %h, %h is the old path below the lower rewrite",
                        what, rr_rsp_cycle, rr_rsp_fault, rr_rsp_ppn, sr_ppn[0], sr_ppn[1], sr_ppn[2]));
    end
    if (rr_rsp_ppn == sr_ppn[1]) sr_new_page[kind]++;
    if (in_flight[0]) sr_upper_in_flight[kind]++;
    if (in_flight[0] && in_flight[1]) sr_both_in_flight[kind]++;
    $display("[%0d] %s: accepted at %0d, %0d reads, snoops at %0d and %0d%s, response at %0d ppn %h (%s)", cycle_now,
             what, rr_acc_cycle, rr_ar_line.size(), rr_ac_cycle.size() > 0 ? rr_ac_cycle[0] : 0,
             rr_ac_cycle.size() > 1 ? rr_ac_cycle[1] : 0, in_flight[1] ? ", both in flight" :
             in_flight[0] ? ", the first in flight" : "", rr_rsp_cycle, rr_rsp_ppn,
             rr_rsp_ppn == sr_ppn[0] ? "A" : rr_rsp_ppn == sr_ppn[1] ? "B" : rr_rsp_ppn == sr_ppn[2] ? "C" : "other");
    sr_cases[kind]++;
    if (errors != errors_before) sr_failed[kind]++;
  endtask

  // +MODES selects the kinds by bit (Sv48, nested, hashed, hashed over a second stage), +CASES the
  // cases of each, and +SNPGAP one gap
  task automatic t_replay_snoop_pair();
    int modes;
    int cases;
    int only_gap;
    int unsigned id;
    modes = knob("MODES", 15);
    cases = knob("CASES", 24);
    only_gap = knob("SNPGAP", 0);
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    apb_write(ALB_REG_CTX_NUM, 1024);
    id = 1;
    for (int kind = 0; kind < 4; kind++) begin
      if (((modes >> kind) & 1) == 0) continue;
      for (int k = 0; k < cases; k++) begin
        sr_case(id, kind, only_gap != 0 ? only_gap : 1 + k % 3);
        id++;
      end
      $display("replay_snoop_pair %s: %0d cases, %0d failed, first snoop in flight in %0d, both in %0d, %0d returned B, %0d returned C",
               sr_kind_name(kind), sr_cases[kind], sr_failed[kind], sr_upper_in_flight[kind],
               sr_both_in_flight[kind], sr_new_page[kind], sr_mixed[kind]);
      if (sr_both_in_flight[kind] == 0)
        tb_fail($sformatf("replay_snoop_pair %s: no case had both snoops land while its walk was in flight",
                          sr_kind_name(kind)));
    end
    agent_report("replay_snoop_pair");
  endtask

  initial begin : run_replay_snoop_pair
    wait (test_go);
    if (test_name == "replay_snoop_pair") begin
      test_found = 1'b1;
      t_replay_snoop_pair();
      test_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // A nested walk that starts from a walk-cache entry, replayed from its final sub-walk, and then
  // hit by a rewrite of the first-stage PTE that the entry was built from

  int unsigned pf_cases;
  int unsigned pf_failed;
  int unsigned pf_from_cache;
  int unsigned pf_judged;

  task automatic pf_case(int unsigned id, int s2_level, int gap);
    ctx_t c;
    string what;
    longint unsigned va;
    longint unsigned va_warm;
    longint unsigned host_ppn[3];
    longint unsigned final_ppn[3];
    longint unsigned old_tbl[5];
    longint unsigned old_host[5];
    longint unsigned upper_addr;
    longint unsigned upper_data;
    longint unsigned snoop_addr;
    longint unsigned slow_line;
    longint unsigned upper_cr;
    longint unsigned first_slow_beat;
    longint unsigned exp_ppn[2];
    int unsigned exp_fault[2];
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    int unsigned crs;
    int unsigned answered;
    int unsigned upper_reads;
    int errors_before;
    errors_before = errors;
    what = $sformatf("replay_pins_final ctx %0d, final sub-walk level %0d snooped, upper rewrite %0d cycles after its CR",
                     id, s2_level, gap);

    // Path to A and a warm page in another line of the same leaf table
    c = rr_radix_ctx(id, ALB_S1_SV48, 1);
    va = canon(brand64() & 64'h0000_FFFF_FFFF_F000, ALB_S1_SV48) & ~64'h8000;
    va_warm = va | 64'h8000;
    for (int k = 0; k < 3; k++) begin
      host_ppn[k] = 64'h8_0000 + 64'(id) * 4 + 64'(k);
      final_ppn[k] = rr_page(c, 1, host_ppn[k]);
    end
    rr_path_below(c, 1, va, 3, 3, final_ppn[0], 1);
    mem_write(rr_slot(rr_host[0], va_warm, 0, 3), make_pte(final_ppn[2], RR_LEAF));
    rr_name_path(c, 1, va, 3, final_ppn[0], "");
    old_tbl = rr_tbl;
    old_host = rr_host;

    // A fresh leaf table that maps the page to B, reached once the level 1 PTE is rewritten
    rr_path_below(c, 1, va, 1, 3, final_ppn[1], 0);
    upper_addr = rr_slot(old_host[1], va, 1, 3);
    upper_data = make_pte(rr_tbl[0] >> 12, PTE_V);
    snoop_addr = s2_slot(c, final_ppn[0] << 12, s2_level);
    slow_line = s2_slot(c, final_ppn[0] << 12, 0) >> 6;
    void'(alb_model_expect(id, va, ALB_ACC_READ, cycle_now, exp_fault[0], exp_ppn[0], size, span, perm));

    // Warm the walk cache down to the leaf table
    send(0, id, va_warm, ALB_ACC_READ);
    wait_idle({what, " warm-up"});

    // The walk, held at the leaf line of its final sub-walk
    rr_arm();
    u_mem.line_latency[slow_line] = knob("SLOW", 1500);
    answered = u_cli.answered[0];
    send(0, id, va, ALB_ACC_READ);
    rr_wait_read(slow_line, 0, 20000, what);
    repeat (knob("SETTLE", 8)) @(posedge clk);
    if (u_cli.answered[0] != answered) tb_fail($sformatf("%s: the walk ended before the snoops, raise +SLOW", what));
    upper_reads = 0;
    for (int l = 1; l <= 3; l++) upper_reads += rr_reads_after(rr_slot(old_host[l], va, l, 3) >> 6, 0);

    // A rewrite of the final sub-walk's line that keeps its word, then the rewrite of the level 1 PTE
    crs = u_snp.cr_count;
    agent_write(snoop_addr, mem_read(snoop_addr));
    wait_cr(crs, what);
    repeat (gap) @(posedge clk);
    crs = u_snp.cr_count;
    agent_write(upper_addr, upper_data);
    wait_cr(crs, what);
    upper_cr = u_snp.last_cr_cycle;
    wait_idle(what);
    agent_idle(what);
    rr_armed = 0;
    u_mem.line_latency.delete(slow_line);
    void'(alb_model_expect(id, va, ALB_ACC_READ, cycle_now, exp_fault[1], exp_ppn[1], size, span, perm));

    // Check the stimulus
    if (exp_fault[0] != 0 || exp_ppn[0] != host_ppn[0] || exp_fault[1] != 0 || exp_ppn[1] != host_ppn[1])
      tb_fail($sformatf("%s: the model gives %h (fault %0d) before and %h (fault %0d) after, the case was built for %h and %h",
                        what, exp_ppn[0], exp_fault[0], exp_ppn[1], exp_fault[1], host_ppn[0], host_ppn[1]));
    first_slow_beat = 0;
    foreach (rr_beat_line[k])
      if (rr_beat_line[k] == slow_line && first_slow_beat == 0) first_slow_beat = rr_beat_cycle[k];

    // While the final sub-walk still waits for its leaf line at the CR of the level 1 rewrite, the walk
    // has consumed nothing after that rewrite, so its commit point is later and its result must be B
    if (rr_rsp_cycle == 0) begin
      tb_fail($sformatf("%s: no response seen", what));
    end else if (first_slow_beat > upper_cr) begin
      pf_judged++;
      if (rr_rsp_fault != 0 || rr_rsp_ppn != host_ppn[1])
        tb_fail($sformatf("%s: response at %0d fault %0d ppn %h, expected B %h: the level 1 rewrite's CR at %0d came before the first beat of the final leaf line at %0d (A is %h)",
                          what, rr_rsp_cycle, rr_rsp_fault, rr_rsp_ppn, host_ppn[1], upper_cr, first_slow_beat,
                          host_ppn[0]));
    end
    if (upper_reads == 0) pf_from_cache++;
    $display("[%0d] %s: %s, snoops at %0d and %0d, level 1 CR at %0d, final leaf line's first beat at %0d, response at %0d ppn %h (%s)",
             cycle_now, what, upper_reads == 0 ? "started from the walk cache" : "read its upper levels",
             rr_ac_cycle.size() > 0 ? rr_ac_cycle[0] : 0, rr_ac_cycle.size() > 1 ? rr_ac_cycle[1] : 0, upper_cr,
             first_slow_beat, rr_rsp_cycle, rr_rsp_ppn,
             rr_rsp_ppn == host_ppn[1] ? "B" : rr_rsp_ppn == host_ppn[0] ? "A" : "other");
    pf_cases++;
    if (errors != errors_before) pf_failed++;
  endtask

  task automatic t_replay_pins_final();
    int unsigned id;
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    apb_write(ALB_REG_CTX_NUM, 1024);
    id = 1;
    for (int k = 0; k < knob("CASES", 9); k++) begin
      pf_case(id, 1 + k % 3, knob("GAP", int'(brand(24))));
      id++;
    end
    $display("replay_pins_final: %0d cases, %0d failed, %0d started from the walk cache, %0d judged for B",
             pf_cases, pf_failed, pf_from_cache, pf_judged);
    if (pf_from_cache == 0) tb_fail("replay_pins_final: no walk started from the walk cache");
    if (pf_judged == 0) tb_fail("replay_pins_final: no level 1 rewrite came before the final leaf line's data");
    agent_report("replay_pins_final");
  endtask

  initial begin : run_replay_pins_final
    wait (test_go);
    if (test_name == "replay_pins_final") begin
      test_found = 1'b1;
      t_replay_pins_final();
      test_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sixteen cold walks whose consumed lines far outnumber the record's pool, under a stream of
  // snoops to lines that no walk reads

  localparam int unsigned PX_CHAIN = 8;

  // Hashed context over Sv57x4 whose five probes each run down a chain of PX_CHAIN buckets (the
  // largest HBOUND), the last of them hitting in its last bucket. Each overflow bucket lies in a guest
  // page of its own, so that each needs a second-stage walk. Returns the VA.
  function automatic longint unsigned px_hashed(int unsigned id, int unsigned rot, output int unsigned lines);
    ctx_t c;
    longint unsigned va;
    longint unsigned head[5];
    longint unsigned index;
    longint unsigned overflow;
    longint unsigned gppn;
    longint unsigned host_ppn;
    int unsigned size;
    bit distinct;
    c = hs_ctx(id, ALB_S2_SV57X4, 4, PX_CHAIN, 5, hs_rotated(rot), 0, 0, 5 * PX_CHAIN + 2);
    coh_ctxs[id] = c;
    distinct = 0;
    for (int tries = 0; tries < 1000 && !distinct; tries++) begin
      va = brand64() & 64'h00FF_FFFF_FFFF_F000;
      distinct = 1;
      for (int p = 0; p < 5; p++) begin
        head[p] = hash_index(va, (rot + p) % 5, id, c.hlog2);
        for (int q = 0; q < p; q++) if (head[q] == head[p]) distinct = 0;
      end
    end
    if (!distinct) tb_fail("record_pool_exhaust: no VA with five distinct head buckets");
    overflow = 64'h1 << c.hlog2;
    lines = 0;
    for (int p = 0; p < 5; p++) begin
      index = head[p];
      for (int b = 1; b < int'(PX_CHAIN); b++) begin
        hs_set_next(c, index, overflow | (64'h1 << 31));
        index = overflow;
        overflow += 64;
      end
      lines += PX_CHAIN;
    end
    lines += 5 * (PX_CHAIN - 1) / 8;
    size = (rot + 4) % 5;
    gppn = hs_guest_page(id, va, size, ALB_SIZE_4K, RR_F2_PAGE, host_ppn);
    void'(hs_put(c, id, index, 0, va, size, gppn, RR_LEAF));
    return va;
  endfunction

  task automatic t_record_pool_exhaust();
    ctx_t c;
    longint unsigned va[ALB_NCLI];
    longint unsigned start;
    longint unsigned oldest_cycles;
    longint unsigned worst_oldest;
    int unsigned lines;
    int unsigned total_lines;
    int unsigned answered[ALB_NCLI];
    int unsigned id;
    int unsigned rounds;
    int unsigned hashed_first;
    int unsigned fault;
    longint unsigned ppn;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    apb_write(ALB_REG_CTX_NUM, 1024);
    // Scale the watchdog with the read latency, because once the pool is short the walks finish one
    // by one and a hashed walk alone makes about a hundred dependent reads
    watchdog_cycles = 64'(knob("WDOG", 200 * knob("LAT", 100)));
    rounds = knob("ROUNDS", 4);
    worst_oldest = 0;
    id = 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      // Three clients in four walk hashed tables, the others Sv57 over Sv57x4, and the oldest walk
      // alternates between the two
      hashed_first = round % 2 == 0;
      total_lines = 0;
      for (int i = 0; i < ALB_NCLI; i++) begin
        if (i % 4 != (hashed_first ? 1 : 0)) begin
          va[i] = px_hashed(id + i, round + i, lines);
        end else begin
          c = nested_ctx(id + i, ALB_S1_SV57, ALB_S2_SV57X4, 0, 0);
          coh_ctxs[id + i] = c;
          va[i] = canon(brand64() & 64'h01FF_FFFF_FFFF_F000, ALB_S1_SV57);
          map_page(c, va[i], ALB_SIZE_4K, 64'h9_0000 + 64'(id + i), RR_LEAF);
          lines = 10;
        end
        total_lines += lines;
        void'(alb_model_expect(id + i, va[i], ALB_ACC_READ, cycle_now, fault, ppn, size, span, perm));
        if (fault != 0)
          tb_fail($sformatf("record_pool_exhaust: round %0d, the model gives fault %0d for ctx %0d va %h (%s)", round,
                            fault, id + i, va[i], alb_model_last_error()));
      end
      if (total_lines <= 2 * 256)
        tb_fail($sformatf("record_pool_exhaust: the walks consume only %0d table lines", total_lines));
      for (int i = 0; i < ALB_NCLI; i++) answered[i] = u_cli.answered[i];

      // The oldest walk first, the others one cycle after its acceptance, with snoops to unused lines
      u_snp.stream_pct = knob("STREAM", 40);
      rr_arm();
      start = cycle_now;
      send_now(0, id, va[0], ALB_ACC_READ);
      while (rr_acc_cycle == 0 && cycle_now - start < 20000) @(posedge clk);
      for (int i = 1; i < ALB_NCLI; i++) send_now(i, id + i, va[i], ALB_ACC_READ);
      wait_idle($sformatf("record_pool_exhaust round %0d", round));
      u_snp.stream_pct = 0;
      agent_idle("record_pool_exhaust");
      rr_armed = 0;

      // One response per request, the oldest one included
      for (int i = 0; i < ALB_NCLI; i++)
        if (u_cli.answered[i] != answered[i] + 1)
          tb_fail($sformatf("record_pool_exhaust: round %0d, client %0d got %0d responses for one request", round, i,
                            u_cli.answered[i] - answered[i]));
      oldest_cycles = rr_rsp_cycle > rr_acc_cycle ? rr_rsp_cycle - rr_acc_cycle : 0;
      if (rr_rsp_cycle == 0) tb_fail($sformatf("record_pool_exhaust: round %0d, the oldest walk got no response", round));
      if (oldest_cycles > worst_oldest) worst_oldest = oldest_cycles;
      $display("[%0d] record_pool_exhaust: round %0d, oldest walk %s, at least %0d table lines consumed, oldest walk %0d cycles, all 16 in %0d cycles, %0d unrelated snoops so far",
               cycle_now, round, hashed_first ? "hashed" : "Sv57 over Sv57x4", total_lines, oldest_cycles,
               cycle_now - rr_acc_cycle, u_snp.stream_sent);
      id += ALB_NCLI;
    end
    $display("record_pool_exhaust: %0d rounds, longest oldest walk %0d cycles", rounds, worst_oldest);
    for (int k = 1; k < 8; k++)
      if (u_cli.fault_count[k] != 0) tb_fail($sformatf("record_pool_exhaust: %0d responses with fault %0d", u_cli.fault_count[k], k));
    agent_report("record_pool_exhaust");
  endtask

  initial begin : run_record_pool_exhaust
    wait (test_go);
    if (test_name == "record_pool_exhaust") begin
      test_found = 1'b1;
      t_record_pool_exhaust();
      test_done = 1'b1;
    end
  end
