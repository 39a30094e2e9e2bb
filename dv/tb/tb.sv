// Alberta-PTW top-level testbench

`timescale 1ns / 1ps

module tb;
  import alb_params_pkg::*;
  import alb_fields_pkg::*;
  import tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle;

  // Client ports
  logic [ALB_NCLI-1:0] cl_req_valid;
  logic [ALB_NCLI-1:0] cl_req_ready;
  logic [ALB_NCLI*ALB_CTXID_W-1:0] cl_req_ctxid;
  logic [ALB_NCLI*ALB_VA_W-1:0] cl_req_va;
  logic [ALB_NCLI*ALB_ACC_W-1:0] cl_req_acc;
  logic [ALB_NCLI*ALB_TAG_W-1:0] cl_req_tag;
  logic [ALB_NCLI-1:0] cl_rsp_valid;
  logic [ALB_NCLI*ALB_TAG_W-1:0] cl_rsp_tag;
  logic [ALB_NCLI*ALB_FAULT_W-1:0] cl_rsp_fault;
  logic [ALB_NCLI*ALB_PPN_W-1:0] cl_rsp_ppn;
  logic [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_size;
  logic [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_span;
  logic [ALB_NCLI*ALB_PERM_W-1:0] cl_rsp_perm;
  logic [ALB_NCLI-1:0] cl_rsp_credit;
  logic [ALB_NCLI-1:0] cl_sd_valid;
  logic [ALB_NCLI-1:0] cl_sd_ready;
  logic [ALB_NCLI*ALB_SCOPE_W-1:0] cl_sd_scope;
  logic [ALB_NCLI*ALB_CTXID_W-1:0] cl_sd_ctxid;
  logic [ALB_NCLI*ALB_ASID_W-1:0] cl_sd_asid;
  logic [ALB_NCLI*ALB_VMID_W-1:0] cl_sd_vmid;
  logic [ALB_NCLI*ALB_VA_W-1:0] cl_sd_va;
  logic [ALB_NCLI-1:0] cl_sd_ack;

  // AXI master
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ALB_AXI_ID_W-1:0] m_axi_arid;
  logic [ALB_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [ALB_AXI_ID_W-1:0] m_axi_rid;
  logic [ALB_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [ALB_AXI_ID_W-1:0] m_axi_awid;
  logic [ALB_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [5:0] m_axi_awatop;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [ALB_AXI_DATA_W-1:0] m_axi_wdata;
  logic [ALB_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ALB_AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  // Snoop port
  logic snp_ac_valid;
  logic snp_ac_ready;
  logic [ALB_PA_W-1:0] snp_ac_addr;
  logic snp_ac_kind;
  logic snp_cr_valid;
  logic snp_cr_ready;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [ALB_APB_ADDR_W-1:0] apb_paddr;
  logic [ALB_APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [ALB_APB_DATA_W-1:0] apb_prdata;
  logic apb_pslverr;

  logic irq_cmd;
  logic irq_fault;
  logic irq_error;
  logic irq_prq;

  alb_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cl_req_valid(cl_req_valid),
      .cl_req_ready(cl_req_ready),
      .cl_req_ctxid(cl_req_ctxid),
      .cl_req_va(cl_req_va),
      .cl_req_acc(cl_req_acc),
      .cl_req_tag(cl_req_tag),
      .cl_rsp_valid(cl_rsp_valid),
      .cl_rsp_tag(cl_rsp_tag),
      .cl_rsp_fault(cl_rsp_fault),
      .cl_rsp_ppn(cl_rsp_ppn),
      .cl_rsp_size(cl_rsp_size),
      .cl_rsp_span(cl_rsp_span),
      .cl_rsp_perm(cl_rsp_perm),
      .cl_rsp_credit(cl_rsp_credit),
      .cl_sd_valid(cl_sd_valid),
      .cl_sd_ready(cl_sd_ready),
      .cl_sd_scope(cl_sd_scope),
      .cl_sd_ctxid(cl_sd_ctxid),
      .cl_sd_asid(cl_sd_asid),
      .cl_sd_vmid(cl_sd_vmid),
      .cl_sd_va(cl_sd_va),
      .cl_sd_ack(cl_sd_ack),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awatop(m_axi_awatop),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .snp_ac_valid(snp_ac_valid),
      .snp_ac_ready(snp_ac_ready),
      .snp_ac_addr(snp_ac_addr),
      .snp_ac_kind(snp_ac_kind),
      .snp_cr_valid(snp_cr_valid),
      .snp_cr_ready(snp_cr_ready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq_cmd(irq_cmd),
      .irq_fault(irq_fault),
      .irq_error(irq_error),
      .irq_prq(irq_prq)
  );

  tb_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awatop(m_axi_awatop),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp)
  );

  tb_clients u_cli (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(cl_req_valid),
      .req_ready(cl_req_ready),
      .req_ctxid(cl_req_ctxid),
      .req_va(cl_req_va),
      .req_acc(cl_req_acc),
      .req_tag(cl_req_tag),
      .rsp_valid(cl_rsp_valid),
      .rsp_tag(cl_rsp_tag),
      .rsp_fault(cl_rsp_fault),
      .rsp_ppn(cl_rsp_ppn),
      .rsp_size(cl_rsp_size),
      .rsp_span(cl_rsp_span),
      .rsp_perm(cl_rsp_perm),
      .rsp_credit(cl_rsp_credit),
      .sd_valid(cl_sd_valid),
      .sd_ready(cl_sd_ready),
      .sd_scope(cl_sd_scope),
      .sd_ctxid(cl_sd_ctxid),
      .sd_asid(cl_sd_asid),
      .sd_vmid(cl_sd_vmid),
      .sd_va(cl_sd_va),
      .sd_ack(cl_sd_ack)
  );

  tb_snoop_agent u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .ac_valid(snp_ac_valid),
      .ac_ready(snp_ac_ready),
      .ac_addr(snp_ac_addr),
      .ac_kind(snp_ac_kind),
      .cr_valid(snp_cr_valid),
      .cr_ready(snp_cr_ready),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arburst(m_axi_arburst),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rlast(m_axi_rlast)
  );

  // Requests outstanding in the block, for the model's A/D update rule
  int unsigned amo_violations_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < ALB_NCLI; i++) begin
        if (cl_rsp_valid[i]) alb_model_request_done(i, cl_rsp_tag[i*ALB_TAG_W+:ALB_TAG_W]);
        if (cl_req_valid[i] && cl_req_ready[i])
          alb_model_request(i, cl_req_tag[i*ALB_TAG_W+:ALB_TAG_W], cl_req_ctxid[i*ALB_CTXID_W+:ALB_CTXID_W],
                            cl_req_va[i*ALB_VA_W+:ALB_VA_W], cl_req_acc[i*ALB_ACC_W+:ALB_ACC_W], cycle_now);
      end
    end
  end

  // Report each broken A/D update rule as the memory makes the update
  always @(negedge clk) begin
    if (alb_model_amo_violations() != amo_violations_seen) begin
      amo_violations_seen = alb_model_amo_violations();
      tb_fail_kind("A/D update rule", $sformatf("model: %s", alb_model_amo_error()));
    end
  end

  // Clock and cycle count
  always #5 clk = ~clk;

  // Advance the count between edges so that every block sees one value at an edge
  always @(negedge clk) begin
    cycle_now = cycle_now + 1;
    cycle = cycle_now;
  end

  // Power-on reset, asserted as an edge so that the block sees it at once
  initial #1 rst_n = 1'b0;

  // Idle inputs
  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  end

  // Outputs quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)
        tb_fail_kind("AXI valid not low in reset", "AXI valid not low in reset");
      if (m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0) tb_fail_kind("AXI ready not low in reset", "AXI ready not low in reset");
      if (snp_ac_ready !== 1'b0 || snp_cr_valid !== 1'b0) tb_fail_kind("snoop outputs not low in reset", "snoop outputs not low in reset");
      if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0) tb_fail_kind("APB outputs not low in reset", "APB outputs not low in reset");
      if (irq_cmd !== 1'b0 || irq_fault !== 1'b0 || irq_error !== 1'b0 || irq_prq !== 1'b0)
        tb_fail_kind("interrupts not low in reset", "interrupts not low in reset");
    end else if ($isunknown(irq_prq)) begin
      tb_fail_kind("page-request interrupt unknown", "page-request interrupt unknown");
    end
  end

  // Ready outputs still low at the first edge after reset, which completes no transfer
  logic rst_q = 1'b0;
  longint unsigned release_cycle;
  longint unsigned first_accept_after_release;

  always @(posedge clk) begin
    if (rst_n && rst_q && first_accept_after_release == 0 && (cl_req_valid & cl_req_ready) != 0)
      first_accept_after_release = cycle_now;
    if (rst_n && !rst_q) begin
      release_cycle = cycle_now;
      first_accept_after_release = 0;
      if (cl_req_ready !== '0)
        tb_fail($sformatf("cl_req_ready %h at the first edge after reset, expected low", cl_req_ready));
      if (apb_pready !== 1'b0) tb_fail("apb_pready high at the first edge after reset");
      if (snp_ac_ready !== 1'b0) tb_fail("snp_ac_ready high at the first edge after reset");
    end
    rst_q <= rst_n;
  end

  // Handshake rules at the block's outputs
  property p_stable(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_stable :
  assert property (p_stable(m_axi_arvalid, m_axi_arready, 256'({m_axi_arid, m_axi_araddr, m_axi_arlen})))
  else tb_fail("assertion: AR not held until ready");
  a_aw_stable :
  assert property (p_stable(m_axi_awvalid, m_axi_awready, 256'({m_axi_awid, m_axi_awaddr, m_axi_awatop})))
  else tb_fail("assertion: AW not held until ready");
  a_w_stable :
  assert property (p_stable(m_axi_wvalid, m_axi_wready, 256'({m_axi_wdata, m_axi_wstrb, m_axi_wlast})))
  else tb_fail("assertion: W not held until ready");

  // Test control
  string test_name;
  longint unsigned seed;
  longint unsigned watchdog_cycles;
  bit watchdog_hold;
  longint unsigned max_cycles;
  int unsigned expect_errors;

  function automatic int knob(string name, int dflt);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return dflt;
  endfunction

  function automatic string knob_s(string name, string dflt);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return dflt;
  endfunction

  // Finish with a verdict
  task automatic finish_test();
    int unsigned total;
    report_kinds();

    // Count the failed assertions of the bound checkers with the testbench's own errors
    errors += alb_chk_pkg::failures();
    if (alb_chk_pkg::failures() != 0)
      $display("[%0d] %0d assertion failures in the bound checkers", cycle_now, alb_chk_pkg::failures());
    total = 0;
    for (int i = 0; i < ALB_NCLI; i++) total += u_cli.answered[i];
    $display("[%0d] %s: %0d responses checked, %0d reads, %0d AtomicCompares (%0d mismatched), %0d writes",
             cycle_now, test_name, u_cli.total_answered, u_mem.reads_seen, u_mem.amos_seen,
             u_mem.amo_mismatches, u_mem.writes_seen);
    if (errors == 0) begin
      $display("TEST PASSED: %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("TEST FAILED: %s seed %0d, %0d errors", test_name, seed, errors);
      $fatal(1, "%s failed", test_name);
    end
  endtask

  // Watchdog and error limit
  always @(posedge clk) begin
    if (errors >= error_limit && !fatal_seen) begin
      fatal_seen = 1;
      $display("[%0d] too many errors, stopping", cycle_now);
      finish_test();
    end
    if (rst_n && !watchdog_hold && (u_cli.total_outstanding != 0 || u_cli.pending_requests() != 0) &&
        cycle_now - u_cli.last_progress > watchdog_cycles && !fatal_seen) begin
      fatal_seen = 1;
      tb_fail($sformatf("watchdog: no request accepted or answered for %0d cycles, %0d outstanding, %0d waiting",
                        watchdog_cycles, u_cli.total_outstanding, u_cli.pending_requests()));
      dump_outstanding();
      finish_test();
    end
    if (cycle_now > max_cycles && !fatal_seen) begin
      fatal_seen = 1;
      tb_fail($sformatf("cycle limit %0d reached", max_cycles));
      finish_test();
    end
  end

  function automatic void dump_outstanding();
    int shown;
    shown = 0;
    for (int i = 0; i < ALB_NCLI; i++)
      for (int t = 0; t < 256; t++)
        if (u_cli.out_valid[i][t] && shown < 16) begin
          $display("  outstanding: client %0d tag %0d ctx %0d va %h acc %0d accepted %0d", i, t,
                   u_cli.out_req[i][t].ctxid, u_cli.out_req[i][t].va, u_cli.out_req[i][t].acc,
                   u_cli.out_cycle[i][t]);
          shown++;
        end
    for (int i = 0; i < ALB_NCLI; i++)
      if (u_cli.queue[i].size() != 0 || cl_req_valid[i])
        $display("  client %0d: valid %0d ready %0d, %0d queued, %0d credits held by the block", i,
                 cl_req_valid[i], cl_req_ready[i], u_cli.queue[i].size(), u_cli.credits_held[i]);
  endfunction

  bit test_go = 1'b0;
  bit test_found = 1'b0;
  bit test_done = 1'b0;

  // Start the named test and wait for its end
  task automatic start_test();
    test_go = 1'b1;
    @(posedge clk);
    if (!test_found) tb_fail($sformatf("unknown test %s", test_name));
    else wait (test_done);
  endtask

`include "tb_drivers.svh"
`include "tb_tests_coherence.svh"
`include "tb_tests_nested.svh"
`include "tb_tests_commands.svh"
`include "tb_tests_hashed.svh"
`include "tb_tests.svh"
`include "tb_tests_xcheck.svh"
`include "tb_tests_replay.svh"
`include "tb_tests_snoop_pairs.svh"
`include "tb_tests_amo_races.svh"
`include "tb_tests_replay_races.svh"
`include "tb_tests_stale_sender.svh"
`include "tb_tests_amo.svh"
`include "tb_tests_kills.svh"
`include "tb_tests_stress.svh"
`include "tb_tests_joinfault.svh"
`include "tb_tests_amoerr.svh"
`include "tb_tests_syncfix.svh"
`include "tb_tests_prq.svh"
`include "tb_tests_prq_probe.svh"
`include "tb_tests_fq_drop.svh"
`include "tb_tests_beat.svh"
`include "tb_tests_cycle0.svh"
`include "tb_tests_progress.svh"
`include "tb_tests_progress_soak.svh"
`include "tb_tests_progress_pending.svh"
`include "tb_tests_progress_amo.svh"
`include "tb_tests_amo_close.svh"
`include "tb_tests_apb.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    seed = 64'(knob("SEED", 1));
    watchdog_cycles = 64'(knob("WDOG", 20000));
    max_cycles = 64'(knob("MAXCYC", 5000000));
    error_limit = knob("ERRLIMIT", 20);
    $display("test %s seed %0d", test_name, seed);
    builder_reset(seed);
    u_mem.seed = seed;
    u_cli.seed = seed;
    alb_model_reset();
    mem_setup(100, 1, 0, 0);
    start_test();
    finish_test();
  end

endmodule
