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
    longint unsigned due;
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

  // ---------------------------------------------------------------------------
  // Responses per client, and a blocker whose AtomicCompare holds the write channel

  localparam int unsigned KA_CTX = 0;
  localparam int unsigned KA_BLOCK_CTX = 1;

  bit ka_armed;
  longint unsigned ka_rsp[ALB_NCLI][$];
  longint unsigned ka_ppn[ALB_NCLI][$];
  int unsigned ka_rsp_tag[ALB_NCLI][$];
  int unsigned ka_fault[ALB_NCLI][$];
  longint unsigned ka_acc[ALB_NCLI][$];
  int unsigned ka_acc_tag[ALB_NCLI][$];
  longint unsigned ka_acc_va[ALB_NCLI][$];

  always @(posedge clk)
    if (ka_armed)
      for (int i = 0; i < ALB_NCLI; i++) begin
        if (cl_rsp_valid[i]) begin
          ka_rsp[i].push_back(cycle_now);
          ka_ppn[i].push_back(64'(cl_rsp_ppn[i*ALB_PPN_W+:ALB_PPN_W]));
          ka_rsp_tag[i].push_back(int'(cl_rsp_tag[i*ALB_TAG_W+:ALB_TAG_W]));
          ka_fault[i].push_back(int'(cl_rsp_fault[i*ALB_FAULT_W+:ALB_FAULT_W]));
        end
        if (cl_req_valid[i] && cl_req_ready[i]) begin
          ka_acc[i].push_back(cycle_now);
          ka_acc_tag[i].push_back(int'(cl_req_tag[i*ALB_TAG_W+:ALB_TAG_W]));
          ka_acc_va[i].push_back(64'(cl_req_va[i*ALB_VA_W+:ALB_VA_W]));
        end
      end

  function automatic longint unsigned ka_block_va(int unsigned round);
    return slot_va(ALB_S1_SV39, 6) + 64'(round) * 64'h20_0000;
  endfunction

  // Hold the write channel with the blocker's AtomicCompare
  task automatic ka_block(int unsigned round, longint unsigned since, string what);
    int k;
    u_mem.aw_stall_pct = 100;
    race_present(0, race_req(KA_BLOCK_CTX, ka_block_va(round), ALB_ACC_WRITE, 0));
    race_wait_amo_valid(s1_slot(cctx[KA_BLOCK_CTX], ka_block_va(round), 0), since, 5000, what, k);
  endtask

  function automatic void ka_arm();
    for (int i = 0; i < ALB_NCLI; i++) begin
      ka_rsp[i].delete();
      ka_ppn[i].delete();
      ka_acc[i].delete();
      ka_acc_tag[i].delete();
      ka_acc_va[i].delete();
      ka_rsp_tag[i].delete();
      ka_fault[i].delete();
    end
    ka_armed = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // A walk that took a pointer from the line of another walk's 2 MiB leaf, held at its slow level 0
  // read while that walk's AtomicCompare is issued. The issue closes the held walk to joins, and it
  // goes on with the pointer it holds. A request of its page accepted after the issue must start a
  // walk of its own, which reads the line again after the AtomicCompare's responses, while one
  // accepted before the issue may be answered either way. The held walk's pointer stays in the walk
  // cache, where the new walk would find it and skip the line, so an INVAL of a twin context (same
  // ASID and tables, another context ID) drops the walk-cache entries of the ASID before the new
  // request. The block may replay a walk that uses an entry of the INVAL's ASID, so the same INVAL
  // also empties the walk cache before the held walk starts, and the write's walk is answered
  // before the second one.

  localparam int unsigned KQ_TWIN_CTX = 4;

  int unsigned kq_cases;
  int unsigned kq_reread;

  function automatic longint unsigned kq_leaf_va(int unsigned round);
    return slot_va(ALB_S1_SV39, 3) + 64'(round) * 8 * 64'h20_0000;
  endfunction

  function automatic longint unsigned kq_page_va(int unsigned round);
    return kq_leaf_va(round) + 64'h20_0000 + 64'h1000 * 64'(1 + round % 500);
  endfunction

  // Reads of a line after a cycle and before another
  function automatic int unsigned kq_reads(longint unsigned line, longint unsigned from, longint unsigned to);
    int unsigned n;
    n = 0;
    foreach (rr_ar_line[k]) if (rr_ar_line[k] == line && rr_ar_cycle[k] > from && rr_ar_cycle[k] < to) n++;
    return n;
  endfunction

  // Leaves of the pointer tests: per round a 2 MiB leaf with A set and D clear and, beside it in
  // the same level 1 line, a pointer to a level 0 table of its own
  task automatic kq_build(int unsigned ctx, int unsigned rounds);
    for (int unsigned r = 0; r < rounds; r++) begin
      map_page(cctx[ctx], kq_leaf_va(r), ALB_SIZE_2M, 64'h8_0000 + 64'(r) * 64'h200, PTE_V | PTE_R | PTE_W | PTE_A);
      map_page(cctx[ctx], kq_page_va(r), ALB_SIZE_4K, 64'h9_0000 + 64'(r), PTE_V | PTE_RWX | PTE_AD);
    end
    map_page(cctx[ctx], slot_va(ALB_S1_SV39, 3) + 64'h3FE0_0000, ALB_SIZE_2M, 64'h7_2000, PTE_V | PTE_RWX | PTE_AD);
    send_now(0, ctx, slot_va(ALB_S1_SV39, 3) + 64'h3FE0_0000, ALB_ACC_READ);
    wait_idle("pointer test warm-up");
  endtask

  // First request of a page accepted on a client, and its response, or zeros
  function automatic void kq_find(int unsigned client, longint unsigned va, output longint unsigned accept,
                                  output longint unsigned answer, output longint unsigned ppn,
                                  output int unsigned fault);
    int unsigned tag;
    accept = 0;
    answer = 0;
    ppn = 0;
    fault = 0;
    foreach (ka_acc[client][n])
      if (ka_acc_va[client][n] == va) begin
        accept = ka_acc[client][n];
        tag = ka_acc_tag[client][n];
        break;
      end
    if (accept == 0) return;
    foreach (ka_rsp[client][n])
      if (ka_rsp[client][n] > accept && ka_rsp_tag[client][n] == tag) begin
        answer = ka_rsp[client][n];
        ppn = ka_ppn[client][n];
        fault = ka_fault[client][n];
        break;
      end
  endfunction

  // First read of a line after a cycle and before another, or 0
  function automatic longint unsigned kq_first_read(longint unsigned line, longint unsigned from,
                                                    longint unsigned to);
    foreach (rr_ar_line[k])
      if (rr_ar_line[k] == line && rr_ar_cycle[k] > from && rr_ar_cycle[k] < to) return rr_ar_cycle[k];
    return 0;
  endfunction

  // Check one response of the page against the reference model
  function automatic bit kq_answered(string what, string who, longint unsigned accept, longint unsigned answer,
                                     longint unsigned ppn, int unsigned fault, int unsigned exp_fault,
                                     longint unsigned exp_ppn);
    if (accept == 0) begin
      tb_fail($sformatf("%s: %s was not accepted", what, who));
      return 0;
    end
    if (answer == 0) begin
      tb_fail($sformatf("%s: %s, accepted at %0d, was not answered", what, who, accept));
      return 0;
    end
    if (fault != exp_fault || (fault == 0 && ppn != exp_ppn))
      tb_fail($sformatf("%s: %s answered at %0d with fault %0d ppn %h, the model gives fault %0d ppn %h", what, who,
                        answer, fault, ppn, exp_fault, exp_ppn));
    return 1;
  endfunction

  // Judge one round: the held walk on its client, a request of the same page accepted before the
  // issue on one client, and one accepted after it on another. With nothing else reading the line,
  // a request answered with no read of the line after the issue was answered by the held walk.
  function automatic void kq_judge(string what, int unsigned ctx, longint unsigned va, int unsigned held_client,
                                   int unsigned early_client, int unsigned late_client, longint unsigned line,
                                   longint unsigned issue);
    longint unsigned accept[3];
    longint unsigned answer[3];
    longint unsigned ppn[3];
    int unsigned fault[3];
    longint unsigned reread[3];
    longint unsigned exp_ppn;
    int unsigned exp_fault;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    void'(alb_model_expect(ctx, va, ALB_ACC_READ, cycle_now, exp_fault, exp_ppn, size, span, perm));
    kq_find(held_client, va, accept[0], answer[0], ppn[0], fault[0]);
    kq_find(early_client, va, accept[1], answer[1], ppn[1], fault[1]);
    kq_find(late_client, va, accept[2], answer[2], ppn[2], fault[2]);
    for (int n = 0; n < 3; n++) reread[n] = kq_first_read(line, issue, answer[n] != 0 ? answer[n] : cycle_now);
    kq_cases++;

    // The held walk answers with the page it holds, with or without a read of the line
    if (kq_answered(what, "the held walk", accept[0], answer[0], ppn[0], fault[0], exp_fault, exp_ppn)) begin
      if (answer[0] < issue)
        tb_fail($sformatf("%s: the held walk was answered at %0d, before the AtomicCompare at %0d", what, answer[0],
                          issue));
      if (reread[0] != 0) kq_reread++;
    end

    // Check the request accepted before the issue, which may have joined the held walk
    if (kq_answered(what, "the request accepted before the issue", accept[1], answer[1], ppn[1], fault[1], exp_fault,
                    exp_ppn)) begin
      if (accept[1] >= issue)
        tb_fail($sformatf("%s: the early request was accepted at %0d, not before the AtomicCompare at %0d", what,
                          accept[1], issue));
    end

    // Check the request accepted after the issue, which the held walk must not answer
    if (kq_answered(what, "the request accepted after the issue", accept[2], answer[2], ppn[2], fault[2], exp_fault,
                    exp_ppn)) begin
      if (accept[2] <= issue)
        tb_fail($sformatf("%s: the late request was accepted at %0d, not after the AtomicCompare at %0d", what,
                          accept[2], issue));
      if (answer[0] != 0 && answer[0] <= accept[2])
        tb_fail($sformatf("%s: the held walk was answered at %0d, before the late request was accepted at %0d", what,
                          answer[0], accept[2]));
      if (reread[2] == 0)
        tb_fail($sformatf("%s: no read of line %h between the AtomicCompare at %0d and the response at %0d to the request accepted at %0d, so a walk closed to joins answered it",
                          what, line << 6, issue, answer[2], accept[2]));
    end
    $display("[%0d] %s: AtomicCompare raised at %0d; held walk accepted %0d, answered %0d; early request accepted %0d, answered %0d; late request accepted %0d, answered %0d; first reads of line %h after the issue before each response %0d, %0d, %0d",
             cycle_now, what, issue, accept[0], answer[0], accept[1], answer[1], accept[2], answer[2], line << 6,
             reread[0], reread[1], reread[2]);
  endfunction

  // Drop the walk-cache entries of a context's ASID through its twin, and wait until the INVAL is
  // applied
  task automatic kq_flush(int unsigned ctx, string what);
    longint unsigned published;
    write_ctx(KQ_TWIN_CTX, cctx[ctx]);
    cmd_inval(ALB_SCOPE_CTX, KQ_TWIN_CTX, cctx[ctx].asid, 0, 0);
    published = cycle_now;
    cmd_publish();
    ss_wait_shootdown(published, 5000, what);
    wait_cycles(2);
  endtask

  task automatic kq_round(int unsigned round);
    string what;
    longint unsigned leaf;
    longint unsigned slow;
    longint unsigned start;
    int k;
    what = $sformatf("kill_amo_pointer round %0d", round);
    leaf = s1_slot(cctx[KA_CTX], kq_leaf_va(round), 1);
    slow = s1_slot(cctx[KA_CTX], kq_page_va(round), 0) >> 6;
    if (s1_slot(cctx[KA_CTX], kq_page_va(round), 1) >> 6 != leaf >> 6)
      tb_fail($sformatf("%s: the pointer and the leaf are in different lines", what));
    kq_flush(KA_CTX, what);
    ka_arm();
    start = cycle_now;

    // The reader takes the pointer and waits at its level 0 line
    u_mem.line_latency[slow] = knob("SLOW", 600);
    send(2, KA_CTX, kq_page_va(round), ALB_ACC_READ);
    while (kq_reads(slow, start, cycle_now + 1) == 0 && cycle_now - start < 5000) @(posedge clk);
    wait_cycles(knob("KQ_WAIT", 10));

    // The write takes the leaf from the same line and updates it, beside a request of the held page
    send(3, KA_CTX, kq_page_va(round), ALB_ACC_READ);
    race_present(1, race_req(KA_CTX, kq_leaf_va(round) + 64'h1000 * (1 + brand(200)), ALB_ACC_WRITE, 0));
    race_wait_amo_valid(leaf, start, 5000, what, k);
    if (k < 0) return;

    // Present the held page again once the write is answered and the walk cache is empty
    while (ka_rsp[1].size() == 0 && cycle_now - start < 5000) @(posedge clk);
    if (ka_rsp[1].size() == 0) tb_fail($sformatf("%s: the write was not answered", what));
    kq_flush(KA_CTX, what);
    send(4, KA_CTX, kq_page_va(round), ALB_ACC_READ);
    wait_idle(what);
    cmd_wait(what);
    ka_armed = 0;
    u_mem.line_latency.delete(slow);
    kq_judge(what, KA_CTX, kq_page_va(round), 2, 3, 4, leaf >> 6, race_amos[k].valid_cycle);
  endtask

  task automatic t_kill_amo_pointer();
    coh_bring_up(knob("LAT", 40), 1, 0, 0, 0);
    cmdq_setup(4);
    race_watch = 1;
    cctx[KA_CTX] = new_radix_ctx(KA_CTX, ALB_S1_SV39, 0, 1, 0);
    kq_build(KA_CTX, knob("ROUNDS", 8));
    rr_armed = 1;
    for (int unsigned r = 0; r < knob("ROUNDS", 8); r++) kq_round(r);
    rr_armed = 0;
    $display("kill_amo_pointer: %0d rounds, %0d with a read of the line before the held walk's response", kq_cases,
             kq_reread);
  endtask

  initial begin : run_kill_amo_pointer
    wait (test_go);
    if (test_name == "kill_amo_pointer") begin
      test_found = 1'b1;
      t_kill_amo_pointer();
      test_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // The same close against a walk that starts in the walk context of a write whose AtomicCompare
  // an INVAL has made stale. Walk contexts are taken lowest free first, so the blocker takes
  // context 0, the write context 1 and the fillers the rest. The INVAL frees context 1 alone, and
  // the reader, a context with its own ASID over the same tables, is dispatched into it.

  localparam int unsigned KS_READ_CTX = 2;
  localparam int unsigned KS_FILL_CTX = 3;
  localparam int unsigned KS_FILLERS = ALB_NCLI - 2;

  int unsigned ks_held;

  function automatic longint unsigned ks_fill_va(int unsigned round, int unsigned k);
    return slot_va(ALB_S1_SV39, 5) + 64'(round) * 64'h20_0000 + 64'(k) * 64'h8000;
  endfunction

  // One round. The reader is presented before the INVAL's tail write when early is set, so that it
  // waits at dispatch for a free walk context, and otherwise delay cycles after the first
  // shootdown of the INVAL.
  task automatic ks_round(int unsigned round, bit early, int unsigned delay);
    string what;
    longint unsigned leaf;
    longint unsigned slow;
    longint unsigned start;
    longint unsigned issue;
    longint unsigned published;
    int k;
    what = $sformatf("kill_amo_stale_sender round %0d, reader %s", round,
                     early ? "waiting before the INVAL" : $sformatf("presented %0d cycles after the shootdown", delay));
    leaf = s1_slot(cctx[KA_CTX], kq_leaf_va(round), 1);
    slow = s1_slot(cctx[KA_CTX], kq_page_va(round), 0) >> 6;
    kq_flush(KS_READ_CTX, what);
    ka_arm();
    start = cycle_now;

    // The blocker holds the write channel, then the write reaches the leaf behind it
    ka_block(round, start, what);
    race_present(1, race_req(KA_CTX, kq_leaf_va(round) + 64'h1000 * (1 + brand(200)), ALB_ACC_WRITE, 0));
    while ((!race_first_beat.exists(leaf >> 6) || race_first_beat[leaf >> 6] <= start) && cycle_now - start < 8000)
      @(posedge clk);
    wait_cycles(20);

    // Fillers take every other walk context
    for (int unsigned k = 0; k < KS_FILLERS; k++) begin
      u_mem.line_latency[s1_slot(cctx[KS_FILL_CTX], ks_fill_va(round, k), 0) >> 6] = knob("FILL_SLOW", 5000);
      send(2 + k, KS_FILL_CTX, ks_fill_va(round, k), ALB_ACC_READ);
    end
    wait_cycles(60);

    // The INVAL of the write's context frees its walk context, and the reader takes it
    u_mem.line_latency[slow] = knob("SLOW", 1000);
    if (early) begin
      send(0, KS_READ_CTX, kq_page_va(round), ALB_ACC_READ);
      wait_cycles(20);
    end
    cmd_inval(ALB_SCOPE_CTX, KA_CTX, cctx[KA_CTX].asid, 0, 0);
    published = cycle_now;
    cmd_publish();
    ss_wait_shootdown(published, 5000, what);
    if (!early) begin
      wait_cycles(delay);
      send(0, KS_READ_CTX, kq_page_va(round), ALB_ACC_READ);
    end

    // Release the stale AtomicCompare once the reader waits at its level 0 line, with a request of
    // the reader's page presented before the release
    while (kq_reads(slow, start, cycle_now + 1) == 0 && cycle_now - start < 5000) @(posedge clk);
    send(2, KS_READ_CTX, kq_page_va(round), ALB_ACC_READ);
    wait_cycles(10);
    u_mem.aw_stall_pct = 0;
    race_wait_amo_valid(leaf, start, 5000, what, k);
    if (k < 0) return;
    issue = race_amos[k].valid_cycle;
    if (kq_reads(slow, start, issue) != 0) ks_held++;

    // Present the reader's page again once the AtomicCompare is issued and the walk cache is empty
    kq_flush(KS_READ_CTX, what);
    send(3, KS_READ_CTX, kq_page_va(round), ALB_ACC_READ);
    wait_idle(what);
    cmd_wait(what);
    ka_armed = 0;
    u_mem.line_latency.delete();
    kq_judge(what, KS_READ_CTX, kq_page_va(round), 0, 2, 3, leaf >> 6, issue);
  endtask

  task automatic t_kill_amo_stale_sender();
    int unsigned round;
    cmd_bring_up(knob("LAT", 40), 4);
    race_watch = 1;
    watchdog_cycles = 64'(knob("WDOG", 40000));
    cctx[KA_CTX] = new_radix_ctx(KA_CTX, ALB_S1_SV39, 0, 1, 0);
    cctx[KA_BLOCK_CTX] = new_radix_ctx(KA_BLOCK_CTX, ALB_S1_SV39, 0, 1, 0);
    cctx[KS_READ_CTX] = amo_twin_ctx(KS_READ_CTX, cctx[KA_CTX]);
    cctx[KS_FILL_CTX] = new_radix_ctx(KS_FILL_CTX, ALB_S1_SV39, 0, 1, 0);
    kq_build(KA_CTX, 16);
    for (int unsigned r = 0; r < 16; r++) begin
      map_page(cctx[KA_BLOCK_CTX], ka_block_va(r), ALB_SIZE_4K, 64'h6_0000 + 64'(r), PTE_V | PTE_RWX | PTE_A);
      for (int unsigned k = 0; k < KS_FILLERS; k++)
        map_page(cctx[KS_FILL_CTX], ks_fill_va(r, k), ALB_SIZE_4K, 64'h5_0000 + 64'(r * 32 + k), PTE_V | PTE_RWX | PTE_AD);
    end
    // Hold the B responses of the AtomicCompares, so that the blocker keeps its walk context until
    // after the reader's response unless the reader replays and waits for the B of the write's
    // AtomicCompare to read the line again
    u_mem.amo_b_extra = knob("AMOB_HOLD", 3000);
    rr_armed = 1;
    round = 0;
    for (int d = -1; d <= knob("KS_DELAY_HI", 6); d++) begin
      if (knob("KS_DELAY", -2) != -2 && d != knob("KS_DELAY", -2)) continue;
      ks_round(round, d < 0, d < 0 ? 0 : d);
      round++;
    end
    rr_armed = 0;
    u_mem.aw_stall_pct = 0;
    $display("kill_amo_stale_sender: %0d rounds, %0d with the reader held at its level 0 line at the issue, %0d with a read of the line before the reader's response",
             round, ks_held, kq_reread);
    if (ks_held == 0) tb_fail("kill_amo_stale_sender: no reader waited at its level 0 line when the AtomicCompare was issued");
  endtask

  initial begin : run_kill_amo_stale_sender
    wait (test_go);
    if (test_name == "kill_amo_stale_sender") begin
      test_found = 1'b1;
      t_kill_amo_stale_sender();
      test_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // A nested walk started from a walk-cache entry and replayed from its final sub-walk while it
  // waits in the retry state, where the replay applies at once. The rewrite of the level 1 PTE
  // that the entry came from must still replay it, because the replay keeps its pins.

  localparam int unsigned KN_CTX = 1500;
  localparam int unsigned KN_FLOOD_CTX = 1700;

  int unsigned kn_cases;
  int unsigned kn_failed;
  int unsigned kn_retry;

  task automatic kn_case(int unsigned n, int s2_level, int unsigned offset, int unsigned gap);
    ctx_t c;
    string what;
    longint unsigned va;
    longint unsigned va_warm;
    longint unsigned flood_va[KP_FLOOD];
    longint unsigned host_ppn[3];
    longint unsigned final_ppn[3];
    longint unsigned old_host[5];
    longint unsigned upper_addr;
    longint unsigned upper_data;
    longint unsigned snoop_addr;
    longint unsigned slow_line;
    longint unsigned leaf_line;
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
    what = $sformatf("kill_pins_retry case %0d, final sub-walk level %0d snooped %0d cycles after the level 1 beat, level 1 PTE %0d cycles later",
                     n, s2_level, offset, gap);

    // Path to A and a warm page in another line of the same leaf table
    c = rr_radix_ctx(KN_CTX + n, ALB_S1_SV48, 1);
    va = canon(brand64() & 64'h0000_FFFF_FFFF_F000, ALB_S1_SV48) & ~64'h8000;
    va_warm = va | 64'h8000;
    for (int k = 0; k < 3; k++) begin
      host_ppn[k] = 64'hE_0000 + 64'(n) * 4 + 64'(k);
      final_ppn[k] = rr_page(c, 1, host_ppn[k]);
    end
    rr_path_below(c, 1, va, 3, 3, final_ppn[0], 1);
    mem_write(rr_slot(rr_host[0], va_warm, 0, 3), make_pte(final_ppn[2], RR_LEAF));
    old_host = rr_host;

    // A fresh leaf table that maps the page to B, reached once the level 1 PTE is rewritten
    rr_path_below(c, 1, va, 1, 3, final_ppn[1], 0);
    upper_addr = rr_slot(old_host[1], va, 1, 3);
    upper_data = make_pte(rr_tbl[0] >> 12, PTE_V);
    snoop_addr = s2_slot(c, final_ppn[0] << 12, s2_level);
    slow_line = s2_slot(c, final_ppn[0] << 12, 1) >> 6;
    leaf_line = s2_slot(c, final_ppn[0] << 12, 0) >> 6;
    kp_flood_build(KN_FLOOD_CTX + n, flood_va);
    void'(alb_model_expect(KN_CTX + n, va, ALB_ACC_READ, cycle_now, exp_fault[0], exp_ppn[0], size, span, perm));

    // Warm the walk cache down to the leaf table
    send(0, KN_CTX + n, va_warm, ALB_ACC_READ);
    wait_idle({what, " warm-up"});

    // The walk waits at the level 1 line of its final sub-walk while the flood fills the buffer, so
    // that its level 0 request finds no line
    rr_arm();
    u_mem.line_latency[slow_line] = knob("SLOW", 500);
    send(0, KN_CTX + n, va, ALB_ACC_READ);
    start = cycle_now;
    while (kp_ar(slow_line) == 0 && cycle_now - start < 5000) @(posedge clk);
    for (int unsigned k = 0; k < KP_FLOOD; k++) send(1 + k, KN_FLOOD_CTX + n, flood_va[k], ALB_ACC_READ);
    while (kp_beat(slow_line) == 0 && cycle_now - start < 10000) @(posedge clk);
    beat = kp_beat(slow_line);
    if (beat == 0) tb_fail($sformatf("%s: no beat of the final sub-walk's level 1 line", what));

    // A rewrite of the final sub-walk's line that keeps its word, then the rewrite of the level 1 PTE
    while (cycle_now < beat + 64'(offset)) @(posedge clk);
    retry = kp_ar(leaf_line) == 0;
    crs = u_snp.cr_count;
    @(negedge clk);
    agent_write(snoop_addr, mem_read(snoop_addr));
    repeat (gap) @(negedge clk);
    agent_write(upper_addr, upper_data);
    wait_cr(crs + 1, what);
    wait_idle(what);
    agent_idle(what);
    rr_armed = 0;
    u_mem.line_latency.delete(slow_line);
    u_mem.tail_delay_line.delete();
    void'(alb_model_expect(KN_CTX + n, va, ALB_ACC_READ, cycle_now, exp_fault[1], exp_ppn[1], size, span, perm));

    // The walk reads its final leaf line only after both CRs, so its result must be B
    if (exp_fault[0] != 0 || exp_ppn[0] != host_ppn[0] || exp_fault[1] != 0 || exp_ppn[1] != host_ppn[1])
      tb_fail($sformatf("%s: the model gives %h (fault %0d) before and %h (fault %0d) after, the case was built for %h and %h",
                        what, exp_ppn[0], exp_fault[0], exp_ppn[1], exp_fault[1], host_ppn[0], host_ppn[1]));
    if (rr_ac_cycle.size() != 2 || rr_ac_cycle[1] - rr_ac_cycle[0] != 64'(gap))
      tb_fail($sformatf("%s: %0d snoops accepted, not two %0d cycles apart", what, rr_ac_cycle.size(), gap));
    if (rr_rsp_cycle == 0) begin
      tb_fail($sformatf("%s: no response seen", what));
    end else if (retry && kp_ar(leaf_line) > rr_ac_cycle[1] && (rr_rsp_fault != 0 || rr_rsp_ppn != host_ppn[1])) begin
      tb_fail($sformatf("%s: response fault %0d ppn %h, expected B %h: the final leaf line was first read at %0d, after the level 1 rewrite's snoop at %0d (A is %h)",
                        what, rr_rsp_fault, rr_rsp_ppn, host_ppn[1], kp_ar(leaf_line), rr_ac_cycle[1], host_ppn[0]));
    end
    if (retry) kn_retry++;
    $display("[%0d] %s: level 1 beat at %0d, snoops at %0d and %0d, final leaf line read at %0d, response at %0d ppn %h (%s)",
             cycle_now, what, beat, rr_ac_cycle.size() > 0 ? rr_ac_cycle[0] : 0,
             rr_ac_cycle.size() > 1 ? rr_ac_cycle[1] : 0, kp_ar(leaf_line), rr_rsp_cycle, rr_rsp_ppn,
             rr_rsp_ppn == host_ppn[1] ? "B" : rr_rsp_ppn == host_ppn[0] ? "A" : "other");
    kn_cases++;
    if (errors != errors_before) kn_failed++;
  endtask

  // As kill_pair_retry, with +KN_LEVEL the final sub-walk level snooped (0 takes 1 to 3 in turn)
  task automatic t_kill_pins_retry();
    int unsigned n;
    coh_bring_up(knob("LAT", 60), 1, 1, 0, 0);
    u_snp.snoop_always = 1;
    u_mem.tail_delay = knob("TAIL", 1500);
    apb_write(ALB_REG_CTX_NUM, 2048);
    n = 0;
    for (int offset = knob("OFF_LO", 0); offset <= knob("OFF_HI", 6); offset += knob("OFF_STEP", 1))
      for (int gap = 1; gap <= 3; gap++) begin
        if (knob("OFFSET", -1) >= 0 && offset != knob("OFFSET", -1)) continue;
        if (knob("SNPGAP", 0) != 0 && gap != knob("SNPGAP", 0)) continue;
        kn_case(n, knob("KN_LEVEL", 3) != 0 ? knob("KN_LEVEL", 3) : 1 + int'(n % 3), offset, gap);
        n++;
      end
    $display("kill_pins_retry: %0d cases, %0d failed, %0d with the final leaf read not issued at the snoops", kn_cases,
             kn_failed, kn_retry);
    if (kn_retry == 0) tb_fail("kill_pins_retry: no case found the walk without a line for its final leaf read");
    agent_report("kill_pins_retry");
  endtask

  initial begin : run_kill_pins_retry
    wait (test_go);
    if (test_name == "kill_pins_retry") begin
      test_found = 1'b1;
      t_kill_pins_retry();
      test_done = 1'b1;
    end
  end
