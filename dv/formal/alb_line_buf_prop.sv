// Line buffer proof properties

module alb_line_buf_prop #(
    parameter int PA_W = 56,
    parameter int LINE_W = 50,
    parameter int LINE_SHIFT = 6,
    parameter int TAG_W = 5,
    parameter int LB_W = 5,
    parameter int WALK_N = 16,
    parameter int ID_N = 1 << TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic lb_ax_rd_valid,
    input logic ax_lb_rd_ready,
    input logic [PA_W-1:0] lb_ax_rd_addr,
    input logic [TAG_W-1:0] lb_ax_rd_tag,
    input logic [TAG_W-1:0] ax_lb_rd_id,
    input logic m_axi_rvalid,
    input logic [TAG_W-1:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic ax_lb_inv_valid,
    input logic [LINE_W-1:0] ax_lb_inv_line,
    input logic sn_lb_inv_valid,
    input logic [LINE_W-1:0] sn_lb_inv_line,
    input logic cq_inv_all,
    input logic [WALK_N-1:0] lb_we_take_s0,
    input logic lb_we_beat_valid,
    input logic [WALK_N-1:0] lb_we_beat_walks,
    input logic [WALK_N-1:0] lb_beat_walks,
    input logic [WALK_N-1:0] lb_req_walk_oh_s0,
    input logic [WALK_N-1:0] we_lb_leave,
    input logic [WALK_N-1:0] lb_wait_v,
    input logic [LB_W-1:0] lb_wait_line[WALK_N],
    input logic [ID_N-1:0] lb_id_own,
    input logic [LB_W-1:0] lb_id_line[ID_N],
    input logic [(1<<LB_W)-1:0] lb_fill_q,
    input logic [LINE_W-1:0] lb_tag[1<<LB_W],
    input logic [WALK_N-1:0] lb_dlv_pend,
    input logic [LB_W-1:0] lb_wait_at[WALK_N],
    input logic [(1<<LB_W)-1:0] lb_dlv_pin,
    input logic [ID_N-1:0] lb_r_sel_s0
);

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
  assign f_end = m_axi_rvalid && m_axi_rlast;
  assign f_issue_line = lb_ax_rd_addr[PA_W-1:LINE_SHIFT];

  // Track the reads in flight by AXI ID, from the read handshake up to and including the last beat
  logic [ID_N-1:0] f_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_open_q <= '0;
    end else begin
      for (int t = 0; t < ID_N; t++) begin
        if (f_issue && ax_lb_rd_id == t) begin
          f_open_q[t] <= 1'b1;
        end else if (f_end && m_axi_rid == t) begin
          f_open_q[t] <= 1'b0;
        end
      end
    end
  end

  // The memory master returns beats only for reads in flight, and gives a new read an ID that no
  // read in flight holds. It also keeps to IDs below the number of lines, which are enough for
  // every read in flight at once and leave the full size unconstrained.
  always @(*) begin
    if (rst_n && m_axi_rvalid) assume (f_open_q[m_axi_rid]);
    if (rst_n && f_issue) assume (!f_open_q[ax_lb_rd_id]);
    if (rst_n && f_issue) assume (ax_lb_rd_id < (1 << LB_W));
  end

  // Follow the read of one free-chosen ID: its line, its tag and whether it is poisoned, from an
  // invalidation of its line in or after its issue cycle, or from an error beat
  logic [TAG_W-1:0] f_id_q;
  logic [LINE_W-1:0] f_read_line_q;
  logic [TAG_W-1:0] f_read_tag_q;
  logic f_poison_q;
  logic f_inv;
  logic f_beat;

  always @(posedge clk) f_id_q <= f_id_q;

  assign f_inv = cq_inv_all || (ax_lb_inv_valid && ax_lb_inv_line == f_read_line_q) ||
      (sn_lb_inv_valid && sn_lb_inv_line == f_read_line_q);
  assign f_beat = m_axi_rvalid && m_axi_rid == f_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_read_line_q <= '0;
      f_read_tag_q <= '0;
      f_poison_q <= 1'b0;
    end else if (f_issue && ax_lb_rd_id == f_id_q) begin
      f_read_line_q <= f_issue_line;
      f_read_tag_q <= lb_ax_rd_tag;
      f_poison_q <= cq_inv_all || (ax_lb_inv_valid && ax_lb_inv_line == f_issue_line) ||
          (sn_lb_inv_valid && sn_lb_inv_line == f_issue_line);
    end else if (f_open_q[f_id_q]) begin
      f_poison_q <= f_poison_q || f_inv || (f_beat && m_axi_rresp[1]);
    end
  end

  // Issue a read of a line only while no other read of it is in flight, and never reuse the tag
  // of a read in flight
  a_one_fill :
  assert property (@(posedge clk) !rst_n || !f_issue || !f_open_q[f_id_q] ||
      f_issue_line != f_read_line_q);
  a_tag_free :
  assert property (@(posedge clk) !rst_n || !f_issue || !f_open_q[f_id_q] ||
      lb_ax_rd_tag != f_read_tag_q);

  // Deliver no beat of the tracked read after its poison, neither in the decision of its cycle
  // nor in the registered walks of the next
  logic f_poison_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_poison_beat_q <= 1'b0;
    else f_poison_beat_q <= f_beat && f_poison_q;
  end

  a_poison_take :
  assert property (@(posedge clk) !rst_n || !f_beat || !f_poison_q || lb_we_take_s0 == '0);
  a_poison :
  assert property (@(posedge clk) !rst_n || !f_poison_beat_q ||
      (!lb_we_beat_valid && lb_we_beat_walks == '0));

  // Name a walk in a beat's decision only for a beat at the port, and only when it waits on the
  // line of the beat's read
  logic [WALK_N-1:0] f_take_off_line;

  always @(*) begin
    for (int w = 0; w < WALK_N; w++) begin
      f_take_off_line[w] = lb_we_take_s0[w] && (!lb_wait_v[w] ||
          lb_wait_line[w] != f_read_tag_q[LB_W-1:0]);
    end
  end

  a_take_waiter :
  assert property (@(posedge clk) !rst_n || (lb_we_take_s0 == '0 || m_axi_rvalid) &&
      (!f_beat || f_take_off_line == '0));

  // Hand the walks of a beat to the walk engine one cycle after the decision, less a walk that
  // left its wait by a request or a leave in the beat's cycle
  logic [WALK_N-1:0] f_walks_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_walks_q <= '0;
    else f_walks_q <= lb_beat_walks & ~lb_req_walk_oh_s0 & ~we_lb_leave;
  end

  a_walks_registered :
  assert property (@(posedge clk) !rst_n || (lb_we_beat_walks == f_walks_q &&
      lb_we_beat_valid == (f_walks_q != '0)));

  // Name no walk in a beat after it left its wait, until it asks again
  logic [WALK_N-1:0] f_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_left_q <= '0;
    else f_left_q <= (f_left_q | we_lb_leave) & ~lb_req_walk_oh_s0;
  end

  a_left :
  assert property (@(posedge clk) !rst_n ||
      ((lb_we_take_s0 & f_left_q) == '0 && (lb_we_beat_walks & f_left_q) == '0));

  // Tie the read ID table and the filling lines to the reads in flight, for the induction step
  a_inv_own :
  assert property (@(posedge clk) !rst_n || lb_id_own == f_open_q);
  a_inv_line :
  assert property (@(posedge clk) !rst_n || !f_open_q[f_id_q] ||
      (lb_id_line[f_id_q] == f_read_tag_q[LB_W-1:0] && f_read_tag_q >> LB_W == '0 &&
       lb_fill_q[f_read_tag_q[LB_W-1:0]] && lb_tag[f_read_tag_q[LB_W-1:0]] == f_read_line_q));

  // Keep the tags of the filling lines apart, for the induction step
  logic f_fill_twice;

  always @(*) begin
    f_fill_twice = 1'b0;
    for (int i = 0; i < (1 << LB_W); i++) begin
      for (int j = i + 1; j < (1 << LB_W); j++) begin
        if (lb_fill_q[i] && lb_fill_q[j] && lb_tag[i] == lb_tag[j]) f_fill_twice = 1'b1;
      end
    end
  end

  a_inv_fill_apart :
  assert property (@(posedge clk) !rst_n || !f_fill_twice);

  // Pin from registers exactly the lines of the walks that wait for a line delivery
  logic [(1<<LB_W)-1:0] f_pin;

  always @(*) begin
    f_pin = '0;
    for (int w = 0; w < WALK_N; w++) begin
      if (lb_dlv_pend[w]) f_pin[lb_wait_at[w]] = 1'b1;
    end
  end

  a_dlv_pin :
  assert property (@(posedge clk) !rst_n || lb_dlv_pin == f_pin);

  // Select at most one read ID for the beat at the port
  a_one_id :
  assert property (@(posedge clk) !rst_n || ((lb_r_sel_s0 & (lb_r_sel_s0 - 1'b1)) == '0));

endmodule

bind alb_line_buf alb_line_buf_prop #(
    .PA_W(ALB_PA_W),
    .LINE_W(ALB_LINE_W),
    .LINE_SHIFT(ALB_LINE_SHIFT),
    .TAG_W(ALB_RD_TAG_W),
    .LB_W(ALB_LB_W),
    .WALK_N(ALB_WALK_N),
    .ID_N(ALB_RD_IDS)
) u_prop (
    .clk              (clk),
    .rst_n            (rst_n),
    .lb_ax_rd_valid   (lb_ax_rd_valid),
    .ax_lb_rd_ready   (ax_lb_rd_ready),
    .lb_ax_rd_addr    (lb_ax_rd_addr),
    .lb_ax_rd_tag     (lb_ax_rd_tag),
    .ax_lb_rd_id      (ax_lb_rd_id),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rresp      (m_axi_rresp),
    .m_axi_rlast      (m_axi_rlast),
    .ax_lb_inv_valid  (ax_lb_inv_valid),
    .ax_lb_inv_line   (ax_lb_inv_line),
    .sn_lb_inv_valid  (sn_lb_inv_valid),
    .sn_lb_inv_line   (sn_lb_inv_line),
    .cq_inv_all       (cq_inv_all),
    .lb_we_take_s0    (lb_we_take_s0),
    .lb_we_beat_valid (lb_we_beat_valid),
    .lb_we_beat_walks (lb_we_beat_walks),
    .lb_beat_walks    (lb_beat_walks),
    .lb_req_walk_oh_s0(lb_req_walk_oh_s0),
    .we_lb_leave      (we_lb_leave),
    .lb_wait_v        (lb_wait_v),
    .lb_wait_line     (lb_wait_line),
    .lb_id_own        (lb_id_own),
    .lb_id_line       (lb_id_line),
    .lb_fill_q        (lb_fill_q),
    .lb_tag           (lb_tag),
    .lb_dlv_pend      (lb_dlv_pend),
    .lb_wait_at       (lb_wait_at),
    .lb_dlv_pin       (lb_dlv_pin),
    .lb_r_sel_s0      (lb_r_sel_s0)
);
