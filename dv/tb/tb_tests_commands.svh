// Command queue and fault queue tests

  // Rings and completion words in memory
  localparam longint unsigned CMD_RING_BASE = 64'h0000_0000_0070_0000;
  localparam longint unsigned CMD_DONE_BASE = 64'h0000_0000_0074_0000;
  localparam longint unsigned FQ_RING_BASE = 64'h0000_0000_0078_0000;

  // Command as software wrote it
  typedef struct {
    int unsigned seq;
    int unsigned slot;
    bit [63:0] low;
    bit [63:0] high;
    bit is_inval;
    bit is_sync;
    bit wr;
    bit irq;
    bit logged;
    int unsigned invals_ahead;
    longint unsigned tail_cycle;
    bit published;
    bit done;
    bit w_seen;
    bit b_ok;
    bit write_error;
    longint unsigned w_cycle;
    longint unsigned done_cycle;
  } cmd_t;

  // Write of the block, from its AW to its B
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned burst;
    bit amo;
    int unsigned beats;
    logic [127:0] data0;
    logic [127:0] data1;
    logic [15:0] strb0;
    logic [15:0] strb1;
    longint unsigned aw_cycle;
    longint unsigned w_cycle;
    int unsigned sync_seq;
  } mon_write_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0] strb;
    logic last;
    longint unsigned cycle;
  } mon_beat_t;

  typedef struct {
    int unsigned id;
    longint unsigned aw_cycle;
    bit r_done;
    bit b_done;
  } mon_amo_t;

  cmd_t cmds[$];
  cmd_t inval_open[$];
  longint unsigned ring_base;
  int unsigned ring_log2;
  int unsigned ring_tail_sw;
  int unsigned ring_tail_pub;
  int unsigned ring_head_seen;
  int unsigned cmd_seq;
  int unsigned invals_put;
  int unsigned syncs_done;
  longint unsigned done_word_next;
  bit cmd_stalled;

  // Shootdown accounting at the ports
  bit [ALB_NCLI-1:0] sd_track_mask;
  int unsigned mon_sd_hs[ALB_NCLI];
  int unsigned mon_sd_acks[ALB_NCLI];
  int unsigned ack_base[ALB_NCLI];
  int unsigned mon_sd_max_open;
  longint unsigned mon_last_ack_edge;
  bit [ALB_NCLI-1:0] client_en_sw;
  int unsigned hs_while_disabled[ALB_NCLI];

  // Write and atomic tracking
  mon_write_t mon_aw_q[$];
  mon_beat_t mon_w_q[$];
  mon_write_t mon_b_q[$];
  mon_amo_t mon_amos[$];
  logic irq_cmd_q;
  int unsigned irq_owed;
  longint unsigned mon_irq_cmd_rise;
  longint unsigned mon_sync_w_cycle;
  int unsigned perf_records_at_sync;
  int unsigned mon_sync_w_count;
  int unsigned mon_sync_write_errors;

  // Fault ring state
  bit fq_active;
  // Fault ring that a test of another group programs and checks itself
  longint unsigned fq_own_base;
  int unsigned fq_own_log2;
  longint unsigned fq_base;
  int unsigned fq_log2;
  int unsigned fq_tail_exp;
  int unsigned fq_records;
  int unsigned fq_dropped;
  int unsigned fq_write_errors;
  bit fq_drop_ok;
  int unsigned fq_drops_to_check;
  longint unsigned fq_last_b_cycle;

  // Contexts of these tests
  ctx_t cctx[int unsigned];

  // ---------------------------------------------------------------------------
  // Command ring

  function automatic int unsigned ring_mask();
    return (1 << ring_log2) - 1;
  endfunction

  task automatic cmdq_setup(int unsigned log2, longint unsigned base = CMD_RING_BASE, bit enable = 1);
    ring_base = base;
    ring_log2 = log2;
    for (int unsigned k = 0; k < (2 << log2); k++) mem_write(base + 8 * k, 0);
    u_mem.cmdq_lo = base;
    u_mem.cmdq_hi = base + (64'h10 << log2);
    apb_write(ALB_REG_CMDQ_BASE_LO, 32'(base) & ALB_BASE_LO_MASK);
    apb_write(ALB_REG_CMDQ_BASE_HI, 32'(base >> 32) & ALB_BASE_HI_MASK);
    apb_write(ALB_REG_CMDQ_LOG2, log2);
    apb_write(ALB_REG_IRQ_ENABLE, 32'h7);
    cmd_state_clear();
    if (enable) apb_write(ALB_REG_CMDQ_CTRL, 1);
  endtask

  function automatic void cmd_state_clear();
    cmds.delete();
    inval_open.delete();
    ring_tail_sw = 0;
    ring_tail_pub = 0;
    ring_head_seen = 0;
    invals_put = 0;
    irq_owed = 0;
    for (int i = 0; i < ALB_NCLI; i++) ack_base[i] = mon_sd_acks[i];
    sd_track_mask = '1;
    client_en_sw = '1;
  endfunction

  // Write one command into the ring. The tests publish and wait often enough that the ring never
  // fills, and a ring that fills fails the test.
  function automatic void cmd_put(bit [63:0] low, bit [63:0] high);
    cmd_t c;
    if (((ring_tail_sw + 1) & ring_mask()) == ring_head_seen) begin
      if (!cmd_stalled) tb_fail("command ring full, the test must wait for the head first");
      // Drop the oldest command so that a test with a stalled processor runs to its end
      ring_head_seen = (ring_head_seen + 1) & ring_mask();
      void'(cmds.pop_front());
    end
    c = '{default: 0};
    c.seq = cmd_seq++;
    c.slot = ring_tail_sw;
    c.low = low;
    c.high = high;
    c.is_inval = low[7:0] == ALB_OP_INVAL && low[10:8] <= ALB_SCOPE_ALL;
    c.is_sync = low[7:0] == ALB_OP_SYNC;
    c.wr = c.is_sync && low[ALB_CMD_SYNC_WR];
    c.irq = c.is_sync && low[ALB_CMD_SYNC_IRQ];
    c.logged = c.is_inval || c.is_sync;
    if (c.is_inval) invals_put++;
    c.invals_ahead = invals_put;
    mem_write(ring_base + 16 * 64'(c.slot), low);
    mem_write(ring_base + 16 * 64'(c.slot) + 8, high);
    cmds.push_back(c);
    if (c.is_inval) inval_open.push_back(c);
    ring_tail_sw = (ring_tail_sw + 1) & ring_mask();
  endfunction

  function automatic void cmd_inval(int unsigned scope, int unsigned ctxid, int unsigned asid,
                                    int unsigned vmid, longint unsigned va);
    cmd_put(64'(ALB_OP_INVAL) | 64'(scope) << ALB_CMD_SCOPE_LO | 64'(ctxid & 16'hFFFF) << ALB_CMD_CTXID_LO |
            64'(asid & 16'hFFFF) << ALB_CMD_ASID_LO | 64'(vmid & 14'h3FFF) << ALB_CMD_VMID_LO, va);
  endfunction

  // SYNC, with a fresh completion word when WR is set
  function automatic void cmd_sync(bit wr, bit irq);
    longint unsigned addr;
    addr = CMD_DONE_BASE + 4 * (done_word_next % 4096);
    done_word_next++;
    cmd_put(64'(ALB_OP_SYNC) | 64'(wr) << ALB_CMD_SYNC_WR | 64'(irq) << ALB_CMD_SYNC_IRQ |
            64'(32'hD000_0000 | 32'(done_word_next)) << ALB_CMD_SYNC_DATA_LO, addr);
  endfunction

  // RESUME of a stalled request by its stall tag, RETRY or ABORT
  function automatic void cmd_page_resume(int unsigned stag, bit abort);
    cmd_put(64'(ALB_OP_RESUME) | 64'(abort) << ALB_CMD_RESUME_ABORT |
            64'(stag & ((1 << ALB_STAG_W) - 1)) << ALB_CMD_STAG_LO, 0);
  endfunction

  // STALL_TERM of every stalled request of a context
  function automatic void cmd_stall_term(int unsigned ctxid);
    cmd_put(64'(ALB_OP_STALL_TERM) | 64'(ctxid & 16'hFFFF) << ALB_CMD_CTXID_LO, 0);
  endfunction

  // INVAL of a context's own ASID and VMID
  function automatic void cmd_inval_ctx(int unsigned scope, int unsigned id, longint unsigned va = 0);
    ctx_t c;
    c = cctx[id];
    cmd_inval(scope, id, c.asid, c.s2mode != 0 ? c.vmid : 0, va);
  endfunction

  // Make the written commands visible with one tail write
  task automatic cmd_publish();
    apb_write(ALB_REG_CMDQ_TAIL, 32'(ring_tail_sw));
    foreach (cmds[k])
      if (!cmds[k].published) begin
        cmds[k].published = 1;
        cmds[k].tail_cycle = cycle_now;
      end
    foreach (inval_open[k])
      if (!inval_open[k].published) begin
        inval_open[k].published = 1;
        inval_open[k].tail_cycle = cycle_now;
      end
    ring_tail_pub = ring_tail_sw;
  endtask

  // Read the head, and let the monitor retire the commands that it passed
  bit [31:0] poll_head;
  bit poll_pending;

  task automatic cmd_poll();
    bit [31:0] head;
    if (cmd_stalled) return;
    apb_read(ALB_REG_CMDQ_HEAD, head);
    poll_head = head & 32'(ring_mask());
    poll_pending = 1;
    while (poll_pending) @(posedge clk);
  endtask

  function automatic void retire_commands(bit [31:0] head);
    int unsigned passed;
    passed = (32'(head) - ring_head_seen) & ring_mask();
    if (passed > cmds.size()) begin
      tb_fail($sformatf("CMDQ_HEAD %0d passed %0d commands, only %0d written", head, passed, cmds.size()));
      passed = cmds.size();
    end
    for (int unsigned k = 0; k < passed; k++) begin
      cmd_t c;
      c = cmds[0];
      if (c.is_sync && !c.done) begin
        // irq_cmd is a level: it may rise a cycle after the head moves, and two SYNCs with IRQ
        // that complete while IRQ_STATUS.CMD is set raise it once
        if (c.wr && !c.b_ok)
          tb_fail($sformatf("CMDQ_HEAD moved past the SYNC in slot %0d before its completion write", c.slot));
        sync_complete_seq(c.seq, "head");
      end
      void'(cmds.pop_front());
    end
    ring_head_seen = head;
  endfunction

  // Wait until the block has completed every published command
  task automatic cmd_wait(string what, int unsigned timeout = 20000);
    longint unsigned start;
    bit [31:0] status;
    start = cycle_now;
    if (cmd_stalled) return;
    cmd_poll();
    while (ring_head_seen != ring_tail_pub) begin
      if (cycle_now - start > timeout) begin
        // Later waits return at once, so that one stalled processor fails the test quickly
        cmd_stalled = 1;
        apb_read(ALB_REG_CMDQ_STATUS, status);
        tb_fail($sformatf("%s: commands not completed in %0d cycles, head %0d tail %0d, CMDQ_STATUS %h", what,
                          timeout, ring_head_seen, ring_tail_pub, status));
        return;
      end
      if (irq_cmd) apb_write(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_CMD);
      wait_cycles(8);
      cmd_poll();
    end
    if (irq_cmd) apb_write(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_CMD);
    $display("[%0d] %s: commands completed up to slot %0d, %0d SYNCs so far", cycle_now, what, ring_head_seen,
             syncs_done);
  endtask

  // Check the processor stopped with one error code at one slot, then resume
  task automatic cmd_expect_error(int unsigned code, int unsigned slot, string what,
                                  int unsigned timeout = 5000);
    bit [31:0] status;
    bit [31:0] head;
    bit [31:0] irq;
    longint unsigned start;
    start = cycle_now;
    do begin
      wait_cycles(8);
      apb_read(ALB_REG_CMDQ_STATUS, status);
    end while (!status[ALB_CMDQ_STATUS_ERR] && cycle_now - start < timeout && !cmd_stalled);
    apb_read(ALB_REG_CMDQ_HEAD, head);
    apb_read(ALB_REG_IRQ_STATUS, irq);
    $display("[%0d] %s: CMDQ_STATUS %h head %0d IRQ_STATUS %h irq_error %b", cycle_now, what, status, head, irq,
             irq_error);
    if (!status[ALB_CMDQ_STATUS_ERR] || status[ALB_CMDQ_STATUS_CODE_HI:ALB_CMDQ_STATUS_CODE_LO] != code)
      tb_fail($sformatf("%s: CMDQ_STATUS %h, expected ERR with code %0d", what, status, code));
    if (head != slot) tb_fail($sformatf("%s: CMDQ_HEAD %0d, expected %0d at the failing command", what, head, slot));
    if (!irq[ALB_IRQ_ERROR] || irq_error !== 1'b1)
      tb_fail($sformatf("%s: IRQ_STATUS %h irq_error %b, expected the error interrupt", what, irq, irq_error));
  endtask

  task automatic cmd_resume(string what);
    bit [31:0] status;
    bit [31:0] value;
    apb_write(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_ERROR);
    apb_write(ALB_REG_CMDQ_STATUS, 32'(1) << ALB_CMDQ_STATUS_ERR);
    apb_read(ALB_REG_CMDQ_STATUS, status);
    if (status[ALB_CMDQ_STATUS_ERR] || status[ALB_CMDQ_STATUS_CODE_HI:ALB_CMDQ_STATUS_CODE_LO] != 0)
      tb_fail($sformatf("%s: CMDQ_STATUS %h after the W1C of ERR", what, status));
    apb_read(ALB_REG_STATUS, value);
    if (value[ALB_STATUS_CMDQ_ERR]) tb_fail($sformatf("%s: STATUS.CMDQ_ERR still set", what));
  endtask

  // Replace a written command in memory, for the retry after an error
  function automatic void cmd_replace(int unsigned slot, bit [63:0] low, bit [63:0] high);
    mem_write(ring_base + 16 * 64'(slot), low);
    mem_write(ring_base + 16 * 64'(slot) + 8, high);
    foreach (cmds[k])
      if (cmds[k].slot == slot) begin
        cmds[k].low = low;
        cmds[k].high = high;
        cmds[k].is_sync = low[7:0] == ALB_OP_SYNC;
        cmds[k].wr = cmds[k].is_sync && low[ALB_CMD_SYNC_WR];
        cmds[k].irq = cmds[k].is_sync && low[ALB_CMD_SYNC_IRQ];
        cmds[k].logged = 0;
      end
  endfunction

  task automatic client_en_write(bit [ALB_NCLI-1:0] en);
    apb_write(ALB_REG_CLIENT_EN, 32'(en));
    client_en_sw = en;
    for (int i = 0; i < ALB_NCLI; i++) hs_while_disabled[i] = 0;
    sd_track_mask &= en;
  endtask

  // ---------------------------------------------------------------------------
  // SYNC completion and its checks

  function automatic int cmd_index(int unsigned seq);
    foreach (cmds[k]) if (cmds[k].seq == seq) return k;
    return -1;
  endfunction

  // Oldest SYNC not completed, with the silent ones ahead of it taken as done
  // For a completion write, a SYNC with IRQ ahead of it has completed as well, also when its edge
  // was lost while IRQ_STATUS.CMD was set. That holds for one with only IRQ, and for one with WR
  // whose own write already had an OKAY B, because the block completes SYNCs in ring order.
  function automatic int oldest_sync(bit for_write = 0);
    foreach (cmds[k]) begin
      if (cmds[k].is_sync && !cmds[k].done) begin
        if (cmds[k].published && (!cmds[k].irq || for_write) && (!cmds[k].wr || (for_write && cmds[k].b_ok)))
        begin
          sync_complete_seq(cmds[k].seq, "a later completion");
          continue;
        end
        return k;
      end
    end
    return -1;
  endfunction

  // What must hold when a SYNC completes: acks, atomics and the clients' TLBs
  function automatic void sync_checks(int k, string at);
    cmd_t c;
    c = cmds[k];
    for (int i = 0; i < ALB_NCLI; i++)
      if (sd_track_mask[i] && mon_sd_acks[i] - ack_base[i] < c.invals_ahead)
        tb_fail($sformatf("SYNC in slot %0d completed at %s with client %0d at %0d acks of %0d INVALs ahead",
                          c.slot, at, i, mon_sd_acks[i] - ack_base[i], c.invals_ahead));
    foreach (inval_open[j]) begin
      if (inval_open[j].seq > c.seq || !inval_open[j].published) continue;
      foreach (mon_amos[a])
        if (mon_amos[a].aw_cycle < inval_open[j].tail_cycle && !(mon_amos[a].r_done && mon_amos[a].b_done))
          tb_fail($sformatf("SYNC in slot %0d completed at %s with AtomicCompare ID %0d of cycle %0d outstanding",
                            c.slot, at, mon_amos[a].id, mon_amos[a].aw_cycle));
      for (int i = 0; i < ALB_NCLI; i++) begin
        if (!sd_track_mask[i]) continue;
        foreach (u_cli.tlb[i][h])
          if (u_cli.tlb[i][h].cycle < inval_open[j].tail_cycle &&
              alb_model_in_scope(inval_open[j].low[10:8], inval_open[j].low[31:16], inval_open[j].low[47:32],
                                 inval_open[j].low[61:48], inval_open[j].high, u_cli.tlb[i][h].ctxid,
                                 u_cli.tlb[i][h].va, u_cli.tlb[i][h].fault, u_cli.tlb[i][h].span,
                                 cycle_now) != 0) begin
            tb_fail($sformatf("client %0d holds ctx %0d va %h (cycle %0d) covered by the INVAL of slot %0d after its SYNC",
                              i, u_cli.tlb[i][h].ctxid, u_cli.tlb[i][h].va, u_cli.tlb[i][h].cycle,
                              inval_open[j].slot));
            break;
          end
      end
    end
  endfunction

  function automatic void sync_complete_seq(int unsigned seq, string how);
    int k;
    k = cmd_index(seq);
    if (k < 0 || cmds[k].done) return;
    if (!cmds[k].w_seen) sync_checks(k, how);
    cmds[k].done = 1;
    cmds[k].done_cycle = cycle_now;
    if (how == "head" && cmds[k].irq && !irq_cmd) irq_owed++;
    syncs_done++;
    if (cmds[k].logged) alb_model_sync(cycle_now);
    while (inval_open.size() != 0 && inval_open[0].seq < seq) void'(inval_open.pop_front());
    if (!u_cli.quiet)
      $display("[%0d] SYNC in slot %0d completed (%s)", cycle_now, cmds[k].slot, how);
  endfunction

  // A plain write whose last W beat was taken
  function automatic void on_write_data(ref mon_write_t w);
    int k;
    logic [15:0] strb;
    longint unsigned addr;
    if (fq_own_base != 0 && w.addr >= fq_own_base && w.addr < fq_own_base + (64'd32 << fq_own_log2)) return;
    if (prq_owns(w.addr)) begin
      prq_take_data(w);
      return;
    end
    if (fq_active && w.addr >= fq_base && w.addr < fq_base + (64'd32 << fq_log2)) begin
      if (w.len != 1 || w.burst != ALB_AXI_BURST_INCR || w.strb0 != 16'hFFFF || w.strb1 != 16'hFFFF)
        tb_fail($sformatf("fault record write at %h: AWLEN %0d AWBURST %0d WSTRB %h %h", w.addr, w.len, w.burst,
                          w.strb0, w.strb1));
      return;
    end
    k = oldest_sync(1);
    if (k < 0 || !cmds[k].wr) begin
      tb_fail($sformatf("plain write at %h that is no SYNC completion or fault record", w.addr));
      return;
    end
    addr = cmds[k].high & 64'h00FF_FFFF_FFFF_FFFC;
    strb = 16'hF << (4 * addr[3:2]);
    if (w.addr != (addr & ~64'hF) || w.len != 0 || w.burst != ALB_AXI_BURST_INCR || w.strb0 != strb ||
        w.data0[32*addr[3:2]+:32] != cmds[k].low[63:32])
      tb_fail($sformatf("SYNC completion write at %h len %0d strb %h data %h, expected %h len 0 strb %h data %h",
                        w.addr, w.len, w.strb0, w.data0, addr & ~64'hF, strb, cmds[k].low[63:32]));
    cmds[k].w_seen = 1;
    cmds[k].w_cycle = w.w_cycle;
    w.sync_seq = cmds[k].seq;
    mon_sync_w_cycle = w.w_cycle;
    mon_sync_w_count++;
    perf_records_at_sync = u_mem.wr_busy[ALB_WR_ID] - 1;
    sync_checks(k, "its completion write");
  endfunction

  // B of a plain write
  function automatic void on_write_resp(mon_write_t w, logic [1:0] resp);
    int k;
    if (fq_own_base != 0 && w.addr >= fq_own_base && w.addr < fq_own_base + (64'd32 << fq_own_log2)) return;
    if (prq_owns(w.addr)) begin
      prq_take_resp(w, resp);
      return;
    end
    if (fq_active && w.addr >= fq_base && w.addr < fq_base + (64'd32 << fq_log2)) begin
      fq_take_record(w, resp);
      return;
    end
    k = cmd_index(w.sync_seq);
    if (k < 0) return;
    if (resp != ALB_AXI_RESP_OKAY) begin
      cmds[k].write_error = 1;
      cmds[k].w_seen = 0;
      mon_sync_write_errors++;
      return;
    end
    cmds[k].b_ok = 1;
    if (!cmds[k].irq) sync_complete_seq(cmds[k].seq, "completion write");
  endfunction

  function automatic void on_irq_cmd();
    int k;
    mon_irq_cmd_rise = cycle_now;
    // A SYNC that the head passed before its edge was seen takes this edge
    if (irq_owed != 0) begin
      irq_owed--;
      return;
    end
    k = oldest_sync();
    if (k < 0 || !cmds[k].irq) begin
      tb_fail("irq_cmd rose with no SYNC with IRQ outstanding");
      return;
    end
    if (cmds[k].wr && !cmds[k].b_ok)
      tb_fail($sformatf("irq_cmd rose before the B of the completion write of slot %0d", cmds[k].slot));
    sync_complete_seq(cmds[k].seq, "irq_cmd");
  endfunction

  // Watch the ports
  always @(posedge clk) begin
    mon_write_t w;
    int open;
    if (!rst_n) begin
      mon_aw_q.delete();
      mon_w_q.delete();
      mon_b_q.delete();
      mon_amos.delete();
      irq_cmd_q <= 1'b0;
      for (int i = 0; i < ALB_NCLI; i++) mon_sd_hs[i] = mon_sd_acks[i];
    end else begin
      for (int i = 0; i < ALB_NCLI; i++) begin
        if (cl_sd_valid[i] && cl_sd_ready[i]) begin
          mon_sd_hs[i]++;
          // A shootdown already presented when the client was disabled keeps its valid until its
          // handshake, by the handshake rule. No other may follow.
          if (!client_en_sw[i]) begin
            hs_while_disabled[i]++;
            if (hs_while_disabled[i] > 1)
              tb_fail($sformatf("client %0d: %0d shootdowns taken while disabled in CLIENT_EN", i,
                                hs_while_disabled[i]));
          end
        end
        if (cl_sd_ack[i] && !u_cli.sd_ack_stray[i]) begin
          mon_sd_acks[i]++;
          mon_last_ack_edge = cycle_now;
        end
        open = int'(mon_sd_hs[i]) - int'(mon_sd_acks[i]);
        if (open > int'(mon_sd_max_open)) mon_sd_max_open = open;
        if (open > ALB_SD_Q_N)
          tb_fail($sformatf("client %0d: %0d shootdowns awaiting their acks, at most %0d", i, open, ALB_SD_Q_N));
      end

      if (m_axi_awvalid && m_axi_awready) begin
        w = '{default: 0};
        w.id = m_axi_awid;
        w.addr = 64'(m_axi_awaddr);
        w.len = m_axi_awlen;
        w.burst = m_axi_awburst;
        w.amo = m_axi_awatop == ALB_AXI_ATOP_COMPARE;
        w.aw_cycle = cycle_now;
        mon_aw_q.push_back(w);
        if (w.amo) mon_amos.push_back('{w.id, cycle_now, 0, 0});
      end
      if (m_axi_wvalid && m_axi_wready) mon_w_q.push_back('{m_axi_wdata, m_axi_wstrb, m_axi_wlast, cycle_now});
      while (mon_aw_q.size() != 0 && mon_w_q.size() > mon_aw_q[0].len) begin
        w = mon_aw_q.pop_front();
        for (int b = 0; b <= int'(w.len); b++) begin
          mon_beat_t beat;
          beat = mon_w_q.pop_front();
          if (b == 0) begin
            w.data0 = beat.data;
            w.strb0 = beat.strb;
          end else begin
            w.data1 = beat.data;
            w.strb1 = beat.strb;
          end
          w.w_cycle = beat.cycle;
        end
        if (!w.amo) begin
          on_write_data(w);
          mon_b_q.push_back(w);
        end
      end

      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bid == ALB_WR_ID) begin
          if (mon_b_q.size() == 0) tb_fail("B for a plain write that was not issued");
          else on_write_resp(mon_b_q.pop_front(), m_axi_bresp);
        end else begin
          foreach (mon_amos[a]) if (mon_amos[a].id == m_axi_bid && !mon_amos[a].b_done) mon_amos[a].b_done = 1;
        end
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast)
        foreach (mon_amos[a])
          if (mon_amos[a].id == m_axi_rid && !mon_amos[a].r_done && mon_amos[a].aw_cycle < cycle_now)
            mon_amos[a].r_done = 1;
      for (int a = mon_amos.size() - 1; a >= 0; a--)
        if (mon_amos[a].r_done && mon_amos[a].b_done) mon_amos.delete(a);

      if (irq_cmd && !irq_cmd_q) on_irq_cmd();
      irq_cmd_q <= irq_cmd;
      if (poll_pending) begin
        retire_commands(poll_head);
        poll_pending = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fault ring

  function automatic int unsigned fq_mask();
    return (1 << fq_log2) - 1;
  endfunction

  task automatic fq_setup(int unsigned log2, bit enable = 1);
    fq_base = FQ_RING_BASE;
    fq_log2 = log2;
    for (int unsigned k = 0; k < (4 << log2); k++) mem_write(fq_base + 8 * k, 0);
    apb_write(ALB_REG_FQ_BASE_LO, 32'(fq_base) & ALB_BASE_LO_MASK);
    apb_write(ALB_REG_FQ_BASE_HI, 32'(fq_base >> 32) & ALB_BASE_HI_MASK);
    apb_write(ALB_REG_FQ_LOG2, log2);
    apb_write(ALB_REG_IRQ_ENABLE, 32'h7);
    fq_tail_exp = 0;
    fq_active = 1;
    u_cli.fault_log.delete();
    u_cli.log_faults = enable;
    if (enable) apb_write(ALB_REG_FQ_CTRL, 1);
  endtask

  // Match a written record with the oldest fault response of its client and tag
  function automatic void fq_take_record(mon_write_t w, logic [1:0] resp);
    longint unsigned word[4];
    int found;
    int unsigned client;
    int unsigned tag;
    int unsigned f_fault;
    bit [1:0] f_acc;
    bit [15:0] f_ctxid;
    longint unsigned f_va;
    longint unsigned f_accept;
    longint unsigned f_rsp;
    bit f_loose;
    int rc;
    fq_last_b_cycle = cycle_now;
    if (prq_fq_rewrite(w, resp)) return;
    if (w.addr != fq_base + 32 * 64'(fq_tail_exp))
      tb_fail($sformatf("fault record written at %h, expected slot %0d at %h", w.addr, fq_tail_exp,
                        fq_base + 32 * 64'(fq_tail_exp)));
    word[0] = w.data0[63:0];
    word[1] = w.data0[127:64];
    word[2] = w.data1[63:0];
    word[3] = w.data1[127:64];
    client = 32'(word[0][11:8]);
    tag = 32'(word[0][23:16]);
    found = -1;
    foreach (u_cli.fault_log[k])
      if (found < 0 && u_cli.fault_log[k].client == client && u_cli.fault_log[k].tag == tag) found = k;
    if (found < 0) begin
      tb_fail($sformatf("fault record %016h %016h %016h %016h matches no fault response", word[0], word[1],
                        word[2], word[3]));
      return;
    end
    f_fault = u_cli.fault_log[found].fault;
    f_acc = u_cli.fault_log[found].acc;
    f_ctxid = u_cli.fault_log[found].ctxid;
    f_va = u_cli.fault_log[found].va;
    f_accept = u_cli.fault_log[found].t_accept;
    f_rsp = u_cli.fault_log[found].t_rsp;
    f_loose = u_cli.fault_log[found].loose;
    for (int k = found - 1; k >= 0; k--)
      if (u_cli.fault_log[k].t_rsp < f_rsp) begin
        // A record may be dropped when the block's queue of record writes is full, and then
        // FQ_STATUS.OVF must be set, which fq_drain checks
        fq_dropped++;
        if (!fq_drop_ok) fq_drops_to_check++;
        if (!u_cli.quiet)
          $display("[%0d] fault response to client %0d tag %0d at %0d got no record", cycle_now,
                   u_cli.fault_log[k].client, u_cli.fault_log[k].tag, u_cli.fault_log[k].t_rsp);
        u_cli.fault_log.delete(k);
        found--;
      end
    u_cli.fault_log.delete(found);
    if (resp != ALB_AXI_RESP_OKAY) begin
      fq_write_errors++;
      return;
    end
    fq_records++;
    fq_tail_exp = (fq_tail_exp + 1) & fq_mask();
    if (f_loose) begin
      // An injected AXI error leaves the request fields to check
      if (word[0][3:0] != f_fault || word[0][5:4] != f_acc || word[0][47:32] != f_ctxid ||
          word[1] != (f_va & ~64'hFFF) || word[0][63:48] != 0 || word[0][31:24] != 0 || word[0][7] != 0)
        tb_fail($sformatf("fault record %016h %016h of client %0d tag %0d: expected cause %0d acc %0d ctx %0d va %h",
                          word[0], word[1], client, tag, f_fault, f_acc, f_ctxid, f_va & ~64'hFFF));
    end else begin
      rc = alb_model_check_record(client, tag, f_ctxid, f_va, f_acc, f_accept, f_rsp, word[0], word[1],
                                  word[2], word[3]);
      // The reserved access code is handled as a read, and the record may show either code
      if (rc != 0 && f_acc == 3)
        rc = alb_model_check_record(client, tag, f_ctxid, f_va, 0, f_accept, f_rsp, word[0], word[1],
                                    word[2], word[3]);
      if (rc != 0) tb_fail(alb_model_last_error());
    end
  endfunction

  // Software side: read the records up to the tail and move the head
  task automatic fq_consume();
    bit [31:0] tail;
    apb_read(ALB_REG_FQ_TAIL, tail);
    apb_write(ALB_REG_FQ_HEAD, tail);
  endtask

  // Wait until every fault response has its record, or was dropped
  task automatic fq_drain(string what, bit consume = 1, int unsigned timeout = 3000);
    longint unsigned start;
    start = cycle_now;
    while (u_cli.fault_log.size() != 0 && cycle_now - start < timeout) begin
      wait_cycles(20);
      if (consume) fq_consume();
      // Where drops are allowed, a quiet write channel ends the wait
      if (fq_drop_ok && cycle_now - fq_last_b_cycle > 1000 && cycle_now - start > 1000) break;
    end
    if (consume) begin
      wait_cycles(20);
      fq_consume();
    end
    if (u_cli.fault_log.size() != 0) begin
      if (fq_drop_ok) begin
        fq_dropped += u_cli.fault_log.size();
        u_cli.fault_log.delete();
      end else begin
        // The last records can be dropped as well, which OVF must show
        foreach (u_cli.fault_log[k])
          $display("[%0d] %s: fault response to client %0d tag %0d ctx %0d va %h cause %0d at %0d got no record",
                   cycle_now, what, u_cli.fault_log[k].client, u_cli.fault_log[k].tag, u_cli.fault_log[k].ctxid,
                   u_cli.fault_log[k].va, u_cli.fault_log[k].fault, u_cli.fault_log[k].t_rsp);
        fq_dropped += u_cli.fault_log.size();
        fq_drops_to_check += u_cli.fault_log.size();
        u_cli.fault_log.delete();
      end
    end
    if (fq_drops_to_check != 0) begin
      bit [31:0] status;
      apb_read(ALB_REG_FQ_STATUS, status);
      if (!status[ALB_FQ_STATUS_OVF])
        tb_fail($sformatf("%s: %0d records dropped with FQ_STATUS.OVF clear", what, fq_drops_to_check));
      else $display("[%0d] %s: %0d records dropped with FQ_STATUS.OVF set", cycle_now, what, fq_drops_to_check);
      apb_write(ALB_REG_FQ_STATUS, 32'(1) << ALB_FQ_STATUS_OVF);
      fq_drops_to_check = 0;
    end
    $display("[%0d] %s: %0d records checked, %0d dropped, %0d write errors", cycle_now, what, fq_records,
             fq_dropped, fq_write_errors);
  endtask

  task automatic check_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    apb_read(addr, value);
    if ((value & mask) != (expected & mask))
      tb_fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, value, expected, mask));
  endtask

  // ---------------------------------------------------------------------------
  // Common steps

  localparam int unsigned FLOOD_CTX = 63;
  localparam longint unsigned FLOOD_VA = 64'h0000_0000_8000_0000;

  // Reset and program the block, with the clients of hold_mask holding every response credit
  task automatic cmd_bring_up(int unsigned lat, int unsigned log2, bit [ALB_NCLI-1:0] hold_mask = '0);
    // Let the agents' own initial values settle first
    @(posedge clk);
    mem_setup(lat, 1, 0, 0);
    client_setup(0, 15, 100, 100);
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.hold[i] = hold_mask[i];
      u_cli.sd_delay_min[i] = knob("SDMIN", 0);
      u_cli.sd_delay_max[i] = knob("SDMAX", 8);
    end
    u_cli.sd_ready_pct = knob("SDREADY", 80);
    u_cli.sd_stray_pct = knob("STRAY", 0);
    if (hold_mask != 0) watchdog_cycles = 64'(knob("WDOG", 80000));
    fq_active = 0;
    reset_block(8);
    configure(64, 1);
    cmdq_setup(log2);
  endtask

  function automatic void release_credits();
    for (int i = 0; i < ALB_NCLI; i++) u_cli.hold[i] = 0;
  endfunction

  // Pages whose walks read distinct leaf lines, so that the line buffer drops earlier lines
  function automatic void flood_build(int unsigned lines);
    if (cctx.exists(FLOOD_CTX)) return;
    cctx[FLOOD_CTX] = new_radix_ctx(FLOOD_CTX, ALB_S1_SV39, 0, 0, 0);
    for (int unsigned k = 0; k < lines; k++)
      map_page(cctx[FLOOD_CTX], FLOOD_VA + 64'(k) * 64'h8000, ALB_SIZE_4K, 64'h7_0000 + 64'(k),
               PTE_V | PTE_RWX | PTE_AD);
  endfunction

  // Evict the line buffer by walks of one client. The tests rewrite a table line without a snoop
  // only after this, so the block must read it again.
  task automatic flood_lines(int unsigned client, int unsigned lines);
    flood_build(lines);
    for (int unsigned k = 0; k < lines; k++)
      send_expect(client, FLOOD_CTX, FLOOD_VA + 64'(k) * 64'h8000, ALB_ACC_READ, 0, 64'h7_0000 + 64'(k));
    while (u_cli.queue[client].size() != 0 || u_cli.out_count[client] != 0) @(posedge clk);
  endtask

  // Context with a second root that maps the same VAs to other pages
  longint unsigned alt_root[int unsigned];
  longint unsigned main_root[int unsigned];

  function automatic void twin_ctx(int unsigned id, int unsigned mode, bit adue);
    cctx[id] = new_radix_ctx(id, mode, 0, adue, 0);
    main_root[id] = cctx[id].s1root;
    alt_root[id] = alloc_root(0, 0);
  endfunction

  // Map a page in both trees of a twin context
  function automatic void twin_map(int unsigned id, longint unsigned va, int unsigned size,
                                   longint unsigned ppn_main, longint unsigned ppn_alt, bit [7:0] flags);
    ctx_t c;
    c = cctx[id];
    c.s1root = main_root[id];
    map_page(c, va, size, ppn_main, flags);
    c.s1root = alt_root[id];
    map_page(c, va, size, ppn_alt, flags);
  endfunction

  // Point a twin context at one of its trees
  function automatic void twin_select(int unsigned id, bit alt);
    cctx[id].s1root = alt ? alt_root[id] : main_root[id];
    write_ctx(id, cctx[id]);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  // INVAL of every scope and SYNC of every kind, with traffic
  task automatic t_cmd_basic();
    bit done;
    cmd_bring_up(knob("LAT", 30), 4);
    build_random_world(20, 1);
    for (int k = 0; k < 4; k++) cctx[k] = ctxs_of(k);
    done = 0;
    fork
      begin
        random_traffic(knob("N", 1500), 5, "cmd_basic traffic");
        done = 1;
      end
      begin
        cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
        cmd_sync(1, 0);
        cmd_publish();
        cmd_wait("INVAL ALL and SYNC");
        if (mem_read(CMD_DONE_BASE) % (64'h1 << 32) != 64'hD000_0001)
          tb_fail($sformatf("completion word reads %h, expected D0000001", mem_read(CMD_DONE_BASE)));
        for (int unsigned scope = 0; scope <= ALB_SCOPE_ALL; scope++) begin
          cmd_inval_ctx(scope, scope % 4, canon(brand64(), cctx[scope % 4].s1mode));
          cmd_sync(brand(2), 1);
          cmd_sync(1, 1);
          cmd_sync(0, 0);
          cmd_publish();
          cmd_wait($sformatf("scope %0d", scope));
        end
        for (int i = 0; i < ALB_NCLI; i++)
          if (mon_sd_hs[i] != 6) tb_fail($sformatf("client %0d took %0d shootdowns, expected 6", i, mon_sd_hs[i]));
        check_reg(ALB_REG_CMDQ_STATUS, 32'hF03, 0, "CMDQ_STATUS after the commands");
        check_reg(ALB_REG_CMDQ_TAIL, 32'hFFFF, 32'(ring_tail_pub), "CMDQ_TAIL");
      end
    join
    wait_idle("cmd_basic");
  endtask

  function automatic ctx_t ctxs_of(int unsigned id);
    ctx_t c;
    bit [127:0] beat0;
    longint unsigned addr;
    addr = CTX_TABLE_BASE + 64 * 64'(id);
    beat0 = {mem_read(addr + 8), mem_read(addr)};
    c = ctx_default();
    c.s1mode = beat0[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO];
    c.s2mode = beat0[ALB_CTX_S2MODE_HI:ALB_CTX_S2MODE_LO];
    c.s1adue = beat0[ALB_CTX_S1ADUE];
    c.s2adue = beat0[ALB_CTX_S2ADUE];
    c.asid = beat0[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO];
    c.vmid = beat0[ALB_CTX_VMID_HI:ALB_CTX_VMID_LO];
    c.s1root = 64'(beat0[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO]);
    c.s2root = 64'(beat0[ALB_CTX_S2ROOT_HI:ALB_CTX_S2ROOT_LO]);
    c.umode = beat0[ALB_CTX_UMODE];
    return c;
  endfunction

  // DR-3: unsent 64 KiB, 2 MiB and 1 GiB results, INVAL by VA at another 4 KiB page of each
  task automatic t_inval_va_superpage();
    longint unsigned va[3];
    longint unsigned off[3];
    longint unsigned inval_off[3];
    int unsigned size[3];
    longint unsigned old_ppn[3];
    longint unsigned new_ppn[3];
    cmd_bring_up(knob("LAT", 20), 4, 16'h0001);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV48, 0, 0, 0);
    size = '{ALB_SIZE_64K, ALB_SIZE_2M, ALB_SIZE_1G};
    va = '{slot_va(2, 5) | 64'h1_0000, slot_va(2, 6) | 64'h20_0000, slot_va(2, 7)};
    off = '{64'h3000, 64'h4_5000, 64'h123_4000};
    inval_off = '{64'hF000, 64'h1F_F000, 64'h3FFF_F000};
    flood_build(256);
    for (int k = 0; k < 3; k++) begin
      old_ppn[k] = rand_ppn(size[k]);
      new_ppn[k] = rand_ppn(size[k]);
      map_page(cctx[0], va[k], size[k], old_ppn[k], PTE_V | PTE_RWX | PTE_AD);
    end

    // Results held in the block: the client has returned no credit
    for (int k = 0; k < 3; k++)
      send_expect(0, 0, va[k] | off[k], k, 0, page_ppn(new_ppn[k], size[k], va[k] | off[k]));
    wait_cycles(1500);
    if (u_cli.answered[0] != 0) tb_fail("client 0 was answered without a credit");
    for (int k = 0; k < 3; k++) map_page(cctx[0], va[k], size[k], new_ppn[k], PTE_V | PTE_RWX | PTE_AD);
    flood_lines(1, 256);

    // One INVAL per page, each at a 4 KiB page other than the request's
    for (int k = 0; k < 3; k++) cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, va[k] | inval_off[k]);
    cmd_sync(1, 0);
    cmd_publish();
    cmd_wait("INVAL by VA of three superpages");
    if (u_cli.answered[0] != 0) tb_fail("client 0 was answered without a credit");
    release_credits();
    wait_idle("inval_va_superpage");
  endtask

  // INVAL against the final step: a context root switch at every offset from the request
  task automatic t_inval_final_step();
    longint unsigned va;
    int unsigned pages;
    int unsigned step;
    bit alt;
    cmd_bring_up(knob("LAT", 20), 4);
    twin_ctx(0, ALB_S1_SV39, 0);
    pages = 128;
    for (int unsigned p = 0; p < pages; p++)
      twin_map(0, slot_va(1, 2) + 64'(p) * 64'h1000 * 9, ALB_SIZE_4K, 64'h1_0000 + 64'(p), 64'h2_0000 + 64'(p),
               PTE_V | PTE_RWX | PTE_AD);
    step = knob("STEP", 3);
    alt = 0;
    for (int unsigned d = 0, p = 0; d < 360; d += step, p++) begin
      va = slot_va(1, 2) + 64'(p % pages) * 64'h1000 * 9;
      send(p % ALB_NCLI, 0, va, ALB_ACC_READ);
      wait_cycles(d);
      alt = !alt;
      twin_select(0, alt);
      cmd_inval(ALB_SCOPE_CTX, 0, cctx[0].asid, 0, 0);
      cmd_sync(1, 0);
      cmd_publish();
      cmd_wait($sformatf("INVAL at %0d cycles after the request", d));
      wait_idle("request against the INVAL");
      if (errors >= error_limit) break;
    end
  endtask

  // DR-16: a 2 MiB first-stage page split by 4 KiB second-stage pages
  task automatic t_inval_va_split_page();
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned host;
    ctx_t c;
    cmd_bring_up(knob("LAT", 20), 4, 16'h0001);
    flood_build(256);
    c = new_radix_ctx(0, ALB_S1_SV39, ALB_S2_SV39X4, 0, 0);
    cctx[0] = c;
    va = slot_va(1, 3) | 64'h40_0000;
    gpa = 64'h0000_0000_6000_0000;
    host = 64'h0000_0003_0000_0000;
    mem_write(s1_slot(c, va, 1), make_pte(gpa >> 12, PTE_V | PTE_RWX | PTE_AD));
    use_ctx(c);
    for (int k = 0; k < 4; k++) s2_map(gpa + 64'(k) * 4096, 0, (host >> 12) + 64'(k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
    send_expect(0, 0, va | 64'h1000, ALB_ACC_READ, 0, (host >> 12) + 64'h101);
    wait_cycles(2000);
    if (u_cli.answered[0] != 0) tb_fail("client 0 was answered without a credit");
    use_ctx(c);
    s2_map(gpa + 64'h1000, 0, (host >> 12) + 64'h101, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    flood_lines(1, 256);
    cmd_inval(ALB_SCOPE_VA, 0, c.asid, c.vmid, va | 64'h3000);
    cmd_sync(1, 0);
    cmd_publish();
    cmd_wait("INVAL by VA inside the 2 MiB span");
    release_credits();
    wait_idle("inval_va_split_page");
  endtask

  // DR-16: queued faults matched at the largest leaf of their mode, a context fault by context only
  task automatic t_inval_va_fault();
    longint unsigned va0;
    longint unsigned va1;
    ctx_t bad;
    cmd_bring_up(knob("LAT", 20), 4, 16'h0001);
    flood_build(256);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    cctx[1] = new_radix_ctx(1, ALB_S1_SV48, 0, 0, 0);
    bad = ctx_default();
    bad.v = 0;
    bad.asid = 16'h77;
    write_ctx(2, bad);
    va0 = slot_va(1, 3) | 64'h5000;
    va1 = slot_va(2, 9) | 64'h7000;
    send_expect(0, 0, va0, ALB_ACC_READ, 0, 64'h3_3333);
    send_expect(0, 1, va1, ALB_ACC_WRITE, 0, 64'h4_4444);
    send_expect(0, 2, slot_va(1, 1), ALB_ACC_READ, 0, slot_va(1, 1) >> 12);
    wait_cycles(1500);
    if (u_cli.answered[0] != 0) tb_fail("client 0 was answered without a credit");

    // Map the faulting pages and make context 2 a valid bare context
    map_page(cctx[0], va0, ALB_SIZE_4K, 64'h3_3333, PTE_V | PTE_RWX | PTE_AD);
    map_page(cctx[1], va1, ALB_SIZE_4K, 64'h4_4444, PTE_V | PTE_RWX | PTE_AD);
    bad.v = 1;
    write_ctx(2, bad);
    flood_lines(1, 256);
    cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, (va0 & ~64'h3FFF_FFFF) | 64'h2345_6000);
    cmd_inval(ALB_SCOPE_VA, 1, cctx[1].asid, 0, (va1 & ~64'h7F_FFFF_FFFF) | 64'h55_4321_0000);
    cmd_inval(ALB_SCOPE_CTX, 2, bad.asid, 0, 0);
    cmd_sync(1, 0);
    cmd_publish();
    cmd_wait("INVALs over queued faults");
    release_credits();
    wait_idle("inval_va_fault");
  endtask

  // DR-5: INVAL and SYNC while clients hold no credits and have done entries
  task automatic t_sync_no_credits();
    longint unsigned va;
    bit done;
    cmd_bring_up(knob("LAT", 20), 4, 16'h000F);
    twin_ctx(0, ALB_S1_SV39, 0);
    cctx[0].s1root = alt_root[0];
    cctx[1] = new_radix_ctx(1, ALB_S1_SV48, 0, 0, 0);
    for (int unsigned p = 0; p < 32; p++)
      map_page(cctx[1], slot_va(2, 2) + 64'(p) * 64'h1000, ALB_SIZE_4K, 64'h3_0000 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
    for (int unsigned p = 0; p < 32; p++)
      twin_map(0, slot_va(1, 2) + 64'(p) * 64'h1000, ALB_SIZE_4K, 64'h1_0000 + 64'(p), 64'h2_0000 + 64'(p),
               PTE_V | PTE_RWX | PTE_AD);
    for (int round = 0; round < 4; round++) begin
      // A reset takes back the credits that the held clients returned in the last round
      if (round != 0) cmd_bring_up(knob("LAT", 20), 4, 16'h000F);
      twin_select(0, 0);
      for (int i = 0; i < 4; i++)
        for (int k = 0; k < 4; k++)
          send(i, 0, slot_va(1, 2) + 64'(brand(32)) * 64'h1000, brand(3));
      wait_cycles(1200);
      for (int i = 0; i < 4; i++) if (u_cli.out_count[i] != 4) tb_fail($sformatf("client %0d holds %0d requests", i, u_cli.out_count[i]));

      // Other clients keep walking while the SYNC is issued
      done = 0;
      fork
        begin
          // Another context, whose entry is not rewritten
          for (int k = 0; k < 200; k++) send(4 + k % 12, 1, slot_va(2, 2) + 64'(brand(32)) * 64'h1000, ALB_ACC_READ);
          while (u_cli.pending_requests() != 0) @(posedge clk);
          done = 1;
        end
        begin
          twin_select(0, 1);
          if (round % 2 == 0) cmd_inval(ALB_SCOPE_CTX, 0, cctx[0].asid, 0, 0);
          else cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
          cmd_sync(1, round >= 2);
          cmd_publish();
          cmd_wait("SYNC with clients holding no credits", 4000);
          for (int i = 0; i < 4; i++)
            if (u_cli.answered[i] != 0) tb_fail($sformatf("client %0d answered without a credit", i));
        end
      join
      release_credits();
      wait_idle("held responses after the SYNC");
      u_cli.clear_stats();
    end
  endtask

  // DR-18: the SYNC waits for an AtomicCompare issued before its INVAL was applied
  task automatic t_sync_amo_in_flight();
    longint unsigned va;
    longint unsigned start;
    cmd_bring_up(knob("LAT", 20), 4);
    u_mem.amo_b_extra = knob("AMOB", 1500);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int round = 0; round < 3; round++)
      map_page(cctx[0], slot_va(1, 2) + 64'(round) * 64'h20_0000, ALB_SIZE_4K, 64'h5_0000 + 64'(round), PTE_V | PTE_RWX);
    for (int round = 0; round < 3; round++) begin
      va = slot_va(1, 2) + 64'(round) * 64'h20_0000;
      send(round, 0, va, ALB_ACC_WRITE);
      start = cycle_now;
      while (mon_amos.size() == 0 && cycle_now - start < 3000) @(posedge clk);
      if (mon_amos.size() == 0) begin
        tb_fail("no AtomicCompare was issued for the A/D update");
        break;
      end
      $display("[%0d] AtomicCompare ID %0d outstanding, its B held %0d cycles", cycle_now, mon_amos[0].id,
               u_mem.amo_b_extra);
      case (round)
        0: cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, va);
        1: cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
        default: cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      endcase
      cmd_sync(1, round == 2);
      cmd_publish();
      cmd_wait("SYNC against an AtomicCompare", 6000);
      wait_idle("write with its A/D update");
    end
    u_mem.amo_b_extra = 0;
  endtask

  // A SYNC in the middle of cold nested walks
  task automatic t_sync_mid_nested();
    longint unsigned va;
    cmd_bring_up(knob("LAT", 100), 4);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV48, ALB_S2_SV48X4, 1, 0);
    for (int p = 0; p < 16; p++)
      map_page(cctx[0], slot_va(2, 64'(p + 1)), ALB_SIZE_4K, 64'h800 + 64'(p), PTE_V | PTE_RWX | PTE_AD);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < ALB_NCLI; i++) send(i, 0, slot_va(2, 64'(i + 1)), brand(3));
      wait_cycles(300 + brand(900));
      cmd_inval(round == 0 ? ALB_SCOPE_ALL : ALB_SCOPE_VMID, 0, 0, cctx[0].vmid, 0);
      cmd_sync(1, 0);
      cmd_publish();
      cmd_wait("SYNC in the middle of nested walks", 20000);
      wait_idle("nested walks");
    end
  endtask

  // Every INVAL scope against every holder: client TLBs, unsent results, walks in flight and the
  // block's caches. Leaves are rewritten with the line buffer flooded, and roots are switched for
  // scope context, so that a result built from the old tables after the SYNC is seen.
  task automatic t_inval_scopes();
    int unsigned nctx;
    int unsigned scope;
    int unsigned id;
    longint unsigned va;
    bit alt[int unsigned];
    cmd_bring_up(knob("LAT", 40), 4, 16'h0003);
    flood_build(256);
    nctx = 4;
    twin_ctx(0, ALB_S1_SV39, 0);
    twin_ctx(1, ALB_S1_SV48, 0);
    twin_ctx(2, ALB_S1_SV39, 0);
    twin_ctx(3, ALB_S1_SV57, 0);
    // Contexts 0 and 2 share an ASID
    cctx[2].asid = cctx[0].asid;
    write_ctx(2, cctx[2]);
    for (int unsigned c = 0; c < nctx; c++) begin
      alt[c] = 0;
      for (int unsigned p = 0; p < 16; p++)
        twin_map(c, slot_va(cctx[c].s1mode, 2) + 64'(p) * 64'h1000, ALB_SIZE_4K, 64'h1_0000 + 64'(c * 256 + p),
                 64'h2_0000 + 64'(c * 256 + p), PTE_V | PTE_RWX | PTE_AD);
      twin_map(c, slot_va(cctx[c].s1mode, 3), ALB_SIZE_2M, 64'h40_0000 + 64'(c) * 64'h200, 64'h80_0000 + 64'(c) * 64'h200,
               PTE_V | PTE_RWX | PTE_AD);
    end
    for (int round = 0; round < 12; round++) begin
      scope = round % 6 == 5 ? ALB_SCOPE_VMID : round % 5;
      id = brand(nctx);

      // Warm the caches and the client TLBs, then leave results unsent at clients 0 and 1
      for (int k = 0; k < 64; k++) begin
        int unsigned c;
        c = brand(nctx);
        va = brand(3) == 0 ? slot_va(cctx[c].s1mode, 3) + (brand64() & 64'h1F_F000) :
             slot_va(cctx[c].s1mode, 2) + 64'(brand(16)) * 64'h1000;
        send(k % ALB_NCLI, c, va, brand(3));
      end
      wait_cycles(1500);

      // New leaves everywhere, a new root for the context of scope context
      for (int unsigned c = 0; c < nctx; c++) begin
        for (int unsigned p = 0; p < 16; p++)
          twin_map(c, slot_va(cctx[c].s1mode, 2) + 64'(p) * 64'h1000, ALB_SIZE_4K,
                   64'h1_0000 + 64'(c * 256 + p) + 64'(round + 1) * 64'h1000, 64'h2_0000 + 64'(c * 256 + p) + 64'(round + 1) * 64'h1000,
                   PTE_V | PTE_RWX | PTE_AD);
        twin_map(c, slot_va(cctx[c].s1mode, 3), ALB_SIZE_2M, 64'h40_0000 + 64'(c) * 64'h200 + 64'(round + 1) * 64'h1_0000,
                 64'h80_0000 + 64'(c) * 64'h200 + 64'(round + 1) * 64'h1_0000, PTE_V | PTE_RWX | PTE_AD);
      end
      flood_lines(15, 256);

      // Walks in flight at the INVAL
      for (int k = 0; k < 12; k++) begin
        int unsigned c;
        c = brand(nctx);
        send(2 + k, c, slot_va(cctx[c].s1mode, 2) + 64'(brand(16)) * 64'h1000, ALB_ACC_READ);
      end

      // A context entry is rewritten below, so every request must be accepted before it
      while (u_cli.pending_requests() != 0) @(posedge clk);
      wait_cycles(brand(60));
      case (scope)
        ALB_SCOPE_VA: cmd_inval(scope, 0, cctx[id].asid, 0, brand(2) ? slot_va(cctx[id].s1mode, 3) + (brand64() & 64'h1F_F000) :
                                slot_va(cctx[id].s1mode, 2) + 64'(brand(16)) * 64'h1000);
        ALB_SCOPE_ASID: cmd_inval(scope, 0, cctx[id].asid, 0, 0);
        ALB_SCOPE_VMID: cmd_inval(scope, 0, 0, round % 2 ? 0 : 5, 0);
        ALB_SCOPE_CTX: begin
          alt[id] = !alt[id];
          twin_select(id, alt[id]);
          cmd_inval(scope, id, cctx[id].asid, 0, 0);
        end
        default: cmd_inval(scope, 0, 0, 0, 0);
      endcase
      cmd_sync(1, brand(2));
      cmd_publish();
      cmd_wait($sformatf("round %0d, INVAL scope %0d of context %0d", round, scope, id));
      release_credits();
      wait_idle("results after the SYNC");
      u_cli.hold[0] = 1;
      u_cli.hold[1] = 1;
      if (errors >= error_limit) break;
    end
    release_credits();
    $display("inval_scopes: %0d results dropped by the client TLBs", u_cli.tlb_dropped);
  endtask

  // Slow shootdown handshakes and acks: at most 4 per client, and responses keep flowing
  task automatic t_sd_backpressure();
    bit done;
    int unsigned answered_before;
    cmd_bring_up(knob("LAT", 30), 5);
    u_cli.sd_ready_pct = knob("SDREADY", 5);
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.sd_delay_min[i] = i % 4 == 0 ? 100 : 0;
      u_cli.sd_delay_max[i] = i % 4 == 0 ? 300 : 40;
    end
    build_random_world(20, 1);
    for (int k = 0; k < 4; k++) cctx[k] = ctxs_of(k);
    done = 0;
    fork
      begin
        random_traffic(knob("N", 4000), 5, "traffic under shootdown backpressure");
        done = 1;
      end
      begin
        for (int batch = 0; batch < 6 && !done; batch++) begin
          for (int k = 0; k < 10; k++) cmd_inval_ctx(brand(5), brand(4), canon(brand64(), 1));
          cmd_sync(1, brand(2));
          cmd_publish();
          answered_before = u_cli.total_answered;
          wait_cycles(400);
          if (u_cli.total_answered == answered_before)
            tb_fail("no response sent while shootdowns were backed up");
          cmd_wait($sformatf("batch %0d of 10 INVALs", batch), 40000);
        end
      end
    join
    $display("sd_backpressure: at most %0d shootdowns awaiting acks at one client", mon_sd_max_open);
    if (mon_sd_max_open < ALB_SD_Q_N) tb_fail($sformatf("shootdown queues never filled (%0d)", mon_sd_max_open));
  endtask

  // Commands across the ring's wrap, for small rings
  task automatic t_cmdq_wrap();
    int unsigned n;
    cmd_bring_up(knob("LAT", 20), 2);
    build_random_world(10, 0);
    for (int k = 0; k < 4; k++) cctx[k] = ctxs_of(k);
    for (int unsigned log2 = 2; log2 <= 4; log2++) begin
      bit [31:0] status;
      longint unsigned start;
      // Base and size change only with the processor disabled and idle
      apb_write(ALB_REG_CMDQ_CTRL, 0);
      start = cycle_now;
      do apb_read(ALB_REG_CMDQ_STATUS, status);
      while (status[ALB_CMDQ_STATUS_BUSY] && cycle_now - start < 2000);
      if (status[ALB_CMDQ_STATUS_BUSY]) tb_fail("CMDQ_STATUS.BUSY set with an empty ring and EN clear");
      cmdq_setup(log2);
      for (int batch = 0; batch < 24; batch++) begin
        n = 1 + brand((1 << log2) - 1);
        for (int k = 0; k < int'(n); k++) begin
          case (brand(4))
            0: cmd_sync(brand(2), brand(2));
            default: cmd_inval_ctx(brand(5), brand(4), canon(brand64(), 1));
          endcase
        end
        for (int k = 0; k < 8; k++) u_cli.push(brand(ALB_NCLI), pool_request(5));
        cmd_publish();
        cmd_wait($sformatf("ring of %0d slots, batch %0d", 1 << log2, batch));
      end
      check_reg(ALB_REG_CMDQ_HEAD, 32'hFFFF, 32'(ring_tail_pub), "head after the wraps");
    end
    wait_idle("cmdq_wrap");
  endtask

  // Fetch error, illegal opcode, illegal scope and completion write error, each resumed by W1C
  task automatic t_cmd_errors();
    int unsigned slot;
    int unsigned hs_before;
    longint unsigned line;
    cmd_bring_up(knob("LAT", 20), 4);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);

    // Fetch error on the line of the head: nothing of the line runs until the retry
    slot = ring_tail_sw;
    line = (ring_base + 16 * 64'(slot)) >> 6;
    u_mem.read_error[line] = 1;
    cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
    cmd_sync(1, 0);
    hs_before = mon_sd_hs[0];
    cmd_publish();
    cmd_expect_error(ALB_CMDQ_ERR_FETCH, slot, "fetch error");
    if (mon_sd_hs[0] != hs_before) tb_fail("a shootdown was sent from a line whose fetch failed");
    u_mem.read_error.delete(line);
    cmd_resume("fetch error");
    cmd_wait("commands after the fetch error");

    // Illegal opcode, then illegal scope, each replaced by a SYNC with neither flag
    for (int kind = 0; kind < 2; kind++) begin
      cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
      cmd_sync(1, 0);
      slot = ring_tail_sw;
      if (kind == 0) cmd_put(64'h07, 0);
      else cmd_put(64'(ALB_OP_INVAL) | 64'(5 + brand(3)) << ALB_CMD_SCOPE_LO, 0);
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(1, 1);
      hs_before = mon_sd_hs[3];
      cmd_publish();
      cmd_expect_error(ALB_CMDQ_ERR_OPCODE, slot, kind == 0 ? "illegal opcode" : "illegal scope");
      if (mon_sd_hs[3] != hs_before + 1)
        tb_fail($sformatf("%0d shootdowns sent around the illegal command, expected 1", mon_sd_hs[3] - hs_before));
      cmd_replace(slot, 64'(ALB_OP_SYNC), 0);
      cmd_resume("illegal command");
      cmd_wait("commands after the illegal command");
    end

    // Completion write error: the SYNC is not completed and its interrupt is not raised
    cmd_inval(ALB_SCOPE_VA, 0, cctx[0].asid, 0, slot_va(1, 1));
    slot = ring_tail_sw;
    cmd_sync(1, 1);
    line = (CMD_DONE_BASE + 4 * ((done_word_next - 1) % 4096)) >> 6;
    u_mem.write_error[line] = 1;
    cmd_publish();
    cmd_expect_error(ALB_CMDQ_ERR_WRITE, slot, "completion write error");
    if (mon_sync_write_errors == 0) tb_fail("no completion write returned the injected error");
    check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_CMD, 0, "IRQ_STATUS.CMD after the failed completion write");
    u_mem.write_error.delete(line);
    cmd_resume("completion write error");
    cmd_wait("SYNC retried after its write error");
  endtask

  // CLIENT_EN cleared while shootdowns are outstanding, then set again
  task automatic t_client_en_clear();
    longint unsigned start;
    bit sync_done;
    cmd_bring_up(knob("LAT", 20), 4);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    for (int round = 0; round < 3; round++) begin
      // Client 3 never takes a shootdown, client 5 never acks one
      u_cli.sd_delay_min[5] = 1000000;
      u_cli.sd_delay_max[5] = 1000000;
      u_cli.sd_block[3] = 1;
      for (int k = 0; k < 3; k++) cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
      cmd_sync(1, 0);
      cmd_publish();
      wait_cycles(600);
      cmd_poll();
      sync_done = ring_head_seen == ring_tail_pub;
      if (sync_done) tb_fail("SYNC completed while enabled clients owed acks");
      client_en_write(16'hFFFF & ~16'h0028);
      cmd_wait("SYNC after clients 3 and 5 were disabled", 2000);
      wait_cycles(50);
      if (cl_sd_valid[5]) tb_fail("shootdown valid to disabled client 5, which had taken every one");

      // Let the disabled clients ack what they owe before they are enabled again
      u_cli.sd_block[3] = 0;
      u_cli.sd_delay_min[5] = 0;
      u_cli.sd_delay_max[5] = 8;
      foreach (u_cli.sd_q[5][k]) u_cli.sd_q[5][k].due = cycle_now;
      while (u_cli.sd_q[5].size() != 0) @(posedge clk);
      wait_cycles(50);
      if (cl_sd_valid[3]) tb_fail("shootdown valid to disabled client 3 after it took the presented one");
      while (u_cli.sd_q[3].size() != 0) @(posedge clk);

      // Enabled again: later INVALs reach both and SYNC waits for them
      client_en_write(16'hFFFF);
      wait_cycles(2000);
      sd_track_mask = '1;
      for (int i = 0; i < ALB_NCLI; i++) ack_base[i] = mon_sd_acks[i];
      invals_put = 0;
      foreach (cmds[k]) cmds[k].invals_ahead = 0;
      start = mon_sd_hs[3];
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(1, 1);
      cmd_publish();
      cmd_wait("SYNC with every client enabled again");
      if (mon_sd_hs[3] != start + 1) tb_fail("client 3 did not take the shootdown after it was enabled again");
    end
  endtask

  // Acks owed from before a disable, sent late after the client is enabled again, pay for the
  // old shootdowns, so a SYNC waits for the ack of the new one
  task automatic t_client_en_late_acks();
    int unsigned k;
    int unsigned seen;
    int unsigned acked;
    int unsigned writes;
    longint unsigned va;
    longint unsigned new_ack;
    cmd_bring_up(knob("LAT", 20), 4);
    k = knob("CLIENT", 5);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    va = slot_va(1, 4);
    map_page(cctx[0], va, ALB_SIZE_4K, 64'h5_1234, PTE_V | PTE_RWX | PTE_AD);

    // Two shootdowns taken and not acked
    u_cli.sd_delay_min[k] = 1000000;
    u_cli.sd_delay_max[k] = 1000000;
    seen = u_cli.sd_seen[k];
    acked = u_cli.sd_acked[k];
    for (int n = 0; n < 2; n++) cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
    cmd_publish();
    cmd_wait("two INVALs");
    while (u_cli.sd_seen[k] != seen + 2) @(posedge clk);

    // A third held on the port and a fourth queued behind it
    u_cli.sd_block[k] = 1;
    wait_cycles(2);
    for (int n = 0; n < 2; n++) cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
    cmd_publish();
    cmd_wait("INVALs held at the client");
    while (!cl_sd_valid[k]) @(posedge clk);

    // Disabled: the shootdown on the port stays valid and the SYNC no longer waits for the client
    client_en_write(16'hFFFF & ~(16'h1 << k));
    cmd_sync(1, 0);
    cmd_publish();
    cmd_wait($sformatf("SYNC with client %0d disabled", k), 3000);
    if (!cl_sd_valid[k]) tb_fail($sformatf("shootdown on the port of client %0d withdrawn by the disable", k));

    // The client takes the shootdown on its port, and the queued one was dropped
    u_cli.sd_block[k] = 0;
    while (u_cli.sd_seen[k] != seen + 3) @(posedge clk);
    wait_cycles(200);
    if (u_cli.sd_seen[k] != seen + 3 || cl_sd_valid[k])
      tb_fail($sformatf("disabled client %0d took %0d shootdowns, expected 3", k, u_cli.sd_seen[k] - seen));

    // A translation that the new INVAL covers, received after every old shootdown
    send_expect(k, 0, va, ALB_ACC_READ, 0, 64'h5_1234);
    wait_idle("translation held by the client");

    // Enabled again: the client owes three acks from before, and the SYNC must wait for a fourth
    client_en_write(16'hFFFF);
    sd_track_mask = '1;
    for (int i = 0; i < ALB_NCLI; i++) ack_base[i] = mon_sd_acks[i];
    ack_base[k] += 3;
    invals_put = 0;
    foreach (cmds[n]) cmds[n].invals_ahead = 0;
    writes = mon_sync_w_count;
    cmd_inval(ALB_SCOPE_ASID, 0, cctx[0].asid, 0, 0);
    cmd_sync(1, 1);
    cmd_publish();
    while (u_cli.sd_seen[k] != seen + 4) @(posedge clk);

    // The three old acks, late
    for (int n = 0; n < 3; n++) u_cli.sd_q[k][n].due = cycle_now;
    while (u_cli.sd_acked[k] != acked + 3) @(posedge clk);
    wait_cycles(400);
    cmd_poll();
    if (ring_head_seen == ring_tail_pub || mon_sync_w_count != writes)
      tb_fail($sformatf("SYNC completed on the late acks of client %0d, before the ack of the new shootdown", k));

    // The ack of the new shootdown completes the SYNC
    u_cli.sd_q[k][0].due = cycle_now;
    while (u_cli.sd_acked[k] != acked + 4) @(posedge clk);
    new_ack = cycle_now;
    cmd_wait("SYNC after the new ack");
    if (mon_sync_w_count != writes + 1 || mon_sync_w_cycle <= new_ack)
      tb_fail($sformatf("SYNC completion write at %0d, the new ack at %0d", mon_sync_w_cycle, new_ack));
    $display("client_en_late_acks: new ack at %0d, completion write at %0d", new_ack, mon_sync_w_cycle);
    u_cli.sd_delay_min[k] = 0;
    u_cli.sd_delay_max[k] = 8;
    wait_idle("client_en_late_acks");
  endtask

  // Reset of the block with commands, shootdowns and a completion write in flight
  task automatic t_cmd_reset_mid();
    cmd_bring_up(knob("LAT", 30), 4);
    build_random_world(20, 0);
    for (int k = 0; k < 4; k++) cctx[k] = ctxs_of(k);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < ALB_NCLI; i++) begin
        u_cli.sd_delay_min[i] = 20 * round;
        u_cli.sd_delay_max[i] = 100 + 100 * round;
      end
      for (int k = 0; k < 300; k++) u_cli.push(k % ALB_NCLI, pool_request(5));
      for (int k = 0; k < 6; k++) cmd_inval_ctx(brand(5), brand(4), canon(brand64(), 1));
      cmd_sync(1, 1);
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(1, 0);
      cmd_publish();
      wait_cycles(brand(120) + 30 * round);
      $display("[%0d] reset with %0d requests and %0d SYNCs outstanding", cycle_now, u_cli.total_outstanding,
               2 - syncs_done % 2);
      for (int i = 0; i < ALB_NCLI; i++) u_cli.queue[i].delete();
      reset_block(3 + brand(5));

      // Registers at their reset values, and no shootdown from before the reset
      check_reg(ALB_REG_CMDQ_HEAD, 32'hFFFF, 0, "CMDQ_HEAD after reset");
      check_reg(ALB_REG_CMDQ_TAIL, 32'hFFFF, 0, "CMDQ_TAIL after reset");
      check_reg(ALB_REG_CMDQ_LOG2, 32'h1F, ALB_CMDQ_LOG2_RESET, "CMDQ_LOG2 after reset");
      check_reg(ALB_REG_CMDQ_CTRL, 32'h1, 0, "CMDQ_CTRL after reset");
      check_reg(ALB_REG_CMDQ_STATUS, 32'hF03, 0, "CMDQ_STATUS after reset");
      check_reg(ALB_REG_IRQ_STATUS, 32'h7, 0, "IRQ_STATUS after reset");
      check_reg(ALB_REG_CLIENT_EN, 32'hFFFF, ALB_CLIENT_EN_RESET, "CLIENT_EN after reset");
      wait_cycles(100);
      if (cl_sd_valid != 0) tb_fail($sformatf("cl_sd_valid %h after reset with no command", cl_sd_valid));
      configure(64, 1);
      cmdq_setup(4);
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(1, 1);
      cmd_publish();
      random_traffic(300, 5, "traffic after reset");
      cmd_wait("commands after reset");
    end
  endtask

  // A tail write whose setup phase is in the first cycle after reset
  task automatic t_cmd_first_cycle();
    cmd_bring_up(knob("LAT", 20), 4);
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    map_page(cctx[0], slot_va(1, 1), ALB_SIZE_4K, 64'h1234, PTE_V | PTE_RWX | PTE_AD);
    for (int round = 0; round < knob("ROUNDS", 3); round++) begin
      send(round, 0, slot_va(1, 1), ALB_ACC_READ);
      wait_idle("request before the reset");

      // The ring after reset: base 0 and 4 slots
      #2;
      rst_n = 1'b0;
      alb_model_dut_reset(cycle_now);
      for (int i = 0; i < ALB_NCLI; i++) u_cli.limit[i] = ALB_CCFG_LIMIT_RESET;
      ring_base = 0;
      ring_log2 = ALB_CMDQ_LOG2_RESET;
      u_mem.cmdq_lo = 0;
      u_mem.cmdq_hi = 64'h10 << ring_log2;
      for (int k = 0; k < 8; k++) mem_write(8 * k, 0);
      cmd_state_clear();
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(1, 0);
      repeat (2 + brand(3)) @(posedge clk);

      // Release at an edge and drive the setup phase of the tail write in the first cycle
      rst_n <= 1'b1;
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b1;
      apb_paddr <= ALB_REG_CMDQ_TAIL;
      apb_pwdata <= 32'(ring_tail_sw);
      apb_pstrb <= 4'hF;
      @(posedge clk);
      apb_penable <= 1'b1;
      @(posedge clk);
      if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0)
        tb_fail($sformatf("tail write at the second edge after reset: PREADY %b PSLVERR %b", apb_pready, apb_pslverr));
      alb_model_reg_write(32'(ALB_REG_CMDQ_TAIL), 32'(ring_tail_sw), cycle_now);
      foreach (cmds[k]) begin
        cmds[k].published = 1;
        cmds[k].tail_cycle = cycle_now;
      end
      foreach (inval_open[k]) begin
        inval_open[k].published = 1;
        inval_open[k].tail_cycle = cycle_now;
      end
      ring_tail_pub = ring_tail_sw;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      check_reg(ALB_REG_CMDQ_TAIL, 32'hFFFF, 32'(ring_tail_pub), "CMDQ_TAIL written in the first cycle");

      // Then the enable: the commands run
      configure(64, 1);
      apb_write(ALB_REG_IRQ_ENABLE, 32'h7);
      apb_write(ALB_REG_CMDQ_CTRL, 1);
      cmd_wait("commands written in the first cycle after reset");
    end
  endtask

  // Random traffic, INVALs and SYNCs, with table and context rewrites before an INVAL ALL
  task automatic t_cmd_soak();
    bit done;
    int unsigned rounds;
    int unsigned scope;
    int unsigned c;
    longint unsigned slot;
    mem_setup(knob("LAT", 60), 1, 1, knob("BP", 5));
    cmd_bring_up(knob("LAT", 60), 6);
    u_mem.interleave = 1;
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 3);
      u_cli.drain_pct[i] = 40 + brand(60);
      u_cli.sd_delay_min[i] = brand(4);
      u_cli.sd_delay_max[i] = brand(4) + brand(60);
    end
    build_random_world(60, 1);
    for (int k = 0; k < 4; k++) cctx[k] = ctxs_of(k);
    // With +HASHED, context 6 is hashed over the second stage of +S2MODE and takes INVALs too
    if (knob("HASHED", 0) != 0) begin
      hashed_pool(6, knob("S2MODE", 1), 30);
      cctx[6] = ctxs_of(6);
    end
    rounds = knob("ROUNDS", 10);
    for (int round = 0; round < int'(rounds); round++) begin
      // Traffic with INVALs of every scope and SYNCs of every kind
      done = 0;
      fork
        begin
          random_traffic(knob("N", 800), 5, $sformatf("soak round %0d", round));
          done = 1;
        end
        begin
          while (!done) begin
            for (int k = 0; k < 1 + int'(brand(6)); k++) begin
              scope = brand(100) < 10 ? ALB_SCOPE_ALL : brand(4);
              c = brand(cctx.exists(6) ? 5 : 4);
              if (c == 4) c = 6;
              cmd_inval_ctx(scope, c, canon(brand64(), cctx[c].s1mode));
              if (brand(3) == 0) cmd_sync(brand(2), brand(2));
            end
            cmd_sync(1, brand(2));
            if (brand(4) == 0) for (int i = 0; i < 4; i++) u_cli.hold[brand(ALB_NCLI)] = 1;
            cmd_publish();
            cmd_wait("soak commands", 60000);
            release_credits();
            wait_cycles(brand(300));
          end
        end
      join
      release_credits();
      wait_idle("soak round");

      // Quiet: rewrite leaves and a context, then INVAL ALL and SYNC make them visible
      for (int k = 0; k < 40; k++) begin
        int unsigned p;
        p = brand(pool_size_count());
        rewrite_pool_page(p, round);
      end
      if (brand(2)) begin
        c = brand(4);
        cctx[c].umode = !cctx[c].umode;
        write_ctx(c, cctx[c]);
      end
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(1, brand(2));
      cmd_publish();
      cmd_wait("INVAL ALL after rewrites", 60000);
    end
    $display("cmd_soak: %0d SYNCs, %0d results dropped by the client TLBs, %0d shootdowns at most open",
             syncs_done, u_cli.tlb_dropped, mon_sd_max_open);
  endtask

  // SYNC latency after the last ack, with the INVAL in the last slot of a line and across the wrap
  task automatic t_perf_sync();
    longint unsigned result[$];
    string label[$];
    longint unsigned target;
    bit [31:0] status;
    int unsigned faults;
    target = 64;
    faults = knob("FAULTS", 0);
    mem_setup(100, 0, 0, 0);
    cmd_bring_up(100, 3);
    u_mem.write_latency = knob("WLAT", 100);
    // Record every fault of the burst that the record queue takes, and drop the rest
    if (faults != 0) begin
      fq_setup(6);
      fq_drop_ok = 1;
    end
    u_mem.latency = 100;
    u_cli.sd_ready_pct = 100;
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.sd_delay_min[i] = 0;
      u_cli.sd_delay_max[i] = 0;
    end
    // Every case has the INVAL in slot 3 or 7, the last slot of a line, and the SYNC next
    for (int unsigned c = 0; c < 4; c++) begin
      bit irq_only;
      longint unsigned ack;
      irq_only = c >= 2;
      while (ring_tail_sw != (c % 2 == 0 ? 3 : 7)) cmd_sync(0, 0);
      cmd_publish();
      cmd_wait("ring position");
      wait_cycles(300);
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(!irq_only, irq_only);
      mon_sync_w_count = 0;
      mon_irq_cmd_rise = 0;
      cmd_publish();
      // Send context faults from every client, so that record writes hold the write slots
      // when the SYNC completes
      if (faults != 0) begin
        fork
          begin
            wait_cycles(knob("FAULT_AT", 20));
            for (int unsigned k = 0; k < faults; k++) send(k % ALB_NCLI, 64 + k, 64'h1000, ALB_ACC_READ);
          end
        join_none
      end
      cmd_wait("measured INVAL and SYNC", 5000);
      if (faults != 0 && !irq_only)
        $display("perf_sync: %0d record writes outstanding at the last W beat of the SYNC write",
                 perf_records_at_sync);
      if (faults != 0) begin
        wait_idle("perf_sync faults");
        fq_drain("perf_sync faults");
      end
      ack = mon_last_ack_edge;
      if (irq_only) begin
        if (mon_irq_cmd_rise == 0) begin
          tb_fail("irq_cmd did not rise");
          continue;
        end
        result.push_back(mon_irq_cmd_rise - ack);
      end else begin
        if (mon_sync_w_count == 0) begin
          tb_fail("no completion write");
          continue;
        end
        result.push_back(mon_sync_w_cycle - ack);
      end
      label.push_back($sformatf("INVAL in slot %0d, SYNC in slot %0d%s, to %s", c % 2 == 0 ? 3 : 7,
                                c % 2 == 0 ? 4 : 0, c % 2 == 0 ? "" : " across the wrap",
                                irq_only ? "irq_cmd rising" : "the last W beat of the completion write"));
      $display("perf_sync: %s: %0d cycles after the last ack", label[$], result[$]);
    end
    if (faults != 0) begin
      $display("perf_sync: %0d faults sent in each case, %0d records written, %0d dropped", faults, fq_records,
               fq_dropped);
    end
    foreach (result[k]) if (result[k] > target)
      tb_fail($sformatf("perf_sync: %s took %0d cycles, target %0d", label[k], result[k], target));
  endtask

  function automatic int unsigned pool_size_count();
    return pool_va.size();
  endfunction

  // New leaf for one page of the random world
  function automatic void rewrite_pool_page(int unsigned p, int round);
    int unsigned id;
    bit [7:0] flags;
    id = pool_ctx[p];
    if (id > 3) return;
    flags = PTE_V | PTE_A | PTE_D | (brand(2) ? PTE_RWX : PTE_R) | (cctx[id].umode ? PTE_U : 8'h0);
    if (brand(100) < 10) flags &= ~PTE_V;
    map_page(cctx[id], pool_va[p], pool_size[p], rand_ppn(pool_size[p]), flags);
  endfunction

  // ---------------------------------------------------------------------------
  // Fault queue

  task automatic fq_bring_up(int unsigned log2);
    cmd_bring_up(knob("LAT", 20), 4);
    fq_setup(log2);
    fq_drop_ok = 0;
    fq_records = 0;
    fq_dropped = 0;
    fq_write_errors = 0;
  endtask

  // Canonical and unmapped in the contexts of fault_world, so its page fault is found at the root
  localparam longint unsigned FQ_UNMAPPED_VA = 64'h0000_0019_0000_0000;

  // Requests that fault with every cause of a single-stage context
  bit fq_mix_canonical = 1;

  task automatic fault_mix(int unsigned count);
    longint unsigned va;
    int unsigned id;
    longint unsigned line;
    for (int unsigned k = 0; k < count; k++) begin
      case (brand(12))
        // Non-canonical VA
        0: send(brand(ALB_NCLI), 0, fq_mix_canonical ? 64'h0000_4000_0000_0000 | (brand64() & 64'hFFF_F000) :
                FQ_UNMAPPED_VA, brand(4));
        // Unmapped, at every level
        1: begin
          id = brand(2);
          send(brand(ALB_NCLI), id, canon(brand64() & ~64'hFFF, cctx[id].s1mode), brand(4));
        end
        // Permission, privilege and A/D
        2, 3: send(brand(ALB_NCLI), 0, slot_va(1, 4) + 64'(brand(8)) * 64'h1000, brand(4));
        // Reserved bits, W without R, misaligned superpage, bad N
        4: send(brand(ALB_NCLI), 1, slot_va(2, 5) + 64'(brand(4)) * 64'h20_0000, brand(3));
        // Bare context with VA bits 63:56 set
        5: send(brand(ALB_NCLI), 4, 64'hAB00_0000_0000_0000 | (brand64() & 64'hFF_FFFF_F000), brand(3));
        // Context beyond CTX_NUM, V clear, S1MODE 5, bit 127
        6: send(brand(ALB_NCLI), 64 + brand(1000), 64'h1000, brand(3));
        7: send(brand(ALB_NCLI), 5 + brand(3), 64'h1000, brand(3));
        // AXI error on a table read and on a context fetch
        8: begin
          va = slot_va(1, 6) + 64'(brand(4)) * 64'h20_0000;
          line = s1_slot(cctx[0], va, 0) & ~64'h3F;
          u_mem.read_error[line >> 6] = 1;
          u_mem.forced_error_beat = 0;
          send_err(brand(ALB_NCLI), 0, va, brand(3), line, 0, 0);
          wait_idle("table read error");
          u_mem.read_error.delete(line >> 6);
        end
        9: begin
          id = 9;
          line = CTX_TABLE_BASE + 64 * 64'(id);
          u_mem.read_error[line >> 6] = 1;
          send_err(brand(ALB_NCLI), id, 64'h1000, brand(3), line, 1, 0);
          wait_idle("context fetch error");
          u_mem.read_error.delete(line >> 6);
        end
        // Translations, which write no record
        default: send(brand(ALB_NCLI), 0, slot_va(1, 3), ALB_ACC_READ);
      endcase
    end
  endtask

  // Contexts and pages for fault_mix
  task automatic fault_world();
    ctx_t c;
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    cctx[1] = new_radix_ctx(1, ALB_S1_SV48, 0, 0, 1);
    map_page(cctx[0], slot_va(1, 3), ALB_SIZE_4K, 64'h3000, PTE_V | PTE_RWX | PTE_AD);
    map_page(cctx[0], slot_va(1, 4) + 64'h0000, ALB_SIZE_4K, 64'h4000, PTE_V | PTE_R | PTE_AD);
    map_page(cctx[0], slot_va(1, 4) + 64'h1000, ALB_SIZE_4K, 64'h4001, PTE_V | PTE_X | PTE_AD);
    map_page(cctx[0], slot_va(1, 4) + 64'h2000, ALB_SIZE_4K, 64'h4002, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    map_page(cctx[0], slot_va(1, 4) + 64'h3000, ALB_SIZE_4K, 64'h4003, PTE_V | PTE_RWX | PTE_D);
    map_page(cctx[0], slot_va(1, 4) + 64'h4000, ALB_SIZE_4K, 64'h4004, PTE_V | PTE_RWX | PTE_A);
    map_page(cctx[0], slot_va(1, 4) + 64'h5000, ALB_SIZE_4K, 64'h4005, PTE_V | PTE_R | PTE_W | PTE_AD);
    map_page(cctx[0], slot_va(1, 4) + 64'h6000, ALB_SIZE_4K, 64'h4006, PTE_RWX | PTE_AD);
    for (int k = 0; k < 4; k++) map_page(cctx[0], slot_va(1, 6) + 64'(k) * 64'h20_0000, ALB_SIZE_4K, 64'h6000 + 64'(k), PTE_V | PTE_RWX | PTE_AD);
    mem_write(s1_slot(cctx[1], slot_va(2, 5), 1), make_pte(64'h200, PTE_V | PTE_RWX | PTE_U | PTE_AD) | (64'h1 << 55));
    mem_write(s1_slot(cctx[1], slot_va(2, 5) + 64'h20_0000, 1), make_pte(64'h400, PTE_V | PTE_W | PTE_U | PTE_AD));
    mem_write(s1_slot(cctx[1], slot_va(2, 5) + 64'h40_0000, 1), make_pte(64'h401, PTE_V | PTE_RWX | PTE_U | PTE_AD));
    mem_write(s1_slot(cctx[1], slot_va(2, 5) + 64'h60_0000, 0), make_pte(64'h601, PTE_V | PTE_RWX | PTE_U | PTE_AD) | (64'h1 << 63));
    c = ctx_default();
    write_ctx(4, c);
    c.v = 0;
    write_ctx(5, c);
    c.v = 1;
    c.s1mode = 5;
    write_ctx(6, c);
    c.s1mode = 0;
    c.rsvd = 1;
    write_ctx(7, c);
    c = ctx_default();
    write_ctx(9, c);
  endtask

  // Every cause of a single-stage context, each record checked against the model
  task automatic t_fq_records();
    fq_bring_up(8);
    fault_world();
    for (int round = 0; round < 8; round++) begin
      fault_mix(60);
      wait_idle("fault mix");
      fq_drain("records");
    end
    for (int k = 1; k < 6; k++)
      if (u_cli.fault_count[k] == 0 && k != ALB_FAULT_GUEST_PAGE && k != ALB_FAULT_HASH_CHAIN)
        tb_fail($sformatf("no fault of cause %0d was raised", k));
    if (fq_records == 0) tb_fail("no fault record was written");
    check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS after the records");
  endtask

  // Guest-page and hashed-chain causes, over radix and hashed first stages
  task automatic t_fq_records_nested();
    ctx_t c;
    longint unsigned overflow;
    longint unsigned hva[8];
    longint unsigned gva;
    fq_bring_up(6);

    // Sv39 over Sv39x4: mapped, read-only and guest-unmapped leaves
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, ALB_S2_SV39X4, 0, 0);
    map_page(cctx[0], slot_va(1, 1), ALB_SIZE_4K, 64'h1234, PTE_V | PTE_RWX | PTE_AD);
    map_page(cctx[0], slot_va(1, 1) + 64'h1000, ALB_SIZE_4K, 64'h1235, PTE_V | PTE_R | PTE_AD);
    gva = slot_va(1, 1) + 64'h2000;
    mem_write(s1_slot(cctx[0], gva, 0), make_pte(64'h7_7000, PTE_V | PTE_RWX | PTE_AD));

    // Single-stage hashed, with a loop and an over-long chain among the empty buckets
    c = new_hashed_ctx(1, 4, 2, 1, 15'(ALB_SIZE_4K), 0, 0);
    cctx[1] = c;
    overflow = 64'h10;
    for (int k = 0; k < 12; k++)
      hash_insert(c, 1, 64'h0000_0000_4000_0000 + 64'(k) * 64'h10_0000 * 16, ALB_SIZE_4K, 64'h900 + 64'(k),
                  PTE_V | PTE_RWX | PTE_AD, overflow);
    bucket_set_next(c, 8, 64'h8000_0009);
    bucket_set_next(c, 9, 64'h8000_000A);
    bucket_set_next(c, 10, 64'h8000_000A);
    bucket_set_next(c, 11, 64'h8000_000B);

    // Hashed over Sv39x4: final pages mapped or not, read-only entries, a loop, an over-long chain
    // and a chain into a bucket page that the second stage does not map
    c = nested_hashed_ctx(2, ALB_S2_SV39X4, 4, 2, 1, 15'(ALB_SIZE_4K), 0, 0);
    cctx[2] = c;
    for (int k = 0; k < 8; k++) begin
      hva[k] = 64'h0000_0000_8000_0000 + 64'(k) * 64'h1000;
      void'(hinsert(c, 2, hva[k], ALB_SIZE_4K, 64'h3000 + 64'(k),
                    (k % 4 == 3) ? (PTE_V | PTE_R | PTE_AD) : (PTE_V | PTE_RWX | PTE_AD), 64'h10));
      if (k % 2 == 0 || k == 3)
        s2_leaf(c, (64'h3000 + 64'(k)) << 12, ALB_SIZE_4K, 64'h5000 + 64'(k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
    end
    hset_next(c, 1, 64'h8000_0046);
    hset_next(c, 2, 64'h8000_0002);
    hset_next(c, 3, 64'h8000_0004);
    hset_next(c, 4, 64'h8000_0005);
    s2_leaf(c, (c.hbase + 1) << 12, ALB_SIZE_4K, 64'h0, 8'h00);

    for (int round = 0; round < 6; round++) begin
      for (int k = 0; k < 8; k++) begin
        send(brand(ALB_NCLI), 0, slot_va(1, 1) + 64'(brand(4)) * 64'h1000 * 513, brand(3));
        send(brand(ALB_NCLI), 0, slot_va(1, 1) + 64'(brand(3)) * 64'h1000, brand(3));
        send(brand(ALB_NCLI), 1, brand64() & 64'h00FF_FFFF_FFFF_F000, brand(3));
        send(brand(ALB_NCLI), 2, brand64() & 64'h00FF_FFFF_FFFF_F000, brand(3));
        send(brand(ALB_NCLI), 2, hva[brand(8)], brand(3));
        if (k % 4 == 0) send(brand(ALB_NCLI), 0, 64'h0000_0100_0000_0000 | (brand64() & 64'hFFF_F000), brand(3));
      end
      wait_idle("nested and hashed faults");
      fq_drain("records");
    end
    if (u_cli.fault_count[ALB_FAULT_PAGE] == 0) tb_fail("no page fault was raised");
    if (u_cli.fault_count[ALB_FAULT_GUEST_PAGE] == 0) tb_fail("no guest-page fault was raised");
    if (u_cli.fault_count[ALB_FAULT_HASH_CHAIN] == 0) tb_fail("no hashed-chain fault was raised");
  endtask

  // A full ring drops records and sets OVF, and every request is still answered
  task automatic t_fq_overflow();
    bit [31:0] value;
    fq_bring_up(1);
    fault_world();
    fq_drop_ok = 1;
    for (int k = 0; k < 40; k++) send(k % ALB_NCLI, 0, FQ_UNMAPPED_VA | 64'(k) << 12, ALB_ACC_READ);
    wait_idle("faults into a full ring");
    fq_drain("full ring", 0, 2000);
    check_reg(ALB_REG_FQ_TAIL, 32'hFFFF, 1, "FQ_TAIL of a full ring");
    check_reg(ALB_REG_FQ_STATUS, 32'h3, 32'h1, "FQ_STATUS.OVF");
    check_reg(ALB_REG_STATUS, 32'(1) << ALB_STATUS_FQ_OVF, 32'(1) << ALB_STATUS_FQ_OVF, "STATUS.FQ_OVF");
    if (fq_records != 1) tb_fail($sformatf("%0d records written into a ring that holds one", fq_records));

    // Software takes the record and clears OVF, and the ring takes one more
    apb_write(ALB_REG_FQ_HEAD, 1);
    apb_write(ALB_REG_FQ_STATUS, 32'h1);
    check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS after the W1C of OVF");
    fq_drop_ok = 0;
    send(3, 0, FQ_UNMAPPED_VA, ALB_ACC_WRITE);
    wait_idle("one more fault");
    fq_drain("after OVF", 0);
    check_reg(ALB_REG_FQ_TAIL, 32'hFFFF, 0, "FQ_TAIL after the wrap");
    check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS with room in the ring");
  endtask

  // Records across the wrap of small rings
  task automatic t_fq_wrap();
    fq_bring_up(2);
    fault_world();
    for (int unsigned log2 = 1; log2 <= 3; log2++) begin
      fq_setup(log2);
      for (int k = 0; k < 12; k++) begin
        for (int j = 0; j < int'((1 << log2) - 1); j++)
          send(brand(ALB_NCLI), 0, FQ_UNMAPPED_VA | 64'(k * 8 + j) << 12, brand(3));
        wait_idle("faults");
        fq_drain($sformatf("ring of %0d slots", 1 << log2));
      end
      check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS after the wraps");
    end
  endtask

  // irq_fault follows head and tail and its enable
  task automatic t_fq_irq();
    longint unsigned start;
    fq_bring_up(4);
    fault_world();
    if (irq_fault !== 1'b0) tb_fail("irq_fault high with an empty ring");
    for (int round = 0; round < 4; round++) begin
      send(round, 0, FQ_UNMAPPED_VA | 64'(round) << 12, ALB_ACC_READ);
      wait_idle("fault");
      fq_drain("record", 0);
      start = cycle_now;
      while (irq_fault !== 1'b1 && cycle_now - start < 50) @(posedge clk);
      if (irq_fault !== 1'b1) tb_fail("irq_fault low with a record in the ring");
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_FAULT, 32'(1) << ALB_IRQ_FAULT, "IRQ_STATUS.FAULT");

      // FAULT is read-only: a W1C leaves it set
      apb_write(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_FAULT);
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_FAULT, 32'(1) << ALB_IRQ_FAULT, "IRQ_STATUS.FAULT after a W1C");
      if (round % 2 == 1) begin
        apb_write(ALB_REG_IRQ_ENABLE, 32'h5);
        wait_cycles(2);
        if (irq_fault !== 1'b0) tb_fail("irq_fault high with its enable clear");
        apb_write(ALB_REG_IRQ_ENABLE, 32'h7);
      end
      fq_consume();
      wait_cycles(2);
      if (irq_fault !== 1'b0) tb_fail("irq_fault high after the head reached the tail");
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_FAULT, 0, "IRQ_STATUS.FAULT with an empty ring");
    end
  endtask

  // A record write error loses that record and later records are still written
  task automatic t_fq_write_err();
    longint unsigned line;
    bit [31:0] tail;
    fq_bring_up(3);
    fault_world();
    fq_drop_ok = 0;
    for (int round = 0; round < 3; round++) begin
      apb_read(ALB_REG_FQ_TAIL, tail);
      line = (fq_base + 32 * 64'(tail)) >> 6;
      u_mem.write_error[line] = 1;
      send(round, 0, FQ_UNMAPPED_VA | 64'(round) << 12, ALB_ACC_READ);
      wait_idle("fault with a failing record write");
      fq_drain("failed record", 0, 2000);
      if (fq_write_errors != round + 1) tb_fail($sformatf("%0d record write errors seen", fq_write_errors));
      check_reg(ALB_REG_FQ_TAIL, 32'hFFFF, tail, "FQ_TAIL after a failed record write");
      check_reg(ALB_REG_FQ_STATUS, 32'h3, 32'h2, "FQ_STATUS.ERR");
      check_reg(ALB_REG_STATUS, 32'(1) << ALB_STATUS_FQ_ERR, 32'(1) << ALB_STATUS_FQ_ERR, "STATUS.FQ_ERR");
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_ERROR, 32'(1) << ALB_IRQ_ERROR, "IRQ_STATUS.ERROR");
      if (irq_error !== 1'b1) tb_fail("irq_error low after a record write error");
      u_mem.write_error.delete(line);

      // The next record lands in the same slot
      send(round + 4, 0, FQ_UNMAPPED_VA | 64'(round + 8) << 12, ALB_ACC_WRITE);
      wait_idle("fault after the error");
      fq_drain("record after the error");
      apb_write(ALB_REG_FQ_STATUS, 32'h2);
      apb_write(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_ERROR);
      check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS after the W1C of ERR");
      if (irq_error !== 1'b0) tb_fail("irq_error high after the W1C");
    end
  endtask

  // FQ_CTRL.EN clear: no record written, none counted as dropped
  task automatic t_fq_en_clear();
    fq_bring_up(2);
    fq_mix_canonical = 0;
    fault_world();
    for (int round = 0; round < 3; round++) begin
      apb_write(ALB_REG_FQ_CTRL, 0);
      u_cli.log_faults = 0;
      u_cli.fault_log.delete();
      fault_mix(40);
      wait_idle("faults with FQ_CTRL.EN clear");
      wait_cycles(200);
      check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS with FQ_CTRL.EN clear");
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_FAULT, 0, "IRQ_STATUS.FAULT with FQ_CTRL.EN clear");

      // Enabled again, under traffic: records of faults sent around the write may be dropped
      fq_drop_ok = 1;
      u_cli.log_faults = 1;
      fork
        fault_mix(20);
        apb_write(ALB_REG_FQ_CTRL, 1);
      join
      wait_idle("faults around the enable");
      fq_drain("records around the enable");
      fq_drop_ok = 0;
      fault_mix(10);
      wait_idle("faults with FQ_CTRL.EN set");
      fq_drain("records with FQ_CTRL.EN set");
    end
  endtask

  // Reset with records being written
  task automatic t_fq_reset_mid();
    fq_bring_up(6);
    fq_mix_canonical = 0;
    fault_world();
    for (int round = 0; round < 3; round++) begin
      // A burst that fills the queue of record writes, cut by the reset
      fq_drop_ok = 1;
      for (int k = 0; k < 200; k++) send(k % ALB_NCLI, brand(2), FQ_UNMAPPED_VA | 64'(k) << 12, brand(3));
      wait_cycles(100 + brand(200));
      for (int i = 0; i < ALB_NCLI; i++) u_cli.queue[i].delete();
      reset_block(3 + brand(4));
      u_cli.fault_log.delete();
      fq_drops_to_check = 0;
      check_reg(ALB_REG_FQ_TAIL, 32'hFFFF, 0, "FQ_TAIL after reset");
      check_reg(ALB_REG_FQ_HEAD, 32'hFFFF, 0, "FQ_HEAD after reset");
      check_reg(ALB_REG_FQ_LOG2, 32'h1F, 1, "FQ_LOG2 after reset");
      check_reg(ALB_REG_FQ_CTRL, 32'h1, 0, "FQ_CTRL after reset");
      check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS after reset");
      check_reg(ALB_REG_FQ_BASE_LO, 32'hFFFF_FFFF, 0, "FQ_BASE_LO after reset");
      configure(64, 1);
      cmdq_setup(4);
      fq_setup(6);
      fq_drop_ok = 0;
      fault_mix(40);
      wait_idle("faults after reset");
      fq_drain("records after reset");
    end
  endtask


  // Start each test from an initial block of its own, so that every test is compiled as a
  // separate coroutine rather than inlined into one
  initial begin : run_cmd_basic
    wait (test_go);
    if (test_name == "cmd_basic") begin
      test_found = 1'b1;
      t_cmd_basic();
      test_done = 1'b1;
    end
  end

  initial begin : run_inval_va_superpage
    wait (test_go);
    if (test_name == "inval_va_superpage") begin
      test_found = 1'b1;
      t_inval_va_superpage();
      test_done = 1'b1;
    end
  end

  initial begin : run_inval_final_step
    wait (test_go);
    if (test_name == "inval_final_step") begin
      test_found = 1'b1;
      t_inval_final_step();
      test_done = 1'b1;
    end
  end

  initial begin : run_inval_va_split_page
    wait (test_go);
    if (test_name == "inval_va_split_page") begin
      test_found = 1'b1;
      t_inval_va_split_page();
      test_done = 1'b1;
    end
  end

  initial begin : run_inval_va_fault
    wait (test_go);
    if (test_name == "inval_va_fault") begin
      test_found = 1'b1;
      t_inval_va_fault();
      test_done = 1'b1;
    end
  end

  initial begin : run_sync_no_credits
    wait (test_go);
    if (test_name == "sync_no_credits") begin
      test_found = 1'b1;
      t_sync_no_credits();
      test_done = 1'b1;
    end
  end

  initial begin : run_sync_amo_in_flight
    wait (test_go);
    if (test_name == "sync_amo_in_flight") begin
      test_found = 1'b1;
      t_sync_amo_in_flight();
      test_done = 1'b1;
    end
  end

  initial begin : run_sync_mid_nested
    wait (test_go);
    if (test_name == "sync_mid_nested") begin
      test_found = 1'b1;
      t_sync_mid_nested();
      test_done = 1'b1;
    end
  end

  initial begin : run_inval_scopes
    wait (test_go);
    if (test_name == "inval_scopes") begin
      test_found = 1'b1;
      t_inval_scopes();
      test_done = 1'b1;
    end
  end

  initial begin : run_sd_backpressure
    wait (test_go);
    if (test_name == "sd_backpressure") begin
      test_found = 1'b1;
      t_sd_backpressure();
      test_done = 1'b1;
    end
  end

  initial begin : run_cmdq_wrap
    wait (test_go);
    if (test_name == "cmdq_wrap") begin
      test_found = 1'b1;
      t_cmdq_wrap();
      test_done = 1'b1;
    end
  end

  initial begin : run_cmd_errors
    wait (test_go);
    if (test_name == "cmd_errors") begin
      test_found = 1'b1;
      t_cmd_errors();
      test_done = 1'b1;
    end
  end

  initial begin : run_client_en_clear
    wait (test_go);
    if (test_name == "client_en_clear") begin
      test_found = 1'b1;
      t_client_en_clear();
      test_done = 1'b1;
    end
  end

  initial begin : run_client_en_late_acks
    wait (test_go);
    if (test_name == "client_en_late_acks") begin
      test_found = 1'b1;
      t_client_en_late_acks();
      test_done = 1'b1;
    end
  end

  initial begin : run_cmd_reset_mid
    wait (test_go);
    if (test_name == "cmd_reset_mid") begin
      test_found = 1'b1;
      t_cmd_reset_mid();
      test_done = 1'b1;
    end
  end

  initial begin : run_cmd_first_cycle
    wait (test_go);
    if (test_name == "cmd_first_cycle") begin
      test_found = 1'b1;
      t_cmd_first_cycle();
      test_done = 1'b1;
    end
  end

  initial begin : run_cmd_soak
    wait (test_go);
    if (test_name == "cmd_soak") begin
      test_found = 1'b1;
      t_cmd_soak();
      test_done = 1'b1;
    end
  end

  initial begin : run_perf_sync
    wait (test_go);
    if (test_name == "perf_sync") begin
      test_found = 1'b1;
      t_perf_sync();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_records
    wait (test_go);
    if (test_name == "fq_records") begin
      test_found = 1'b1;
      t_fq_records();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_records_nested
    wait (test_go);
    if (test_name == "fq_records_nested") begin
      test_found = 1'b1;
      t_fq_records_nested();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_overflow
    wait (test_go);
    if (test_name == "fq_overflow") begin
      test_found = 1'b1;
      t_fq_overflow();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_wrap
    wait (test_go);
    if (test_name == "fq_wrap") begin
      test_found = 1'b1;
      t_fq_wrap();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_irq
    wait (test_go);
    if (test_name == "fq_irq") begin
      test_found = 1'b1;
      t_fq_irq();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_write_err
    wait (test_go);
    if (test_name == "fq_write_err") begin
      test_found = 1'b1;
      t_fq_write_err();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_en_clear
    wait (test_go);
    if (test_name == "fq_en_clear") begin
      test_found = 1'b1;
      t_fq_en_clear();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_reset_mid
    wait (test_go);
    if (test_name == "fq_reset_mid") begin
      test_found = 1'b1;
      t_fq_reset_mid();
      test_done = 1'b1;
    end
  end
