// Snoop pair tests

  // Snoop handshakes and the response of client 0 while a case is armed
  bit sp_armed;
  longint unsigned sp_ac_cycle[$];
  longint unsigned sp_ac_line[$];
  longint unsigned sp_rsp_ppn;
  int unsigned sp_rsp_fault;
  longint unsigned sp_rsp_cycle;
  longint unsigned sp_watch_line;
  longint unsigned sp_beat_cycle;
  int unsigned sp_cases;
  int unsigned sp_failed;
  int unsigned sp_mixed;

  always @(posedge clk) begin
    if (sp_armed && snp_ac_valid && snp_ac_ready) begin
      sp_ac_cycle.push_back(cycle_now);
      sp_ac_line.push_back(64'(snp_ac_addr) >> 6);
    end
    if (sp_armed && sp_beat_cycle == 0 && m_axi_rvalid && m_axi_rready && nsw_read_line[m_axi_rid] == sp_watch_line)
      sp_beat_cycle = cycle_now;
    if (sp_armed && cl_rsp_valid[0]) begin
      sp_rsp_ppn = 64'(cl_rsp_ppn[0+:ALB_PPN_W]);
      sp_rsp_fault = int'(cl_rsp_fault[0+:ALB_FAULT_W]);
      sp_rsp_cycle = cycle_now;
    end
  end

  // Where the walk is when the snoops arrive
  localparam int SP_POS_LEAF = 0;
  localparam int SP_POS_IDLE = 1;
  localparam int SP_POS_LEVEL1 = 2;
  localparam int SP_POS_RETURN = 3;

  // Context and page for the requests that use up client 0's response credits
  localparam int unsigned SP_FILL_CTX = 39;
  localparam longint unsigned SP_FILL_VA = 64'h0000_0000_4000_0000;

  function automatic string sp_first_name(int first, int top);
    if (first > top) return "context line";
    if (first == top) return $sformatf("level %0d PTE (root line)", first);
    return $sformatf("level %0d PTE", first);
  endfunction

  function automatic string sp_pos_name(int pos);
    case (pos)
      SP_POS_LEAF: return "slow leaf read";
      SP_POS_IDLE: return "no read outstanding, response held for a credit";
      SP_POS_RETURN: return "leaf read returning";
      default: return "slow level 1 read";
    endcase
  endfunction

  // Use up client 0's response credits, so that the next response waits for one
  task automatic sp_drain_credits(string what);
    int unsigned n;
    u_cli.hold[0] = 1;
    repeat (4) @(posedge clk);
    n = u_cli.credits_held[0];
    for (int unsigned k = 0; k < n; k++) send(0, SP_FILL_CTX, SP_FILL_VA + 64'(k % 4) * 4096, ALB_ACC_READ);
    wait_idle({what, " credit drain"});
    if (u_cli.credits_held[0] != 0)
      tb_fail($sformatf("%s: client 0 still holds %0d response credits", what, u_cli.credits_held[0]));
  endtask

  // One case. The walk of va is held where pos says. The agent then rewrites the PTE of level
  // first (or the context's root) to lead down a fresh path to page B, and gap cycles later the old
  // level 1 PTE to lead to page C. Memory held A before the first CR and B after it, never C.
  task automatic sp_case(int unsigned id, int unsigned mode, bit nested, int first, int gap, int pos, int settle);
    ctx_t c;
    string what;
    int top;
    longint unsigned va;
    longint unsigned slot[4];
    longint unsigned line[4];
    longint unsigned fresh[4];
    longint unsigned leaf_c;
    longint unsigned ppn_a;
    longint unsigned ppn_b;
    longint unsigned ppn_c;
    longint unsigned host_c;
    longint unsigned ctx_addr;
    longint unsigned first_addr;
    longint unsigned first_data;
    longint unsigned second_addr;
    longint unsigned second_data;
    longint unsigned slow_line;
    longint unsigned start;
    longint unsigned old_word;
    longint unsigned exp_ppn[2];
    int unsigned exp_fault[2];
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    int unsigned answered;
    int unsigned crs;
    int errors_before;
    bit seen;
    bit [7:0] leaf_flags;

    top = top_level(mode);
    what = $sformatf("snoop_pairs Sv%0d%s, first %s, gap %0d, %s %0d cycles after its AR", mode == ALB_S1_SV48 ? 48 : 39,
                     nested ? " over Sv48x4" : "", sp_first_name(first, top), gap, sp_pos_name(pos), settle);
    errors_before = errors;
    leaf_flags = PTE_V | PTE_RWX | PTE_AD;
    ppn_a = 64'h7_0000 + 64'(id) * 16;
    ppn_b = ppn_a + 1;
    ppn_c = ppn_a + 2;

    // Build the original path to page A
    c = new_radix_ctx(id, mode, nested ? ALB_S2_SV48X4 : 0, 0, 0);
    coh_ctxs[id] = c;
    va = canon(brand64() & (mode == ALB_S1_SV48 ? 64'h0000_7FFF_FFFF_F000 : 64'h0000_003F_FFFF_F000), mode);
    map_page(c, va, ALB_SIZE_4K, ppn_a, leaf_flags);
    for (int l = 0; l <= top; l++) begin
      slot[l] = s1_slot(c, va, l);
      line[l] = slot[l] >> 6;
    end

    // Build the fresh path below the first rewrite to page B, and a leaf table for page C. Under a
    // second stage the tables are guest pages, and the context's own second stage maps them.
    use_ctx(c);
    for (int l = 0; l < first && l <= top; l++) fresh[l] = nested ? alloc_guest_table() : alloc_pages(1, 1);
    for (int l = 1; l < first && l <= top; l++)
      mem_write(space_pa(fresh[l], nested) + 8 * 64'(table_index(va, l, top, 0)), make_pte(fresh[l-1] >> 12, PTE_V));
    mem_write(space_pa(fresh[0], nested) + 8 * 64'(table_index(va, 0, top, 0)), make_pte(ppn_b, leaf_flags));
    leaf_c = nested ? alloc_guest_table() : alloc_pages(1, 1);
    mem_write(space_pa(leaf_c, nested) + 8 * 64'(table_index(va, 0, top, 0)), make_pte(ppn_c, leaf_flags));
    host_c = ppn_c;
    if (nested) begin
      for (int k = 1; k < 3; k++)
        s2_map((ppn_a + 64'(k)) << 12, 0, space_pa((ppn_a + 64'(k)) << 12, 1) >> 12, PTE_V | PTE_RWX | PTE_U | PTE_AD);
      host_c = space_pa(ppn_c << 12, 1) >> 12;
      ppn_a = space_pa(ppn_a << 12, 1) >> 12;
      ppn_b = space_pa(ppn_b << 12, 1) >> 12;
    end

    // Rewrite the root pointer in the context's first word, or the PTE of level first
    if (first > top) begin
      ctx_addr = CTX_TABLE_BASE + 64 * 64'(id);
      old_word = mem_read(ctx_addr);
      if ((fresh[top] >> 38) != (c.s1root >> 26))
        tb_fail($sformatf("%s: the fresh root differs from the old one above the first context word", what));
      first_addr = ctx_addr;
      first_data = (old_word & ((64'h1 << ALB_CTX_S1ROOT_LO) - 1)) | ((fresh[top] >> 12) << ALB_CTX_S1ROOT_LO);
    end else begin
      first_addr = slot[first];
      first_data = make_pte(fresh[first-1] >> 12, PTE_V);
    end
    second_addr = slot[1];
    second_data = make_pte(leaf_c >> 12, PTE_V);

    // Hold the walk
    if (pos == SP_POS_IDLE) sp_drain_credits(what);
    slow_line = pos == SP_POS_LEVEL1 ? line[1] : line[0];
    if (pos == SP_POS_LEAF || pos == SP_POS_LEVEL1) u_mem.line_latency[slow_line] = knob("SLOW", 600);
    sp_watch_line = slow_line;
    sp_beat_cycle = 0;
    rp_ar_cycle.delete();
    rp_ar_line.delete();
    sp_ac_cycle.delete();
    sp_ac_line.delete();
    rp_armed = 1;
    sp_armed = 1;
    sp_rsp_cycle = 0;
    answered = u_cli.answered[0];
    void'(alb_model_expect(id, va, ALB_ACC_READ, cycle_now, exp_fault[0], exp_ppn[0], size, span, perm));
    send(0, id, va, ALB_ACC_READ);

    // Wait for the read of the leaf line (or the slow line), then for the position to settle
    start = cycle_now;
    seen = 0;
    while (!seen && cycle_now - start < 20000) begin
      @(posedge clk);
      foreach (rp_ar_line[k]) if (rp_ar_line[k] == slow_line) seen = 1;
    end
    if (!seen) tb_fail($sformatf("%s: no read of line %h", what, slow_line << 6));
    repeat (settle) @(posedge clk);
    if (u_cli.answered[0] != answered || sp_rsp_cycle != 0)
      tb_fail($sformatf("%s: the walk ended before the snoops", what));

    // Two rewrites whose snoops are accepted gap cycles apart
    crs = u_snp.cr_count;
    @(negedge clk);
    agent_write(first_addr, first_data);
    repeat (gap) @(negedge clk);
    agent_write(second_addr, second_data);
    wait_cr(crs + 1, what);
    repeat (4) @(posedge clk);
    if (pos == SP_POS_IDLE) u_cli.hold[0] = 0;
    wait_idle(what);
    agent_idle(what);
    void'(alb_model_expect(id, va, ALB_ACC_READ, cycle_now, exp_fault[1], exp_ppn[1], size, span, perm));
    sp_armed = 0;
    rp_armed = 0;
    u_mem.line_latency.delete(slow_line);

    // Check the stimulus: the images before and after, and the snoop spacing
    if (exp_fault[0] != 0 || exp_ppn[0] != ppn_a || exp_fault[1] != 0 || exp_ppn[1] != ppn_b)
      tb_fail($sformatf("%s: the model gives %h (fault %0d) before and %h (fault %0d) after, the case was built for %h and %h",
                        what, exp_ppn[0], exp_fault[0], exp_ppn[1], exp_fault[1], ppn_a, ppn_b));
    if (sp_ac_cycle.size() != 2 || sp_ac_line[0] != first_addr >> 6 || sp_ac_line[1] != second_addr >> 6)
      tb_fail($sformatf("%s: %0d snoops accepted, two expected, of %h and %h", what, sp_ac_cycle.size(),
                        first_addr >> 6 << 6, second_addr >> 6 << 6));
    else if (sp_ac_cycle[1] - sp_ac_cycle[0] != 64'(gap))
      tb_fail($sformatf("%s: snoops accepted at %0d and %0d, not %0d cycles apart", what, sp_ac_cycle[0],
                        sp_ac_cycle[1], gap));

    // Check the response against the images that memory held
    if (sp_rsp_cycle == 0) begin
      tb_fail($sformatf("%s: no response seen", what));
    end else if (sp_rsp_fault != 0 || (sp_rsp_ppn != ppn_a && sp_rsp_ppn != ppn_b)) begin
      if (sp_rsp_fault == 0 && sp_rsp_ppn == host_c) sp_mixed++;
      tb_fail($sformatf("%s: response fault %0d ppn %h, legal %h or %h, %h mixes the old level %0d path with the new level 1 PTE",
                        what, sp_rsp_fault, sp_rsp_ppn, ppn_a, ppn_b, host_c, first > top ? top + 1 : first));
    end
    $display("%s: snoops of %h and %h at %0d and %0d, first beat of line %h at %0d, response at %0d ppn %h fault %0d, legal %h or %h",
             what, first_addr >> 6 << 6, second_addr >> 6 << 6, sp_ac_cycle.size() > 0 ? sp_ac_cycle[0] : 0,
             sp_ac_cycle.size() > 1 ? sp_ac_cycle[1] : 0, slow_line << 6, sp_beat_cycle, sp_rsp_cycle, sp_rsp_ppn,
             sp_rsp_fault, ppn_a, ppn_b);
    if (knob("SP_TRACE", 0) != 0)
      foreach (rp_ar_line[k]) $display("%s:   read of %h at %0d", what, rp_ar_line[k] << 6, rp_ar_cycle[k]);
    sp_cases++;
    if (errors != errors_before) sp_failed++;
  endtask

  // Sweep the first rewrite's level and the snoop gap at one walk position
  task automatic t_snoop_pairs();
    int pos;
    int only_gap;
    int only_first;
    int modes;
    bit nested;
    int settle_lo;
    int settle_hi;
    int settle_step;
    int unsigned id;
    int unsigned mode;
    ctx_t fill;
    pos = knob("POS", SP_POS_LEAF);
    only_gap = knob("SNPGAP", -1);
    only_first = knob("FIRSTAT", -1);
    modes = knob("MODES", 3);
    case (pos)
      SP_POS_IDLE: settle_lo = knob("LAT", 100) + 40;
      SP_POS_RETURN: settle_lo = knob("LAT", 100) - 14;
      default: settle_lo = 10;
    endcase
    settle_lo = knob("SETTLE", settle_lo);
    settle_hi = knob("SETTLE_HI", pos == SP_POS_RETURN ? settle_lo + 15 : settle_lo);
    settle_step = knob("SETTLE_STEP", 1);
    coh_bring_up(knob("LAT", 100), knob("REORDER", 1), 0, 0, 0);
    apb_write(ALB_REG_CTX_NUM, 1024);
    u_snp.snoop_always = 1;
    fill = new_radix_ctx(SP_FILL_CTX, ALB_S1_SV39, 0, 0, 0);
    coh_ctxs[SP_FILL_CTX] = fill;
    for (int k = 0; k < 4; k++) map_page(fill, SP_FILL_VA + 64'(k) * 4096, ALB_SIZE_4K, 64'h7_F000 + 64'(k),
                                         PTE_V | PTE_RWX | PTE_AD);
    id = 40;
    for (int m = 0; m < 3; m++) begin
      if (((modes >> m) & 1) == 0) continue;
      mode = m == 1 ? ALB_S1_SV39 : ALB_S1_SV48;
      nested = m == 2;
      for (int first = top_level(mode) + 1; first >= 2; first--)
        for (int gap = 1; gap <= 4; gap++)
          for (int settle = settle_lo; settle <= settle_hi; settle += settle_step) begin
            if (only_gap >= 0 && gap != only_gap) continue;
            if (only_first >= 0 && first != only_first) continue;
            sp_case(id, mode, nested, first, gap, pos, settle);
            id++;
          end
    end
    $display("snoop_pairs: %0d cases at %s, %0d failed, %0d returned the mixed page", sp_cases, sp_pos_name(pos),
             sp_failed, sp_mixed);
    agent_report("snoop_pairs");
  endtask

  initial begin : run_snoop_pairs
    wait (test_go);
    if (test_name == "snoop_pairs") begin
      test_found = 1'b1;
      t_snoop_pairs();
      test_done = 1'b1;
    end
  end
