// Replay from the snooped level, hashed progress under rewrites, and SYNC latency under fault bursts

  // Read addresses at their handshakes while a case is armed
  bit rp_armed;
  longint unsigned rp_ar_cycle[$];
  longint unsigned rp_ar_line[$];
  string rp_name[longint unsigned];

  always @(posedge clk) begin
    if (rp_armed && m_axi_arvalid && m_axi_arready) begin
      rp_ar_cycle.push_back(cycle_now);
      rp_ar_line.push_back(64'(m_axi_araddr) >> 6);
    end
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
    send_now(0, id, va, ALB_ACC_READ);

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
    u_snp.snoop(snoop_line << 6, 1);
    wait_cr(crs, what);
    ac = u_snp.last_ac_cycle;
    cr = u_snp.last_cr_cycle;
    wait_idle(what);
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

  // Kind 0 snoops the first-stage PTE of level 2, kind 1 a line of the sub-walk that translated the
  // level 2 table page, kind 2 a line of the final sub-walk
  task automatic t_replay_nested();
    longint unsigned va[3];
    longint unsigned above[$];
    string kind_name[3];
    int only;
    kind_name = '{"first-stage PTE of level 2", "sub-walk of the level 2 table", "final sub-walk"};
    only = knob("KIND", -1);
    coh_bring_up(knob("LAT", 100), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    rp_flood_build(3, knob("FLOOD", 128));
    for (int unsigned n = 0; n < 3; n++)
      va[n] = canon((brand64() & 64'h0000_7FFF_FFFF_F000) | (64'(n + 1) << 39), ALB_S1_SV48);
    for (int kind = 0; kind < 3; kind++) begin
      if (only >= 0 && kind != only) continue;
      rp_nested_build(10 + kind, va[kind]);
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
