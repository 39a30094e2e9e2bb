// Line buffer proof properties

module alb_line_buf_prop #(
    parameter int PA_W = 56,
    parameter int LINE_W = 50,
    parameter int LINE_SHIFT = 6,
    parameter int TAG_W = 5,
    parameter int WALK_N = 16
) (
    input logic clk,
    input logic rst_n,
    input logic lb_ax_rd_valid,
    input logic ax_lb_rd_ready,
    input logic [PA_W-1:0] lb_ax_rd_addr,
    input logic [TAG_W-1:0] lb_ax_rd_tag,
    input logic ax_lb_r_valid,
    input logic [TAG_W-1:0] ax_lb_r_tag,
    input logic ax_lb_r_last,
    input logic ax_lb_r_err,
    input logic ax_lb_inv_valid,
    input logic [LINE_W-1:0] ax_lb_inv_line,
    input logic sn_lb_inv_valid,
    input logic [LINE_W-1:0] sn_lb_inv_line,
    input logic cq_inv_all,
    input logic lb_we_beat_valid,
    input logic [WALK_N-1:0] lb_we_beat_walks
);

  localparam int TAG_N = 1 << TAG_W;

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  logic f_issue;
  logic f_end;
  logic [LINE_W-1:0] f_issue_line;

  assign f_issue = lb_ax_rd_valid && ax_lb_rd_ready;
  assign f_end = ax_lb_r_valid && ax_lb_r_last;
  assign f_issue_line = lb_ax_rd_addr[PA_W-1:LINE_SHIFT];

  // Track the reads in flight, and which of them read the tracked line
  logic [LINE_W-1:0] f_line_q;
  logic [TAG_N-1:0] f_open_q;
  logic [TAG_N-1:0] f_on_line_q;

  always @(posedge clk) f_line_q <= f_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_open_q <= '0;
      f_on_line_q <= '0;
    end else begin
      for (int t = 0; t < TAG_N; t++) begin
        if (f_issue && lb_ax_rd_tag == t) begin
          f_open_q[t] <= 1'b1;
          f_on_line_q[t] <= f_issue_line == f_line_q;
        end else if (f_end && ax_lb_r_tag == t) begin
          f_open_q[t] <= 1'b0;
          f_on_line_q[t] <= 1'b0;
        end
      end
    end
  end

  // The memory master returns beats only for reads in flight
  always @(*) begin
    if (rst_n && ax_lb_r_valid) assume (f_open_q[ax_lb_r_tag]);
  end

  // Issue a read of a line only while no other read of it is in flight, and never reuse the tag
  // of a read in flight
  a_one_fill :
  assert property (@(posedge clk) !rst_n || !f_issue || f_issue_line != f_line_q ||
      f_on_line_q == '0);
  a_tag_free :
  assert property (@(posedge clk) !rst_n || !f_issue || !f_open_q[lb_ax_rd_tag]);

  // Poison the tracked read from an invalidation of its line in or after its issue cycle, or
  // from an error beat
  logic [TAG_W-1:0] f_tag_q;
  logic [LINE_W-1:0] f_read_line_q;
  logic f_poison_q;
  logic f_inv;

  always @(posedge clk) f_tag_q <= f_tag_q;

  assign f_inv = cq_inv_all || (ax_lb_inv_valid && ax_lb_inv_line == f_read_line_q) ||
      (sn_lb_inv_valid && sn_lb_inv_line == f_read_line_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_read_line_q <= '0;
      f_poison_q <= 1'b0;
    end else if (f_issue && lb_ax_rd_tag == f_tag_q) begin
      f_read_line_q <= f_issue_line;
      f_poison_q <= cq_inv_all || (ax_lb_inv_valid && ax_lb_inv_line == f_issue_line) ||
          (sn_lb_inv_valid && sn_lb_inv_line == f_issue_line);
    end else if (f_open_q[f_tag_q]) begin
      f_poison_q <= f_poison_q || f_inv || (ax_lb_r_valid && ax_lb_r_tag == f_tag_q && ax_lb_r_err);
    end
  end

  // Deliver no beat of the tracked read after its poison
  a_poison :
  assert property (@(posedge clk) !rst_n || !ax_lb_r_valid || ax_lb_r_tag != f_tag_q || !f_poison_q ||
      (!lb_we_beat_valid && lb_we_beat_walks == '0));

endmodule

bind alb_line_buf alb_line_buf_prop #(
    .PA_W(ALB_PA_W),
    .LINE_W(ALB_LINE_W),
    .LINE_SHIFT(ALB_LINE_SHIFT),
    .TAG_W(ALB_RD_TAG_W),
    .WALK_N(ALB_WALK_N)
) u_prop (
    .clk             (clk),
    .rst_n           (rst_n),
    .lb_ax_rd_valid  (lb_ax_rd_valid),
    .ax_lb_rd_ready  (ax_lb_rd_ready),
    .lb_ax_rd_addr   (lb_ax_rd_addr),
    .lb_ax_rd_tag    (lb_ax_rd_tag),
    .ax_lb_r_valid   (ax_lb_r_valid),
    .ax_lb_r_tag     (ax_lb_r_tag),
    .ax_lb_r_last    (ax_lb_r_last),
    .ax_lb_r_err     (ax_lb_r_err),
    .ax_lb_inv_valid (ax_lb_inv_valid),
    .ax_lb_inv_line  (ax_lb_inv_line),
    .sn_lb_inv_valid (sn_lb_inv_valid),
    .sn_lb_inv_line  (sn_lb_inv_line),
    .cq_inv_all      (cq_inv_all),
    .lb_we_beat_valid(lb_we_beat_valid),
    .lb_we_beat_walks(lb_we_beat_walks)
);
