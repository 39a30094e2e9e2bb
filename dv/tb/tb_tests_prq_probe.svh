// Page-request queue: directed cases where operations meet on one entry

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
