// Request intake proof properties

module alb_intake_prop #(
    parameter int NCLI = 16,
    parameter int CLI_W = 4,
    parameter int CRED_W = 4,
    parameter int TAG_W = 8,
    parameter int PEND_N = 64,
    parameter int PEND_W = 6,
    parameter int SHARED = 48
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
    input logic [NCLI*CRED_W-1:0] out_q,
    input logic [PEND_W-1:0] shared_q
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

  // Count the requests outstanding, and those beyond each client's first
  logic [NCLI-1:0][CRED_W-1:0] f_out;
  logic [NCLI-1:0] f_takes_shared;
  logic [NCLI-1:0] f_sent_shared;
  logic [PEND_W+1:0] f_total;
  logic [PEND_W+1:0] f_shared;
  logic [PEND_W+1:0] f_shared_freed;

  always @(*) begin
    f_total = '0;
    f_shared = '0;
    f_shared_freed = '0;
    for (int c = 0; c < NCLI; c++) begin
      f_total = f_total + f_out[c];
      if (f_out[c] > 1) f_shared = f_shared + f_out[c] - 1'b1;
      if (f_sent_shared[c]) f_shared_freed = f_shared_freed + 1'b1;
    end
  end

  // Count the requests beyond each client's first, step by step at the ports
  logic [PEND_W-1:0] f_shared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_shared_q <= '0;
    else f_shared_q <= f_shared_q - f_shared_freed + ((f_accept & f_takes_shared) != '0);
  end

  // Accept at most one request a cycle
  a_one :
  assert property (@(posedge clk) !rst_n || (f_accept & (f_accept - 1'b1)) == '0);

  // Relate the shared count of the unit to the ports
  a_shared :
  assert property (@(posedge clk) !rst_n || shared_q == f_shared_q);

`ifdef ALB_PROP_SUMS
  // Keep the shared count equal to the sum over clients and within the shared entries, and
  // never accept more than the pending buffer holds. The sums over clients are proved at the
  // reduced size only, because k-induction did not finish them at 8 clients.
  a_shared_sum :
  assert property (@(posedge clk) !rst_n || (f_shared_q == f_shared && f_shared <= SHARED));
  a_full :
  assert property (@(posedge clk) !rst_n || f_total <= PEND_N);
`endif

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
  assert property (@(posedge clk) !rst_n || !f_live_q || f_eligible == '0 || f_accept != '0);

  for (genvar c = 0; c < NCLI; c++) begin : g_client
    logic [CRED_W-1:0] f_out_q;
    logic [CRED_W-1:0] f_limit;

    assign f_limit = rg_in_limit[c*CRED_W+:CRED_W];
    assign f_out[c] = f_out_q;
    assign f_sent_shared[c] = pb_in_rsp_sent[c] && f_out_q > 1;
    assign f_takes_shared[c] = f_out_q > 1 || (f_out_q == 1 && !pb_in_rsp_sent[c]);
    assign f_eligible[c] = cl_req_valid[c] && f_out_q < f_limit
        && (!f_takes_shared[c] || f_shared_q - f_shared_freed < SHARED);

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

    // Find an entry free for a client with none outstanding, and refuse it only for another
    // client's acceptance
`ifdef ALB_PROP_SUMS
    a_first_room :
    assert property (@(posedge clk) !rst_n || !cl_req_valid[c] || f_out_q != '0 ||
        f_limit == '0 || f_total < PEND_N);
`endif
    a_first_refused :
    assert property (@(posedge clk) !rst_n || !f_live_q || !cl_req_valid[c] || f_out_q != '0 ||
        f_limit == '0 || f_accept != '0);

    // Relate the count of the unit to the ports, for the induction step
    a_out :
    assert property (@(posedge clk) !rst_n || out_q[c*CRED_W+:CRED_W] == f_out_q);
  end

endmodule

bind alb_intake alb_intake_prop #(
    .NCLI(ALB_NCLI),
    .CLI_W(ALB_CLI_W),
    .CRED_W(ALB_CRED_W),
    .TAG_W(ALB_TAG_W),
    .PEND_N(ALB_PEND_N),
    .PEND_W(ALB_PEND_W),
    .SHARED(ALB_PEND_SHARED)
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
    .out_q         (in_out_q),
    .shared_q      (in_shared_q)
);
