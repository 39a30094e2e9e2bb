// Snoop unit

module alb_snoop (
    clk,
    rst_n,
    snp_ac_valid,
    snp_ac_ready,
    snp_ac_addr,
    snp_ac_kind,
    snp_cr_valid,
    snp_cr_ready,
    wc_busy,
    rg_cc_base,
    sn_lb_inv_valid,
    sn_lb_inv_line,
    sn_cc_inv_valid,
    sn_cc_inv_line,
    sn_wc_inv_valid,
    sn_wc_inv_line,
    sn_we_inv_valid,
    sn_we_inv_line,
    sn_pb_inv_valid,
    sn_pb_inv_ctxid,
    sn_ax_win_valid,
    sn_ax_win_line
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Cycles from application after which the walk-cache cascade has ended
  parameter CASCADE_CYCLES = 11;

  localparam SLOT_N = ALB_SNP_WIN_N;
  localparam SLOT_W = 2;
  localparam COUNT_W = SLOT_W + 1;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_FIRST = 4'd3;
  localparam [AGE_W-1:0] AGE_LAST = CASCADE_CYCLES;

  input wire clk;
  input wire rst_n;

  // Snoop port
  input wire snp_ac_valid;
  output reg snp_ac_ready;
  // Bits below the line are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] snp_ac_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire snp_ac_kind;
  output wire snp_cr_valid;
  input wire snp_cr_ready;

  // Walk-cache cascade in progress
  input wire wc_busy;

  // Context table base, whose low bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] rg_cc_base;
  /* verilator lint_on UNUSEDSIGNAL */

  // Application to the holders
  output wire sn_lb_inv_valid;
  output wire [ALB_LINE_W-1:0] sn_lb_inv_line;
  output wire sn_cc_inv_valid;
  output wire [ALB_LINE_W-1:0] sn_cc_inv_line;
  output wire sn_wc_inv_valid;
  output wire [ALB_LINE_W-1:0] sn_wc_inv_line;
  output wire sn_we_inv_valid;
  output wire [ALB_LINE_W-1:0] sn_we_inv_line;
  output wire sn_pb_inv_valid;
  output wire [ALB_CTXID_W-1:0] sn_pb_inv_ctxid;

  // Held lines for the read hold of the memory master
  output reg [ALB_SNP_WIN_N-1:0] sn_ax_win_valid;
  output reg [ALB_SNP_WIN_N*ALB_LINE_W-1:0] sn_ax_win_line;

  // Snoops from AC to CR, in AC order
  reg [SLOT_N-1:0] q_valid;
  reg [SLOT_N-1:0] q_inv;
  reg [SLOT_N-1:0] q_done;
  reg [ALB_LINE_W-1:0] q_line[0:SLOT_N-1];
  reg [AGE_W-1:0] q_age[0:SLOT_N-1];
  reg [SLOT_W-1:0] head_q;
  reg [SLOT_W-1:0] tail_q;
  reg [COUNT_W-1:0] count_q;

  // Application register
  reg ap_valid_q;
  reg [ALB_LINE_W-1:0] ap_line_q;
  reg ap_table_q;
  reg [ALB_CTXID_W-1:0] ap_ctxid_q;
  wire [ALB_LINE_W-1:0] base_line;
  wire [ALB_LINE_W-ALB_CTXID_W-1:0] base_high_next;
  wire ac_low_below;
  wire ac_table;

  wire ac_fire;
  wire ac_inv;
  wire [ALB_LINE_W-1:0] ac_line;
  wire cr_fire;
  wire [COUNT_W-1:0] count_next;
  reg [SLOT_N-1:0] q_finish;
  integer i;

  assign ac_fire = snp_ac_valid && snp_ac_ready;
  assign ac_inv = ac_fire && snp_ac_kind;
  assign ac_line = snp_ac_addr[ALB_PA_W-1:ALB_LINE_SHIFT];
  assign snp_cr_valid = q_valid[head_q] && q_done[head_q];
  assign cr_fire = snp_cr_valid && snp_cr_ready;

  // Count the snoops awaiting CR and take AC while fewer than four
  assign count_next = count_q + {{SLOT_W{1'b0}}, ac_fire} - {{SLOT_W{1'b0}}, cr_fire};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      snp_ac_ready <= 1'b0;
      head_q <= {SLOT_W{1'b0}};
      tail_q <= {SLOT_W{1'b0}};
    end else begin
      count_q <= count_next;
      snp_ac_ready <= (count_next < SLOT_N[COUNT_W-1:0]);
      head_q <= head_q + {{(SLOT_W - 1) {1'b0}}, cr_fire};
      tail_q <= tail_q + {{(SLOT_W - 1) {1'b0}}, ac_fire};
    end
  end

  // Finish an invalidating snoop once the holders have applied it
  // The walk cache is idle from the third cycle after application only when the cascade has
  // ended, and no cascade runs longer than CASCADE_CYCLES, so a busy walk cache never holds a CR.
  always @(*) begin
    for (i = 0; i < SLOT_N; i = i + 1) begin
      q_finish[i] = q_valid[i] && !q_done[i] &&
                    (((q_age[i] >= AGE_FIRST) && !wc_busy) || (q_age[i] >= AGE_LAST));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= {SLOT_N{1'b0}};
      q_inv   <= {SLOT_N{1'b0}};
      q_done  <= {SLOT_N{1'b0}};
      for (i = 0; i < SLOT_N; i = i + 1) begin
        q_age[i] <= {AGE_W{1'b0}};
      end
    end else begin
      for (i = 0; i < SLOT_N; i = i + 1) begin
        if (ac_fire && (tail_q == i[SLOT_W-1:0])) begin
          q_valid[i] <= 1'b1;
          q_inv[i]   <= snp_ac_kind;
          q_done[i]  <= !snp_ac_kind;
          q_age[i]   <= {AGE_W{1'b0}};
        end else begin
          if (cr_fire && (head_q == i[SLOT_W-1:0])) begin
            q_valid[i] <= 1'b0;
            q_inv[i]   <= 1'b0;
            q_done[i]  <= 1'b0;
          end else if (q_finish[i]) begin
            q_done[i] <= 1'b1;
          end
          if (q_valid[i] && !q_done[i] && (q_age[i] != AGE_LAST)) begin
            q_age[i] <= q_age[i] + 1'b1;
          end
        end
      end
    end
  end

  // Line payload needs no reset because the valid bit qualifies it
  always @(posedge clk) begin
    if (ac_fire) begin
      q_line[tail_q] <= ac_line;
    end
  end

  // Apply an invalidating snoop to every holder in the cycle after AC
  // Find the context entry held in the line, one entry per line of the table
  // The high part is compared with the base and the base plus one, both from flops, to keep the
  // long subtraction off the path from the snoop port.
  assign base_line = rg_cc_base[ALB_PA_W-1:ALB_LINE_SHIFT];
  assign base_high_next = base_line[ALB_LINE_W-1:ALB_CTXID_W] + 1'b1;
  assign ac_low_below = ac_line[ALB_CTXID_W-1:0] < base_line[ALB_CTXID_W-1:0];
  assign ac_table = ac_low_below ? (ac_line[ALB_LINE_W-1:ALB_CTXID_W] == base_high_next) :
                                   (ac_line[ALB_LINE_W-1:ALB_CTXID_W] ==
                                    base_line[ALB_LINE_W-1:ALB_CTXID_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_valid_q <= 1'b0;
      ap_line_q  <= {ALB_LINE_W{1'b0}};
      ap_table_q <= 1'b0;
      ap_ctxid_q <= {ALB_CTXID_W{1'b0}};
    end else begin
      ap_valid_q <= ac_inv;
      if (ac_inv) begin
        ap_line_q  <= ac_line;
        ap_table_q <= ac_table;
        ap_ctxid_q <= ac_line[ALB_CTXID_W-1:0] - base_line[ALB_CTXID_W-1:0];
      end
    end
  end

  assign sn_lb_inv_valid = ap_valid_q;
  assign sn_lb_inv_line = ap_line_q;
  assign sn_cc_inv_valid = ap_valid_q;
  assign sn_cc_inv_line = ap_line_q;
  assign sn_wc_inv_valid = ap_valid_q;
  assign sn_wc_inv_line = ap_line_q;
  assign sn_we_inv_valid = ap_valid_q;
  assign sn_we_inv_line = ap_line_q;
  assign sn_pb_inv_valid = ap_valid_q && ap_table_q;
  assign sn_pb_inv_ctxid = ap_ctxid_q;

  // Hold the line from the cycle after the AC handshake to the CR handshake
  // A read chosen in the cycle of the AC handshake is not held, to keep the snoop port off the
  // read issue path. Its fill is poisoned by the application in the next cycle.
  always @(*) begin
    for (i = 0; i < SLOT_N; i = i + 1) begin
      sn_ax_win_valid[i] = q_valid[i] && q_inv[i];
      sn_ax_win_line[i*ALB_LINE_W+:ALB_LINE_W] = q_line[i];
    end
  end

endmodule
