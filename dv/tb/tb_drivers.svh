// Drivers and common steps, included in module tb

  // Memory knobs, each open to a plusarg
  function automatic void mem_setup(int lat, int reorder, int interleave, int stall_pct);
    u_mem.latency = knob("LAT", lat);
    u_mem.write_latency = knob("WLAT", lat);
    u_mem.reorder = knob("REORDER", reorder) != 0;
    u_mem.interleave = knob("INTERLEAVE", interleave) != 0;
    u_mem.ar_stall_pct = knob("BP", stall_pct);
    u_mem.aw_stall_pct = knob("BP", stall_pct);
    u_mem.w_stall_pct = knob("BP", stall_pct);
    u_mem.r_gap_pct = knob("RGAP", 0);
    u_mem.amo_trace = knob("AMOTRACE", 0) != 0;
  endfunction

  // Client knobs for every client
  function automatic void client_setup(int gap_max, int slots, int drain_pct, int release_pct);
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", gap_max);
      u_cli.slots[i] = knob("SLOTS", slots);
      u_cli.drain_pct[i] = knob("DRAIN", drain_pct);
      u_cli.release_pct[i] = knob("RELEASE", release_pct);
      u_cli.hold[i] = 0;
    end
  endfunction

  // Reset, asserted between edges and released at an edge
  task automatic reset_block(int cycles);
    #2;
    rst_n = 1'b0;
    alb_model_dut_reset(cycle_now);
    for (int i = 0; i < ALB_NCLI; i++) u_cli.limit[i] = ALB_CCFG_LIMIT_RESET;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // APB write, reported to the model at the edge that completes it
  task automatic apb_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b1;
    apb_paddr <= addr;
    apb_pwdata <= data;
    apb_pstrb <= 4'hF;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (apb_pready !== 1'b1) begin
      tb_fail($sformatf("APB: PREADY low in the access phase of a write to %h", addr));
      @(posedge clk);
    end
    alb_model_reg_write(32'(addr), data, cycle_now);
    if (apb_pslverr !== expect_error)
      tb_fail($sformatf("APB: PSLVERR %b on write to %h", apb_pslverr, addr));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= addr;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (apb_pready !== 1'b1) begin
      tb_fail($sformatf("APB: PREADY low in the access phase of a read of %h", addr));
      @(posedge clk);
    end
    data = apb_prdata;
    if (apb_pslverr !== expect_error)
      tb_fail($sformatf("APB: PSLVERR %b on read of %h", apb_pslverr, addr));
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // Context table and enable
  task automatic configure(int unsigned ctx_num, bit enable);
    bit [31:0] id;
    apb_read(ALB_REG_ID, id);
    if (id != ALB_ID_VALUE) tb_fail($sformatf("ID register reads %h", id));
    apb_write(ALB_REG_CTX_BASE_LO, 32'(CTX_TABLE_BASE) & ALB_BASE_LO_MASK);
    apb_write(ALB_REG_CTX_BASE_HI, 32'(CTX_TABLE_BASE >> 32) & ALB_BASE_HI_MASK);
    apb_write(ALB_REG_CTX_NUM, ctx_num);
    if (enable) apb_write(ALB_REG_CTRL, 32'h1);
  endtask

  task automatic client_cfg(int unsigned client, int unsigned limit, int unsigned weight);
    apb_write(12'(ALB_REG_CLIENT_CFG0 + 4 * client), 32'((weight << 8) | limit));
    u_cli.limit[client] = limit;
  endtask

  // Queue a request
  function automatic void send(int unsigned client, int unsigned ctxid, longint unsigned va,
                               int unsigned acc);
    req_t r;
    r = '{default: 0};
    r.ctxid = 16'(ctxid);
    r.va = va;
    r.acc = 2'(acc);
    u_cli.push(client, r);
  endfunction

  // Queue a request with the result the test expects
  function automatic void send_expect(int unsigned client, int unsigned ctxid, longint unsigned va,
                                      int unsigned acc, int unsigned fault, longint unsigned ppn,
                                      bit no_model = 0);
    req_t r;
    r = '{default: 0};
    r.ctxid = 16'(ctxid);
    r.va = va;
    r.acc = 2'(acc);
    r.check_fault = 1;
    r.exp_fault = 4'(fault);
    r.check_ppn = fault == 0;
    r.exp_ppn = 44'(ppn);
    r.no_model = no_model;
    u_cli.push(client, r);
  endfunction

  // Wait until every queued request is answered
  task automatic wait_idle(string what);
    @(posedge clk);
    while (u_cli.total_outstanding != 0 || u_cli.pending_requests() != 0) @(posedge clk);
    $display("[%0d] %s: done, %0d responses so far, %0d errors", cycle_now, what, u_cli.total_answered,
             errors);
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Queue a request whose walk reads a line with an injected read error
  function automatic void send_err(int unsigned client, int unsigned ctxid, longint unsigned va,
                                   int unsigned acc, longint unsigned line_addr, bit context_line,
                                   longint unsigned ppn);
    req_t r;
    r = '{default: 0};
    r.ctxid = 16'(ctxid);
    r.va = va;
    r.acc = 2'(acc);
    r.err_check = 1;
    r.err_ctx = context_line;
    r.err_line = line_addr >> 6;
    r.check_ppn = 1;
    r.exp_ppn = 44'(ppn);
    u_cli.push(client, r);
  endfunction
