// Replay, hashed progress and SYNC latency tests

  // Read addresses at their handshakes while a case is armed
  bit rp_armed;
  bit rp_trace;
  longint unsigned rp_ar_cycle[$];
  longint unsigned rp_ar_line[$];
  string rp_name[longint unsigned];

  always @(posedge clk) begin
    if (rp_armed && m_axi_arvalid && m_axi_arready) begin
      rp_ar_cycle.push_back(cycle_now);
      rp_ar_line.push_back(64'(m_axi_araddr) >> 6);
    end
    if (rp_trace && m_axi_arvalid && m_axi_arready)
      $display("[%0d] read of %h, ID %0d", cycle_now, 64'(m_axi_araddr), m_axi_arid);
    if (rp_trace && snp_ac_valid && snp_ac_ready) $display("[%0d] snoop AC %h", cycle_now, 64'(snp_ac_addr));
    if (rp_trace && snp_cr_valid && snp_cr_ready) $display("[%0d] snoop CR", cycle_now);
  end

  // ---------------------------------------------------------------------------
  // Line-buffer churn

  localparam int unsigned RP_FLOOD_CTX = 62;
  localparam int unsigned RP_FLOOD_PPN = 64'h9_0000;
  int unsigned rp_flood_built;
  int unsigned rp_flood_next;

  function automatic longint unsigned rp_flood_va(int unsigned round, int unsigned k);
    return slot_va(ALB_S1_SV39, 64'(8 + round)) + 64'(k) * 64'h8000;
  endfunction

  // Build every round up front, because the block may hold the flood's pointer lines later
  function automatic void rp_flood_build(int unsigned rounds, int unsigned lines);
    coh_ctxs[RP_FLOOD_CTX] = new_radix_ctx(RP_FLOOD_CTX, ALB_S1_SV39, 0, 0, 0);
    for (int unsigned r = 0; r < rounds; r++)
      for (int unsigned k = 0; k < lines; k++)
        map_page(coh_ctxs[RP_FLOOD_CTX], rp_flood_va(r, k), ALB_SIZE_4K, RP_FLOOD_PPN + 64'(r * lines + k),
                 PTE_V | PTE_RWX | PTE_AD);
    rp_flood_built = rounds;
    rp_flood_next = 0;
  endfunction

  function automatic bit rp_others_busy();
    for (int i = 1; i < ALB_NCLI; i++)
      if (u_cli.queue[i].size() != 0 || u_cli.out_count[i] != 0 || cl_req_valid[i]) return 1;
    return 0;
  endfunction

  // Walk one fresh leaf line per request on clients 1 to 15, and wait for their responses
  task automatic rp_flood(int unsigned lines);
    if (rp_flood_next >= rp_flood_built) begin
      tb_fail("replay: no flood round left");
      return;
    end
    for (int unsigned k = 0; k < lines; k++)
      send_now(1 + k % (ALB_NCLI - 1), RP_FLOOD_CTX, rp_flood_va(rp_flood_next, k), ALB_ACC_READ);
    rp_flood_next++;
    @(posedge clk);
    while (rp_others_busy()) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // One case: a cold walk held at a slow read, the line buffer churned, one consumed line snooped

  int unsigned rp_cases;
  int unsigned rp_failed_cases;

  // Optional rewrite in place of the bare snoop, a second write once its CR is seen, and the page
  // that the response must carry
  longint unsigned rp_rw_addr;
  longint unsigned rp_rw_data;
  longint unsigned rp_follow_addr;
  longint unsigned rp_follow_data;
  longint unsigned rp_expect_ppn;

  task automatic rp_case(string what, int unsigned id, longint unsigned va, longint unsigned snoop_line,
                         longint unsigned slow_line, longint unsigned above[$]);
    longint unsigned ac;
    longint unsigned cr;
    longint unsigned start;
    int unsigned crs;
    int unsigned answered;
    int unsigned reread;
    int unsigned bad;
    int unsigned after;
    int errors_before;
    bit seen;
    errors_before = errors;
    rp_ar_cycle.delete();
    rp_ar_line.delete();
    rp_armed = 1;
    u_mem.line_latency[slow_line] = knob("SLOW", 4000);
    answered = u_cli.answered[0];
    start = cycle_now;
    if (rp_rw_addr != 0) send(0, id, va, ALB_ACC_READ);
    else send_now(0, id, va, ALB_ACC_READ);

    // Wait for the slow read, which the walk makes after every line it consumed so far
    seen = 0;
    while (!seen && cycle_now - start < 20000) begin
      @(posedge clk);
      foreach (rp_ar_line[k]) if (rp_ar_line[k] == slow_line) seen = 1;
    end
    if (!seen) tb_fail($sformatf("%s: no read of the slow line %h", what, slow_line << 6));

    // Push the consumed lines out of the line buffer, then snoop one of them
    rp_flood(knob("FLOOD", 128));
    if (u_cli.answered[0] != answered)
      tb_fail($sformatf("%s: the walk ended before the snoop, raise +SLOW", what));
    crs = u_snp.cr_count;
    if (rp_rw_addr != 0) agent_write(rp_rw_addr, rp_rw_data);
    else u_snp.snoop(snoop_line << 6, 1);
    wait_cr(crs, what);
    ac = u_snp.last_ac_cycle;
    cr = u_snp.last_cr_cycle;
    if (rp_follow_addr != 0) agent_write(rp_follow_addr, rp_follow_data);
    wait_idle(what);
    agent_idle(what);
    if (rp_expect_ppn != 0 && (nsw_rsp_fault != 0 || nsw_rsp_ppn != rp_expect_ppn))
      tb_fail($sformatf("%s: response fault %0d ppn %h, expected the page %h of the image after the rewrite", what,
                        nsw_rsp_fault, nsw_rsp_ppn, rp_expect_ppn));
    rp_rw_addr = 0;
    rp_follow_addr = 0;
    rp_expect_ppn = 0;
    rp_armed = 0;
    u_mem.line_latency.delete(slow_line);

    // Reads after the AC: the snooped line again, and none above the restart point
    reread = 0;
    bad = 0;
    after = 0;
    foreach (rp_ar_line[k]) begin
      if (rp_ar_cycle[k] <= ac) continue;
      after++;
      if (rp_ar_line[k] == snoop_line && rp_ar_cycle[k] > cr) reread++;
      foreach (above[a])
        if (rp_ar_line[k] == above[a]) begin
          bad++;
          tb_fail($sformatf("%s: read of line %h (%s) at %0d after the snoop of line %h (%s) at %0d, above the restart point",
                            what, above[a] << 6, rp_name[above[a]], rp_ar_cycle[k], snoop_line << 6,
                            rp_name[snoop_line], ac));
        end
    end
    if (reread == 0)
      tb_fail($sformatf("%s: no read of the snooped line %h after its CR, so the walk did not replay", what,
                        snoop_line << 6));
    $display("%s: snoop of %h (%s) at %0d, CR at %0d, %0d reads after the AC, %0d of the snooped line, %0d above the restart point",
             what, snoop_line << 6, rp_name[snoop_line], ac, cr, after, reread, bad);
    foreach (rp_ar_line[k])
      if (rp_ar_cycle[k] > ac)
        $display("%s:   read of %h (%s) at %0d", what, rp_ar_line[k] << 6,
                 rp_name.exists(rp_ar_line[k]) ? rp_name[rp_ar_line[k]] : "other", rp_ar_cycle[k]);
    rp_cases++;
    if (errors != errors_before) rp_failed_cases++;
  endtask

  function automatic void rp_report(string what);
    $display("%s: %0d cases, %0d failed", what, rp_cases, rp_failed_cases);
    agent_report(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Single-stage Sv48, snooped at levels 2 and 1

  task automatic t_replay_single();
    ctx_t c;
    longint unsigned va[2];
    longint unsigned line[2][4];
    longint unsigned above[$];
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    rp_flood_build(2, knob("FLOOD", 128));
    for (int unsigned n = 0; n < 2; n++) begin
      c = new_radix_ctx(n, ALB_S1_SV48, 0, 0, 0);
      coh_ctxs[n] = c;
      va[n] = canon((brand64() & 64'h0000_7FFF_FFFF_F000) | (64'(n + 1) << 39), ALB_S1_SV48);
      map_page(c, va[n], ALB_SIZE_4K, 64'h5_0000 + 64'(n), PTE_V | PTE_RWX | PTE_AD);
      for (int l = 0; l < 4; l++) begin
        line[n][l] = s1_slot(c, va[n], l) >> 6;
        rp_name[line[n][l]] = $sformatf("first-stage level %0d", l);
      end
    end
    for (int unsigned n = 0; n < 2; n++) begin
      above.delete();
      for (int l = 3; l > 2 - int'(n); l--) above.push_back(line[n][l]);
      rp_case($sformatf("replay_single level %0d", 2 - n), n, va[n], line[n][2-n], line[n][0], above);
    end
    rp_report("replay_single");
  endtask

  // ---------------------------------------------------------------------------
  // Sv48 over Sv48x4, each guest table page and the final page in a 4 TiB GPA region of its own, so
  // that every sub-walk reads second-stage lines of its own

  longint unsigned rp_s1_line[4];
  longint unsigned rp_s2_line[5][4];

  function automatic void rp_nested_build(int unsigned id, longint unsigned va);
    ctx_t c;
    longint unsigned gpa[5];
    longint unsigned host[4];
    longint unsigned slot;
    c = nested_ctx(id, ALB_S1_SV48, ALB_S2_SV48X4, 0, 0);
    for (int j = 0; j < 5; j++) gpa[j] = (64'(j + 1) << 42) | ((brand64() & 64'h3FFF_FFFF) << 12);
    for (int j = 0; j < 4; j++) begin
      host[j] = alloc_pages(1, 1);
      s2_leaf(c, gpa[j], ALB_SIZE_4K, host[j] >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
    end
    s2_leaf(c, gpa[4], ALB_SIZE_4K, 64'h6_0000 + 64'(id), PTE_V | PTE_RWX | PTE_U | PTE_AD);
    c.s1root = gpa[3] >> 12;
    write_ctx(id, c);
    nctx[id] = c;
    coh_ctxs[id] = c;
    for (int l = 3; l >= 0; l--) begin
      slot = host[l] + 8 * 64'(table_index(va, l, 3, 0));
      mem_write(slot, l == 0 ? make_pte(gpa[4] >> 12, PTE_V | PTE_RWX | PTE_AD) : make_pte(gpa[l-1] >> 12, PTE_V));
      rp_s1_line[l] = slot >> 6;
      rp_name[slot >> 6] = $sformatf("first-stage level %0d", l);
    end
    for (int j = 0; j < 5; j++)
      for (int l = 0; l < 4; l++) begin
        rp_s2_line[j][l] = s2_slot(c, gpa[j], l) >> 6;
        rp_name[rp_s2_line[j][l]] = j == 4 ? $sformatf("final sub-walk level %0d", l)
                                           : $sformatf("sub-walk of the level %0d table, level %0d", j, l);
      end
  endfunction

  // The table pages of levels 2 and 1 on adjacent guest pages, whose second-stage leaves share a line
  // that both sub-walks read. The rewrite of that line moves the level 2 table to a host copy whose
  // PTE leads down a fresh path, and the follow-up write breaks the old leaf, which only the old path
  // reads, so a replay from the later sub-walk returns a page that no image held.
  function automatic void rp_shared_build(int unsigned id, longint unsigned va);
    ctx_t c;
    longint unsigned gpa[10];
    longint unsigned host[10];
    longint unsigned copy;
    longint unsigned slot;
    bit [7:0] f2;
    f2 = PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD;
    c = nested_ctx(id, ALB_S1_SV48, ALB_S2_SV48X4, 0, 0);

    // Guest pages 0 to 3 hold the old path's tables, 5 to 7 the new path's, 4, 8 and 9 are final pages
    for (int j = 0; j < 10; j++) gpa[j] = (64'(j + 1) << 42) | ((brand64() & 64'h3FFF_FFC0) << 12);
    gpa[1] = gpa[2] + 64'h1000;
    for (int j = 0; j < 10; j++) begin
      if (j == 4 || j == 8 || j == 9) begin
        host[j] = 64'h6_1000 + 64'(id * 16 + j);
        s2_leaf(c, gpa[j], ALB_SIZE_4K, host[j], PTE_V | PTE_RWX | PTE_U | PTE_AD);
      end else begin
        host[j] = alloc_pages(1, 1);
        s2_leaf(c, gpa[j], ALB_SIZE_4K, host[j] >> 12, f2);
      end
    end
    c.s1root = gpa[3] >> 12;
    write_ctx(id, c);
    nctx[id] = c;
    coh_ctxs[id] = c;

    // Old path 3, 2, 1, 0 to final page 4, new path from the copy of table 2 through 6 and 5 to page 8
    for (int l = 3; l >= 0; l--) begin
      slot = host[l] + 8 * 64'(table_index(va, l, 3, 0));
      mem_write(slot, l == 0 ? make_pte(gpa[4] >> 12, PTE_V | PTE_RWX | PTE_AD) : make_pte(gpa[l-1] >> 12, PTE_V));
      rp_s1_line[l] = slot >> 6;
      rp_name[slot >> 6] = $sformatf("first-stage level %0d", l);
    end
    copy = alloc_pages(1, 1);
    for (int unsigned i = 0; i < 512; i++) mem_write(copy + 8 * i, mem_read(host[2] + 8 * i));
    mem_write(copy + 8 * 64'(table_index(va, 2, 3, 0)), make_pte(gpa[6] >> 12, PTE_V));
    mem_write(host[6] + 8 * 64'(table_index(va, 1, 3, 0)), make_pte(gpa[5] >> 12, PTE_V));
    mem_write(host[5] + 8 * 64'(table_index(va, 0, 3, 0)), make_pte(gpa[8] >> 12, PTE_V | PTE_RWX | PTE_AD));
    for (int j = 0; j < 5; j++)
      for (int l = 0; l < 4; l++) begin
        rp_s2_line[j][l] = s2_slot(c, gpa[j], l) >> 6;
        if (!rp_name.exists(rp_s2_line[j][l]))
          rp_name[rp_s2_line[j][l]] = j == 4 ? $sformatf("final sub-walk level %0d", l)
                                             : $sformatf("sub-walk of the level %0d table, level %0d", j, l);
      end
    if (rp_s2_line[2][0] != rp_s2_line[1][0]) tb_fail("replay_nested: the leaves of tables 2 and 1 are in two lines");
    rp_name[rp_s2_line[2][0]] = "second-stage leaves of the level 2 and level 1 tables";
    rp_rw_addr = s2_slot(c, gpa[2], 0);
    rp_rw_data = make_pte(copy >> 12, f2);
    rp_follow_addr = rp_s1_line[0] << 6 | 64'(8 * (table_index(va, 0, 3, 0) % 8));
    rp_follow_data = make_pte(gpa[9] >> 12, PTE_V | PTE_RWX | PTE_AD);
    rp_expect_ppn = host[8];
  endfunction

  // Kind 0 snoops the first-stage PTE of level 2, kind 1 a line of the sub-walk that translated the
  // level 2 table page, kind 2 a line of the final sub-walk, kind 3 rewrites a line of two sub-walks
  task automatic t_replay_nested();
    longint unsigned va[4];
    longint unsigned above[$];
    string kind_name[4];
    int only;
    kind_name = '{"first-stage PTE of level 2", "sub-walk of the level 2 table", "final sub-walk",
                  "line of two sub-walks"};
    only = knob("KIND", -1);
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    rp_flood_build(4, knob("FLOOD", 128));
    for (int unsigned n = 0; n < 4; n++)
      va[n] = canon((brand64() & 64'h0000_7FFF_FFFF_F000) | (64'(n + 1) << 39), ALB_S1_SV48);
    for (int kind = 0; kind < 4; kind++) begin
      if (only >= 0 && kind != only) continue;
      if (kind == 3) rp_shared_build(10 + kind, va[kind]);
      else rp_nested_build(10 + kind, va[kind]);
      above.delete();
      case (kind)
        0: begin
          above.push_back(rp_s1_line[3]);
          for (int l = 0; l < 4; l++) begin
            above.push_back(rp_s2_line[3][l]);
            above.push_back(rp_s2_line[2][l]);
          end
          rp_case("replay_nested first-stage PTE", 10 + kind, va[kind], rp_s1_line[2], rp_s1_line[0], above);
        end
        1: begin
          above.push_back(rp_s1_line[3]);
          for (int l = 0; l < 4; l++) above.push_back(rp_s2_line[3][l]);
          rp_case("replay_nested table sub-walk", 10 + kind, va[kind], rp_s2_line[2][1], rp_s1_line[0], above);
        end
        3: begin
          above.push_back(rp_s1_line[3]);
          for (int l = 0; l < 4; l++) above.push_back(rp_s2_line[3][l]);
          rp_case("replay_nested line of two sub-walks", 10 + kind, va[kind], rp_s2_line[2][0], rp_s1_line[0], above);
        end
        default: begin
          for (int l = 0; l < 4; l++) begin
            above.push_back(rp_s1_line[l]);
            for (int j = 0; j < 4; j++) above.push_back(rp_s2_line[j][l]);
          end
          rp_case("replay_nested final sub-walk", 10 + kind, va[kind], rp_s2_line[4][3], rp_s2_line[4][0], above);
        end
      endcase
      $display("replay_nested: %s done", kind_name[kind]);
    end
    rp_report("replay_nested");
  endtask

  // ---------------------------------------------------------------------------
  // Hashed, three probes (4 KiB, 2 MiB, 1 GiB) whose chains are two, three and three buckets long,
  // with the hit in the last bucket of the last probe

  longint unsigned rp_bucket_line[3][3];

  function automatic void rp_hashed_build(int unsigned id, output longint unsigned va);
    ctx_t c;
    int unsigned sizes[3];
    int unsigned chain[3];
    longint unsigned head[3];
    longint unsigned index;
    longint unsigned overflow;
    bit distinct;
    sizes = '{ALB_SIZE_4K, ALB_SIZE_2M, ALB_SIZE_1G};
    chain = '{2, 3, 3};
    c = hs_ctx(id, 0, 4, 8, 3, 15'(ALB_SIZE_4K) | (15'(ALB_SIZE_2M) << 3) | (15'(ALB_SIZE_1G) << 6), 0, 0);
    coh_ctxs[id] = c;

    // A VA whose three head buckets differ
    distinct = 0;
    for (int tries = 0; tries < 1000 && !distinct; tries++) begin
      va = (brand64() & 64'h00FF_FFC0_0000_0000) | (64'(brand(1024)) << 30);
      for (int p = 0; p < 3; p++) head[p] = hash_index(va, sizes[p], id, c.hlog2);
      distinct = head[0] != head[1] && head[1] != head[2] && head[0] != head[2];
    end
    if (!distinct) tb_fail("replay_hashed: no VA with three distinct head buckets");

    // Empty buckets whose NEXT bytes carry the chains, and the hit at the end of the last
    overflow = 64'h1 << c.hlog2;
    for (int p = 0; p < 3; p++) begin
      index = head[p];
      for (int b = 0; b < int'(chain[p]); b++) begin
        rp_bucket_line[p][b] = hs_bucket(c, index) >> 6;
        rp_name[rp_bucket_line[p][b]] = $sformatf("probe %0d bucket %0d", p, b);
        if (b + 1 < int'(chain[p])) begin
          hs_set_next(c, index, overflow | (64'h1 << 31));
          index = overflow;
          overflow++;
        end
      end
      if (p == 2) void'(hs_put(c, id, index, 1, va, ALB_SIZE_1G, 64'h4_0000 << 6, PTE_V | PTE_RWX | PTE_AD));
    end
  endfunction

  // Kind 0 snoops the middle bucket of the last probe's chain, kind 1 the middle bucket of the
  // second probe's chain
  task automatic t_replay_hashed();
    longint unsigned va[2];
    longint unsigned above[$];
    int only;
    only = knob("KIND", -1);
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    apb_write(ALB_REG_CTX_NUM, 128);
    rp_flood_build(2, knob("FLOOD", 128));
    for (int kind = 0; kind < 2; kind++) begin
      if (only >= 0 && kind != only) continue;
      rp_hashed_build(20 + kind, va[kind]);
      above.delete();
      if (kind == 0) begin
        for (int b = 0; b < 2; b++) above.push_back(rp_bucket_line[0][b]);
        for (int b = 0; b < 3; b++) above.push_back(rp_bucket_line[1][b]);
        above.push_back(rp_bucket_line[2][0]);
        rp_case("replay_hashed last probe", 20 + kind, va[kind], rp_bucket_line[2][1], rp_bucket_line[2][2], above);
      end else begin
        for (int b = 0; b < 2; b++) above.push_back(rp_bucket_line[0][b]);
        above.push_back(rp_bucket_line[1][0]);
        rp_case("replay_hashed second probe", 20 + kind, va[kind], rp_bucket_line[1][1], rp_bucket_line[2][2], above);
      end
    end
    rp_report("replay_hashed");
  endtask

  // ---------------------------------------------------------------------------
  // Hashed walks over a chain of eight buckets probed at five sizes, while one chain line is
  // rewritten every +RWGAP cycles. Progress is measured and printed, never judged.

  bit hp_armed;
  int unsigned hp_seen[ALB_NCLI];
  int unsigned hp_done;
  longint unsigned hp_longest;
  longint unsigned hp_latency_sum;

  // Take each response's time from acceptance once the client has counted it
  always @(negedge clk) begin
    if (hp_armed)
      for (int i = 0; i < ALB_NCLI; i++)
        if (u_cli.answered[i] != hp_seen[i]) begin
          hp_seen[i] = u_cli.answered[i];
          hp_done++;
          hp_latency_sum += u_cli.last_latency[i];
          if (u_cli.last_latency[i] > hp_longest) hp_longest = u_cli.last_latency[i];
        end
  end

  task automatic t_hash_rewrite_progress();
    ctx_t c;
    longint unsigned va[$];
    int unsigned vsize[$];
    longint unsigned slots[$];
    longint unsigned ppn;
    longint unsigned overflow;
    longint unsigned from;
    longint unsigned to;
    longint unsigned start;
    longint unsigned window_start;
    int unsigned window_done;
    int unsigned windows[$];
    int unsigned count;
    int unsigned sent;
    int unsigned gap;
    int unsigned rewrites;
    int unsigned fewest;
    bit copy_next;
    bit done;
    coh_bring_up(knob("LAT", 100), 1, 1, knob("BP", 10), 50);
    u_snp.snoop_always = 1;
    rp_trace = knob("ARTRACE", 0) != 0;
    c = hs_ctx(0, 0, 0, 8, 5, hs_rotated(seed % 5), 0, 0);
    overflow = 1;
    for (int p = 0; p < 30; p++) begin
      vsize.push_back(p % 5);
      va.push_back((64'(p + 1) << 40 | 64'(p) << 30) & ~((64'h1 << shift_of(p % 5)) - 1));
      ppn = (64'h40_0000 + 64'(p) * 64'h10_0000) & ~hs_size_mask(p % 5);
      void'(hs_insert(c, 0, va[p], vsize[p], ppn, PTE_V | PTE_RWX | PTE_AD, overflow));
    end
    for (int b = 0; b < 8; b++)
      for (int e = 0; e < 4; e++) slots.push_back(hs_bucket(c, b) + 16 * e);
    if (overflow != 8) tb_fail($sformatf("hash_rewrite_progress: chain of %0d buckets, expected 8", overflow));

    count = knob("N", 1000);
    gap = knob("RWGAP", 600);
    sent = 0;
    done = 0;
    rewrites = 0;
    copy_next = 1;
    for (int i = 0; i < ALB_NCLI; i++) hp_seen[i] = u_cli.answered[i];
    hp_done = 0;
    hp_longest = 0;
    hp_latency_sum = 0;
    hp_armed = 1;
    start = cycle_now;
    fork
      begin
        while (sent < count || u_cli.pending_requests() != 0 || u_cli.total_outstanding != 0) begin
          for (int i = 0; i < ALB_NCLI && sent < count; i++)
            if (u_cli.queue[i].size() < 4) begin
              int unsigned k;
              k = brand(va.size());
              send(i, 0, va[k] | (brand64() & ((64'h1 << shift_of(vsize[k])) - 1)), brand(3));
              sent++;
            end
          @(posedge clk);
        end
        done = 1;
      end
      begin
        // One chain line rewritten per period: the copy of an entry into a free slot of another
        // bucket, then the clear of the old slot, so that every image holds every page
        while (!done) begin
          if (copy_next) begin
            from = 0;
            to = 0;
            for (int tries = 0; tries < 64 && (from == 0 || to == 0); tries++) begin
              int unsigned a;
              int unsigned b;
              a = brand(32);
              b = brand(32);
              if (a / 4 == b / 4) continue;
              if ((mem_read(slots[a]) & 64'h1) != 0 && (mem_read(slots[b]) & 64'h1) == 0) begin
                from = slots[a];
                to = slots[b];
              end
            end
            if (from != 0) begin
              agent_write(to + 8, mem_read(from + 8));
              agent_write(to, (mem_read(to) & 64'hFF00_0000_0000_0000) | (mem_read(from) & 64'h00FF_FFFF_FFFF_FFFF));
              copy_next = 0;
              rewrites++;
            end
          end else begin
            agent_write(from, mem_read(from) & 64'hFF00_0000_0000_0000);
            copy_next = 1;
            rewrites++;
          end
          for (int w = 0; w < int'(gap) && !done; w++) @(posedge clk);
          // The copy must reach memory before the clear is queued
          agent_idle("hash_rewrite_progress rewrite");
        end
      end
      begin
        window_start = cycle_now;
        window_done = 0;
        while (!done) begin
          @(posedge clk);
          if (cycle_now - window_start >= 10000) begin
            windows.push_back(hp_done - window_done);
            $display("[%0d] hash_rewrite_progress: %0d walks completed in the last 10,000 cycles, %0d of %0d in all, longest walk %0d cycles, %0d rewrites",
                     cycle_now, hp_done - window_done, hp_done, count, hp_longest, rewrites);
            window_done = hp_done;
            window_start = cycle_now;
          end
        end
      end
    join
    hp_armed = 0;
    wait_idle("hash_rewrite_progress");
    agent_idle("hash_rewrite_progress");
    fewest = windows.size() != 0 ? windows[0] : 0;
    foreach (windows[k]) if (windows[k] < fewest) fewest = windows[k];
    $display("hash_rewrite_progress: a chain line rewritten every %0d cycles, %0d rewrites, %0d walks in %0d cycles",
             gap, rewrites, hp_done, cycle_now - start);
    $display("hash_rewrite_progress: %.1f walks completed per 10,000 cycles, %0d in the slowest full window of %0d, longest walk %0d cycles, mean %.1f cycles",
             real'(hp_done) * 10000.0 / real'(cycle_now - start), fewest, windows.size(), hp_longest,
             hp_done != 0 ? real'(hp_latency_sum) / real'(hp_done) : 0.0);
    for (int k = 0; k < 8; k++)
      if (u_cli.fault_count[k] != 0) $display("hash_rewrite_progress: %0d responses with fault %0d", u_cli.fault_count[k], k);
    // Every image holds every page, so no walk may miss
    if (u_cli.fault_count[ALB_FAULT_PAGE] != 0 || u_cli.fault_count[ALB_FAULT_HASH_CHAIN] != 0)
      tb_fail("hash_rewrite_progress: a walk missed a page that every image holds");
    agent_report("hash_rewrite_progress");
  endtask

  // ---------------------------------------------------------------------------
  // Fault-record bursts against slow write responses, with INVALs and SYNCs. The time from the last
  // client ack to SYNC completion is judged against the target for an INVAL and a SYNC published
  // together with no walk in flight, and printed for the others.

  task automatic t_sync_fault_soak();
    longint unsigned worst_idle;
    longint unsigned worst_busy;
    longint unsigned latency;
    int unsigned measured_idle;
    int unsigned measured_busy;
    int unsigned over;
    int unsigned rounds;
    int unsigned burst;
    int unsigned mode;
    int unsigned invals;
    int unsigned target;
    bit wr;
    bit irq;
    target = 64;
    fq_bring_up(6);
    u_cli.quiet = knob("QUIET", 1) != 0;
    u_mem.write_latency = knob("WLAT", 300);
    fault_world();
    fq_drop_ok = 0;
    rounds = knob("ROUNDS", 24);
    worst_idle = 0;
    worst_busy = 0;
    measured_idle = 0;
    measured_busy = 0;
    over = 0;
    for (int round = 0; round < int'(rounds); round++) begin
      // A burst of faults from every client, with a few translations among them
      burst = 8 + brand(knob("BURST", 32));
      for (int unsigned k = 0; k < burst; k++) begin
        if (brand(8) == 0) send(k % ALB_NCLI, 0, slot_va(1, 3), ALB_ACC_READ);
        else send(k % ALB_NCLI, brand(2), canon(FQ_UNMAPPED_VA | (64'(round * 64 + k) << 12), brand(2) ? ALB_S1_SV39 : ALB_S1_SV48), brand(3));
      end

      // Mode 0 publishes an INVAL and a SYNC once every response is sent, mode 1 publishes them
      // while the walks run, mode 2 publishes several INVALs and SYNCs while the walks run
      mode = brand(3);
      if (mode == 0) wait_idle("sync_fault_soak burst");
      else wait_cycles(brand(40));
      invals = mode == 2 ? 1 + brand(4) : 1;
      for (int unsigned k = 0; k < invals; k++) begin
        if (mode == 2 && k != 0 && brand(2)) cmd_sync(brand(2), brand(2));
        cmd_inval_ctx(brand(100) < 20 ? ALB_SCOPE_ALL : brand(4), brand(2), canon(brand64(), ALB_S1_SV39));
      end
      wr = brand(4) != 0;
      irq = !wr || brand(2);
      cmd_sync(wr, irq);
      mon_sync_w_count = 0;
      mon_irq_cmd_rise = 0;
      cmd_publish();
      cmd_wait("sync_fault_soak commands", 20000);

      // Last ack to the completion write's last W beat, or to irq_cmd for a SYNC with only IRQ
      if (wr && mon_sync_w_count == 0) tb_fail($sformatf("sync_fault_soak: round %0d, no completion write", round));
      else if (!wr && mon_irq_cmd_rise == 0) tb_fail($sformatf("sync_fault_soak: round %0d, irq_cmd did not rise", round));
      else begin
        latency = (wr ? mon_sync_w_cycle : mon_irq_cmd_rise) - mon_last_ack_edge;
        if (mode == 0) begin
          measured_idle++;
          if (latency > worst_idle) worst_idle = latency;
          if (latency > target) begin
            over++;
            tb_fail($sformatf("sync_fault_soak: round %0d, SYNC%s completed %0d cycles after the last ack, target %0d",
                              round, wr ? " with WR" : " with only IRQ", latency, target));
          end
        end else begin
          measured_busy++;
          if (latency > worst_busy) worst_busy = latency;
        end
        $display("[%0d] sync_fault_soak: round %0d, %0d requests, mode %0d, %0d INVALs, SYNC%s: %0d cycles from the last ack to completion",
                 cycle_now, round, burst, mode, invals, wr ? (irq ? " with WR and IRQ" : " with WR") : " with only IRQ", latency);
      end
      wait_idle("sync_fault_soak round");
      fq_drain($sformatf("sync_fault_soak round %0d", round), 1, 5000);
    end
    $display("sync_fault_soak: worst %0d cycles from the last ack to SYNC completion over %0d SYNCs published with no walk in flight (target %0d, %0d above it)",
             worst_idle, measured_idle, target, over);
    $display("sync_fault_soak: worst %0d cycles over %0d SYNCs published while walks ran (no target)", worst_busy,
             measured_busy);
    $display("sync_fault_soak: %0d fault records checked, %0d dropped, %0d SYNCs", fq_records, fq_dropped, syncs_done);
  endtask

  initial begin : run_replay_single
    wait (test_go);
    if (test_name == "replay_single") begin
      test_found = 1'b1;
      t_replay_single();
      test_done = 1'b1;
    end
  end

  initial begin : run_replay_nested
    wait (test_go);
    if (test_name == "replay_nested") begin
      test_found = 1'b1;
      t_replay_nested();
      test_done = 1'b1;
    end
  end

  initial begin : run_replay_hashed
    wait (test_go);
    if (test_name == "replay_hashed") begin
      test_found = 1'b1;
      t_replay_hashed();
      test_done = 1'b1;
    end
  end

  initial begin : run_hash_rewrite_progress
    wait (test_go);
    if (test_name == "hash_rewrite_progress") begin
      test_found = 1'b1;
      t_hash_rewrite_progress();
      test_done = 1'b1;
    end
  end

  initial begin : run_sync_fault_soak
    wait (test_go);
    if (test_name == "sync_fault_soak") begin
      test_found = 1'b1;
      t_sync_fault_soak();
      test_done = 1'b1;
    end
  end
