// Snoop unit proof properties

module alb_snoop_prop #(
    parameter int PA_W = 56,
    parameter int LINE_W = 50,
    parameter int LINE_SHIFT = 6,
    parameter int HOLD_N = 4,
    parameter int CTXID_W = 16,
    parameter int CASCADE_CYCLES = 11
) (
    input logic clk,
    input logic rst_n,
    input logic ac_valid,
    input logic ac_ready,
    input logic [PA_W-1:0] ac_addr,
    input logic ac_kind,
    input logic cr_valid,
    input logic cr_ready,
    input logic wc_busy,
    input logic [PA_W-1:0] cc_base,
    input logic pb_inv_valid,
    input logic [CTXID_W-1:0] pb_inv_ctxid,
    input logic lb_inv_valid,
    input logic [LINE_W-1:0] lb_inv_line,
    input logic cc_inv_valid,
    input logic [LINE_W-1:0] cc_inv_line,
    input logic wc_inv_valid,
    input logic [LINE_W-1:0] wc_inv_line,
    input logic we_inv_valid,
    input logic [LINE_W-1:0] we_inv_line,
    input logic [HOLD_N-1:0] win_valid,
    input logic [HOLD_N*LINE_W-1:0] win_line,
    // Internal state, for the induction step
    input logic [HOLD_N-1:0] q_valid,
    input logic [HOLD_N-1:0] q_inv,
    input logic [HOLD_N-1:0] q_done,
    input logic [1:0] head_q,
    input logic [1:0] tail_q,
    input logic [2:0] count_q,
    input logic [3:0] q_age[0:HOLD_N-1],
    input logic [LINE_W-1:0] q_line[0:HOLD_N-1]
);

  localparam int AGE_W = 4;
  localparam int FIRST_IDLE = 4;
  localparam int CR_LATEST = CASCADE_CYCLES + 2;

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  logic f_ac_fire;
  logic f_cr_fire;
  logic [LINE_W-1:0] f_ac_line;
  logic [2:0] f_count_q;
  logic f_apply_q;
  logic [LINE_W-1:0] f_apply_line_q;
  logic f_cr_wait_q;
  logic [LINE_W-1:0] f_table_offset;
  logic f_table_q;
  logic [CTXID_W-1:0] f_ctxid_q;

  assign f_ac_fire = ac_valid && ac_ready;
  assign f_cr_fire = cr_valid && cr_ready;
  assign f_ac_line = ac_addr[PA_W-1:LINE_SHIFT];
  assign f_table_offset = f_ac_line - cc_base[PA_W-1:LINE_SHIFT];

  // Count snoops from AC to CR and note each application
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_count_q <= '0;
      f_apply_q <= 1'b0;
      f_apply_line_q <= '0;
      f_cr_wait_q <= 1'b0;
      f_table_q <= 1'b0;
      f_ctxid_q <= '0;
    end else begin
      f_count_q <= f_count_q + f_ac_fire - f_cr_fire;
      f_apply_q <= f_ac_fire && ac_kind;
      f_apply_line_q <= f_ac_line;
      f_cr_wait_q <= cr_valid && !cr_ready;
      f_table_q <= f_table_offset[LINE_W-1:CTXID_W] == '0;
      f_ctxid_q <= f_table_offset[CTXID_W-1:0];
    end
  end

  // Hold at most four snoops, refuse AC while four await CR, and send no CR without a snoop
  a_held_max :
  assert property (@(posedge clk) !rst_n || f_count_q <= HOLD_N);
  a_ready_full :
  assert property (@(posedge clk) !rst_n || f_count_q < HOLD_N || !ac_ready);
  a_cr_pending :
  assert property (@(posedge clk) !rst_n || !cr_valid || f_count_q != '0);

  // Keep CR valid until its handshake
  a_cr_stable :
  assert property (@(posedge clk) !rst_n || !f_cr_wait_q || cr_valid);

  // Apply an invalidating snoop to every holder in the cycle after AC, and nothing else
  a_apply :
  assert property (@(posedge clk) !rst_n ||
      (lb_inv_valid == f_apply_q && cc_inv_valid == f_apply_q &&
       wc_inv_valid == f_apply_q && we_inv_valid == f_apply_q));
  a_apply_line :
  assert property (@(posedge clk) !rst_n || !f_apply_q ||
      (lb_inv_line == f_apply_line_q && cc_inv_line == f_apply_line_q &&
       wc_inv_line == f_apply_line_q && we_inv_line == f_apply_line_q));

  // Apply a snoop of a context-table line to the pending buffer with the context of the line
  a_apply_table :
  assert property (@(posedge clk) !rst_n ||
      (pb_inv_valid == (f_apply_q && f_table_q) && (!pb_inv_valid || pb_inv_ctxid == f_ctxid_q)));

  // Track one snoop, picked by a free input, from AC to CR
  logic f_pick;
  logic f_tracked_q;
  logic f_done_q;
  logic f_inv_q;
  logic [LINE_W-1:0] f_line_q;
  logic [2:0] f_ahead_q;
  logic [AGE_W-1:0] f_age_q;
  logic f_idle_q;
  logic f_head;
  logic f_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_tracked_q <= 1'b0;
      f_done_q <= 1'b0;
      f_inv_q <= 1'b0;
      f_line_q <= '0;
      f_ahead_q <= '0;
      f_age_q <= '0;
      f_idle_q <= 1'b0;
    end else if (f_ac_fire && f_pick && !f_tracked_q && !f_done_q) begin
      f_tracked_q <= 1'b1;
      f_inv_q <= ac_kind;
      f_line_q <= f_ac_line;
      f_ahead_q <= f_count_q - f_cr_fire;
      f_age_q <= 1;
      f_idle_q <= 1'b0;
    end else if (f_tracked_q) begin
      if (f_cr_fire && f_ahead_q == '0) begin
        f_tracked_q <= 1'b0;
        f_done_q <= 1'b1;
      end else if (f_cr_fire) begin
        f_ahead_q <= f_ahead_q - 1'b1;
      end
      if (f_age_q != '1) f_age_q <= f_age_q + 1'b1;
      if (f_age_q >= FIRST_IDLE && !wc_busy) f_idle_q <= 1'b1;
    end
  end

  assign f_head = f_tracked_q && (f_ahead_q == '0);

  always @(*) begin
    f_held = 1'b0;
    for (int w = 0; w < HOLD_N; w++) begin
      if (win_valid[w] && (win_line[w*LINE_W+:LINE_W] == f_line_q)) f_held = 1'b1;
    end
  end

  // Hold the line of an invalidating snoop from the cycle after AC through its CR handshake
  a_hold :
  assert property (@(posedge clk) !rst_n || !(f_tracked_q && f_inv_q) || f_held);

  // Keep the tracked snoop among those awaiting CR
  a_inside :
  assert property (@(posedge clk) !rst_n || !f_tracked_q || f_ahead_q < f_count_q);

  // Send the CR of an invalidating snoop only after the cascade that it started has ended
  a_cr_applied :
  assert property (@(posedge clk) !rst_n || !(f_head && f_inv_q && cr_valid) ||
      f_idle_q || f_age_q >= CR_LATEST);

  // Raise CR at the head within 1 cycle of an observe AC and 13 of an invalidating AC
  a_cr_observe :
  assert property (@(posedge clk) !rst_n || !(f_head && !f_inv_q && f_age_q >= 1) || cr_valid);
  a_cr_latest :
  assert property (@(posedge clk) !rst_n || !(f_head && f_age_q >= CR_LATEST) || cr_valid);

  // Relate the slots to the count and the tracked snoop, for the induction step
  logic [1:0] f_slot;

  assign f_slot = head_q + f_ahead_q[1:0];

  a_state :
  assert property (@(posedge clk) !rst_n ||
      (count_q == f_count_q && tail_q == head_q + count_q[1:0]));
  for (genvar s = 0; s < HOLD_N; s++) begin : g_slot
    logic [1:0] f_rank;

    assign f_rank = s[1:0] - head_q;

    a_slot_valid :
    assert property (@(posedge clk) !rst_n || (q_valid[s] == (f_rank < count_q)));
    a_slot_idle :
    assert property (@(posedge clk) !rst_n || q_valid[s] || (!q_inv[s] && !q_done[s]));
    a_slot_observe :
    assert property (@(posedge clk) !rst_n || !q_valid[s] || q_inv[s] || q_done[s]);
    a_slot_age :
    assert property (@(posedge clk) !rst_n || q_age[s] <= CASCADE_CYCLES);
  end
  a_tracked :
  assert property (@(posedge clk) !rst_n || !f_tracked_q ||
      (q_inv[f_slot] == f_inv_q && q_line[f_slot] == f_line_q &&
       (q_done[f_slot] || f_age_q == q_age[f_slot] + 1'b1 || q_age[f_slot] == CASCADE_CYCLES) &&
       (!q_done[f_slot] || !f_inv_q || f_idle_q || f_age_q >= CR_LATEST)));

endmodule

bind alb_snoop alb_snoop_prop #(
    .PA_W(ALB_PA_W),
    .LINE_W(ALB_LINE_W),
    .LINE_SHIFT(ALB_LINE_SHIFT),
    .HOLD_N(ALB_SNP_WIN_N),
    .CTXID_W(ALB_CTXID_W),
    .CASCADE_CYCLES(CASCADE_CYCLES)
) u_prop (
    .clk         (clk),
    .rst_n       (rst_n),
    .ac_valid    (snp_ac_valid),
    .ac_ready    (snp_ac_ready),
    .ac_addr     (snp_ac_addr),
    .ac_kind     (snp_ac_kind),
    .cr_valid    (snp_cr_valid),
    .cr_ready    (snp_cr_ready),
    .wc_busy     (wc_busy),
    .cc_base     (rg_cc_base),
    .pb_inv_valid(sn_pb_inv_valid),
    .pb_inv_ctxid(sn_pb_inv_ctxid),
    .lb_inv_valid(sn_lb_inv_valid),
    .lb_inv_line (sn_lb_inv_line),
    .cc_inv_valid(sn_cc_inv_valid),
    .cc_inv_line (sn_cc_inv_line),
    .wc_inv_valid(sn_wc_inv_valid),
    .wc_inv_line (sn_wc_inv_line),
    .we_inv_valid(sn_we_inv_valid),
    .we_inv_line (sn_we_inv_line),
    .win_valid   (sn_ax_win_valid),
    .win_line    (sn_ax_win_line),
    .q_valid     (q_valid),
    .q_inv       (q_inv),
    .q_done      (q_done),
    .head_q      (head_q),
    .tail_q      (tail_q),
    .count_q     (count_q),
    .q_age       (q_age),
    .q_line      (q_line)
);
