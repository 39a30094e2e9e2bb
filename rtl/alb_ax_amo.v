// Memory-master AtomicCompare slots and line hold

module alb_ax_amo (
    clk,
    rst_n,
    ax_rd_line,
    sn_ax_win_valid,
    sn_ax_win_line,
    ax_rd_held,
    ax_amo_issue,
    we_ax_amo_walk,
    we_ax_amo_addr,
    we_ax_amo_cmp,
    ax_amo_id_new,
    ax_amo_busy,
    ax_r_amo,
    ax_r_walk,
    m_axi_rdata,
    m_axi_rresp,
    ax_amo_b,
    ax_b_walk,
    m_axi_bresp,
    ax_fin,
    ax_fin_id,
    ax_we_amo_done,
    ax_we_amo_done_walk,
    ax_we_amo_done_ok,
    ax_we_amo_done_err,
    ax_lb_inv_valid,
    ax_lb_inv_line
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Read ports
  localparam AX_RD_PORTS = 3;

  // ID pool
  localparam AX_ID_IDX_W = ALB_RD_TAG_W;

  // Fixed transfer attributes
  localparam AX_BEAT_SHIFT = ALB_LINE_SHIFT - ALB_BEAT_IDX_W;
  localparam AX_HALF_BIT = AX_BEAT_SHIFT - 1;

  input wire clk;
  input wire rst_n;

  // Read lines and snoop windows
  input wire [AX_RD_PORTS*ALB_LINE_W-1:0] ax_rd_line;
  input wire [ALB_SNP_WIN_N-1:0] sn_ax_win_valid;
  input wire [ALB_SNP_WIN_N*ALB_LINE_W-1:0] sn_ax_win_line;
  output reg [AX_RD_PORTS-1:0] ax_rd_held;

  // AtomicCompare issue
  input wire ax_amo_issue;
  input wire [ALB_WALK_W-1:0] we_ax_amo_walk;
  // Only the line and the half of the beat are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] we_ax_amo_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_PTE_W-1:0] we_ax_amo_cmp;
  input wire [AX_ID_IDX_W-1:0] ax_amo_id_new;
  output reg [ALB_WALK_N-1:0] ax_amo_busy;

  // R and B of AtomicCompares
  input wire ax_r_amo;
  input wire [ALB_WALK_W-1:0] ax_r_walk;
  input wire [ALB_AXI_DATA_W-1:0] m_axi_rdata;
  // Only bit 1 of a response separates an error
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ax_amo_b;
  input wire [ALB_WALK_W-1:0] ax_b_walk;
  // Only bit 1 of a response separates an error
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Finished AtomicCompares
  output wire ax_fin;
  output wire [AX_ID_IDX_W-1:0] ax_fin_id;
  output reg ax_we_amo_done;
  output reg [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  output reg ax_we_amo_done_ok;
  output reg ax_we_amo_done_err;
  output wire ax_lb_inv_valid;
  output reg [ALB_LINE_W-1:0] ax_lb_inv_line;

  // AtomicCompare slots, one per walk
  reg [ALB_WALK_N-1:0] ax_amo_rdone;
  reg [ALB_WALK_N-1:0] ax_amo_bdone;
  reg [ALB_WALK_N-1:0] ax_amo_equal;
  reg [ALB_WALK_N-1:0] ax_amo_err;
  reg [ALB_WALK_N-1:0] ax_amo_half;
  reg [AX_ID_IDX_W-1:0] ax_amo_id[0:ALB_WALK_N-1];
  reg [ALB_LINE_W-1:0] ax_amo_line[0:ALB_WALK_N-1];
  reg [ALB_PTE_W-1:0] ax_amo_cmp[0:ALB_WALK_N-1];

  integer i;

  // Hold reads to lines with an AtomicCompare outstanding or inside a snoop window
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

  // Compare the old value of an AtomicCompare
  wire [ALB_PTE_W-1:0] ax_r_old;
  wire ax_r_equal;

  assign ax_r_old = ax_amo_half[ax_r_walk] ? m_axi_rdata[ALB_AXI_DATA_W-1:ALB_PTE_W] :
      m_axi_rdata[ALB_PTE_W-1:0];
  assign ax_r_equal = ax_r_old == ax_amo_cmp[ax_r_walk];

  // Finish one AtomicCompare a cycle once both its R and B have arrived
  wire [ALB_WALK_N-1:0] ax_fin_req;
  wire [ALB_WALK_N-1:0] ax_fin_grant;
  wire [ALB_WALK_W-1:0] ax_fin_walk;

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
        ax_we_amo_done_ok   <= ax_amo_equal[ax_fin_walk] && !ax_amo_err[ax_fin_walk];
        ax_we_amo_done_err  <= ax_amo_err[ax_fin_walk];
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

endmodule
