// Request intake proof properties

module alb_intake_prop #(
    parameter int NCLI = 16,
    parameter int CLI_W = 4,
    parameter int CRED_W = 4,
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NCLI-1:0] cl_req_valid,
    input logic [NCLI-1:0] cl_req_ready,
    input logic [NCLI*TAG_W-1:0] cl_req_tag,
    input logic [NCLI*CRED_W-1:0] rg_in_limit,
    input logic in_pb_valid,
    input logic [CLI_W-1:0] in_pb_client,
    input logic [TAG_W-1:0] in_pb_tag,
    input logic pb_in_full,
    input logic [NCLI-1:0] pb_in_rsp_sent,
    input logic [NCLI*CRED_W-1:0] out_q
);

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  logic [NCLI-1:0] f_accept;
  logic f_accept_any_q;
  logic [CLI_W-1:0] f_client;
  logic [CLI_W-1:0] f_client_q;
  logic [TAG_W-1:0] f_tag_q;

  assign f_accept = cl_req_valid & cl_req_ready;

  always @(*) begin
    f_client = '0;
    for (int c = 0; c < NCLI; c++) begin
      if (f_accept[c]) f_client = c[CLI_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_accept_any_q <= 1'b0;
      f_client_q <= '0;
      f_tag_q <= '0;
    end else begin
      f_accept_any_q <= f_accept != '0;
      f_client_q <= f_client;
      f_tag_q <= cl_req_tag[f_client*TAG_W+:TAG_W];
    end
  end

  // Accept at most one request a cycle, none while the pending buffer is full
  a_one :
  assert property (@(posedge clk) !rst_n || (f_accept & (f_accept - 1'b1)) == '0);
  a_full :
  assert property (@(posedge clk) !rst_n || !pb_in_full || f_accept == '0);

  // Pass the accepted request on in the next cycle
  a_reg :
  assert property (@(posedge clk) !rst_n || (in_pb_valid == f_accept_any_q &&
      (!in_pb_valid || (in_pb_client == f_client_q && in_pb_tag == f_tag_q))));

  // Take a request in every cycle in which some client may send one, from the second edge
  // after reset
  logic f_live_q;
  logic [NCLI-1:0] f_eligible;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_live_q <= 1'b0;
    else f_live_q <= 1'b1;
  end

  a_progress :
  assert property (@(posedge clk) !rst_n || !f_live_q || pb_in_full || f_eligible == '0 ||
      f_accept != '0);

  for (genvar c = 0; c < NCLI; c++) begin : g_client
    logic [CRED_W-1:0] f_out_q;
    logic [CRED_W-1:0] f_limit;

    assign f_limit = rg_in_limit[c*CRED_W+:CRED_W];
    assign f_eligible[c] = cl_req_valid[c] && f_out_q < f_limit;

    // Count the requests outstanding from handshake to response
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        f_out_q <= '0;
      end else begin
        f_out_q <= f_out_q + f_accept[c] - pb_in_rsp_sent[c];
      end
    end

    // The pending buffer answers only outstanding requests
    always @(*) begin
      if (rst_n && pb_in_rsp_sent[c]) assume (f_out_q != '0);
    end

    // Accept a request only while fewer than the limit are outstanding
    a_limit :
    assert property (@(posedge clk) !rst_n || !f_accept[c] || f_out_q < f_limit);

    // Relate the count of the unit to the ports, for the induction step
    a_out :
    assert property (@(posedge clk) !rst_n || out_q[c*CRED_W+:CRED_W] == f_out_q);
  end

endmodule

bind alb_intake alb_intake_prop #(
    .NCLI(ALB_NCLI),
    .CLI_W(ALB_CLI_W),
    .CRED_W(ALB_CRED_W),
    .TAG_W(ALB_TAG_W)
) u_prop (
    .clk           (clk),
    .rst_n         (rst_n),
    .cl_req_valid  (cl_req_valid),
    .cl_req_ready  (cl_req_ready),
    .cl_req_tag    (cl_req_tag),
    .rg_in_limit   (rg_in_limit),
    .in_pb_valid   (in_pb_valid),
    .in_pb_client  (in_pb_client),
    .in_pb_tag     (in_pb_tag),
    .pb_in_full    (pb_in_full),
    .pb_in_rsp_sent(pb_in_rsp_sent),
    .out_q         (in_out_q)
);
