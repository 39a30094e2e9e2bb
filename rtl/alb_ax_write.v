// Memory-master writes

module alb_ax_write (
    clk,
    rst_n,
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
    we_ax_amo_valid,
    ax_we_amo_ready,
    we_ax_amo_walk,
    we_ax_amo_addr,
    we_ax_amo_cmp,
    we_ax_amo_swap,
    sn_ax_ac_inv,
    ax_id_any,
    ax_rd_issue,
    ax_rd_issue_lb,
    ax_rd_id,
    ax_amo_id_new,
    ax_walk_ids,
    ax_walk_room,
    ax_amo_busy,
    ax_amo_issue,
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
    m_axi_bid,
    m_axi_bresp
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Write ports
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

  // Plain write ports
  input wire cq_ax_wr_valid;
  output wire ax_cq_wr_ready;
  // The strobes place the bytes within the 16-byte beat
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] cq_ax_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] cq_ax_wr_data;
  input wire cq_ax_wr_beats;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] cq_ax_wr_strb;
  output reg ax_cq_wr_done;
  output reg ax_cq_wr_err;
  input wire fq_ax_wr_valid;
  output wire ax_fq_wr_ready;
  // The strobes place the bytes within the 16-byte beat
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] fq_ax_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  input wire fq_ax_wr_beats;
  input wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  output reg ax_fq_wr_done;
  output reg ax_fq_wr_err;

  // AtomicCompare port
  input wire we_ax_amo_valid;
  output wire ax_we_amo_ready;
  input wire [ALB_WALK_W-1:0] we_ax_amo_walk;
  input wire [ALB_PA_W-1:0] we_ax_amo_addr;
  input wire [ALB_PTE_W-1:0] we_ax_amo_cmp;
  input wire [ALB_PTE_W-1:0] we_ax_amo_swap;
  input wire sn_ax_ac_inv;

  // IDs and AtomicCompare slots
  input wire ax_id_any;
  input wire ax_rd_issue;
  input wire ax_rd_issue_lb;
  input wire [AX_ID_IDX_W-1:0] ax_rd_id;
  input wire [AX_ID_IDX_W-1:0] ax_amo_id_new;
  input wire [AX_ID_CNT_W-1:0] ax_walk_ids;
  input wire ax_walk_room;
  input wire [ALB_WALK_N-1:0] ax_amo_busy;
  output wire ax_amo_issue;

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
  input wire [ALB_AXI_ID_W-1:0] m_axi_bid;
  // Only bit 1 of a response separates an error
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */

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

endmodule
