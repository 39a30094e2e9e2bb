// Fault queue: places of dropped records

  localparam longint unsigned FQD_RING_BASE = 64'h0000_0000_0074_0000;
  localparam int unsigned FQD_LOG2 = 8;
  localparam int unsigned FQD_PLACES = 16;

  typedef struct {
    longint unsigned addr;
    longint unsigned aw_cycle;
    longint unsigned w[4];
  } fqd_write_t;

  // Record writes at the port, with the count of writes presented and answered
  bit fqd_watch;
  longint unsigned fqd_aw_addr[$];
  longint unsigned fqd_aw_cycle[$];
  bit [127:0] fqd_beats[$];
  fqd_write_t fqd_writes[$];
  int unsigned fqd_aw_taken;
  int unsigned fqd_b_taken;

  always @(posedge clk) begin
    if (rst_n && fqd_watch) begin
      if (m_axi_awvalid && m_axi_awready) begin
        if (m_axi_awatop != 0 || m_axi_awaddr < FQD_RING_BASE || m_axi_awaddr >= FQD_RING_BASE + (64'd32 << FQD_LOG2))
          tb_fail($sformatf("write at %h atop %h outside the fault ring", m_axi_awaddr, m_axi_awatop));
        fqd_aw_addr.push_back(64'(m_axi_awaddr));
        fqd_aw_cycle.push_back(cycle_now);
        fqd_aw_taken++;
      end
      if (m_axi_wvalid && m_axi_wready) fqd_beats.push_back(m_axi_wdata);
      if (m_axi_bvalid && m_axi_bready) fqd_b_taken++;
      while (fqd_aw_addr.size() != 0 && fqd_beats.size() >= 2) begin
        fqd_write_t w;
        w.addr = fqd_aw_addr.pop_front();
        w.aw_cycle = fqd_aw_cycle.pop_front();
        w.w[0] = fqd_beats[0][63:0];
        w.w[1] = fqd_beats[0][127:64];
        w.w[2] = fqd_beats[1][63:0];
        w.w[3] = fqd_beats[1][127:64];
        void'(fqd_beats.pop_front());
        void'(fqd_beats.pop_front());
        fqd_writes.push_back(w);
      end
    end
  end

  typedef struct {
    int unsigned client;
    int unsigned tag;
    bit [15:0] ctxid;
    bit [63:0] va;
    bit [1:0] acc;
    longint unsigned t_accept;
    longint unsigned t_rsp;
  } fqd_fault_t;

  // Take the fault responses logged since the last call
  function automatic void fqd_take_faults(ref fqd_fault_t into[$]);
    fqd_fault_t f;
    while (u_cli.fault_log.size() != 0) begin
      f.client = u_cli.fault_log[0].client;
      f.tag = u_cli.fault_log[0].tag;
      f.ctxid = u_cli.fault_log[0].ctxid;
      f.va = u_cli.fault_log[0].va;
      f.acc = u_cli.fault_log[0].acc;
      f.t_accept = u_cli.fault_log[0].t_accept;
      f.t_rsp = u_cli.fault_log[0].t_rsp;
      into.push_back(f);
      void'(u_cli.fault_log.pop_front());
    end
  endfunction

  // Faults of contexts whose faults are all answered, as the ring of page requests stays disabled
  int unsigned fqd_next;

  // A non-canonical VA is answered without a table read, so its record needs a place within a
  // few cycles of the request
  function automatic void fqd_send(int unsigned n, bit fast = 0);
    int unsigned id;
    int unsigned k;
    for (int unsigned i = 0; i < n; i++) begin
      id = fqd_next % 3 == 0 ? PRQ_PLAIN_CTX : fqd_next % 3 == 1 ? 0 : 3;
      k = (fqd_next / 3) % PRQ_K_RO;
      if (fast) send(fqd_next % ALB_NCLI, id, 64'h0000_8000_0000_0000 + 64'(fqd_next) * 64'h1000, ALB_ACC_READ);
      else send(fqd_next % ALB_NCLI, id, prq_va(id, k), ALB_ACC_READ);
      fqd_next++;
    end
  endfunction

  task automatic fqd_wait_answers(int unsigned n, int unsigned answered, string what);
    longint unsigned start;
    start = cycle_now;
    while (u_cli.total_answered - answered < n && cycle_now - start < 5000) @(posedge clk);
    if (u_cli.total_answered - answered != n)
      tb_fail($sformatf("%s: %0d answered, %0d expected", what, u_cli.total_answered - answered, n));
  endtask

  // The record written after the drop for one fault response, checked by the model, or -1
  function automatic int fqd_find(fqd_fault_t f, longint unsigned after, bit check = 1);
    int found;
    int rc;
    found = -1;
    foreach (fqd_writes[k])
      if (fqd_writes[k].aw_cycle > after && fqd_writes[k].w[0][11:8] == f.client && fqd_writes[k].w[0][23:16] == f.tag &&
          fqd_writes[k].w[1] == (f.va & ~64'hFFF)) begin
        if (found >= 0 && check) tb_fail($sformatf("client %0d tag %0d: two fault records written", f.client, f.tag));
        found = k;
      end
    if (found >= 0 && check) begin
      rc = alb_model_check_record(f.client, f.tag, f.ctxid, f.va, f.acc, f.t_accept, f.t_rsp, fqd_writes[found].w[0],
                                  fqd_writes[found].w[1], fqd_writes[found].w[2], fqd_writes[found].w[3]);
      if (rc != 0) tb_fail(alb_model_last_error());
    end
    return found;
  endfunction

  // Records queued behind slow writes and dropped by clearing FQ_CTRL.EN or writing FQ_LOG2 free
  // their places at once, so a burst that needs every other place loses no record
  task automatic t_fq_drop_room();
    fqd_fault_t early[$];
    fqd_fault_t queued[$];
    fqd_fault_t burst[$];
    bit [31:0] status;
    bit [31:0] tail;
    int unsigned answered;
    int unsigned issued;
    int unsigned answered_b;
    int unsigned held;
    int unsigned missing;
    int unsigned rounds;
    longint unsigned drop_cycle;
    int unsigned ahead;
    int unsigned late;
    int unsigned loaded;
    bit [31:0] start;
    bit by_log2;
    cmd_bring_up(knob("LAT", 20), 6);
    prq_state_clear();
    prq_world();
    fq_own_base = FQD_RING_BASE;
    fq_own_log2 = FQD_LOG2;
    for (int unsigned k = 0; k < (4 << FQD_LOG2); k++) mem_write(FQD_RING_BASE + 8 * k, 0);
    apb_write(ALB_REG_FQ_BASE_LO, 32'(FQD_RING_BASE) & ALB_BASE_LO_MASK);
    apb_write(ALB_REG_FQ_BASE_HI, 32'(FQD_RING_BASE >> 32) & ALB_BASE_HI_MASK);
    apb_write(ALB_REG_FQ_LOG2, FQD_LOG2);
    apb_write(ALB_REG_FQ_CTRL, 1);
    u_cli.log_faults = 1;
    u_cli.fault_log.delete();
    fqd_watch = 1;
    rounds = knob("ROUNDS", 4);
    loaded = knob("LOADED", 1);
    for (int unsigned round = 0; round < rounds; round++) begin
      by_log2 = round % 2 == 1;
      apb_read(ALB_REG_FQ_TAIL, start);
      early.delete();
      queued.delete();
      burst.delete();
      fqd_writes.delete();
      fqd_aw_taken = 0;
      fqd_b_taken = 0;

      // Four records issued with a long write latency
      u_mem.write_latency = knob("WLAT", 3000);
      u_mem.aw_stall_pct = 0;
      answered = u_cli.total_answered;
      fqd_send(4);
      fqd_wait_answers(4, answered, "faults of the issued records");
      while (fqd_aw_taken < 4 && cycle_now - u_cli.last_rsp_cycle < 2000) @(posedge clk);
      if (fqd_aw_taken != 4) tb_fail($sformatf("%0d record writes issued, 4 expected", fqd_aw_taken));
      fqd_take_faults(early);

      // Ten more queued behind them with the write address channel held
      u_mem.aw_stall_pct = 100;
      answered = u_cli.total_answered;
      fqd_send(10);
      fqd_wait_answers(10, answered, "faults of the queued records");
      wait_cycles(50);
      fqd_take_faults(queued);
      apb_read(ALB_REG_FQ_STATUS, status);
      if (status[ALB_FQ_STATUS_OVF]) tb_fail($sformatf("FQ_STATUS %h with 14 records in 16 places", status));

      // Drop the queued records: only the writes issued so far keep their places
      $display("[%0d] round %0d: %0d records queued behind %0d issued writes, dropped by %s", cycle_now, round,
               queued.size(), fqd_aw_taken, by_log2 ? "a write of FQ_LOG2" : "clearing FQ_CTRL.EN");
      @(posedge clk);
      if (by_log2) begin
        apb_write(ALB_REG_FQ_LOG2, FQD_LOG2);
      end else begin
        apb_write(ALB_REG_FQ_CTRL, 0);
        apb_write(ALB_REG_FQ_CTRL, 1);
      end
      drop_cycle = cycle_now;
      // A write is issued once AWVALID is up or its data was taken ahead of its address
      ahead = (fqd_beats.size() + 1) / 2;
      issued = fqd_aw_taken + (m_axi_awvalid && ahead == 0 ? 1 : ahead);
      answered_b = fqd_b_taken;
      // The specification does not say whether a write that the block has taken for a held
      // address channel, but not yet presented, is issued, so one such write may keep its place
      held = issued - answered_b + loaded;

      // A burst that needs every free place, while the issued writes still wait for their responses
      wait_cycles(knob("GAP", 4));
      answered = u_cli.total_answered;
      fqd_send(FQD_PLACES - held, knob("FAST", 1) != 0);
      fqd_wait_answers(FQD_PLACES - held, answered, "faults of the burst");
      wait_cycles(50);
      fqd_take_faults(burst);
      if (burst.size() != 0)
        $display("[%0d] round %0d: burst answered from %0d to %0d cycles after the drop", cycle_now, round,
                 burst[0].t_rsp - drop_cycle, burst[burst.size() - 1].t_rsp - drop_cycle);
      if (fqd_b_taken != answered_b)
        tb_fail("a write issued before the drop was answered before the burst, so the test shows nothing");
      apb_read(ALB_REG_FQ_STATUS, status);
      $display("[%0d] round %0d: burst of %0d faults with %0d places held by issued writes, FQ_STATUS %h", cycle_now,
               round, burst.size(), held, status);
      if (status[ALB_FQ_STATUS_OVF])
        tb_fail($sformatf("round %0d: FQ_STATUS.OVF set by a burst of %0d faults with %0d of %0d places held",
                          round, burst.size(), held, FQD_PLACES));

      // Let every write go, and find the burst's records and none of the dropped ones
      u_mem.aw_stall_pct = 0;
      while (u_mem.wr_busy[ALB_WR_ID] != 0 || fqd_aw_addr.size() != 0) @(posedge clk);
      wait_cycles(20);
      missing = 0;
      foreach (burst[k])
        if (fqd_find(burst[k], drop_cycle) < 0) begin
          missing++;
          $display("[%0d] round %0d: fault response to client %0d tag %0d at %0d got no record", cycle_now, round,
                   burst[k].client, burst[k].tag, burst[k].t_rsp);
        end
      if (missing != 0)
        tb_fail($sformatf("round %0d: %0d of %0d fault records of the burst dropped", round, missing, burst.size()));
      late = 0;
      foreach (fqd_writes[w])
        if (w >= issued)
          foreach (queued[k])
            if (fqd_writes[w].w[0][11:8] == queued[k].client && fqd_writes[w].w[0][23:16] == queued[k].tag &&
                fqd_writes[w].w[1] == (queued[k].va & ~64'hFFF)) begin
              late++;
              $display("[%0d] round %0d: record of client %0d tag %0d, queued before the drop, written at %h", cycle_now,
                       round, queued[k].client, queued[k].tag, fqd_writes[w].addr);
            end
      if (late > loaded)
        tb_fail($sformatf("round %0d: %0d dropped records written after the drop, %0d issued writes presented", round,
                          late, issued));
      apb_read(ALB_REG_FQ_STATUS, status);
      if (status[ALB_FQ_STATUS_OVF] || status[ALB_FQ_STATUS_ERR])
        tb_fail($sformatf("round %0d: FQ_STATUS %h after the writes", round, status));
      // Every OKAY response moves the tail, so it must have passed each record of the burst
      apb_read(ALB_REG_FQ_TAIL, tail);
      if (by_log2) start = 0;
      foreach (burst[k]) begin
        int found;
        found = fqd_find(burst[k], drop_cycle, 0);
        if (found >= 0 && ((fqd_writes[found].addr - FQD_RING_BASE) / 32 - start) % (1 << FQD_LOG2) >=
                              (tail - start) % (1 << FQD_LOG2))
          tb_fail($sformatf("round %0d: record of client %0d tag %0d written at slot %0d and answered OKAY, FQ_TAIL %0d from %0d",
                            round, burst[k].client, burst[k].tag, (fqd_writes[found].addr - FQD_RING_BASE) / 32, tail,
                            start));
      end
      if (by_log2 && tail != burst.size())
        tb_fail($sformatf("round %0d: FQ_TAIL %0d after the FQ_LOG2 write and %0d records", round, tail, burst.size()));
      apb_write(ALB_REG_FQ_STATUS, 32'h3);
      apb_write(ALB_REG_FQ_HEAD, tail);
      $display("[%0d] round %0d: %0d records of the burst written, FQ_TAIL %0d", cycle_now, round,
               burst.size() - missing, tail);
    end
    fqd_watch = 0;
    u_mem.write_latency = 20;
    wait_idle("fq_drop_room");
  endtask

  initial begin : run_fq_drop_room
    wait (test_go);
    if (test_name == "fq_drop_room") begin
      test_found = 1'b1;
      t_fq_drop_room();
      test_done = 1'b1;
    end
  end
