// Page-request queue: directed cases where operations meet on one entry

  // Trace the releases and stall decisions of the pending buffer
  bit probe_trace;
  bit probe_en_q;
  int unsigned probe_state_q[ALB_PEND_N];
  bit probe_watch[ALB_PEND_N];

  always @(posedge clk) begin
    if (rst_n && probe_trace) begin
      if (u_dut.u_pending.cq_pb_rel_valid)
        $display("[%0d] probe: release kind %0d STAG %h ctx %0d, answer %h retry %h suppress %h", cycle_now,
                 u_dut.u_pending.cq_pb_rel_kind, u_dut.u_pending.cq_pb_rel_stag, u_dut.u_pending.cq_pb_rel_ctxid,
                 u_dut.u_pending.rl_answer, u_dut.u_pending.rl_retry, u_dut.u_pending.rl_suppress);
      if (u_dut.u_pending.fq_pb_prq_err_valid)
        $display("[%0d] probe: record error STAG %h, suppress %h", cycle_now, u_dut.u_pending.fq_pb_prq_err_stag,
                 u_dut.u_pending.rl_suppress);
      if (u_dut.u_pending.sd_stall || u_dut.u_pending.sd_refuse)
        $display("[%0d] probe: decision entry %0d stall %b STAG %h", cycle_now, u_dut.u_pending.sd_entry,
                 u_dut.u_pending.sd_stall, u_dut.u_pending.sd_stag);
      if (u_dut.u_pending.sd_refuse)
        $display("[%0d] probe: refused with %0d places live, %0d issued, dropped places %h, room %b", cycle_now,
                 u_dut.u_faultq.q_live, u_dut.u_faultq.q_issued, u_dut.u_faultq.ent_kill_q,
                 u_dut.u_faultq.fq_pb_prq_room);
      if (u_dut.u_pending.cq_inv_valid) $display("[%0d] probe: INVAL applied", cycle_now);
      if (u_dut.u_pending.rg_prq_en != probe_en_q)
        $display("[%0d] probe: PRQ_CTRL.EN %b", cycle_now, u_dut.u_pending.rg_prq_en);
      if (u_dut.u_pending.rl_suppress != 0)
        $display("[%0d] probe: suppress %h, EN %b, error %b STAG %h", cycle_now, u_dut.u_pending.rl_suppress,
                 u_dut.u_pending.rg_prq_en, u_dut.u_pending.fq_pb_prq_err_valid, u_dut.u_pending.fq_pb_prq_err_stag);
      for (int e = 0; e < ALB_PEND_N; e++)
        if (probe_state_q[e] != u_dut.u_pending.u_entries.pb_state_q[e] && (probe_state_q[e] == 8 ||
            u_dut.u_pending.u_entries.pb_state_q[e] == 8 || probe_watch[e]))
          $display("[%0d] probe: entry %0d state %0d -> %0d", cycle_now, e, probe_state_q[e],
                   u_dut.u_pending.u_entries.pb_state_q[e]);
    end
    probe_en_q = u_dut.u_pending.rg_prq_en;
    for (int e = 0; e < ALB_PEND_N; e++) begin
      if (u_dut.u_pending.u_entries.pb_state_q[e] == 8) probe_watch[e] = 1;
      if (u_dut.u_pending.u_entries.pb_state_q[e] == 0) probe_watch[e] = 0;
      probe_state_q[e] = u_dut.u_pending.u_entries.pb_state_q[e];
    end
  end

  initial probe_trace = $test$plusargs("PROBE_TRACE");

  // Wait until a number of requests are outstanding and none is answered, or time out
  task automatic probe_wait_held(int unsigned n, int unsigned answered, string what, int unsigned cycles);
    wait_cycles(cycles);
    if (u_cli.total_outstanding != n || u_cli.total_answered != answered)
      tb_fail($sformatf("%s: %0d outstanding and %0d answered, expected %0d and %0d", what, u_cli.total_outstanding,
                        u_cli.total_answered, n, answered));
  endtask

  // Page-request records dropped by a ring disable give their places back at once
  task automatic t_prq_probe_drop_room();
    bit [31:0] status;
    int unsigned answered;
    prq_bring_up(6, PRQ_ACT_HOLD);

    // Hold the write address channel, so that the records of ten stalls stay queued
    $display("[%0d] ten stalls with the write address channel held", cycle_now);
    u_mem.aw_stall_pct = 100;
    for (int unsigned k = 0; k < 10; k++) send(k, k % 2 == 0 ? 0 : 3, prq_va(k % 2 == 0 ? 0 : 3, k), ALB_ACC_READ);
    probe_wait_held(10, 0, "stalls with the writes held", 1500);

    // Drop the queued records: every stalled request walks again and is answered with its fault record
    $display("[%0d] ring disabled and enabled again", cycle_now);
    prq_enable(0);
    prq_enable(1);
    answered = u_cli.total_answered;
    while (u_cli.total_answered - answered < 10 && cycle_now < 20000) @(posedge clk);
    if (u_cli.total_answered - answered != 10)
      tb_fail($sformatf("%0d answers after the disable, 10 expected", u_cli.total_answered - answered));
    wait_cycles(50);

    // At most the two writes loaded before the disable hold places, so the ten fault records are
    // queued and a new recoverable fault of a STALL context finds room
    $display("[%0d] new recoverable fault with the ten fault records queued", cycle_now);
    send(12, 0, prq_va(0, 20), ALB_ACC_READ);
    probe_wait_held(1, answered + 10, "stall after the disable", 600);
    apb_read(ALB_REG_FQ_STATUS, status);
    if (status[ALB_FQ_STATUS_OVF]) tb_fail($sformatf("FQ_STATUS %h: fault record dropped with free places", status));
    apb_read(ALB_REG_PRQ_STATUS, status);
    if (status[ALB_FQ_STATUS_OVF]) tb_fail($sformatf("PRQ_STATUS %h: stall refused with free places", status));

    // Let the writes go and close
    u_mem.aw_stall_pct = 0;
    prq_refuse_ok = 1;
    prq_ovf_strict = 0;
    fq_drop_ok = 1;
    prq_finish("prq_probe_drop_room");
  endtask

  initial begin : run_prq_probe_drop_room
    wait (test_go);
    if (test_name == "prq_probe_drop_room") begin
      test_found = 1'b1;
      t_prq_probe_drop_room();
      test_done = 1'b1;
    end
  end
