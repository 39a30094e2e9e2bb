// Directed tests of replay and AtomicCompare windows

  // ---------------------------------------------------------------------------
  // A snoop pair against a walk that waits in the line buffer's retry state

  localparam int unsigned KP_CTX = 1100;
  localparam int unsigned KP_FLOOD_CTX = 1300;
  localparam int unsigned KP_FLOOD = ALB_NCLI - 1;

  int unsigned kp_cases;
  int unsigned kp_failed;
  int unsigned kp_retry;
  int unsigned kp_mixed;

  // First read and first beat of a line since the case was armed
  function automatic longint unsigned kp_ar(longint unsigned line);
    foreach (rr_ar_line[k]) if (rr_ar_line[k] == line) return rr_ar_cycle[k];
    return 0;
  endfunction

  function automatic longint unsigned kp_beat(longint unsigned line);
    foreach (rr_beat_line[k]) if (rr_beat_line[k] == line) return rr_beat_cycle[k];
    return 0;
  endfunction

  // Flood walks of a fresh Sv39 context, each over three lines of its own whose tails come late
  function automatic void kp_flood_build(int unsigned id, output longint unsigned va[KP_FLOOD]);
    ctx_t c;
    c = new_radix_ctx(id, ALB_S1_SV39, 0, 0, 0);
    coh_ctxs[id] = c;
    for (int unsigned k = 0; k < KP_FLOOD; k++) begin
      va[k] = (64'(k) << 33) | (64'(brand(1 << 16)) << 12);
      map_page(c, va[k], ALB_SIZE_4K, 64'hC_0000 + 64'(id) * 16 + 64'(k), RR_LEAF);
      for (int l = 0; l < 3; l++) u_mem.tail_delay_line[s1_slot(c, va[k], l) >> 6] = 1;
    end
  endfunction

  // One case: the walk's level 1 line answers late while the flood fills every line of the buffer,
  // so that the walk's leaf request finds no line. The level 2 PTE is then moved to a fresh path to
  // B, and gap cycles later the old level 1 PTE to a leaf table for C. Memory never holds C.
  task automatic kp_case(int unsigned n, int unsigned offset, int unsigned gap);
    ctx_t c;
    string what;
    longint unsigned va;
    longint unsigned flood_va[KP_FLOOD];
    longint unsigned old_host[5];
    longint unsigned ppn[3];
    longint unsigned addr[2];
    longint unsigned data[2];
    longint unsigned line[4];
    longint unsigned c_tbl;
    longint unsigned c_host;
    longint unsigned start;
    longint unsigned beat;
    longint unsigned exp_ppn[2];
    int unsigned exp_fault[2];
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    int unsigned crs;
    int errors_before;
    bit retry;
    errors_before = errors;
    what = $sformatf("kill_pair_retry case %0d, pair %0d cycles after the level 1 beat, %0d apart", n, offset, gap);

    // Path to A, the fresh path from level 2 to B, and a leaf table for C
    c = rr_radix_ctx(KP_CTX + n, ALB_S1_SV48, 0);
    va = canon(brand64() & 64'h0000_7FFF_FFFF_F000, ALB_S1_SV48);
    for (int k = 0; k < 3; k++) ppn[k] = 64'hD_0000 + 64'(n) * 4 + 64'(k);
    rr_path_below(c, 0, va, 3, 3, ppn[0], 1);
    old_host = rr_host;
    for (int l = 0; l < 4; l++) line[l] = rr_slot(old_host[l], va, l, 3) >> 6;
    rr_path_below(c, 0, va, 2, 3, ppn[1], 0);
    addr[0] = rr_slot(old_host[2], va, 2, 3);
    data[0] = make_pte(rr_tbl[1] >> 12, PTE_V);
    c_tbl = rr_table(c, 0, c_host);
    mem_write(rr_slot(c_host, va, 0, 3), make_pte(ppn[2], RR_LEAF));
    addr[1] = rr_slot(old_host[1], va, 1, 3);
    data[1] = make_pte(c_tbl >> 12, PTE_V);
    kp_flood_build(KP_FLOOD_CTX + n, flood_va);
    void'(alb_model_expect(KP_CTX + n, va, ALB_ACC_READ, cycle_now, exp_fault[0], exp_ppn[0], size, span, perm));

    // Start the walk, and the flood once the walk reads its level 1 line, which answers late
    rr_arm();
    u_mem.line_latency[line[1]] = knob("SLOW", 500);
    send(0, KP_CTX + n, va, ALB_ACC_READ);
    start = cycle_now;
    while (kp_ar(line[1]) == 0 && cycle_now - start < 5000) @(posedge clk);
    for (int unsigned k = 0; k < KP_FLOOD; k++) send(1 + k, KP_FLOOD_CTX + n, flood_va[k], ALB_ACC_READ);
    while (kp_beat(line[1]) == 0 && cycle_now - start < 10000) @(posedge clk);
    beat = kp_beat(line[1]);
    if (knob("KP_TRACE", 0) != 0)
      $display("[%0d] %s: flood sent, %0d reads outstanding, level 1 AR at %0d", cycle_now, what,
               u_mem.reads_outstanding(), kp_ar(line[1]));
    if (beat == 0) tb_fail($sformatf("%s: no beat of the level 1 line", what));

    // The pair, offset cycles after the beat
    while (cycle_now < beat + 64'(offset)) @(posedge clk);
    retry = kp_ar(line[0]) == 0;
    if (knob("KP_TRACE", 0) != 0)
      foreach (rr_ar_line[k]) $display("%s:   read of %h at %0d", what, rr_ar_line[k] << 6, rr_ar_cycle[k]);
    crs = u_snp.cr_count;
    @(negedge clk);
    agent_write(addr[0], data[0]);
    repeat (gap) @(negedge clk);
    agent_write(addr[1], data[1]);
    wait_cr(crs + 1, what);
    wait_idle(what);
    agent_idle(what);
    rr_armed = 0;
    u_mem.line_latency.delete(line[1]);
    u_mem.tail_delay_line.delete();
    void'(alb_model_expect(KP_CTX + n, va, ALB_ACC_READ, cycle_now, exp_fault[1], exp_ppn[1], size, span, perm));

    // Check the stimulus and the response
    if (exp_fault[0] != 0 || exp_ppn[0] != ppn[0] || exp_fault[1] != 0 || exp_ppn[1] != ppn[1])
      tb_fail($sformatf("%s: the model gives %h (fault %0d) before and %h (fault %0d) after, the case was built for %h and %h",
                        what, exp_ppn[0], exp_fault[0], exp_ppn[1], exp_fault[1], ppn[0], ppn[1]));
    if (rr_ac_cycle.size() != 2 || rr_ac_cycle[1] - rr_ac_cycle[0] != 64'(gap))
      tb_fail($sformatf("%s: %0d snoops accepted, not two %0d cycles apart", what, rr_ac_cycle.size(), gap));
    if (rr_rsp_cycle == 0) begin
      tb_fail($sformatf("%s: no response seen", what));
    end else if (rr_rsp_fault != 0 || (rr_rsp_ppn != ppn[0] && rr_rsp_ppn != ppn[1])) begin
      if (rr_rsp_ppn == ppn[2]) kp_mixed++;
      tb_fail($sformatf("%s: response fault %0d ppn %h, legal %h or %h, %h is the old level 1 table",
                        what, rr_rsp_fault, rr_rsp_ppn, ppn[0], ppn[1], ppn[2]));
    end
    if (retry) kp_retry++;
    $display("[%0d] %s: level 1 beat at %0d, snoops at %0d and %0d, leaf line read %s, response at %0d ppn %h (%s)",
             cycle_now, what, beat, rr_ac_cycle.size() > 0 ? rr_ac_cycle[0] : 0,
             rr_ac_cycle.size() > 1 ? rr_ac_cycle[1] : 0, retry ? "not yet issued" : "already issued", rr_rsp_cycle,
             rr_rsp_ppn, rr_rsp_ppn == ppn[0] ? "A" : rr_rsp_ppn == ppn[1] ? "B" : rr_rsp_ppn == ppn[2] ? "C" : "other");
    kp_cases++;
    if (errors != errors_before) kp_failed++;
  endtask

  // +OFFSET and +SNPGAP pick one case, otherwise offsets OFF_LO to OFF_HI at gaps 1 to 3
  task automatic t_kill_pair_retry();
    int unsigned n;
    coh_bring_up(knob("LAT", 60), 1, 1, 0, 0);
    u_snp.snoop_always = 1;
    u_mem.tail_delay = knob("TAIL", 1500);
    apb_write(ALB_REG_CTX_NUM, 2048);
    n = 0;
    for (int offset = knob("OFF_LO", 0); offset <= knob("OFF_HI", 8); offset += knob("OFF_STEP", 1))
      for (int gap = 1; gap <= 3; gap++) begin
        if (knob("OFFSET", -1) >= 0 && offset != knob("OFFSET", -1)) continue;
        if (knob("SNPGAP", 0) != 0 && gap != knob("SNPGAP", 0)) continue;
        kp_case(n, offset, gap);
        n++;
      end
    $display("kill_pair_retry: %0d cases, %0d failed, %0d with the leaf read not issued at the pair, %0d returned C",
             kp_cases, kp_failed, kp_retry, kp_mixed);
    if (kp_retry == 0) tb_fail("kill_pair_retry: no case found the walk without a line for its leaf read");
    agent_report("kill_pair_retry");
  endtask

  initial begin : run_kill_pair_retry
    wait (test_go);
    if (test_name == "kill_pair_retry") begin
      test_found = 1'b1;
      t_kill_pair_retry();
      test_done = 1'b1;
    end
  end
