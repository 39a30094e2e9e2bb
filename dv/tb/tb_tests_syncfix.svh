// SYNC completion with the command interrupt held

  // Wait until the monitor has taken a number of completion writes
  task automatic sf_wait_writes(int unsigned count, string what, int unsigned limit = 20000);
    longint unsigned start;
    start = cycle_now;
    while (mon_sync_w_count < count && cycle_now - start < limit) @(posedge clk);
    if (mon_sync_w_count < count)
      tb_fail($sformatf("%s: %0d completion writes in %0d cycles, expected %0d", what, mon_sync_w_count, limit,
                        count));
  endtask

  // SYNCs with WR and IRQ complete while IRQ_STATUS.CMD is still set from an earlier SYNC, so
  // they raise no new edge. A SYNC with WR follows each of them before the status is cleared, and
  // its write must be matched to it and not to the earlier SYNC.
  task automatic t_sync_irq_held();
    longint unsigned start;
    int unsigned rounds;
    int unsigned writes;
    bit [31:0] irq;
    longint unsigned last_addr;
    bit [63:0] last_word;
    cmd_bring_up(knob("LAT", 30), 5);
    rounds = knob("ROUNDS", 6);
    writes = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      // Set IRQ_STATUS.CMD with a SYNC that has only IRQ
      cmd_sync(0, 1);
      cmd_publish();
      start = cycle_now;
      while (!irq_cmd && cycle_now - start < 5000) @(posedge clk);
      if (!irq_cmd) begin
        tb_fail($sformatf("round %0d: irq_cmd did not rise for the SYNC with IRQ", r));
        return;
      end

      // Complete SYNCs with WR and IRQ, each followed by one with WR, while the status stays set
      for (int unsigned k = 0; k <= r % 3; k++) begin
        if (brand(2)) cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
        cmd_sync(1, 1);
        cmd_sync(1, brand(2));
      end
      writes += 2 * (r % 3 + 1);
      cmd_publish();
      sf_wait_writes(writes, $sformatf("round %0d", r));
      apb_read(ALB_REG_IRQ_STATUS, irq);
      if (!irq[ALB_IRQ_CMD] || irq_cmd !== 1'b1)
        tb_fail($sformatf("round %0d: IRQ_STATUS %h irq_cmd %b, expected CMD still set", r, irq, irq_cmd));
      cmd_wait($sformatf("round %0d", r));
      $display("[%0d] sync_irq_held: round %0d done, %0d completion writes", cycle_now, r, mon_sync_w_count);
    end

    // Check the last completion word
    last_addr = CMD_DONE_BASE + 4 * ((done_word_next - 1) % 4096);
    last_word = mem_read(last_addr & ~64'h7) >> (32 * last_addr[2]);
    if (last_word[31:0] != (32'hD000_0000 | 32'(done_word_next)))
      tb_fail($sformatf("completion word at %h reads %h, expected %h", last_addr, last_word[31:0],
                        32'hD000_0000 | 32'(done_word_next)));
    wait_idle("sync_irq_held");
  endtask

  initial begin : run_sync_irq_held
    wait (test_go);
    if (test_name == "sync_irq_held") begin
      test_found = 1'b1;
      t_sync_irq_held();
      test_done = 1'b1;
    end
  end
