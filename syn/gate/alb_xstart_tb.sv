// Reset from an unknown state

`timescale 1ns / 1ps

module alb_xstart_tb;
`include "alb_params.vh"
`include "alb_fields.vh"

  localparam int ResetCycles = 4;
  localparam int IdleCycles = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Inputs held idle
  logic [ALB_NCLI-1:0] cl_req_valid = '0;
  logic [ALB_NCLI*ALB_CTXID_W-1:0] cl_req_ctxid = '0;
  logic [ALB_NCLI*ALB_VA_W-1:0] cl_req_va = '0;
  logic [ALB_NCLI*ALB_ACC_W-1:0] cl_req_acc = '0;
  logic [ALB_NCLI*ALB_TAG_W-1:0] cl_req_tag = '0;
  logic [ALB_NCLI-1:0] cl_rsp_credit = '0;
  logic [ALB_NCLI-1:0] cl_sd_ready = '0;
  logic [ALB_NCLI-1:0] cl_sd_ack = '0;
  logic m_axi_arready = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic [ALB_AXI_ID_W-1:0] m_axi_rid = '0;
  logic [ALB_AXI_DATA_W-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_awready = 1'b0;
  logic m_axi_wready = 1'b0;
  logic m_axi_bvalid = 1'b0;
  logic [ALB_AXI_ID_W-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic snp_ac_valid = 1'b0;
  logic [ALB_PA_W-1:0] snp_ac_addr = '0;
  logic snp_ac_kind = 1'b0;
  logic snp_cr_ready = 1'b0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [ALB_APB_ADDR_W-1:0] apb_paddr = '0;
  logic [ALB_APB_DATA_W-1:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;

  // Outputs
  logic [ALB_NCLI-1:0] cl_req_ready;
  logic [ALB_NCLI-1:0] cl_rsp_valid;
  logic [ALB_NCLI*ALB_TAG_W-1:0] cl_rsp_tag;
  logic [ALB_NCLI*ALB_FAULT_W-1:0] cl_rsp_fault;
  logic [ALB_NCLI*ALB_PPN_W-1:0] cl_rsp_ppn;
  logic [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_size;
  logic [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_span;
  logic [ALB_NCLI*ALB_PERM_W-1:0] cl_rsp_perm;
  logic [ALB_NCLI-1:0] cl_sd_valid;
  logic [ALB_NCLI*ALB_SCOPE_W-1:0] cl_sd_scope;
  logic [ALB_NCLI*ALB_CTXID_W-1:0] cl_sd_ctxid;
  logic [ALB_NCLI*ALB_ASID_W-1:0] cl_sd_asid;
  logic [ALB_NCLI*ALB_VMID_W-1:0] cl_sd_vmid;
  logic [ALB_NCLI*ALB_VA_W-1:0] cl_sd_va;
  logic m_axi_arvalid;
  logic [ALB_AXI_ID_W-1:0] m_axi_arid;
  logic [ALB_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;
  logic m_axi_awvalid;
  logic [ALB_AXI_ID_W-1:0] m_axi_awid;
  logic [ALB_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [5:0] m_axi_awatop;
  logic m_axi_wvalid;
  logic [ALB_AXI_DATA_W-1:0] m_axi_wdata;
  logic [ALB_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic snp_ac_ready;
  logic snp_cr_valid;
  logic apb_pready;
  logic [ALB_APB_DATA_W-1:0] apb_prdata;
  logic apb_pslverr;
  logic irq_cmd;
  logic irq_fault;
  logic irq_error;
  logic irq_prq;

  alb_top u_dut (.*);

  always #0.5 clk = ~clk;

  // Gather the handshake and interrupt outputs
  wire [ALB_NCLI*3+12-1:0] control = {
    cl_req_ready,
    cl_rsp_valid,
    cl_sd_valid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    snp_ac_ready,
    snp_cr_valid,
    apb_pready,
    irq_cmd,
    irq_fault,
    irq_error,
    irq_prq
  };
  int errors = 0;

  task automatic check_known(input string when);
    if ($isunknown(control)) begin
      errors++;
      $error("xstart: control output unknown %s: %b", when, control);
    end
  endtask

  // Hold reset, release it, and watch the idle block
  initial begin
    $display("xstart: reset held for %0d cycles from an unknown state", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    #0.25;
    check_known("in reset");
    rst_n = 1'b1;
    $display("xstart: reset released, watching %0d idle cycles", IdleCycles);
    repeat (IdleCycles) begin
      @(posedge clk);
      #0.25;
      check_known("after reset");
    end
    if (errors == 0) $display("xstart: PASSED, every control output known");
    else $display("xstart: FAILED, %0d cycles with an unknown control output", errors);
    $finish;
  end

endmodule
