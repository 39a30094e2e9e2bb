// AtomicCompare tests

  // ---------------------------------------------------------------------------
  // Watch the AtomicCompares to one PTE and the first response on one client

  longint unsigned amo_watch_addr;
  bit amo_watch_on;
  int unsigned amo_watch_id[$];
  int unsigned amo_watch_aws;
  int unsigned amo_watch_done;
  longint unsigned amo_watch_last_done;
  longint unsigned amo_watch_rsp_cycle[2];
  longint unsigned amo_watch_rsp_pte[2];
  bit amo_watch_r[int unsigned];
  bit amo_watch_b[int unsigned];

  // Clients 0 and 1 are watched for their first response, with the PTE in memory at that cycle
  function automatic void amo_watch(longint unsigned addr);
    amo_watch_addr = addr;
    amo_watch_id.delete();
    amo_watch_r.delete();
    amo_watch_b.delete();
    amo_watch_aws = 0;
    amo_watch_done = 0;
    amo_watch_last_done = 0;
    amo_watch_rsp_cycle = '{0, 0};
    amo_watch_rsp_pte = '{0, 0};
    amo_watch_on = 1;
  endfunction

  always @(posedge clk) begin
    if (amo_watch_on && rst_n) begin
      if (m_axi_awvalid && m_axi_awready && m_axi_awatop == ALB_AXI_ATOP_COMPARE &&
          64'(m_axi_awaddr) == amo_watch_addr) begin
        amo_watch_id.push_back(int'(m_axi_awid));
        amo_watch_aws++;
      end
      foreach (amo_watch_id[k]) begin
        if (m_axi_rvalid && int'(m_axi_rid) == amo_watch_id[k]) amo_watch_r[amo_watch_id[k]] = 1;
        if (m_axi_bvalid && int'(m_axi_bid) == amo_watch_id[k]) amo_watch_b[amo_watch_id[k]] = 1;
      end
      for (int k = amo_watch_id.size() - 1; k >= 0; k--) begin
        if (amo_watch_r.exists(amo_watch_id[k]) && amo_watch_b.exists(amo_watch_id[k])) begin
          amo_watch_r.delete(amo_watch_id[k]);
          amo_watch_b.delete(amo_watch_id[k]);
          amo_watch_id.delete(k);
          amo_watch_done++;
          amo_watch_last_done = cycle_now;
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (cl_rsp_valid[c] && amo_watch_rsp_cycle[c] == 0) begin
          amo_watch_rsp_cycle[c] = cycle_now;
          amo_watch_rsp_pte[c] = mem_read(amo_watch_addr);
        end
      end
    end
  end

  // Context with its own ASID over the first-stage tables of another
  function automatic ctx_t amo_twin_ctx(int unsigned id, ctx_t base);
    ctx_t c;
    c = base;
    c.asid = 16'(id + 1);
    write_ctx(id, c);
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // A walk replayed while its AtomicCompare is outstanding, with a join after the snoop

  task automatic t_amo_replay_stale();
    longint unsigned va;
    longint unsigned old_leaf;
    longint unsigned new_table;
    longint unsigned new_leaf;
    longint unsigned vas[int];
    int rounds;
    int unsigned amos;
    coh_bring_up(knob("LAT", 30), 1, 1, 0, 0);
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    rounds = int'(knob("ROUNDS", 6));

    // Each round has its own 2 MiB region, so its own level-1 slot and leaf table, all mapped
    // before the first walk reads the level-1 table
    for (int round = 0; round < rounds; round++) begin
      vas[round] = slot_va(1, 2) + 64'(round) * 64'h20_0000 + 64'(brand(512)) * 4096;
      map_page(coh_ctxs[0], vas[round], ALB_SIZE_4K, 64'hA00 + 64'(round), PTE_V | PTE_RWX);
    end
    for (int round = 0; round < rounds; round++) begin
      va = vas[round];
      old_leaf = s1_slot(coh_ctxs[0], va, 0);
      u_mem.amo_latency = knob("AMOLAT", 600);
      amos = u_mem.amos_seen;
      send(0, 0, va, ALB_ACC_WRITE);
      while (u_mem.amos_seen == amos) @(posedge clk);
      $display("[%0d] amo_replay_stale: round %0d, AtomicCompare on %h outstanding", cycle_now, round, old_leaf);

      // Point the level-1 slot at a fresh leaf table that maps the page elsewhere
      new_table = fresh_leaf_table(va, 1, 64'hC00 + 64'(round), PTE_V | PTE_RWX);
      new_leaf = new_table + 8 * ((va >> 12) & 64'h1FF);
      amo_watch(new_leaf);
      agent_write(s1_slot(coh_ctxs[0], va, 1), make_pte(new_table >> 12, PTE_V));
      agent_idle("amo_replay_stale rewrite");

      // A read after the snoop must see the new page, and each answer its own update in memory
      send(1, 0, va, ALB_ACC_READ);
      wait_idle("amo_replay_stale");
      if ((amo_watch_rsp_pte[0] & 64'(PTE_A | PTE_D)) != 64'(PTE_A | PTE_D))
        tb_fail($sformatf("amo_replay_stale: round %0d, write answered at %0d with the new leaf at %h", round,
                          amo_watch_rsp_cycle[0], amo_watch_rsp_pte[0]));
      if ((amo_watch_rsp_pte[1] & 64'(PTE_A)) == 0)
        tb_fail($sformatf("amo_replay_stale: round %0d, read answered at %0d with the new leaf at %h", round,
                          amo_watch_rsp_cycle[1], amo_watch_rsp_pte[1]));
      $display("[%0d] amo_replay_stale: round %0d, %0d AtomicCompares on the new leaf, answers at %0d and %0d",
               cycle_now, round, amo_watch_done, amo_watch_rsp_cycle[0], amo_watch_rsp_cycle[1]);
      amo_watch_on = 0;
      u_mem.amo_latency = -1;
    end
    agent_report("amo_replay_stale");
  endtask

  // ---------------------------------------------------------------------------
  // INVAL and SYNC while an AtomicCompare exists but has no ID and no write slot yet

  task automatic t_amo_sync_unissued();
    longint unsigned va_x;
    longint unsigned va_y;
    longint unsigned leaf_x;
    longint unsigned sync_w;
    int unsigned amos;
    cmd_bring_up(knob("LAT", 20), 4);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int round = 0; round < 3; round++) begin
      va_y = slot_va(1, 2) + 64'(round) * 64'h20_0000;
      map_page(cctx[0], va_y, ALB_SIZE_4K, 64'h6_0000 + 64'(round), PTE_V | PTE_RWX);
      map_page(cctx[0], va_y + 64'h10_0000, ALB_SIZE_4K, 64'h6_1000 + 64'(round), PTE_V | PTE_RWX);
    end
    for (int round = 0; round < 3; round++) begin
      va_y = slot_va(1, 2) + 64'(round) * 64'h20_0000;
      va_x = va_y + 64'h10_0000;
      leaf_x = s1_slot(cctx[0], va_x, 0);
      amo_watch(leaf_x);

      // Y's AtomicCompare holds the write stage while the memory refuses its AW
      u_mem.aw_stall_pct = 100;
      amos = u_mem.amos_seen;
      send(0, 0, va_y, ALB_ACC_WRITE);
      while (!u_mem.awvalid) @(posedge clk);

      // X's AtomicCompare is made and waits behind it
      send(1, 0, va_x, ALB_ACC_WRITE);
      wait_cycles(knob("MAKE", 400));
      case (round)
        0: cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, slot_va(1, 40));
        1: cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
        default: cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      endcase
      cmd_sync(1, 0);
      cmd_publish();
      sync_w = mon_sync_w_count;
      wait_cycles(knob("HOLD", 300));

      // Y answers at once and X late, so that a SYNC that missed X completes well before it
      u_mem.aw_stall_pct = 0;
      while (u_mem.amos_seen == amos) @(posedge clk);
      u_mem.amo_latency = knob("XLAT", 800);
      while (u_mem.amos_seen == amos + 1) @(posedge clk);
      u_mem.amo_latency = -1;
      while (mon_sync_w_count == sync_w) @(posedge clk);
      if (amo_watch_aws == 0 || amo_watch_done == 0)
        tb_fail($sformatf("amo_sync_unissued: round %0d, SYNC completed at %0d before X's AtomicCompare answered",
                          round, cycle_now));
      $display("[%0d] amo_sync_unissued: round %0d, SYNC write at %0d, X's AtomicCompare answered at %0d", cycle_now,
               round, mon_sync_w_cycle, amo_watch_last_done);
      cmd_wait("amo_sync_unissued", 6000);
      wait_idle("amo_sync_unissued writes");
      amo_watch_on = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Joins to walks of one PTE from two contexts while one of them updates D

  task automatic t_amo_join_window();
    longint unsigned base;
    longint unsigned va;
    longint unsigned leaf;
    int unsigned amos;
    int unsigned offset;
    coh_bring_up(knob("LAT", 30), 1, 1, 0, knob("SAMPLE", 50));
    coh_ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    coh_ctxs[1] = amo_twin_ctx(1, coh_ctxs[0]);
    base = slot_va(1, 2);
    for (int round = 0; round < int'(knob("ROUNDS", 24)); round++) begin
      // Eight pages of one leaf line, A set and D clear
      for (int p = 0; p < 8; p++)
        map_page(coh_ctxs[0], base + 64'(8 * round + p) * 4096, ALB_SIZE_4K, 64'hD00 + 64'(8 * round + p),
                 PTE_V | PTE_RWX | PTE_A);
      va = base + 64'(8 * round + brand(8)) * 4096;
      leaf = s1_slot(coh_ctxs[0], va, 0);
      for (int p = 0; p < 8; p++) send(p, 1, base + 64'(8 * round + p) * 4096, ALB_ACC_READ);
      wait_idle("amo_join_window lines in");

      // The write's AtomicCompare waits for its AW while reads of the other context start and join
      u_mem.aw_stall_pct = 100;
      u_mem.amo_latency = 40 + brand(80);
      amos = u_mem.amos_seen;
      send(0, 0, va, ALB_ACC_WRITE);
      offset = brand(40);
      wait_cycles(60 + offset);
      for (int k = 1; k < 8; k++) send(k, 1, va, ALB_ACC_READ);
      u_mem.aw_stall_pct = 0;
      for (int k = 8; k < ALB_NCLI; k++) begin
        wait_cycles(brand(6));
        send(k, k % 2, va, ALB_ACC_READ);
      end
      while (u_mem.amos_seen == amos) @(posedge clk);
      for (int k = 1; k < 8; k++) begin
        wait_cycles(brand(4));
        send(k, 1, va, ALB_ACC_READ);
      end
      wait_idle("amo_join_window");
      if ((mem_read(leaf) & 64'(PTE_D)) == 0)
        tb_fail($sformatf("amo_join_window: round %0d, the write left D clear", round));
      u_mem.amo_latency = -1;
    end
    $display("amo_join_window: %0d AtomicCompares, %0d failed their compare", u_mem.amos_seen, u_mem.amo_mismatches);
  endtask

  initial begin : run_amo_replay_stale
    wait (test_go);
    if (test_name == "amo_replay_stale") begin
      test_found = 1'b1;
      t_amo_replay_stale();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_sync_unissued
    wait (test_go);
    if (test_name == "amo_sync_unissued") begin
      test_found = 1'b1;
      t_amo_sync_unissued();
      test_done = 1'b1;
    end
  end

  initial begin : run_amo_join_window
    wait (test_go);
    if (test_name == "amo_join_window") begin
      test_found = 1'b1;
      t_amo_join_window();
      test_done = 1'b1;
    end
  end
