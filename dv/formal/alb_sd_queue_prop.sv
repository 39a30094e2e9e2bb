// Shootdown queue proof properties

module alb_sd_queue_prop #(
    parameter int NCLI = 16,
    parameter int CLI_W = 4,
    parameter int SD_Q_N = 4,
    parameter int SCOPE_W = 3,
    parameter int CTXID_W = 16,
    parameter int ASID_W = 16,
    parameter int VMID_W = 14,
    parameter int VA_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [NCLI-1:0] client_en,
    input logic sd_arm,
    input logic sd_push,
    input logic [SCOPE_W-1:0] push_scope,
    input logic [CTXID_W-1:0] push_ctxid,
    input logic [ASID_W-1:0] push_asid,
    input logic [VMID_W-1:0] push_vmid,
    input logic [VA_W-1:0] push_va,
    input logic sd_room,
    input logic sd_idle,
    input logic [NCLI-1:0] sd_valid,
    input logic [NCLI-1:0] sd_ready,
    input logic [NCLI*SCOPE_W-1:0] sd_scope,
    input logic [NCLI*CTXID_W-1:0] sd_ctxid,
    input logic [NCLI*ASID_W-1:0] sd_asid,
    input logic [NCLI*VMID_W-1:0] sd_vmid,
    input logic [NCLI*VA_W-1:0] sd_va,
    input logic [NCLI-1:0] sd_ack
);

  localparam int SD_W = SCOPE_W + CTXID_W + ASID_W + VMID_W + VA_W;
  localparam int CNT_W = 3;

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  // The enabled clients do not change, and the command queue pushes only while there is room
  logic [NCLI-1:0] f_en_q;

  always @(posedge clk) f_en_q <= client_en;

  always @(*) begin
    if (!f_init_q && rst_n) assume (client_en == f_en_q);
    if (rst_n && sd_push) assume (sd_room);
  end

  logic [SD_W-1:0] f_push_fields;
  logic [NCLI-1:0] f_hs;
  logic [NCLI-1:0] f_idle;
  logic [NCLI-1:0] f_room;
  logic f_push_q;
  logic [NCLI*CNT_W-1:0] f_queued_all;
  logic [NCLI*SD_W-1:0] f_fields_all;
  logic [NCLI*CNT_W-1:0] f_unit_queued_all;
  logic [NCLI-1:0] f_armed_all;

  assign f_push_fields = {push_scope, push_ctxid, push_asid, push_vmid, push_va};
  assign f_hs = sd_valid & sd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_push_q <= 1'b0;
    else f_push_q <= sd_push;
  end

  // Count, for every client, the INVALs not yet sent and the shootdowns not yet acked
  for (genvar c = 0; c < NCLI; c++) begin : g_client
    logic [CNT_W-1:0] f_queued_q;
    logic [CNT_W-1:0] f_wait_q;
    logic [SD_W-1:0] f_fields;
    logic f_ack;
    logic f_armed_q;
    logic f_take;

    // Take INVALs from the first arm after the enable
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) f_armed_q <= 1'b0;
      else if (!client_en[c]) f_armed_q <= 1'b0;
      else if (sd_arm) f_armed_q <= 1'b1;
    end

    assign f_take = sd_push && f_armed_q;
    assign f_armed_all[c] = f_armed_q;

    assign f_fields = {
      sd_scope[c*SCOPE_W+:SCOPE_W],
      sd_ctxid[c*CTXID_W+:CTXID_W],
      sd_asid[c*ASID_W+:ASID_W],
      sd_vmid[c*VMID_W+:VMID_W],
      sd_va[c*VA_W+:VA_W]
    };
    assign f_ack = sd_ack[c] && (f_wait_q != '0);
    assign f_queued_all[c*CNT_W+:CNT_W] = f_queued_q;
    assign f_fields_all[c*SD_W+:SD_W] = f_fields;
    assign f_unit_queued_all[c*CNT_W+:CNT_W] = alb_sd_queue.g_client[c].sd_queued_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        f_queued_q <= '0;
        f_wait_q <= '0;
      end else begin
        // A disabled client drops its queue but for the shootdown on its port, and owes its
        // acks whatever its enable
        f_queued_q <= client_en[c] ? f_queued_q + f_take - f_hs[c] : {2'd0, sd_valid[c] && !f_hs[c]};
        f_wait_q <= f_wait_q + f_hs[c] - f_ack;
      end
    end

    assign f_idle[c] = !client_en[c] || (f_queued_q == '0 && f_wait_q == '0);
    assign f_room[c] = !client_en[c] || (f_queued_q + f_wait_q < SD_Q_N);

    // Keep at most four shootdowns queued or awaiting an ack, and send none to a disabled client
    a_depth :
    assert property (@(posedge clk) !rst_n || f_queued_q + f_wait_q <= SD_Q_N);
    a_disabled :
    assert property (@(posedge clk) !rst_n || client_en[c] || !sd_valid[c]);

    // Send a shootdown only for a queued INVAL, so none is duplicated
    a_queued :
    assert property (@(posedge clk) !rst_n || !sd_valid[c] || f_queued_q != '0);

    // Present every INVAL queued for a cycle, so none is lost
    a_present :
    assert property (@(posedge clk) !rst_n || f_queued_q <= f_push_q || sd_valid[c]);

    // Queue nothing for an enabled client before its first arm, for the induction step
    a_unarmed :
    assert property (@(posedge clk) !rst_n || f_armed_q || !client_en[c] || f_queued_q == '0);

    // Relate the counts of the unit to the ports, for the induction step
    a_counts :
    assert property (@(posedge clk) !rst_n ||
        (alb_sd_queue.g_client[c].sd_armed_q == f_armed_q &&
         alb_sd_queue.g_client[c].sd_queued_q + alb_sd_queue.g_client[c].sd_valid_q == f_queued_q &&
         alb_sd_queue.g_client[c].sd_wait_q == f_wait_q &&
         alb_sd_queue.g_client[c].sd_valid_q == sd_valid[c] &&
         alb_sd_queue.g_client[c].sd_out_q == f_fields));
  end

  // Report idle and room from the counts of every enabled client
  a_idle :
  assert property (@(posedge clk) !rst_n || sd_idle == (&f_idle));
  a_room :
  assert property (@(posedge clk) !rst_n || sd_room == (&f_room));

  // Track one INVAL, picked by free inputs, to its shootdown on one client
  logic [CLI_W-1:0] f_client_q;
  logic f_pick;
  logic f_tracked_q;
  logic f_done_q;
  logic [SD_W-1:0] f_data_q;
  logic [CNT_W-1:0] f_ahead_q;
  logic [CNT_W-1:0] f_queued;
  logic f_tracked_hs;
  logic [SD_W-1:0] f_tracked_fields;
  logic [CNT_W-1:0] f_unit_queued;

  always @(posedge clk) f_client_q <= f_client_q;

  // Select the tracked client by a compare per client, which is cheaper to prove than a shift
  always @(*) begin
    f_queued = '0;
    f_tracked_fields = '0;
    f_unit_queued = '0;
    for (int c = 0; c < NCLI; c++) begin
      if (f_client_q == c[CLI_W-1:0]) begin
        f_queued = f_queued_all[c*CNT_W+:CNT_W];
        f_tracked_fields = f_fields_all[c*SD_W+:SD_W];
        f_unit_queued = f_unit_queued_all[c*CNT_W+:CNT_W];
      end
    end
  end

  assign f_tracked_hs = f_hs[f_client_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_tracked_q <= 1'b0;
      f_done_q <= 1'b0;
      f_data_q <= '0;
      f_ahead_q <= '0;
    end else if (sd_push && f_pick && client_en[f_client_q] && f_armed_all[f_client_q] && !f_tracked_q &&
                 !f_done_q) begin
      f_tracked_q <= 1'b1;
      f_data_q <= f_push_fields;
      f_ahead_q <= f_queued - f_tracked_hs;
    end else if (f_tracked_q && f_tracked_hs) begin
      if (f_ahead_q == '0) begin
        f_tracked_q <= 1'b0;
        f_done_q <= 1'b1;
      end else begin
        f_ahead_q <= f_ahead_q - 1'b1;
      end
    end
  end

  // Send the tracked INVAL in push order with its fields unchanged
  a_order :
  assert property (@(posedge clk) !rst_n ||
      !(f_tracked_q && f_ahead_q == '0 && f_tracked_hs) || f_tracked_fields == f_data_q);
  a_tracked_armed :
  assert property (@(posedge clk) !rst_n || !f_tracked_q || f_armed_all[f_client_q]);
  a_inside :
  assert property (@(posedge clk) !rst_n || !f_tracked_q || f_ahead_q < f_queued);

  // Relate the ring to the tracked INVAL, for the induction step
  logic f_on_port;
  logic [1:0] f_ring_idx;

  assign f_on_port = sd_valid[f_client_q];

  assign f_ring_idx = alb_sd_queue.sd_wr_q - f_unit_queued[1:0] + f_ahead_q[1:0] - f_on_port;

  a_ring :
  assert property (@(posedge clk) !rst_n || !f_tracked_q ||
      ((f_on_port && f_ahead_q == '0) ? f_tracked_fields : alb_sd_queue.sd_ring[f_ring_idx]) ==
      f_data_q);

endmodule

bind alb_sd_queue alb_sd_queue_prop #(
    .NCLI(ALB_NCLI),
    .CLI_W(ALB_CLI_W),
    .SD_Q_N(ALB_SD_Q_N),
    .SCOPE_W(ALB_SCOPE_W),
    .CTXID_W(ALB_CTXID_W),
    .ASID_W(ALB_ASID_W),
    .VMID_W(ALB_VMID_W),
    .VA_W(ALB_VA_W)
) u_prop (
    .clk       (clk),
    .rst_n     (rst_n),
    .client_en (rg_cq_client_en),
    .sd_arm    (sd_arm),
    .sd_push   (sd_push),
    .push_scope(sd_push_scope),
    .push_ctxid(sd_push_ctxid),
    .push_asid (sd_push_asid),
    .push_vmid (sd_push_vmid),
    .push_va   (sd_push_va),
    .sd_room   (sd_room),
    .sd_idle   (sd_idle),
    .sd_valid  (cl_sd_valid),
    .sd_ready  (cl_sd_ready),
    .sd_scope  (cl_sd_scope),
    .sd_ctxid  (cl_sd_ctxid),
    .sd_asid   (cl_sd_asid),
    .sd_vmid   (cl_sd_vmid),
    .sd_va     (cl_sd_va),
    .sd_ack    (cl_sd_ack)
);
