// Alberta-PTW top level

module alb_top (
    clk,
    rst_n,
    cl_req_valid,
    cl_req_ready,
    cl_req_ctxid,
    cl_req_va,
    cl_req_acc,
    cl_req_tag,
    cl_rsp_valid,
    cl_rsp_tag,
    cl_rsp_fault,
    cl_rsp_ppn,
    cl_rsp_size,
    cl_rsp_span,
    cl_rsp_perm,
    cl_rsp_credit,
    cl_sd_valid,
    cl_sd_ready,
    cl_sd_scope,
    cl_sd_ctxid,
    cl_sd_asid,
    cl_sd_vmid,
    cl_sd_va,
    cl_sd_ack,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awatop,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    snp_ac_valid,
    snp_ac_ready,
    snp_ac_addr,
    snp_ac_kind,
    snp_cr_valid,
    snp_cr_ready,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq_cmd,
    irq_fault,
    irq_error,
    irq_prq
);

  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"

  input wire clk;
  input wire rst_n;

  // Client request ports
  input wire [ALB_NCLI-1:0] cl_req_valid;
  output wire [ALB_NCLI-1:0] cl_req_ready;
  input wire [ALB_NCLI*ALB_CTXID_W-1:0] cl_req_ctxid;
  input wire [ALB_NCLI*ALB_VA_W-1:0] cl_req_va;
  input wire [ALB_NCLI*ALB_ACC_W-1:0] cl_req_acc;
  input wire [ALB_NCLI*ALB_TAG_W-1:0] cl_req_tag;

  // Client response ports
  output wire [ALB_NCLI-1:0] cl_rsp_valid;
  output wire [ALB_NCLI*ALB_TAG_W-1:0] cl_rsp_tag;
  output wire [ALB_NCLI*ALB_FAULT_W-1:0] cl_rsp_fault;
  output wire [ALB_NCLI*ALB_PPN_W-1:0] cl_rsp_ppn;
  output wire [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_size;
  output wire [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_span;
  output wire [ALB_NCLI*ALB_PERM_W-1:0] cl_rsp_perm;
  input wire [ALB_NCLI-1:0] cl_rsp_credit;

  // Client shootdown ports
  output wire [ALB_NCLI-1:0] cl_sd_valid;
  input wire [ALB_NCLI-1:0] cl_sd_ready;
  output wire [ALB_NCLI*ALB_SCOPE_W-1:0] cl_sd_scope;
  output wire [ALB_NCLI*ALB_CTXID_W-1:0] cl_sd_ctxid;
  output wire [ALB_NCLI*ALB_ASID_W-1:0] cl_sd_asid;
  output wire [ALB_NCLI*ALB_VMID_W-1:0] cl_sd_vmid;
  output wire [ALB_NCLI*ALB_VA_W-1:0] cl_sd_va;
  input wire [ALB_NCLI-1:0] cl_sd_ack;

  // AXI read address
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [ALB_AXI_ID_W-1:0] m_axi_arid;
  output wire [ALB_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;

  // AXI read data
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [ALB_AXI_ID_W-1:0] m_axi_rid;
  input wire [ALB_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;

  // AXI write address
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [ALB_AXI_ID_W-1:0] m_axi_awid;
  output wire [ALB_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [5:0] m_axi_awatop;

  // AXI write data
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [ALB_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [ALB_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;

  // AXI write response
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [ALB_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  // Snoop address and response
  input wire snp_ac_valid;
  output wire snp_ac_ready;
  input wire [ALB_PA_W-1:0] snp_ac_addr;
  input wire snp_ac_kind;
  output wire snp_cr_valid;
  input wire snp_cr_ready;

  // APB4 register port
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [ALB_APB_ADDR_W-1:0] apb_paddr;
  input wire [ALB_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire apb_pready;
  output wire [ALB_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // Interrupts
  output wire irq_cmd;
  output wire irq_fault;
  output wire irq_error;
  output wire irq_prq;

  // Unit interconnect
  wire [ALB_BEAT_IDX_W-1:0] ax_cc_r_beat;
  wire [ALB_AXI_DATA_W-1:0] ax_cc_r_data;
  wire ax_cc_r_err;
  wire ax_cc_r_last;
  wire [ALB_RD_TAG_W-1:0] ax_cc_r_tag;
  wire ax_cc_r_valid;
  wire ax_cc_rd_ready;
  wire we_cq_amo_new;
  wire [ALB_WALK_W-1:0] we_cq_amo_new_walk;
  wire sn_ax_ac_inv;
  wire [ALB_BEAT_IDX_W-1:0] ax_cq_r_beat;
  wire [ALB_AXI_DATA_W-1:0] ax_cq_r_data;
  wire ax_cq_r_err;
  wire ax_cq_r_last;
  wire [ALB_RD_TAG_W-1:0] ax_cq_r_tag;
  wire ax_cq_r_valid;
  wire ax_cq_rd_ready;
  wire ax_cq_wr_done;
  wire ax_cq_wr_err;
  wire ax_cq_wr_ready;
  wire ax_fq_wr_done;
  wire ax_fq_wr_err;
  wire ax_fq_wr_ready;
  wire [ALB_LINE_W-1:0] ax_lb_inv_line;
  wire ax_lb_inv_valid;
  wire [ALB_AXI_DATA_W-1:0] ax_lb_r_data;
  wire ax_lb_rd_ready;
  wire [ALB_RD_TAG_W-1:0] ax_lb_rd_id;
  // The line buffer places its beats from its own copy of the ID table, so the memory master's
  // routing of them is read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_BEAT_IDX_W-1:0] ax_lb_r_beat;
  wire ax_lb_r_err;
  wire ax_lb_r_last;
  wire [ALB_RD_TAG_W-1:0] ax_lb_r_tag;
  wire ax_lb_r_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ax_we_amo_done;
  wire ax_we_amo_done_err;
  wire ax_we_amo_done_ok;
  wire [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  wire ax_we_amo_ready;
  wire [ALB_PA_W-1:0] cc_ax_rd_addr;
  wire [ALB_RD_TAG_W-1:0] cc_ax_rd_tag;
  wire cc_ax_rd_valid;
  wire [ALB_CTXB_W-1:0] cc_pb_fill_ctx;
  wire [ALB_CTXID_W-1:0] cc_pb_fill_ctxid;
  wire cc_pb_fill_fault;
  wire cc_pb_fill_retry;
  wire cc_pb_fill_valid;
  wire cc_pb_lk_ready;
  wire [ALB_CTXB_W-1:0] cc_pb_lk_rsp_ctx;
  wire [ALB_PEND_W-1:0] cc_pb_lk_rsp_entry;
  wire [ALB_CC_ST_W-1:0] cc_pb_lk_rsp_status;
  wire cc_pb_lk_rsp_valid;
  wire [ALB_ACC_W-1:0] in_pb_acc;
  wire [ALB_CLI_W-1:0] in_pb_client;
  wire [ALB_CTXID_W-1:0] in_pb_ctxid;
  wire [ALB_TAG_W-1:0] in_pb_tag;
  wire [ALB_VA_W-1:0] in_pb_va;
  wire in_pb_valid;
  wire [ALB_PA_W-1:0] lb_ax_rd_addr;
  wire [ALB_RD_TAG_W-1:0] lb_ax_rd_tag;
  wire lb_ax_rd_valid;
  wire [ALB_AXI_DATA_W-1:0] lb_we_beat_data;
  wire lb_we_beat_err;
  wire [ALB_WALK_N-1:0] lb_we_take_s0;
  wire lb_we_beat_valid;
  wire [ALB_WALK_N-1:0] lb_we_beat_walks;
  wire lb_we_retry_wake;
  wire lb_we_line_valid;
  wire [ALB_WALK_W-1:0] lb_we_line_walk;
  wire [ALB_LINE_BITS-1:0] lb_we_rsp_line;
  wire [ALB_PTE_W-1:0] lb_we_rsp_data;
  wire [ALB_LB_ST_W-1:0] lb_we_rsp_status;
  wire lb_we_rsp_valid;
  wire [ALB_WALK_W-1:0] lb_we_rsp_walk;
  wire [ALB_CTXID_W-1:0] pb_cc_lk_ctxid;
  wire [ALB_PEND_W-1:0] pb_cc_lk_entry;
  wire pb_cc_lk_valid;
  wire pb_in_full;
  wire [ALB_NCLI-1:0] pb_in_rsp_sent;
  wire pb_rg_busy;
  wire [ALB_ACC_W-1:0] pb_we_join_acc;
  wire pb_we_join_valid;
  wire [ALB_WALK_W-1:0] pb_we_join_walk;
  wire [ALB_ACC_W-1:0] pb_we_start_acc;
  wire pb_we_start_alone;
  wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  wire [ALB_VA_W-1:0] pb_we_start_va;
  wire pb_we_start_valid;
  wire [ALB_WALK_W-1:0] pb_we_start_walk;
  wire [ALB_PA_W-1:0] rg_cc_base;
  wire [ALB_CTX_NUM_W-1:0] rg_cc_num;
  wire [ALB_PA_W-1:0] rg_cq_base;
  wire [ALB_NCLI-1:0] rg_cq_client_en;
  wire rg_cq_en;
  wire rg_cq_err;
  wire [ALB_RING_LOG2_W-1:0] rg_cq_log2;
  wire rg_cq_ring_clr;
  wire [ALB_RING_IDX_W-1:0] rg_cq_tail;
  wire [ALB_PA_W-1:0] rg_fq_base;
  wire rg_fq_en;
  wire [ALB_RING_IDX_W-1:0] rg_fq_head;
  wire [ALB_RING_LOG2_W-1:0] rg_fq_log2;
  wire rg_fq_ring_clr;
  wire [ALB_NCLI*ALB_CRED_W-1:0] rg_in_limit;
  wire [ALB_NCLI*ALB_WEIGHT_W-1:0] rg_in_weight;
  wire rg_pb_en;
  wire wc_busy;
  wire wc_we_fill_done;
  wire [ALB_WC_W-1:0] wc_we_fill_index;
  wire wc_we_fill_ok;
  wire [ALB_WALK_W-1:0] wc_we_fill_walk;
  wire wc_we_lk_gt;
  wire wc_we_lk_hit;
  wire [ALB_WC_W-1:0] wc_we_lk_index;
  wire [ALB_LEVEL_W-1:0] wc_we_lk_level;
  wire [ALB_PERM_W-1:0] wc_we_lk_perm;
  wire [ALB_PPN_W-1:0] wc_we_lk_ppn;
  wire [ALB_SIZE_W-1:0] wc_we_lk_size;
  wire wc_we_lk_valid;
  wire [ALB_WALK_W-1:0] wc_we_lk_walk;
  wire [ALB_WALK_N-1:0] wc_we_replay;
  wire [ALB_PA_W-1:0] we_ax_amo_addr;
  wire [ALB_PTE_W-1:0] we_ax_amo_cmp;
  wire [ALB_PTE_W-1:0] we_ax_amo_swap;
  wire we_ax_amo_valid;
  wire [ALB_WALK_W-1:0] we_ax_amo_walk;
  wire [ALB_PA_W-1:0] we_lb_req_addr;
  wire we_lb_req_bucket;
  wire we_lb_req_keep;
  wire we_lb_req_valid;
  wire [ALB_WALK_W-1:0] we_lb_req_walk;
  wire [ALB_WALK_N-1:0] we_lb_leave;
  wire [ALB_WALK_N-1:0] lb_we_wait_poison;
  wire [ALB_WALK_N-1:0] we_pb_free;
  wire pb_we_starve;
  wire we_pb_join_ok;
  wire [ALB_WALK_N-1:0] we_pb_open;
  wire [ALB_FAULT_W-1:0] we_pb_res_fault;
  wire [ALB_GPA_W-1:0] we_pb_res_gpa;
  wire we_pb_res_kind;
  wire [ALB_LEVEL_W-1:0] we_pb_res_level;
  wire [ALB_PERM_W-1:0] we_pb_res_perm;
  wire [ALB_PERM_W-1:0] we_pb_res_perm2;
  wire [ALB_PPN_W-1:0] we_pb_res_ppn;
  wire [ALB_SIZE_W-1:0] we_pb_res_size;
  wire [ALB_SIZE_W-1:0] we_pb_res_span;
  wire we_pb_res_valid;
  wire [ALB_WALK_W-1:0] we_pb_res_walk;
  wire [ALB_VA_W-1:0] we_wc_fill_addr;
  wire [ALB_ASID_W-1:0] we_wc_fill_asid;
  wire [ALB_WC_W-1:0] we_wc_fill_gt;
  wire we_wc_fill_gt_v;
  wire [ALB_LEVEL_W-1:0] we_wc_fill_level;
  wire [ALB_LINE_W-1:0] we_wc_fill_line;
  wire [ALB_S1MODE_W-1:0] we_wc_fill_mode;
  wire [ALB_WC_W-1:0] we_wc_fill_parent;
  wire we_wc_fill_parent_v;
  wire [ALB_WC_PART_W-1:0] we_wc_fill_part;
  wire [ALB_PERM_W-1:0] we_wc_fill_perm;
  wire [ALB_PPN_W-1:0] we_wc_fill_ppn;
  wire [ALB_PPN_W-1:0] we_wc_fill_root;
  wire [ALB_S2MODE_W-1:0] we_wc_fill_s2mode;
  wire [ALB_PPN_W-1:0] we_wc_fill_s2root;
  wire [ALB_SIZE_W-1:0] we_wc_fill_size;
  wire we_wc_fill_stage;
  wire we_wc_fill_valid;
  wire [ALB_VMID_W-1:0] we_wc_fill_vmid;
  wire [ALB_WALK_W-1:0] we_wc_fill_walk;
  wire [ALB_VA_W-1:0] we_wc_lk_addr;
  wire [ALB_ASID_W-1:0] we_wc_lk_asid;
  wire we_wc_lk_gt_ok;
  wire [ALB_S1MODE_W-1:0] we_wc_lk_mode;
  wire [ALB_PPN_W-1:0] we_wc_lk_root;
  wire [ALB_S2MODE_W-1:0] we_wc_lk_s2mode;
  wire [ALB_PPN_W-1:0] we_wc_lk_s2root;
  wire we_wc_lk_stage;
  wire we_wc_lk_valid;
  wire [ALB_VMID_W-1:0] we_wc_lk_vmid;
  wire [ALB_WALK_W-1:0] we_wc_lk_walk;
  wire we_wc_rel_valid;
  wire [ALB_WALK_W-1:0] we_wc_rel_walk;

  // Fault queue
  wire [ALB_PA_W-1:0] fq_ax_wr_addr;
  wire fq_ax_wr_beats;
  wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  wire fq_ax_wr_valid;
  wire fq_rg_err;
  wire fq_rg_ovf;
  wire [ALB_RING_IDX_W-1:0] fq_rg_tail;
  wire pb_fq_rec_valid;
  wire [ALB_CLI_W-1:0] pb_fq_rec_client;
  wire [ALB_TAG_W-1:0] pb_fq_rec_tag;
  wire [ALB_CTXID_W-1:0] pb_fq_rec_ctxid;
  wire [ALB_VA_W-1:0] pb_fq_rec_va;
  wire [ALB_ACC_W-1:0] pb_fq_rec_acc;
  wire [ALB_FAULT_W-1:0] pb_fq_rec_cause;
  wire [ALB_LEVEL_W-1:0] pb_fq_rec_level;
  wire pb_fq_rec_s2;
  wire [ALB_GPA_W-1:0] pb_fq_rec_gpa;
  wire [ALB_PA_W-1:0] pb_fq_rec_addr;
  wire we_pb_res_s2;
  wire [ALB_PA_W-1:0] we_pb_res_addr;
  wire [ALB_LEVEL_W-1:0] we_pb_res_leaf_level;
  wire [ALB_PA_W-1:0] we_pb_res_leaf_addr;
  wire we_pb_res_write_only;
  wire we_pb_res_recov;

  // Page-request ring
  wire pb_fq_rec_prq;
  wire [ALB_STAG_W-1:0] pb_fq_rec_stag;
  wire pb_fq_prq_ovf;
  wire fq_pb_prq_room;
  wire fq_pb_prq_err_valid;
  wire [ALB_STAG_W-1:0] fq_pb_prq_err_stag;
  wire [ALB_PA_W-1:0] rg_prq_base;
  wire [ALB_RING_LOG2_W-1:0] rg_prq_log2;
  wire [ALB_RING_IDX_W-1:0] rg_prq_head;
  wire rg_prq_en;
  wire rg_prq_ring_clr;
  wire [ALB_PRQ_LIMIT_W-1:0] rg_pb_prq_limit;
  wire [ALB_RING_IDX_W-1:0] fq_rg_prq_tail;
  wire fq_rg_prq_ovf;
  wire fq_rg_prq_err;
  wire fq_rg_prq_busy;
  wire cq_pb_rel_valid;
  wire [ALB_REL_W-1:0] cq_pb_rel_kind;
  wire [ALB_STAG_W-1:0] cq_pb_rel_stag;
  wire [ALB_CTXID_W-1:0] cq_pb_rel_ctxid;

  // Take the context entry's line for the walk's first restart point. The context ID arrives
  // late from dispatch, so it is added to the low part of the base alone, and its carry
  // selects the upper part or that part incremented ahead from the register.
  wire [ALB_LINE_W-1:0] pb_we_start_ctx_line;
  wire [ALB_CTXID_W:0] pb_we_start_ctx_low;
  wire [ALB_LINE_W-ALB_CTXID_W-1:0] pb_we_start_ctx_high;
  wire [ALB_LINE_W-ALB_CTXID_W-1:0] pb_we_start_ctx_high_inc;

  assign pb_we_start_ctx_low = {1'b0, rg_cc_base[ALB_LINE_SHIFT+ALB_CTXID_W-1:ALB_LINE_SHIFT]} +
      {1'b0, pb_we_start_ctxid};
  assign pb_we_start_ctx_high = rg_cc_base[ALB_PA_W-1:ALB_LINE_SHIFT+ALB_CTXID_W];
  assign pb_we_start_ctx_high_inc = pb_we_start_ctx_high + 1'b1;
  assign pb_we_start_ctx_line = {
    pb_we_start_ctx_low[ALB_CTXID_W] ? pb_we_start_ctx_high_inc : pb_we_start_ctx_high,
    pb_we_start_ctx_low[ALB_CTXID_W-1:0]
  };

  // Command queue links
  wire [ALB_PA_W-1:0] cq_ax_rd_addr;
  wire [ALB_RD_TAG_W-1:0] cq_ax_rd_tag;
  wire cq_ax_rd_valid;
  wire [ALB_PA_W-1:0] cq_ax_wr_addr;
  wire cq_ax_wr_beats;
  wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] cq_ax_wr_data;
  wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] cq_ax_wr_strb;
  wire cq_ax_wr_valid;
  wire cq_inv_all;
  wire [ALB_ASID_W-1:0] cq_inv_asid;
  wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  wire [ALB_VA_W-1:0] cq_inv_va;
  wire cq_inv_valid;
  wire [ALB_VMID_W-1:0] cq_inv_vmid;
  wire cq_rg_busy;
  wire cq_rg_cmd_irq;
  wire cq_rg_err;
  wire [ALB_CMDQ_CODE_W-1:0] cq_rg_err_code;
  wire [ALB_RING_IDX_W-1:0] cq_rg_head;
  wire [ALB_SNP_WIN_N*ALB_LINE_W-1:0] sn_ax_win_line;
  wire [ALB_SNP_WIN_N-1:0] sn_ax_win_valid;
  wire [ALB_LINE_W-1:0] sn_cc_inv_line;
  wire sn_cc_inv_valid;
  wire [ALB_LINE_W-1:0] sn_lb_inv_line;
  wire sn_lb_inv_valid;
  wire [ALB_LINE_W-1:0] sn_wc_inv_line;
  wire sn_wc_inv_valid;
  wire [ALB_LINE_W-1:0] sn_we_inv_line;
  wire sn_we_inv_valid;
  wire sn_pb_inv_valid;
  wire [ALB_CTXID_W-1:0] sn_pb_inv_ctxid;

  alb_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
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
      .irq_prq(irq_prq),
      .rg_pb_en(rg_pb_en),
      .rg_cc_base(rg_cc_base),
      .rg_cc_num(rg_cc_num),
      .rg_cq_base(rg_cq_base),
      .rg_cq_log2(rg_cq_log2),
      .rg_cq_tail(rg_cq_tail),
      .rg_cq_en(rg_cq_en),
      .rg_cq_err(rg_cq_err),
      .rg_cq_client_en(rg_cq_client_en),
      .rg_cq_ring_clr(rg_cq_ring_clr),
      .rg_fq_base(rg_fq_base),
      .rg_fq_log2(rg_fq_log2),
      .rg_fq_head(rg_fq_head),
      .rg_fq_en(rg_fq_en),
      .rg_fq_ring_clr(rg_fq_ring_clr),
      .rg_prq_base(rg_prq_base),
      .rg_prq_log2(rg_prq_log2),
      .rg_prq_head(rg_prq_head),
      .rg_prq_en(rg_prq_en),
      .rg_prq_ring_clr(rg_prq_ring_clr),
      .rg_pb_prq_limit(rg_pb_prq_limit),
      .rg_in_limit(rg_in_limit),
      .rg_in_weight(rg_in_weight),
      .pb_rg_busy(pb_rg_busy),
      .cq_rg_head(cq_rg_head),
      .cq_rg_busy(cq_rg_busy),
      .cq_rg_err(cq_rg_err),
      .cq_rg_err_code(cq_rg_err_code),
      .cq_rg_cmd_irq(cq_rg_cmd_irq),
      .fq_rg_tail(fq_rg_tail),
      .fq_rg_ovf(fq_rg_ovf),
      .fq_rg_err(fq_rg_err),
      .fq_rg_prq_tail(fq_rg_prq_tail),
      .fq_rg_prq_ovf(fq_rg_prq_ovf),
      .fq_rg_prq_err(fq_rg_prq_err),
      .fq_rg_prq_busy(fq_rg_prq_busy)
  );

  alb_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .cl_req_valid(cl_req_valid),
      .cl_req_ready(cl_req_ready),
      .cl_req_ctxid(cl_req_ctxid),
      .cl_req_va(cl_req_va),
      .cl_req_acc(cl_req_acc),
      .cl_req_tag(cl_req_tag),
      .rg_in_limit(rg_in_limit),
      .rg_in_weight(rg_in_weight),
      .in_pb_valid(in_pb_valid),
      .in_pb_client(in_pb_client),
      .in_pb_ctxid(in_pb_ctxid),
      .in_pb_va(in_pb_va),
      .in_pb_acc(in_pb_acc),
      .in_pb_tag(in_pb_tag),
      .pb_in_full(pb_in_full),
      .pb_in_rsp_sent(pb_in_rsp_sent)
  );

  alb_pending u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .in_pb_valid(in_pb_valid),
      .in_pb_client(in_pb_client),
      .in_pb_ctxid(in_pb_ctxid),
      .in_pb_va(in_pb_va),
      .in_pb_acc(in_pb_acc),
      .in_pb_tag(in_pb_tag),
      .pb_in_full(pb_in_full),
      .pb_in_rsp_sent(pb_in_rsp_sent),
      .rg_pb_en(rg_pb_en),
      .pb_cc_lk_valid(pb_cc_lk_valid),
      .cc_pb_lk_ready(cc_pb_lk_ready),
      .pb_cc_lk_ctxid(pb_cc_lk_ctxid),
      .pb_cc_lk_entry(pb_cc_lk_entry),
      .cc_pb_lk_rsp_valid(cc_pb_lk_rsp_valid),
      .cc_pb_lk_rsp_entry(cc_pb_lk_rsp_entry),
      .cc_pb_lk_rsp_status(cc_pb_lk_rsp_status),
      .cc_pb_lk_rsp_ctx(cc_pb_lk_rsp_ctx),
      .cc_pb_fill_valid(cc_pb_fill_valid),
      .cc_pb_fill_ctxid(cc_pb_fill_ctxid),
      .cc_pb_fill_fault(cc_pb_fill_fault),
      .cc_pb_fill_retry(cc_pb_fill_retry),
      .cc_pb_fill_ctx(cc_pb_fill_ctx),
      .we_pb_free(we_pb_free),
      .pb_we_starve(pb_we_starve),
      .pb_we_start_valid(pb_we_start_valid),
      .pb_we_start_walk(pb_we_start_walk),
      .pb_we_start_ctxid(pb_we_start_ctxid),
      .pb_we_start_va(pb_we_start_va),
      .pb_we_start_acc(pb_we_start_acc),
      .pb_we_start_alone(pb_we_start_alone),
      .pb_we_start_ctx(pb_we_start_ctx),
      .we_pb_open(we_pb_open),
      .pb_we_join_valid(pb_we_join_valid),
      .pb_we_join_walk(pb_we_join_walk),
      .pb_we_join_acc(pb_we_join_acc),
      .we_pb_join_ok(we_pb_join_ok),
      .we_pb_res_valid(we_pb_res_valid),
      .we_pb_res_walk(we_pb_res_walk),
      .we_pb_res_kind(we_pb_res_kind),
      .we_pb_res_fault(we_pb_res_fault),
      .we_pb_res_ppn(we_pb_res_ppn),
      .we_pb_res_size(we_pb_res_size),
      .we_pb_res_span(we_pb_res_span),
      .we_pb_res_perm(we_pb_res_perm),
      .we_pb_res_perm2(we_pb_res_perm2),
      .we_pb_res_gpa(we_pb_res_gpa),
      .we_pb_res_level(we_pb_res_level),
      .cl_rsp_valid(cl_rsp_valid),
      .cl_rsp_tag(cl_rsp_tag),
      .cl_rsp_fault(cl_rsp_fault),
      .cl_rsp_ppn(cl_rsp_ppn),
      .cl_rsp_size(cl_rsp_size),
      .cl_rsp_span(cl_rsp_span),
      .cl_rsp_perm(cl_rsp_perm),
      .cl_rsp_credit(cl_rsp_credit),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_ctxid(cq_inv_ctxid),
      .cq_inv_asid(cq_inv_asid),
      .cq_inv_vmid(cq_inv_vmid),
      .cq_inv_va(cq_inv_va),
      .sn_pb_inv_valid(sn_pb_inv_valid),
      .sn_pb_inv_ctxid(sn_pb_inv_ctxid),
      .pb_rg_busy(pb_rg_busy),
      .we_pb_res_s2(we_pb_res_s2),
      .we_pb_res_addr(we_pb_res_addr),
      .we_pb_res_leaf_level(we_pb_res_leaf_level),
      .we_pb_res_leaf_addr(we_pb_res_leaf_addr),
      .we_pb_res_write_only(we_pb_res_write_only),
      .rg_pb_ctx_base(rg_cc_base),
      .rg_pb_ctx_num(rg_cc_num),
      .pb_fq_rec_valid(pb_fq_rec_valid),
      .pb_fq_rec_client(pb_fq_rec_client),
      .pb_fq_rec_tag(pb_fq_rec_tag),
      .pb_fq_rec_ctxid(pb_fq_rec_ctxid),
      .pb_fq_rec_va(pb_fq_rec_va),
      .pb_fq_rec_acc(pb_fq_rec_acc),
      .pb_fq_rec_cause(pb_fq_rec_cause),
      .pb_fq_rec_level(pb_fq_rec_level),
      .pb_fq_rec_s2(pb_fq_rec_s2),
      .pb_fq_rec_gpa(pb_fq_rec_gpa),
      .pb_fq_rec_addr(pb_fq_rec_addr),
      .pb_fq_rec_prq(pb_fq_rec_prq),
      .pb_fq_rec_stag(pb_fq_rec_stag),
      .pb_fq_prq_ovf(pb_fq_prq_ovf),
      .we_pb_res_recov(we_pb_res_recov),
      .rg_prq_en(rg_prq_en),
      .rg_pb_prq_limit(rg_pb_prq_limit),
      .cq_pb_rel_valid(cq_pb_rel_valid),
      .cq_pb_rel_kind(cq_pb_rel_kind),
      .cq_pb_rel_stag(cq_pb_rel_stag),
      .cq_pb_rel_ctxid(cq_pb_rel_ctxid),
      .fq_pb_prq_room(fq_pb_prq_room),
      .fq_pb_prq_err_valid(fq_pb_prq_err_valid),
      .fq_pb_prq_err_stag(fq_pb_prq_err_stag)
  );

  alb_faultq u_faultq (
      .clk(clk),
      .rst_n(rst_n),
      .pb_fq_rec_valid(pb_fq_rec_valid),
      .pb_fq_rec_client(pb_fq_rec_client),
      .pb_fq_rec_tag(pb_fq_rec_tag),
      .pb_fq_rec_ctxid(pb_fq_rec_ctxid),
      .pb_fq_rec_va(pb_fq_rec_va),
      .pb_fq_rec_acc(pb_fq_rec_acc),
      .pb_fq_rec_cause(pb_fq_rec_cause),
      .pb_fq_rec_level(pb_fq_rec_level),
      .pb_fq_rec_s2(pb_fq_rec_s2),
      .pb_fq_rec_gpa(pb_fq_rec_gpa),
      .pb_fq_rec_addr(pb_fq_rec_addr),
      .pb_fq_rec_prq(pb_fq_rec_prq),
      .pb_fq_rec_stag(pb_fq_rec_stag),
      .pb_fq_prq_ovf(pb_fq_prq_ovf),
      .fq_pb_prq_room(fq_pb_prq_room),
      .fq_pb_prq_err_valid(fq_pb_prq_err_valid),
      .fq_pb_prq_err_stag(fq_pb_prq_err_stag),
      .rg_fq_base(rg_fq_base),
      .rg_fq_log2(rg_fq_log2),
      .rg_fq_head(rg_fq_head),
      .rg_fq_en(rg_fq_en),
      .rg_fq_ring_clr(rg_fq_ring_clr),
      .fq_rg_tail(fq_rg_tail),
      .fq_rg_ovf(fq_rg_ovf),
      .fq_rg_err(fq_rg_err),
      .rg_prq_base(rg_prq_base),
      .rg_prq_log2(rg_prq_log2),
      .rg_prq_head(rg_prq_head),
      .rg_prq_en(rg_prq_en),
      .rg_prq_ring_clr(rg_prq_ring_clr),
      .fq_rg_prq_tail(fq_rg_prq_tail),
      .fq_rg_prq_ovf(fq_rg_prq_ovf),
      .fq_rg_prq_err(fq_rg_prq_err),
      .fq_rg_prq_busy(fq_rg_prq_busy),
      .fq_ax_wr_valid(fq_ax_wr_valid),
      .ax_fq_wr_ready(ax_fq_wr_ready),
      .fq_ax_wr_addr(fq_ax_wr_addr),
      .fq_ax_wr_data(fq_ax_wr_data),
      .fq_ax_wr_beats(fq_ax_wr_beats),
      .fq_ax_wr_strb(fq_ax_wr_strb),
      .ax_fq_wr_done(ax_fq_wr_done),
      .ax_fq_wr_err(ax_fq_wr_err)
  );

  alb_ctx_cache u_ctx_cache (
      .clk(clk),
      .rst_n(rst_n),
      .pb_cc_lk_valid(pb_cc_lk_valid),
      .cc_pb_lk_ready(cc_pb_lk_ready),
      .pb_cc_lk_ctxid(pb_cc_lk_ctxid),
      .pb_cc_lk_entry(pb_cc_lk_entry),
      .cc_pb_lk_rsp_valid(cc_pb_lk_rsp_valid),
      .cc_pb_lk_rsp_entry(cc_pb_lk_rsp_entry),
      .cc_pb_lk_rsp_status(cc_pb_lk_rsp_status),
      .cc_pb_lk_rsp_ctx(cc_pb_lk_rsp_ctx),
      .cc_pb_fill_valid(cc_pb_fill_valid),
      .cc_pb_fill_ctxid(cc_pb_fill_ctxid),
      .cc_pb_fill_fault(cc_pb_fill_fault),
      .cc_pb_fill_retry(cc_pb_fill_retry),
      .cc_pb_fill_ctx(cc_pb_fill_ctx),
      .rg_cc_base(rg_cc_base),
      .rg_cc_num(rg_cc_num),
      .cc_ax_rd_valid(cc_ax_rd_valid),
      .ax_cc_rd_ready(ax_cc_rd_ready),
      .cc_ax_rd_addr(cc_ax_rd_addr),
      .cc_ax_rd_tag(cc_ax_rd_tag),
      .ax_cc_r_valid(ax_cc_r_valid),
      .ax_cc_r_tag(ax_cc_r_tag),
      .ax_cc_r_data(ax_cc_r_data),
      .ax_cc_r_beat(ax_cc_r_beat),
      .ax_cc_r_last(ax_cc_r_last),
      .ax_cc_r_err(ax_cc_r_err),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_ctxid(cq_inv_ctxid),
      .sn_cc_inv_valid(sn_cc_inv_valid),
      .sn_cc_inv_line(sn_cc_inv_line)
  );

  alb_walk_engine u_walk_engine (
      .clk(clk),
      .rst_n(rst_n),
      .pb_we_start_valid(pb_we_start_valid),
      .pb_we_start_walk(pb_we_start_walk),
      .pb_we_start_ctxid(pb_we_start_ctxid),
      .pb_we_start_va(pb_we_start_va),
      .pb_we_start_acc(pb_we_start_acc),
      .pb_we_start_alone(pb_we_start_alone),
      .pb_we_start_ctx(pb_we_start_ctx),
      .pb_we_start_ctx_line(pb_we_start_ctx_line),
      .we_pb_free(we_pb_free),
      .pb_we_starve(pb_we_starve),
      .we_pb_open(we_pb_open),
      .pb_we_join_valid(pb_we_join_valid),
      .pb_we_join_walk(pb_we_join_walk),
      .pb_we_join_acc(pb_we_join_acc),
      .we_pb_join_ok(we_pb_join_ok),
      .we_pb_res_valid(we_pb_res_valid),
      .we_pb_res_walk(we_pb_res_walk),
      .we_pb_res_kind(we_pb_res_kind),
      .we_pb_res_fault(we_pb_res_fault),
      .we_pb_res_ppn(we_pb_res_ppn),
      .we_pb_res_size(we_pb_res_size),
      .we_pb_res_span(we_pb_res_span),
      .we_pb_res_perm(we_pb_res_perm),
      .we_pb_res_perm2(we_pb_res_perm2),
      .we_pb_res_gpa(we_pb_res_gpa),
      .we_pb_res_level(we_pb_res_level),
      .we_pb_res_s2(we_pb_res_s2),
      .we_pb_res_addr(we_pb_res_addr),
      .we_pb_res_leaf_level(we_pb_res_leaf_level),
      .we_pb_res_leaf_addr(we_pb_res_leaf_addr),
      .we_pb_res_write_only(we_pb_res_write_only),
      .we_pb_res_recov(we_pb_res_recov),
      .we_lb_req_valid(we_lb_req_valid),
      .we_lb_req_walk(we_lb_req_walk),
      .we_lb_req_addr(we_lb_req_addr),
      .we_lb_req_bucket(we_lb_req_bucket),
      .we_lb_req_keep(we_lb_req_keep),
      .we_lb_leave(we_lb_leave),
      .lb_we_rsp_valid(lb_we_rsp_valid),
      .lb_we_rsp_walk(lb_we_rsp_walk),
      .lb_we_rsp_status(lb_we_rsp_status),
      .lb_we_rsp_data(lb_we_rsp_data),
      .lb_we_take_s0(lb_we_take_s0),
      .lb_we_beat_valid(lb_we_beat_valid),
      .lb_we_beat_walks(lb_we_beat_walks),
      .lb_we_beat_data(lb_we_beat_data),
      .lb_we_beat_err(lb_we_beat_err),
      .lb_we_retry_wake(lb_we_retry_wake),
      .lb_we_line_valid(lb_we_line_valid),
      .lb_we_line_walk(lb_we_line_walk),
      .lb_we_rsp_line(lb_we_rsp_line),
      .lb_we_wait_poison(lb_we_wait_poison),
      .we_wc_lk_valid(we_wc_lk_valid),
      .we_wc_lk_walk(we_wc_lk_walk),
      .we_wc_lk_stage(we_wc_lk_stage),
      .we_wc_lk_mode(we_wc_lk_mode),
      .we_wc_lk_asid(we_wc_lk_asid),
      .we_wc_lk_vmid(we_wc_lk_vmid),
      .we_wc_lk_root(we_wc_lk_root),
      .we_wc_lk_s2mode(we_wc_lk_s2mode),
      .we_wc_lk_s2root(we_wc_lk_s2root),
      .we_wc_lk_addr(we_wc_lk_addr),
      .we_wc_lk_gt_ok(we_wc_lk_gt_ok),
      .wc_we_lk_valid(wc_we_lk_valid),
      .wc_we_lk_walk(wc_we_lk_walk),
      .wc_we_lk_hit(wc_we_lk_hit),
      .wc_we_lk_level(wc_we_lk_level),
      .wc_we_lk_ppn(wc_we_lk_ppn),
      .wc_we_lk_index(wc_we_lk_index),
      .wc_we_lk_gt(wc_we_lk_gt),
      .wc_we_lk_perm(wc_we_lk_perm),
      .wc_we_lk_size(wc_we_lk_size),
      .we_wc_fill_valid(we_wc_fill_valid),
      .we_wc_fill_walk(we_wc_fill_walk),
      .we_wc_fill_part(we_wc_fill_part),
      .we_wc_fill_level(we_wc_fill_level),
      .we_wc_fill_stage(we_wc_fill_stage),
      .we_wc_fill_mode(we_wc_fill_mode),
      .we_wc_fill_asid(we_wc_fill_asid),
      .we_wc_fill_vmid(we_wc_fill_vmid),
      .we_wc_fill_root(we_wc_fill_root),
      .we_wc_fill_s2mode(we_wc_fill_s2mode),
      .we_wc_fill_s2root(we_wc_fill_s2root),
      .we_wc_fill_addr(we_wc_fill_addr),
      .we_wc_fill_ppn(we_wc_fill_ppn),
      .we_wc_fill_perm(we_wc_fill_perm),
      .we_wc_fill_size(we_wc_fill_size),
      .we_wc_fill_line(we_wc_fill_line),
      .we_wc_fill_parent_v(we_wc_fill_parent_v),
      .we_wc_fill_parent(we_wc_fill_parent),
      .we_wc_fill_gt_v(we_wc_fill_gt_v),
      .we_wc_fill_gt(we_wc_fill_gt),
      .wc_we_fill_done(wc_we_fill_done),
      .wc_we_fill_walk(wc_we_fill_walk),
      .wc_we_fill_ok(wc_we_fill_ok),
      .wc_we_fill_index(wc_we_fill_index),
      .we_wc_rel_valid(we_wc_rel_valid),
      .we_wc_rel_walk(we_wc_rel_walk),
      .wc_we_replay(wc_we_replay),
      .we_ax_amo_valid(we_ax_amo_valid),
      .ax_we_amo_ready(ax_we_amo_ready),
      .we_ax_amo_walk(we_ax_amo_walk),
      .we_ax_amo_addr(we_ax_amo_addr),
      .we_ax_amo_cmp(we_ax_amo_cmp),
      .we_ax_amo_swap(we_ax_amo_swap),
      .ax_we_amo_done(ax_we_amo_done),
      .ax_we_amo_done_walk(ax_we_amo_done_walk),
      .ax_we_amo_done_ok(ax_we_amo_done_ok),
      .ax_we_amo_done_err(ax_we_amo_done_err),
      .we_cq_amo_new(we_cq_amo_new),
      .we_cq_amo_new_walk(we_cq_amo_new_walk),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_ctxid(cq_inv_ctxid),
      .cq_inv_asid(cq_inv_asid),
      .cq_inv_vmid(cq_inv_vmid),
      .cq_inv_va(cq_inv_va),
      .sn_we_inv_valid(sn_we_inv_valid),
      .sn_we_inv_line(sn_we_inv_line)
  );

  alb_walk_cache u_walk_cache (
      .clk(clk),
      .rst_n(rst_n),
      .we_wc_lk_valid(we_wc_lk_valid),
      .we_wc_lk_walk(we_wc_lk_walk),
      .we_wc_lk_stage(we_wc_lk_stage),
      .we_wc_lk_mode(we_wc_lk_mode),
      .we_wc_lk_asid(we_wc_lk_asid),
      .we_wc_lk_vmid(we_wc_lk_vmid),
      .we_wc_lk_root(we_wc_lk_root),
      .we_wc_lk_s2mode(we_wc_lk_s2mode),
      .we_wc_lk_s2root(we_wc_lk_s2root),
      .we_wc_lk_addr(we_wc_lk_addr),
      .we_wc_lk_gt_ok(we_wc_lk_gt_ok),
      .wc_we_lk_valid(wc_we_lk_valid),
      .wc_we_lk_walk(wc_we_lk_walk),
      .wc_we_lk_hit(wc_we_lk_hit),
      .wc_we_lk_level(wc_we_lk_level),
      .wc_we_lk_ppn(wc_we_lk_ppn),
      .wc_we_lk_index(wc_we_lk_index),
      .wc_we_lk_gt(wc_we_lk_gt),
      .wc_we_lk_perm(wc_we_lk_perm),
      .wc_we_lk_size(wc_we_lk_size),
      .we_wc_fill_valid(we_wc_fill_valid),
      .we_wc_fill_walk(we_wc_fill_walk),
      .we_wc_fill_part(we_wc_fill_part),
      .we_wc_fill_level(we_wc_fill_level),
      .we_wc_fill_stage(we_wc_fill_stage),
      .we_wc_fill_mode(we_wc_fill_mode),
      .we_wc_fill_asid(we_wc_fill_asid),
      .we_wc_fill_vmid(we_wc_fill_vmid),
      .we_wc_fill_root(we_wc_fill_root),
      .we_wc_fill_s2mode(we_wc_fill_s2mode),
      .we_wc_fill_s2root(we_wc_fill_s2root),
      .we_wc_fill_addr(we_wc_fill_addr),
      .we_wc_fill_ppn(we_wc_fill_ppn),
      .we_wc_fill_perm(we_wc_fill_perm),
      .we_wc_fill_size(we_wc_fill_size),
      .we_wc_fill_line(we_wc_fill_line),
      .we_wc_fill_parent_v(we_wc_fill_parent_v),
      .we_wc_fill_parent(we_wc_fill_parent),
      .we_wc_fill_gt_v(we_wc_fill_gt_v),
      .we_wc_fill_gt(we_wc_fill_gt),
      .wc_we_fill_done(wc_we_fill_done),
      .wc_we_fill_walk(wc_we_fill_walk),
      .wc_we_fill_ok(wc_we_fill_ok),
      .wc_we_fill_index(wc_we_fill_index),
      .we_wc_rel_valid(we_wc_rel_valid),
      .we_wc_rel_walk(we_wc_rel_walk),
      .wc_we_replay(wc_we_replay),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_asid(cq_inv_asid),
      .cq_inv_vmid(cq_inv_vmid),
      .cq_inv_va(cq_inv_va),
      .cq_inv_ctxid(cq_inv_ctxid),
      .sn_wc_inv_valid(sn_wc_inv_valid),
      .sn_wc_inv_line(sn_wc_inv_line),
      .wc_busy(wc_busy)
  );

  alb_line_buf u_line_buf (
      .clk(clk),
      .rst_n(rst_n),
      .we_lb_req_valid(we_lb_req_valid),
      .we_lb_req_walk(we_lb_req_walk),
      .we_lb_req_addr(we_lb_req_addr),
      .we_lb_req_bucket(we_lb_req_bucket),
      .we_lb_req_keep(we_lb_req_keep),
      .we_lb_leave(we_lb_leave),
      .lb_we_rsp_valid(lb_we_rsp_valid),
      .lb_we_rsp_walk(lb_we_rsp_walk),
      .lb_we_rsp_status(lb_we_rsp_status),
      .lb_we_rsp_data(lb_we_rsp_data),
      .lb_we_take_s0(lb_we_take_s0),
      .lb_we_beat_valid(lb_we_beat_valid),
      .lb_we_beat_walks(lb_we_beat_walks),
      .lb_we_beat_data(lb_we_beat_data),
      .lb_we_beat_err(lb_we_beat_err),
      .lb_we_retry_wake(lb_we_retry_wake),
      .lb_we_line_valid(lb_we_line_valid),
      .lb_we_line_walk(lb_we_line_walk),
      .lb_we_rsp_line(lb_we_rsp_line),
      .lb_we_wait_poison(lb_we_wait_poison),
      .lb_ax_rd_valid(lb_ax_rd_valid),
      .ax_lb_rd_ready(ax_lb_rd_ready),
      .lb_ax_rd_addr(lb_ax_rd_addr),
      .lb_ax_rd_tag(lb_ax_rd_tag),
      .ax_lb_rd_id(ax_lb_rd_id),
      .ax_lb_r_data(ax_lb_r_data),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rid(m_axi_rid[ALB_RD_TAG_W-1:0]),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .ax_lb_inv_valid(ax_lb_inv_valid),
      .ax_lb_inv_line(ax_lb_inv_line),
      .sn_lb_inv_valid(sn_lb_inv_valid),
      .sn_lb_inv_line(sn_lb_inv_line),
      .cq_inv_all(cq_inv_all)
  );

  alb_axi_master u_axi_master (
      .clk(clk),
      .rst_n(rst_n),
      .lb_ax_rd_valid(lb_ax_rd_valid),
      .ax_lb_rd_ready(ax_lb_rd_ready),
      .lb_ax_rd_addr(lb_ax_rd_addr),
      .lb_ax_rd_tag(lb_ax_rd_tag),
      .ax_lb_rd_id(ax_lb_rd_id),
      .ax_lb_r_valid(ax_lb_r_valid),
      .ax_lb_r_tag(ax_lb_r_tag),
      .ax_lb_r_data(ax_lb_r_data),
      .ax_lb_r_beat(ax_lb_r_beat),
      .ax_lb_r_last(ax_lb_r_last),
      .ax_lb_r_err(ax_lb_r_err),
      .cc_ax_rd_valid(cc_ax_rd_valid),
      .ax_cc_rd_ready(ax_cc_rd_ready),
      .cc_ax_rd_addr(cc_ax_rd_addr),
      .cc_ax_rd_tag(cc_ax_rd_tag),
      .ax_cc_r_valid(ax_cc_r_valid),
      .ax_cc_r_tag(ax_cc_r_tag),
      .ax_cc_r_data(ax_cc_r_data),
      .ax_cc_r_beat(ax_cc_r_beat),
      .ax_cc_r_last(ax_cc_r_last),
      .ax_cc_r_err(ax_cc_r_err),
      .cq_ax_rd_valid(cq_ax_rd_valid),
      .ax_cq_rd_ready(ax_cq_rd_ready),
      .cq_ax_rd_addr(cq_ax_rd_addr),
      .cq_ax_rd_tag(cq_ax_rd_tag),
      .ax_cq_r_valid(ax_cq_r_valid),
      .ax_cq_r_tag(ax_cq_r_tag),
      .ax_cq_r_data(ax_cq_r_data),
      .ax_cq_r_beat(ax_cq_r_beat),
      .ax_cq_r_last(ax_cq_r_last),
      .ax_cq_r_err(ax_cq_r_err),
      .we_ax_amo_valid(we_ax_amo_valid),
      .ax_we_amo_ready(ax_we_amo_ready),
      .we_ax_amo_walk(we_ax_amo_walk),
      .we_ax_amo_addr(we_ax_amo_addr),
      .we_ax_amo_cmp(we_ax_amo_cmp),
      .we_ax_amo_swap(we_ax_amo_swap),
      .ax_we_amo_done(ax_we_amo_done),
      .ax_we_amo_done_walk(ax_we_amo_done_walk),
      .ax_we_amo_done_ok(ax_we_amo_done_ok),
      .ax_we_amo_done_err(ax_we_amo_done_err),
      .ax_lb_inv_valid(ax_lb_inv_valid),
      .ax_lb_inv_line(ax_lb_inv_line),
      .sn_ax_ac_inv(sn_ax_ac_inv),
      .cq_ax_wr_valid(cq_ax_wr_valid),
      .ax_cq_wr_ready(ax_cq_wr_ready),
      .cq_ax_wr_addr(cq_ax_wr_addr),
      .cq_ax_wr_data(cq_ax_wr_data),
      .cq_ax_wr_beats(cq_ax_wr_beats),
      .cq_ax_wr_strb(cq_ax_wr_strb),
      .ax_cq_wr_done(ax_cq_wr_done),
      .ax_cq_wr_err(ax_cq_wr_err),
      .fq_ax_wr_valid(fq_ax_wr_valid),
      .ax_fq_wr_ready(ax_fq_wr_ready),
      .fq_ax_wr_addr(fq_ax_wr_addr),
      .fq_ax_wr_data(fq_ax_wr_data),
      .fq_ax_wr_beats(fq_ax_wr_beats),
      .fq_ax_wr_strb(fq_ax_wr_strb),
      .ax_fq_wr_done(ax_fq_wr_done),
      .ax_fq_wr_err(ax_fq_wr_err),
      .sn_ax_win_valid(sn_ax_win_valid),
      .sn_ax_win_line(sn_ax_win_line),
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
      .m_axi_bresp(m_axi_bresp)
  );


  // Flag an invalidating snoop's AC handshake to the AtomicCompare issue
  assign sn_ax_ac_inv = snp_ac_valid && snp_ac_ready && snp_ac_kind;

  // Command queue and shootdowns
  alb_cmdq u_cmdq (
      .clk(clk),
      .rst_n(rst_n),
      .rg_cq_base(rg_cq_base),
      .rg_cq_log2(rg_cq_log2),
      .rg_cq_tail(rg_cq_tail),
      .rg_cq_en(rg_cq_en),
      .rg_cq_err(rg_cq_err),
      .rg_cq_client_en(rg_cq_client_en),
      .rg_cq_ring_clr(rg_cq_ring_clr),
      .cq_rg_busy(cq_rg_busy),
      .cq_rg_head(cq_rg_head),
      .cq_rg_err(cq_rg_err),
      .cq_rg_err_code(cq_rg_err_code),
      .cq_rg_cmd_irq(cq_rg_cmd_irq),
      .cq_ax_rd_valid(cq_ax_rd_valid),
      .ax_cq_rd_ready(ax_cq_rd_ready),
      .cq_ax_rd_addr(cq_ax_rd_addr),
      .cq_ax_rd_tag(cq_ax_rd_tag),
      .ax_cq_r_valid(ax_cq_r_valid),
      .ax_cq_r_tag(ax_cq_r_tag),
      .ax_cq_r_data(ax_cq_r_data),
      .ax_cq_r_beat(ax_cq_r_beat),
      .ax_cq_r_last(ax_cq_r_last),
      .ax_cq_r_err(ax_cq_r_err),
      .cq_ax_wr_valid(cq_ax_wr_valid),
      .ax_cq_wr_ready(ax_cq_wr_ready),
      .cq_ax_wr_addr(cq_ax_wr_addr),
      .cq_ax_wr_data(cq_ax_wr_data),
      .cq_ax_wr_beats(cq_ax_wr_beats),
      .cq_ax_wr_strb(cq_ax_wr_strb),
      .ax_cq_wr_done(ax_cq_wr_done),
      .ax_cq_wr_err(ax_cq_wr_err),
      .we_cq_amo_new(we_cq_amo_new),
      .we_cq_amo_new_walk(we_cq_amo_new_walk),
      .ax_cq_amo_done(ax_we_amo_done),
      .ax_cq_amo_done_walk(ax_we_amo_done_walk),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_ctxid(cq_inv_ctxid),
      .cq_inv_asid(cq_inv_asid),
      .cq_inv_vmid(cq_inv_vmid),
      .cq_inv_va(cq_inv_va),
      .cq_inv_all(cq_inv_all),
      .wc_busy(wc_busy),
      .cq_pb_rel_valid(cq_pb_rel_valid),
      .cq_pb_rel_kind(cq_pb_rel_kind),
      .cq_pb_rel_stag(cq_pb_rel_stag),
      .cq_pb_rel_ctxid(cq_pb_rel_ctxid),
      .cl_sd_valid(cl_sd_valid),
      .cl_sd_ready(cl_sd_ready),
      .cl_sd_scope(cl_sd_scope),
      .cl_sd_ctxid(cl_sd_ctxid),
      .cl_sd_asid(cl_sd_asid),
      .cl_sd_vmid(cl_sd_vmid),
      .cl_sd_va(cl_sd_va),
      .cl_sd_ack(cl_sd_ack)
  );

  // Snoop unit
  alb_snoop u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .snp_ac_valid(snp_ac_valid),
      .snp_ac_ready(snp_ac_ready),
      .snp_ac_addr(snp_ac_addr),
      .snp_ac_kind(snp_ac_kind),
      .snp_cr_valid(snp_cr_valid),
      .snp_cr_ready(snp_cr_ready),
      .wc_busy(wc_busy),
      .rg_cc_base(rg_cc_base),
      .sn_lb_inv_valid(sn_lb_inv_valid),
      .sn_lb_inv_line(sn_lb_inv_line),
      .sn_cc_inv_valid(sn_cc_inv_valid),
      .sn_cc_inv_line(sn_cc_inv_line),
      .sn_wc_inv_valid(sn_wc_inv_valid),
      .sn_wc_inv_line(sn_wc_inv_line),
      .sn_we_inv_valid(sn_we_inv_valid),
      .sn_we_inv_line(sn_we_inv_line),
      .sn_pb_inv_valid(sn_pb_inv_valid),
      .sn_pb_inv_ctxid(sn_pb_inv_ctxid),
      .sn_ax_win_valid(sn_ax_win_valid),
      .sn_ax_win_line(sn_ax_win_line)
  );

endmodule
