// Line-buffer read queue

module alb_lb_read (
    clk,
    rst_n,
    lb_new_valid,
    lb_new_idx,
    lb_new_at,
    lb_new_line,
    lb_new_beat,
    lb_again_oh,
    lb_reissue,
    lb_r_line_oh,
    lb_tag_flat,
    lb_crit_flat,
    lb_ax_rd_valid,
    ax_lb_rd_ready,
    lb_ax_rd_addr,
    lb_ax_rd_tag,
    lb_rd_unissued
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LB_BEAT_SHIFT = ALB_LINE_SHIFT - ALB_BEAT_IDX_W;

  input wire clk;
  input wire rst_n;

  // Allocation of the previous cycle
  input wire lb_new_valid;
  input wire [ALB_LB_W-1:0] lb_new_idx;
  input wire [ALB_LB_N-1:0] lb_new_at;
  input wire [ALB_LINE_W-1:0] lb_new_line;
  input wire [ALB_BEAT_IDX_W-1:0] lb_new_beat;

  // Lines read again
  input wire [ALB_LB_N-1:0] lb_again_oh;
  input wire lb_reissue;
  input wire [ALB_LB_N-1:0] lb_r_line_oh;

  // Line tags and critical beats
  input wire [ALB_LB_N*ALB_LINE_W-1:0] lb_tag_flat;
  input wire [ALB_LB_N*ALB_BEAT_IDX_W-1:0] lb_crit_flat;

  // Line reads to the memory master
  output wire lb_ax_rd_valid;
  input wire ax_lb_rd_ready;
  output wire [ALB_PA_W-1:0] lb_ax_rd_addr;
  output wire [ALB_RD_TAG_W-1:0] lb_ax_rd_tag;

  // Lines whose read is not yet issued
  output wire [ALB_LB_N-1:0] lb_rd_unissued;

  reg [ALB_LB_N-1:0] lb_rd_pend;
  reg lb_rdq_valid;
  reg [ALB_RD_TAG_W-1:0] lb_rdq_tag;
  reg [ALB_PA_W-1:0] lb_rdq_addr;

  // Spare from poisoning a filling line whose read is not yet issued, because the read is held
  // until the invalidation is over and returns the new data
  wire lb_rdq_taken;

  wire lb_new_taken;

  assign lb_rdq_taken = lb_rdq_valid && ax_lb_rd_ready;
  assign lb_new_taken = lb_new_valid && !lb_rdq_valid && ax_lb_rd_ready;
  assign lb_rd_unissued = lb_rd_pend | lb_again_oh |
      (lb_new_taken ? {ALB_LB_N{1'b0}} : lb_new_at) |
      ((lb_rdq_valid && !lb_rdq_taken) ?
      ({{(ALB_LB_N - 1) {1'b0}}, 1'b1} << lb_rdq_tag[ALB_LB_W-1:0]) : {ALB_LB_N{1'b0}});

  // Offer the read of this cycle's allocation straight from its registers while the
  // queue's output register is empty, so the read leaves as early as from a read register. The
  // address select is that register's valid flop, to keep the allocation decision off the
  // memory master's hold compare.
  assign lb_ax_rd_valid = lb_new_valid || lb_rdq_valid;
  assign lb_ax_rd_tag = lb_rdq_valid ? lb_rdq_tag : lb_new_idx;
  assign lb_ax_rd_addr = lb_rdq_valid ? lb_rdq_addr :
      {lb_new_line, lb_new_beat, {LB_BEAT_SHIFT{1'b0}}};

  // Queue line reads; a new read that is not taken moves to the queue's output register, and a
  // refused read there is rotated to the back so that a read held by a hazard does not block
  // the others
  wire [ALB_LB_N-1:0] lb_pend_oh;
  wire [ALB_LB_W-1:0] lb_pend_idx;
  wire lb_pend_any;
  wire lb_new_keep;
  wire lb_rd_load;
  wire lb_rd_rotate;
  wire lb_rd_from_pend;
  reg [ALB_LB_N-1:0] lb_rd_back;

  assign lb_pend_any = |lb_rd_pend;
  assign lb_new_keep = lb_new_valid && !lb_new_taken;
  assign lb_rd_load = lb_new_keep || !lb_rdq_valid || lb_rdq_taken || lb_pend_any;
  assign lb_rd_rotate = lb_rdq_valid && !lb_rdq_taken && lb_rd_load;
  assign lb_rd_from_pend = lb_rd_load && !lb_new_keep && lb_pend_any;

  alb_rr_arb #(
      .N  (ALB_LB_N),
      .N_W(ALB_LB_W)
  ) u_read_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (lb_rd_pend),
      .advance  (lb_rd_from_pend),
      .grant    (lb_pend_oh),
      .grant_idx(lb_pend_idx)
  );

  always @(*) begin
    lb_rd_back = {ALB_LB_N{1'b0}};
    if (lb_rd_rotate) begin
      lb_rd_back[lb_rdq_tag] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_rd_pend <= {ALB_LB_N{1'b0}};
      lb_rdq_valid <= 1'b0;
      lb_rdq_tag <= {ALB_RD_TAG_W{1'b0}};
      lb_rdq_addr <= {ALB_PA_W{1'b0}};
    end else begin
      lb_rd_pend <= (lb_rd_pend & ~(lb_rd_from_pend ? lb_pend_oh : {ALB_LB_N{1'b0}})) |
          lb_rd_back | (lb_reissue ? lb_r_line_oh : {ALB_LB_N{1'b0}}) | lb_again_oh;
      if (lb_rd_load) begin
        lb_rdq_valid <= lb_new_keep || lb_pend_any;
        if (lb_new_keep) begin
          lb_rdq_tag  <= lb_new_idx;
          lb_rdq_addr <= {lb_new_line, lb_new_beat, {LB_BEAT_SHIFT{1'b0}}};
        end else begin
          lb_rdq_tag  <= lb_pend_idx;
          lb_rdq_addr <= {lb_tag_flat[lb_pend_idx*ALB_LINE_W+:ALB_LINE_W],
                          lb_crit_flat[lb_pend_idx*ALB_BEAT_IDX_W+:ALB_BEAT_IDX_W], {LB_BEAT_SHIFT{1'b0}}};
        end
      end
    end
  end

endmodule
