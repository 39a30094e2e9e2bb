// AXI memory master

module alb_axi_master (
    clk,
    rst_n,
    lb_ax_rd_valid,
    ax_lb_rd_ready,
    lb_ax_rd_addr,
    lb_ax_rd_tag,
    ax_lb_rd_id,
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

  // ID pool
  localparam AX_ID_IDX_W = ALB_RD_TAG_W;
  localparam AX_ID_CNT_W = ALB_RD_TAG_W + 1;
  localparam [AX_ID_CNT_W-1:0] AX_WALK_IDS = ALB_RD_IDS - ALB_RD_IDS_KEPT;

  // Fixed transfer attributes
  localparam AX_BEAT_SHIFT = ALB_LINE_SHIFT - ALB_BEAT_IDX_W;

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
  output wire [ALB_RD_TAG_W-1:0] ax_lb_rd_id;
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
  output wire ax_we_amo_done;
  output wire [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  output wire ax_we_amo_done_ok;
  output wire ax_we_amo_done_err;
  output wire ax_lb_inv_valid;
  output wire [ALB_LINE_W-1:0] ax_lb_inv_line;
  input wire sn_ax_ac_inv;

  // Plain write ports
  input wire cq_ax_wr_valid;
  output wire ax_cq_wr_ready;
  input wire [ALB_PA_W-1:0] cq_ax_wr_addr;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] cq_ax_wr_data;
  input wire cq_ax_wr_beats;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] cq_ax_wr_strb;
  output wire ax_cq_wr_done;
  output wire ax_cq_wr_err;
  input wire fq_ax_wr_valid;
  output wire ax_fq_wr_ready;
  input wire [ALB_PA_W-1:0] fq_ax_wr_addr;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  input wire fq_ax_wr_beats;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  output wire ax_fq_wr_done;
  output wire ax_fq_wr_err;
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
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;

  // ID table
  reg [ALB_RD_IDS-1:0] ax_id_busy;
  reg [AX_SRC_W-1:0] ax_id_src[0:ALB_RD_IDS-1];
  reg [ALB_RD_TAG_W-1:0] ax_id_tag[0:ALB_RD_IDS-1];
  reg [ALB_BEAT_IDX_W-1:0] ax_id_beat[0:ALB_RD_IDS-1];
  reg [AX_ID_CNT_W-1:0] ax_walk_ids;

  // AtomicCompare slots
  wire [ALB_WALK_N-1:0] ax_amo_busy;
  wire ax_amo_issue;
  wire ax_fin;
  wire [AX_ID_IDX_W-1:0] ax_fin_id;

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

  // Lines and requests of the read ports
  wire [AX_RD_PORTS*ALB_LINE_W-1:0] ax_rd_line;
  wire [AX_RD_PORTS-1:0] ax_rd_valid;
  wire [AX_RD_PORTS-1:0] ax_rd_held;

  assign ax_rd_valid = {cq_ax_rd_valid, cc_ax_rd_valid, lb_ax_rd_valid};
  assign ax_rd_line = {
    cq_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT],
    cc_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT],
    lb_ax_rd_addr[ALB_PA_W-1:ALB_LINE_SHIFT]
  };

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

  // Leave the last free ID and the last walk ID to a waiting AtomicCompare. Reads win a tie for
  // an ID, so without this the fills of walks that keep replaying could take every ID that frees
  // and hold off the AtomicCompare, and with it a SYNC that waits for it.
  wire [ALB_RD_IDS-1:0] ax_id_free;
  wire ax_id_spare;
  wire ax_walk_spare;
  wire ax_rd_id_ok;
  wire ax_lb_room;

  assign ax_id_free = ~ax_id_busy;
  assign ax_id_spare = (ax_id_free & (ax_id_free - 1'b1)) != {ALB_RD_IDS{1'b0}};
  assign ax_walk_spare = (ax_walk_ids + 1'b1) < AX_WALK_IDS;
  assign ax_rd_id_ok = ax_id_any && (ax_id_spare || !we_ax_amo_valid);
  assign ax_lb_room = we_ax_amo_valid ? ax_walk_spare : ax_walk_room;
  assign ax_rd_req = ax_rd_valid & ~ax_rd_held & {AX_RD_PORTS{ax_ar_free && ax_rd_id_ok}} &
      {1'b1, 1'b1, ax_lb_room};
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
  assign ax_lb_rd_id = ax_rd_id;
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

  // Arbitrate and issue the writes
  alb_ax_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .cq_ax_wr_valid (cq_ax_wr_valid),
      .ax_cq_wr_ready (ax_cq_wr_ready),
      .cq_ax_wr_addr  (cq_ax_wr_addr),
      .cq_ax_wr_data  (cq_ax_wr_data),
      .cq_ax_wr_beats (cq_ax_wr_beats),
      .cq_ax_wr_strb  (cq_ax_wr_strb),
      .ax_cq_wr_done  (ax_cq_wr_done),
      .ax_cq_wr_err   (ax_cq_wr_err),
      .fq_ax_wr_valid (fq_ax_wr_valid),
      .ax_fq_wr_ready (ax_fq_wr_ready),
      .fq_ax_wr_addr  (fq_ax_wr_addr),
      .fq_ax_wr_data  (fq_ax_wr_data),
      .fq_ax_wr_beats (fq_ax_wr_beats),
      .fq_ax_wr_strb  (fq_ax_wr_strb),
      .ax_fq_wr_done  (ax_fq_wr_done),
      .ax_fq_wr_err   (ax_fq_wr_err),
      .we_ax_amo_valid(we_ax_amo_valid),
      .ax_we_amo_ready(ax_we_amo_ready),
      .we_ax_amo_walk (we_ax_amo_walk),
      .we_ax_amo_addr (we_ax_amo_addr),
      .we_ax_amo_cmp  (we_ax_amo_cmp),
      .we_ax_amo_swap (we_ax_amo_swap),
      .sn_ax_ac_inv   (sn_ax_ac_inv),
      .ax_id_any      (ax_id_any),
      .ax_rd_issue    (ax_rd_issue),
      .ax_rd_issue_lb (ax_rd_issue_lb),
      .ax_rd_id       (ax_rd_id),
      .ax_amo_id_new  (ax_amo_id_new),
      .ax_walk_ids    (ax_walk_ids),
      .ax_walk_room   (ax_walk_room),
      .ax_amo_busy    (ax_amo_busy),
      .ax_amo_issue   (ax_amo_issue),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awatop   (m_axi_awatop),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp)
  );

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

  // Find the AtomicCompare of a write response
  wire ax_amo_b;
  wire [ALB_WALK_W-1:0] ax_b_walk;

  assign ax_amo_b  = m_axi_bvalid && (m_axi_bid != ALB_WR_ID[ALB_AXI_ID_W-1:0]);
  assign ax_b_walk = ax_id_tag[m_axi_bid[AX_ID_IDX_W-1:0]][ALB_WALK_W-1:0];

  // AtomicCompare slots and the line hold
  alb_ax_amo u_amo (
      .clk                (clk),
      .rst_n              (rst_n),
      .ax_rd_line         (ax_rd_line),
      .sn_ax_win_valid    (sn_ax_win_valid),
      .sn_ax_win_line     (sn_ax_win_line),
      .ax_rd_held         (ax_rd_held),
      .ax_amo_issue       (ax_amo_issue),
      .we_ax_amo_walk     (we_ax_amo_walk),
      .we_ax_amo_addr     (we_ax_amo_addr),
      .we_ax_amo_cmp      (we_ax_amo_cmp),
      .ax_amo_id_new      (ax_amo_id_new),
      .ax_amo_busy        (ax_amo_busy),
      .ax_r_amo           (ax_r_amo),
      .ax_r_walk          (ax_r_walk),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .ax_amo_b           (ax_amo_b),
      .ax_b_walk          (ax_b_walk),
      .m_axi_bresp        (m_axi_bresp),
      .ax_fin             (ax_fin),
      .ax_fin_id          (ax_fin_id),
      .ax_we_amo_done     (ax_we_amo_done),
      .ax_we_amo_done_walk(ax_we_amo_done_walk),
      .ax_we_amo_done_ok  (ax_we_amo_done_ok),
      .ax_we_amo_done_err (ax_we_amo_done_err),
      .ax_lb_inv_valid    (ax_lb_inv_valid),
      .ax_lb_inv_line     (ax_lb_inv_line)
  );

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
      ax_id_busy  <= {ALB_RD_IDS{1'b0}};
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
