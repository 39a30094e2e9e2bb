// AXI memory master

module alb_axi_master (
    clk,
    rst_n,
    lb_ax_rd_valid,
    ax_lb_rd_ready,
    lb_ax_rd_addr,
    lb_ax_rd_tag,
    ax_lb_r_valid,
    ax_lb_r_tag,
    ax_lb_r_data,
    ax_lb_r_beat,
    ax_lb_r_last,
    ax_lb_r_err,
    cc_ax_rd_valid,
    ax_cc_rd_ready,
    cc_ax_rd_addr,
    cc_ax_rd_tag,
    ax_cc_r_valid,
    ax_cc_r_tag,
    ax_cc_r_data,
    ax_cc_r_beat,
    ax_cc_r_last,
    ax_cc_r_err,
    cq_ax_rd_valid,
    ax_cq_rd_ready,
    cq_ax_rd_addr,
    cq_ax_rd_tag,
    ax_cq_r_valid,
    ax_cq_r_tag,
    ax_cq_r_data,
    ax_cq_r_beat,
    ax_cq_r_last,
    ax_cq_r_err,
    we_ax_amo_valid,
    ax_we_amo_ready,
    we_ax_amo_walk,
    we_ax_amo_addr,
    we_ax_amo_cmp,
    we_ax_amo_swap,
    ax_we_amo_done,
    ax_we_amo_done_walk,
    ax_we_amo_done_ok,
    ax_we_amo_done_err,
    ax_lb_inv_valid,
    ax_lb_inv_line,
    sn_ax_ac_inv,
    cq_ax_wr_valid,
    ax_cq_wr_ready,
    cq_ax_wr_addr,
    cq_ax_wr_data,
    cq_ax_wr_beats,
    cq_ax_wr_strb,
    ax_cq_wr_done,
    ax_cq_wr_err,
    fq_ax_wr_valid,
    ax_fq_wr_ready,
    fq_ax_wr_addr,
    fq_ax_wr_data,
    fq_ax_wr_beats,
    fq_ax_wr_strb,
    ax_fq_wr_done,
    ax_fq_wr_err,
    sn_ax_win_valid,
    sn_ax_win_line,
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
    m_axi_bresp
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Requesters
  localparam AX_SRC_W = 2;
  localparam AX_SRC_LB = 2'd0;
  localparam AX_SRC_CC = 2'd1;
  localparam AX_SRC_CQ = 2'd2;
  localparam AX_SRC_AMO = 2'd3;
  localparam AX_RD_PORTS = 3;
  localparam AX_RD_PORT_W = 2;
  localparam AX_WR_PORTS = 3;
  localparam AX_WR_PORT_W = 2;
  localparam AX_WR_AMO = 0;
  localparam AX_WR_CQ = 1;
  localparam AX_WR_FQ = 2;

  // ID pool
  localparam AX_ID_IDX_W = ALB_RD_TAG_W;
  localparam AX_ID_CNT_W = ALB_RD_TAG_W + 1;
  localparam [AX_ID_CNT_W-1:0] AX_WALK_IDS = ALB_RD_IDS - ALB_RD_IDS_KEPT;

  // Fixed transfer attributes
  localparam AX_BEAT_SHIFT = ALB_LINE_SHIFT - ALB_BEAT_IDX_W;
  localparam AX_HALF_BIT = AX_BEAT_SHIFT - 1;

  // Plain writes outstanding, answered in issue order: 16 fault records and one SYNC write
  localparam AX_FQ_OUT_N = 16;
  localparam AX_FQ_OUT_W = 5;
  localparam AX_BFIFO_N = AX_FQ_OUT_N + 1;
  localparam AX_BFIFO_W = 5;

  input wire clk;
  input wire rst_n;

  // Reads start at a 16-byte beat and plain writes at a 16-byte boundary, the strobes placing
  // the bytes, so the low address bits of these ports are not used.
  /* verilator lint_off UNUSEDSIGNAL */

  // Line-buffer read port
  input wire lb_ax_rd_valid;
  output wire ax_lb_rd_ready;
  input wire [ALB_PA_W-1:0] lb_ax_rd_addr;
  input wire [ALB_RD_TAG_W-1:0] lb_ax_rd_tag;
  output reg ax_lb_r_valid;
  output wire [ALB_RD_TAG_W-1:0] ax_lb_r_tag;
  output wire [ALB_AXI_DATA_W-1:0] ax_lb_r_data;
  output wire [ALB_BEAT_IDX_W-1:0] ax_lb_r_beat;
  output wire ax_lb_r_last;
  output wire ax_lb_r_err;

  // Context-cache read port
  input wire cc_ax_rd_valid;
  output wire ax_cc_rd_ready;
  input wire [ALB_PA_W-1:0] cc_ax_rd_addr;
  input wire [ALB_RD_TAG_W-1:0] cc_ax_rd_tag;
  output reg ax_cc_r_valid;
  output wire [ALB_RD_TAG_W-1:0] ax_cc_r_tag;
  output wire [ALB_AXI_DATA_W-1:0] ax_cc_r_data;
  output wire [ALB_BEAT_IDX_W-1:0] ax_cc_r_beat;
  output wire ax_cc_r_last;
  output wire ax_cc_r_err;

  // Command-queue read port
  input wire cq_ax_rd_valid;
  output wire ax_cq_rd_ready;
  input wire [ALB_PA_W-1:0] cq_ax_rd_addr;
  input wire [ALB_RD_TAG_W-1:0] cq_ax_rd_tag;
  output reg ax_cq_r_valid;
  output wire [ALB_RD_TAG_W-1:0] ax_cq_r_tag;
  output wire [ALB_AXI_DATA_W-1:0] ax_cq_r_data;
  output wire [ALB_BEAT_IDX_W-1:0] ax_cq_r_beat;
  output wire ax_cq_r_last;
  output wire ax_cq_r_err;

  // AtomicCompare port
  input wire we_ax_amo_valid;
  output wire ax_we_amo_ready;
  input wire [ALB_WALK_W-1:0] we_ax_amo_walk;
  input wire [ALB_PA_W-1:0] we_ax_amo_addr;
  input wire [ALB_PTE_W-1:0] we_ax_amo_cmp;
  input wire [ALB_PTE_W-1:0] we_ax_amo_swap;
  output reg ax_we_amo_done;
  output reg [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  output reg ax_we_amo_done_ok;
  output reg ax_we_amo_done_err;
  output wire ax_lb_inv_valid;
  output reg [ALB_LINE_W-1:0] ax_lb_inv_line;
  input wire sn_ax_ac_inv;

  // Plain write ports
  input wire cq_ax_wr_valid;
  output wire ax_cq_wr_ready;
  input wire [ALB_PA_W-1:0] cq_ax_wr_addr;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] cq_ax_wr_data;
  input wire cq_ax_wr_beats;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] cq_ax_wr_strb;
  output reg ax_cq_wr_done;
  output reg ax_cq_wr_err;
  input wire fq_ax_wr_valid;
  output wire ax_fq_wr_ready;
  input wire [ALB_PA_W-1:0] fq_ax_wr_addr;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  input wire fq_ax_wr_beats;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  output reg ax_fq_wr_done;
  output reg ax_fq_wr_err;
  /* verilator lint_on UNUSEDSIGNAL */

  // Snoop windows
  input wire [ALB_SNP_WIN_N-1:0] sn_ax_win_valid;
  input wire [ALB_SNP_WIN_N*ALB_LINE_W-1:0] sn_ax_win_line;

  // AXI read address
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  output reg [ALB_AXI_ID_W-1:0] m_axi_arid;
  output reg [ALB_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output reg [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;

  // Read IDs never reach ALB_WR_ID, and only bit 1 of a response separates an error
  /* verilator lint_off UNUSEDSIGNAL */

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
  output reg [ALB_AXI_ID_W-1:0] m_axi_awid;
  output reg [ALB_AXI_ADDR_W-1:0] m_axi_awaddr;
  output reg [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output reg [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output reg [5:0] m_axi_awatop;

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
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;

  // ID table
  reg [ALB_RD_IDS-1:0] ax_id_busy;
  reg [AX_SRC_W-1:0] ax_id_src[0:ALB_RD_IDS-1];
  reg [ALB_RD_TAG_W-1:0] ax_id_tag[0:ALB_RD_IDS-1];
  reg [ALB_BEAT_IDX_W-1:0] ax_id_beat[0:ALB_RD_IDS-1];
  reg [AX_ID_CNT_W-1:0] ax_walk_ids;

  // AtomicCompare slots, one per walk
  reg [ALB_WALK_N-1:0] ax_amo_busy;
  reg [ALB_WALK_N-1:0] ax_amo_rdone;
  reg [ALB_WALK_N-1:0] ax_amo_bdone;
  reg [ALB_WALK_N-1:0] ax_amo_equal;
  reg [ALB_WALK_N-1:0] ax_amo_err;
  reg [ALB_WALK_N-1:0] ax_amo_half;
  reg [AX_ID_IDX_W-1:0] ax_amo_id[0:ALB_WALK_N-1];
  reg [ALB_LINE_W-1:0] ax_amo_line[0:ALB_WALK_N-1];
  reg [ALB_PTE_W-1:0] ax_amo_cmp[0:ALB_WALK_N-1];

  // Pick the lowest free ID for a read and the highest for an AtomicCompare
  reg [AX_ID_IDX_W-1:0] ax_rd_id;
  reg [AX_ID_IDX_W-1:0] ax_amo_id_new;
  wire ax_id_any;

  assign ax_id_any = |(~ax_id_busy);

  always @(*) begin
    ax_rd_id = {AX_ID_IDX_W{1'b0}};
    ax_amo_id_new = {AX_ID_IDX_W{1'b0}};
    for (i = ALB_RD_IDS - 1; i >= 0; i = i - 1) begin
      if (!ax_id_busy[i]) begin
        ax_rd_id = i[AX_ID_IDX_W-1:0];
      end
    end
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      if (!ax_id_busy[i]) begin
        ax_amo_id_new = i[AX_ID_IDX_W-1:0];
      end
    end
  end

  // Hold reads to lines with an AtomicCompare outstanding or inside a snoop window
  wire [AX_RD_PORTS*ALB_LINE_W-1:0] ax_rd_line;
  wire [AX_RD_PORTS-1:0] ax_rd_valid;
  reg [AX_RD_PORTS-1:0] ax_rd_held;

  assign ax_rd_valid = {cq_ax_rd_valid, cc_ax_rd_valid, lb_ax_rd_valid};
  assign ax_rd_line = {
    cq_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT],
    cc_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT],
    lb_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT]
  };

  always @(*) begin
    ax_rd_held = {AX_RD_PORTS{1'b0}};
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      ax_rd_held[0] = ax_rd_held[0] ||
          (ax_amo_busy[i] && (ax_amo_line[i] == ax_rd_line[0*ALB_LINE_W+:ALB_LINE_W]));
      ax_rd_held[1] = ax_rd_held[1] ||
          (ax_amo_busy[i] && (ax_amo_line[i] == ax_rd_line[1*ALB_LINE_W+:ALB_LINE_W]));
      ax_rd_held[2] = ax_rd_held[2] ||
          (ax_amo_busy[i] && (ax_amo_line[i] == ax_rd_line[2*ALB_LINE_W+:ALB_LINE_W]));
    end
    for (i = 0; i < ALB_SNP_WIN_N; i = i + 1) begin
      ax_rd_held[0] = ax_rd_held[0] || (sn_ax_win_valid[i] &&
          (sn_ax_win_line[i*ALB_LINE_W+:ALB_LINE_W] == ax_rd_line[0*ALB_LINE_W+:ALB_LINE_W]));
      ax_rd_held[1] = ax_rd_held[1] || (sn_ax_win_valid[i] &&
          (sn_ax_win_line[i*ALB_LINE_W+:ALB_LINE_W] == ax_rd_line[1*ALB_LINE_W+:ALB_LINE_W]));
      ax_rd_held[2] = ax_rd_held[2] || (sn_ax_win_valid[i] &&
          (sn_ax_win_line[i*ALB_LINE_W+:ALB_LINE_W] == ax_rd_line[2*ALB_LINE_W+:ALB_LINE_W]));
    end
  end

  // Arbitrate the read ports
  wire ax_ar_free;
  wire ax_walk_room;
  wire [AX_RD_PORTS-1:0] ax_rd_req;
  wire [AX_RD_PORTS-1:0] ax_rd_grant;
  wire [AX_RD_PORT_W-1:0] ax_rd_grant_idx;
  wire ax_rd_issue;
  wire ax_rd_issue_lb;

  assign ax_ar_free = !m_axi_arvalid || m_axi_arready;
  assign ax_walk_room = ax_walk_ids < AX_WALK_IDS;
  assign ax_rd_req = ax_rd_valid & ~ax_rd_held & {AX_RD_PORTS{ax_ar_free && ax_id_any}} &
      {1'b1, 1'b1, ax_walk_room};
  assign ax_rd_issue = |ax_rd_req;
  assign ax_rd_issue_lb = ax_rd_grant[0];

  alb_rr_arb #(
      .N  (AX_RD_PORTS),
      .N_W(AX_RD_PORT_W)
  ) u_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ax_rd_req),
      .advance  (ax_rd_issue),
      .grant    (ax_rd_grant),
      .grant_idx(ax_rd_grant_idx)
  );

  assign ax_lb_rd_ready = ax_rd_grant[0] && ax_rd_req[0];
  assign ax_cc_rd_ready = ax_rd_grant[1] && ax_rd_req[1];
  assign ax_cq_rd_ready = ax_rd_grant[2] && ax_rd_req[2];

  // Load the read address register
  reg [ALB_RD_TAG_W-1:0] ax_rd_tag;
  reg [  ALB_LINE_W-1:0] ax_fetch_line;

  always @(*) begin
    case (ax_rd_grant_idx)
      2'd1: ax_rd_tag = cc_ax_rd_tag;
      2'd2: ax_rd_tag = cq_ax_rd_tag;
      default: ax_rd_tag = lb_ax_rd_tag;
    endcase
    ax_fetch_line = ax_rd_grant[1] ? cc_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT] :
        cq_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_arid <= {ALB_AXI_ID_W{1'b0}};
      m_axi_araddr <= {ALB_AXI_ADDR_W{1'b0}};
      m_axi_arburst <= ALB_AXI_BURST_INCR;
    end else if (ax_ar_free) begin
      m_axi_arvalid <= ax_rd_issue;
      if (ax_rd_issue) begin
        m_axi_arid <= {1'b0, ax_rd_id};
        if (ax_rd_issue_lb) begin
          m_axi_araddr  <= {lb_ax_rd_addr[ALB_PA_W-1:AX_BEAT_SHIFT], {AX_BEAT_SHIFT{1'b0}}};
          m_axi_arburst <= ALB_AXI_BURST_WRAP;
        end else begin
          m_axi_araddr  <= {ax_fetch_line, {ALB_LINE_SHIFT{1'b0}}};
          m_axi_arburst <= ALB_AXI_BURST_INCR;
        end
      end
    end
  end

  assign m_axi_arlen   = ALB_AXI_LEN_LINE;
  assign m_axi_arsize  = ALB_AXI_SIZE_16B;
  assign m_axi_arcache = ALB_AXI_CACHE;
  assign m_axi_arprot  = ALB_AXI_PROT;

  // Arbitrate the write ports
  reg ax_aw_pend;
  reg [AX_WR_PORT_W-1:0] ax_w_left;
  reg [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] ax_w_data;
  reg [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] ax_w_strb;
  wire ax_wr_free;
  wire ax_bfifo_ready;
  reg ax_cq_out;
  reg [AX_FQ_OUT_W-1:0] ax_fq_out;
  wire ax_cq_first;
  wire ax_amo_id_ok;
  wire ax_amo_room;
  wire [AX_WR_PORTS-1:0] ax_wr_req;
  wire [AX_WR_PORTS-1:0] ax_wr_grant;
  // The one-hot grant steers the write port, so its index is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AX_WR_PORT_W-1:0] ax_wr_grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ax_wr_issue;
  wire ax_amo_issue;
  wire ax_plain_issue;

  assign ax_wr_free = !ax_aw_pend && (ax_w_left == {AX_WR_PORT_W{1'b0}});
  assign ax_amo_id_ok = ax_id_any && !(ax_rd_issue && (ax_rd_id == ax_amo_id_new));
  assign ax_amo_room = ax_rd_issue_lb ? (ax_walk_ids + 1'b1 < AX_WALK_IDS) : ax_walk_room;
  // Give the SYNC write its own slot and the next turn of the write stage, so that it never
  // waits for fault records
  assign ax_cq_first = cq_ax_wr_valid && ax_wr_free && !ax_cq_out && ax_bfifo_ready;
  // Keep an AtomicCompare out of the cycle of an invalidating snoop's AC handshake. Both are
  // applied to the record of consumed lines one cycle later through its single compare port.
  assign ax_wr_req[AX_WR_AMO] = we_ax_amo_valid && ax_wr_free && ax_amo_id_ok && ax_amo_room &&
      !ax_amo_busy[we_ax_amo_walk] && !ax_cq_first && !sn_ax_ac_inv;
  assign ax_wr_req[AX_WR_CQ] = ax_cq_first;
  assign ax_wr_req[AX_WR_FQ] = fq_ax_wr_valid && ax_wr_free && ax_bfifo_ready &&
      (ax_fq_out != AX_FQ_OUT_N[AX_FQ_OUT_W-1:0]) && !ax_cq_first;
  assign ax_wr_issue = |ax_wr_req;
  assign ax_amo_issue = ax_wr_grant[AX_WR_AMO] && ax_wr_req[AX_WR_AMO];
  assign ax_plain_issue = ax_wr_issue && !ax_amo_issue;

  alb_rr_arb #(
      .N  (AX_WR_PORTS),
      .N_W(AX_WR_PORT_W)
  ) u_wr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ax_wr_req),
      .advance  (ax_wr_issue),
      .grant    (ax_wr_grant),
      .grant_idx(ax_wr_grant_idx)
  );

  assign ax_we_amo_ready = ax_amo_issue;
  assign ax_cq_wr_ready  = ax_wr_grant[AX_WR_CQ] && ax_wr_req[AX_WR_CQ];
  assign ax_fq_wr_ready  = ax_wr_grant[AX_WR_FQ] && ax_wr_req[AX_WR_FQ];

  // Place the compare value in the lanes of the PTE and the swap value in the other half
  wire [ALB_AXI_DATA_W-1:0] ax_amo_wdata;

  assign ax_amo_wdata = we_ax_amo_addr[AX_HALF_BIT] ? {we_ax_amo_cmp, we_ax_amo_swap} :
      {we_ax_amo_swap, we_ax_amo_cmp};

  // Load the write address and data registers
  wire ax_w_beat;

  assign ax_w_beat = m_axi_wvalid && m_axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_aw_pend <= 1'b0;
      ax_w_left <= {AX_WR_PORT_W{1'b0}};
      ax_w_data <= {(ALB_WR_BEATS_MAX * ALB_AXI_DATA_W) {1'b0}};
      ax_w_strb <= {(ALB_WR_BEATS_MAX * ALB_AXI_STRB_W) {1'b0}};
      m_axi_awid <= {ALB_AXI_ID_W{1'b0}};
      m_axi_awaddr <= {ALB_AXI_ADDR_W{1'b0}};
      m_axi_awlen <= 8'd0;
      m_axi_awatop <= ALB_AXI_ATOP_NONE;
      m_axi_awburst <= ALB_AXI_BURST_INCR;
    end else begin
      if (ax_wr_issue) begin
        ax_aw_pend <= 1'b1;
        if (ax_amo_issue) begin
          ax_w_left <= 2'd1;
          ax_w_data <= {{ALB_AXI_DATA_W{1'b0}}, ax_amo_wdata};
          ax_w_strb <= {{ALB_AXI_STRB_W{1'b0}}, {ALB_AXI_STRB_W{1'b1}}};
          m_axi_awid <= {1'b0, ax_amo_id_new};
          m_axi_awaddr <= we_ax_amo_addr;
          m_axi_awlen <= 8'd0;
          m_axi_awatop <= ALB_AXI_ATOP_COMPARE;
          m_axi_awburst <= we_ax_amo_addr[AX_HALF_BIT] ? ALB_AXI_BURST_WRAP : ALB_AXI_BURST_INCR;
        end else if (ax_wr_grant[AX_WR_CQ]) begin
          ax_w_left <= cq_ax_wr_beats ? 2'd2 : 2'd1;
          ax_w_data <= cq_ax_wr_data;
          ax_w_strb <= cq_ax_wr_strb;
          m_axi_awid <= ALB_WR_ID[ALB_AXI_ID_W-1:0];
          m_axi_awaddr <= {cq_ax_wr_addr[ALB_PA_W-1:AX_BEAT_SHIFT], {AX_BEAT_SHIFT{1'b0}}};
          m_axi_awlen <= {7'd0, cq_ax_wr_beats};
          m_axi_awatop <= ALB_AXI_ATOP_NONE;
          m_axi_awburst <= ALB_AXI_BURST_INCR;
        end else begin
          ax_w_left <= fq_ax_wr_beats ? 2'd2 : 2'd1;
          ax_w_data <= fq_ax_wr_data;
          ax_w_strb <= fq_ax_wr_strb;
          m_axi_awid <= ALB_WR_ID[ALB_AXI_ID_W-1:0];
          m_axi_awaddr <= {fq_ax_wr_addr[ALB_PA_W-1:AX_BEAT_SHIFT], {AX_BEAT_SHIFT{1'b0}}};
          m_axi_awlen <= {7'd0, fq_ax_wr_beats};
          m_axi_awatop <= ALB_AXI_ATOP_NONE;
          m_axi_awburst <= ALB_AXI_BURST_INCR;
        end
      end else begin
        if (m_axi_awvalid && m_axi_awready) begin
          ax_aw_pend <= 1'b0;
        end
        if (ax_w_beat) begin
          ax_w_left <= ax_w_left - 1'b1;
          ax_w_data <= {
            {ALB_AXI_DATA_W{1'b0}}, ax_w_data[ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:ALB_AXI_DATA_W]
          };
          ax_w_strb <= {
            {ALB_AXI_STRB_W{1'b0}}, ax_w_strb[ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:ALB_AXI_STRB_W]
          };
        end
      end
    end
  end

  assign m_axi_awvalid = ax_aw_pend;
  assign m_axi_awsize  = ALB_AXI_SIZE_16B;
  assign m_axi_awcache = ALB_AXI_CACHE;
  assign m_axi_awprot  = ALB_AXI_PROT;
  assign m_axi_wvalid  = ax_w_left != {AX_WR_PORT_W{1'b0}};
  assign m_axi_wdata   = ax_w_data[ALB_AXI_DATA_W-1:0];
  assign m_axi_wstrb   = ax_w_strb[ALB_AXI_STRB_W-1:0];
  assign m_axi_wlast   = ax_w_left == 2'd1;

  // Remember the port of each plain write for its response
  wire ax_plain_b;
  wire ax_bfifo_src;
  // The FIFO ready covers the count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AX_BFIFO_W:0] ax_bfifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ax_bfifo_valid;

  assign ax_plain_b = m_axi_bvalid && (m_axi_bid == ALB_WR_ID[ALB_AXI_ID_W-1:0]);

  alb_fifo #(
      .WIDTH  (1),
      .DEPTH  (AX_BFIFO_N),
      .DEPTH_W(AX_BFIFO_W)
  ) u_bfifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ax_plain_issue),
      .push_ready(ax_bfifo_ready),
      .push_data (ax_wr_grant[AX_WR_FQ]),
      .pop_valid (ax_bfifo_valid),
      .pop_ready (ax_plain_b),
      .pop_data  (ax_bfifo_src),
      .count     (ax_bfifo_count)
  );

  // Count the plain writes of each port
  wire ax_cq_b;
  wire ax_fq_b;

  assign ax_cq_b = ax_plain_b && ax_bfifo_valid && !ax_bfifo_src;
  assign ax_fq_b = ax_plain_b && ax_bfifo_valid && ax_bfifo_src;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_cq_out <= 1'b0;
      ax_fq_out <= {AX_FQ_OUT_W{1'b0}};
    end else begin
      if (ax_cq_wr_ready) begin
        ax_cq_out <= 1'b1;
      end else if (ax_cq_b) begin
        ax_cq_out <= 1'b0;
      end
      ax_fq_out <= ax_fq_out + {{(AX_FQ_OUT_W - 1) {1'b0}}, ax_fq_wr_ready} -
          {{(AX_FQ_OUT_W - 1) {1'b0}}, ax_fq_b};
    end
  end

  // Report plain writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_cq_wr_done <= 1'b0;
      ax_cq_wr_err  <= 1'b0;
      ax_fq_wr_done <= 1'b0;
      ax_fq_wr_err  <= 1'b0;
    end else begin
      ax_cq_wr_done <= ax_cq_b;
      ax_fq_wr_done <= ax_fq_b;
      ax_cq_wr_err  <= m_axi_bresp[1];
      ax_fq_wr_err  <= m_axi_bresp[1];
    end
  end

  // Look up the owner of a read beat
  wire [AX_ID_IDX_W-1:0] ax_r_id;
  wire [AX_SRC_W-1:0] ax_r_src;
  wire [ALB_BEAT_IDX_W-1:0] ax_r_beat_now;
  wire ax_r_read_end;
  wire [ALB_WALK_W-1:0] ax_r_walk;
  wire ax_r_amo;

  assign ax_r_id = m_axi_rid[AX_ID_IDX_W-1:0];
  assign ax_r_src = ax_id_src[ax_r_id];
  assign ax_r_beat_now = ax_id_beat[ax_r_id];
  assign ax_r_amo = m_axi_rvalid && (ax_r_src == AX_SRC_AMO);
  assign ax_r_read_end = m_axi_rvalid && m_axi_rlast && (ax_r_src != AX_SRC_AMO);
  assign ax_r_walk = ax_id_tag[ax_r_id][ALB_WALK_W-1:0];

  // Register the beat for its requester
  reg [ALB_RD_TAG_W-1:0] ax_r_tag_q;
  reg [ALB_AXI_DATA_W-1:0] ax_r_data_q;
  reg [ALB_BEAT_IDX_W-1:0] ax_r_beat_q;
  reg ax_r_last_q;
  reg ax_r_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_lb_r_valid <= 1'b0;
      ax_cc_r_valid <= 1'b0;
      ax_cq_r_valid <= 1'b0;
      ax_r_tag_q <= {ALB_RD_TAG_W{1'b0}};
      ax_r_data_q <= {ALB_AXI_DATA_W{1'b0}};
      ax_r_beat_q <= {ALB_BEAT_IDX_W{1'b0}};
      ax_r_last_q <= 1'b0;
      ax_r_err_q <= 1'b0;
    end else begin
      ax_lb_r_valid <= m_axi_rvalid && (ax_r_src == AX_SRC_LB);
      ax_cc_r_valid <= m_axi_rvalid && (ax_r_src == AX_SRC_CC);
      ax_cq_r_valid <= m_axi_rvalid && (ax_r_src == AX_SRC_CQ);
      if (m_axi_rvalid) begin
        ax_r_tag_q  <= ax_id_tag[ax_r_id];
        ax_r_data_q <= m_axi_rdata;
        ax_r_beat_q <= ax_r_beat_now;
        ax_r_last_q <= m_axi_rlast;
        ax_r_err_q  <= m_axi_rresp[1];
      end
    end
  end

  assign ax_lb_r_tag  = ax_r_tag_q;
  assign ax_lb_r_data = ax_r_data_q;
  assign ax_lb_r_beat = ax_r_beat_q;
  assign ax_lb_r_last = ax_r_last_q;
  assign ax_lb_r_err  = ax_r_err_q;
  assign ax_cc_r_tag  = ax_r_tag_q;
  assign ax_cc_r_data = ax_r_data_q;
  assign ax_cc_r_beat = ax_r_beat_q;
  assign ax_cc_r_last = ax_r_last_q;
  assign ax_cc_r_err  = ax_r_err_q;
  assign ax_cq_r_tag  = ax_r_tag_q;
  assign ax_cq_r_data = ax_r_data_q;
  assign ax_cq_r_beat = ax_r_beat_q;
  assign ax_cq_r_last = ax_r_last_q;
  assign ax_cq_r_err  = ax_r_err_q;

  // Compare the old value of an AtomicCompare
  wire [ALB_PTE_W-1:0] ax_r_old;
  wire ax_r_equal;

  assign ax_r_old = ax_amo_half[ax_r_walk] ? m_axi_rdata[ALB_AXI_DATA_W-1:ALB_PTE_W] :
      m_axi_rdata[ALB_PTE_W-1:0];
  assign ax_r_equal = ax_r_old == ax_amo_cmp[ax_r_walk];

  // Find the AtomicCompare of a write response
  wire ax_amo_b;
  wire [ALB_WALK_W-1:0] ax_b_walk;

  assign ax_amo_b  = m_axi_bvalid && (m_axi_bid != ALB_WR_ID[ALB_AXI_ID_W-1:0]);
  assign ax_b_walk = ax_id_tag[m_axi_bid[AX_ID_IDX_W-1:0]][ALB_WALK_W-1:0];

  // Finish one AtomicCompare a cycle once both its R and B have arrived
  wire [ALB_WALK_N-1:0] ax_fin_req;
  wire [ALB_WALK_N-1:0] ax_fin_grant;
  wire [ALB_WALK_W-1:0] ax_fin_walk;
  wire ax_fin;
  wire [AX_ID_IDX_W-1:0] ax_fin_id;

  assign ax_fin_req = ax_amo_busy & ax_amo_rdone & ax_amo_bdone;
  assign ax_fin = |ax_fin_req;
  assign ax_fin_id = ax_amo_id[ax_fin_walk];

  alb_rr_arb #(
      .N  (ALB_WALK_N),
      .N_W(ALB_WALK_W)
  ) u_fin_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ax_fin_req),
      .advance  (ax_fin),
      .grant    (ax_fin_grant),
      .grant_idx(ax_fin_walk)
  );

  // Update AtomicCompare slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_amo_busy  <= {ALB_WALK_N{1'b0}};
      ax_amo_rdone <= {ALB_WALK_N{1'b0}};
      ax_amo_bdone <= {ALB_WALK_N{1'b0}};
      ax_amo_equal <= {ALB_WALK_N{1'b0}};
      ax_amo_err   <= {ALB_WALK_N{1'b0}};
      ax_amo_half  <= {ALB_WALK_N{1'b0}};
      for (i = 0; i < ALB_WALK_N; i = i + 1) begin
        ax_amo_id[i]   <= {AX_ID_IDX_W{1'b0}};
        ax_amo_line[i] <= {ALB_LINE_W{1'b0}};
        ax_amo_cmp[i]  <= {ALB_PTE_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ALB_WALK_N; i = i + 1) begin
        if (ax_amo_issue && (we_ax_amo_walk == i[ALB_WALK_W-1:0])) begin
          ax_amo_busy[i] <= 1'b1;
          ax_amo_rdone[i] <= 1'b0;
          ax_amo_bdone[i] <= 1'b0;
          ax_amo_equal[i] <= 1'b0;
          ax_amo_err[i] <= 1'b0;
          ax_amo_half[i] <= we_ax_amo_addr[AX_HALF_BIT];
          ax_amo_id[i] <= ax_amo_id_new;
          ax_amo_line[i] <= we_ax_amo_addr[ALB_PA_W-1:ALB_LINE_SHIFT];
          ax_amo_cmp[i] <= we_ax_amo_cmp;
        end else begin
          if (ax_fin && ax_fin_grant[i]) begin
            ax_amo_busy[i] <= 1'b0;
          end
          if (ax_r_amo && (ax_r_walk == i[ALB_WALK_W-1:0])) begin
            ax_amo_rdone[i] <= 1'b1;
            ax_amo_equal[i] <= ax_r_equal;
            if (m_axi_rresp[1]) begin
              ax_amo_err[i] <= 1'b1;
            end
          end
          if (ax_amo_b && (ax_b_walk == i[ALB_WALK_W-1:0])) begin
            ax_amo_bdone[i] <= 1'b1;
            if (m_axi_bresp[1]) begin
              ax_amo_err[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Report a finished AtomicCompare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_we_amo_done <= 1'b0;
      ax_we_amo_done_walk <= {ALB_WALK_W{1'b0}};
      ax_we_amo_done_ok <= 1'b0;
      ax_we_amo_done_err <= 1'b0;
    end else begin
      ax_we_amo_done <= ax_fin;
      if (ax_fin) begin
        ax_we_amo_done_walk <= ax_fin_walk;
        ax_we_amo_done_ok <= ax_amo_equal[ax_fin_walk] && !ax_amo_err[ax_fin_walk];
        ax_we_amo_done_err <= ax_amo_err[ax_fin_walk];
      end
    end
  end

  // Invalidate the line of an AtomicCompare in the cycle after its issue
  // Memory can make the update as soon as the AW leaves, so a fill read earlier must not hand its
  // beats to a walk from then on. The read hold covers the line from the same cycle.
  reg ax_inv_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_inv_q <= 1'b0;
      ax_lb_inv_line <= {ALB_LINE_W{1'b0}};
    end else begin
      ax_inv_q <= ax_amo_issue;
      if (ax_amo_issue) begin
        ax_lb_inv_line <= we_ax_amo_addr[ALB_PA_W-1:ALB_LINE_SHIFT];
      end
    end
  end

  assign ax_lb_inv_valid = ax_inv_q;

  // Allocate and free IDs
  wire [ALB_RD_IDS-1:0] ax_id_set;
  wire [ALB_RD_IDS-1:0] ax_id_clr;
  wire ax_r_lb_end;

  assign ax_id_set = (ax_rd_issue ? ({{(ALB_RD_IDS - 1) {1'b0}}, 1'b1} << ax_rd_id) :
      {ALB_RD_IDS{1'b0}}) | (ax_amo_issue ? ({{(ALB_RD_IDS - 1) {1'b0}}, 1'b1} << ax_amo_id_new) :
      {ALB_RD_IDS{1'b0}});
  assign ax_id_clr = (ax_r_read_end ? ({{(ALB_RD_IDS - 1) {1'b0}}, 1'b1} << ax_r_id) :
      {ALB_RD_IDS{1'b0}}) | (ax_fin ? ({{(ALB_RD_IDS - 1) {1'b0}}, 1'b1} << ax_fin_id) :
      {ALB_RD_IDS{1'b0}});
  assign ax_r_lb_end = ax_r_read_end && (ax_r_src == AX_SRC_LB);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_id_busy <= {ALB_RD_IDS{1'b0}};
      ax_walk_ids <= {AX_ID_CNT_W{1'b0}};
      for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
        ax_id_src[i]  <= AX_SRC_LB;
        ax_id_tag[i]  <= {ALB_RD_TAG_W{1'b0}};
        ax_id_beat[i] <= {ALB_BEAT_IDX_W{1'b0}};
      end
    end else begin
      ax_id_busy <= (ax_id_busy & ~ax_id_clr) | ax_id_set;
      ax_walk_ids <= ax_walk_ids + {{(AX_ID_CNT_W - 1) {1'b0}}, ax_rd_issue_lb} +
          {{(AX_ID_CNT_W - 1) {1'b0}}, ax_amo_issue} - {{(AX_ID_CNT_W - 1) {1'b0}}, ax_r_lb_end} -
          {{(AX_ID_CNT_W - 1) {1'b0}}, ax_fin};
      if (m_axi_rvalid) begin
        ax_id_beat[ax_r_id] <= ax_r_beat_now + 1'b1;
      end
      if (ax_rd_issue) begin
        ax_id_src[ax_rd_id] <= ax_rd_grant_idx;
        ax_id_tag[ax_rd_id] <= ax_rd_tag;
        ax_id_beat[ax_rd_id] <= ax_rd_issue_lb ?
            lb_ax_rd_addr[ALB_LINE_SHIFT-1:AX_BEAT_SHIFT] : {ALB_BEAT_IDX_W{1'b0}};
      end
      if (ax_amo_issue) begin
        ax_id_src[ax_amo_id_new] <= AX_SRC_AMO;
        ax_id_tag[ax_amo_id_new] <= {{(ALB_RD_TAG_W - ALB_WALK_W) {1'b0}}, we_ax_amo_walk};
      end
    end
  end

  // Take R and B from the first cycle after reset, never while in reset
  reg ax_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_live_q <= 1'b0;
    end else begin
      ax_live_q <= 1'b1;
    end
  end

  assign m_axi_rready = ax_live_q;
  assign m_axi_bready = ax_live_q;

endmodule
