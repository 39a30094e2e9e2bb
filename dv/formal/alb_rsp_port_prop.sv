// Response port proof properties

module alb_rsp_port_prop #(
    parameter int NCLI = 16,
    parameter int CLI_W = 4,
    parameter int PEND_N = 64,
    parameter int PEND_W = 6,
    parameter int CRED_W = 4,
    parameter int CRED_MAX = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [PEND_N-1:0] rp_ready,
    input logic [PEND_N*CLI_W-1:0] rp_client,
    input logic rp_hold,
    input logic rp_pick_valid,
    input logic [PEND_W-1:0] rp_pick_entry,
    input logic [NCLI*CRED_W-1:0] rp_credit_count,
    input logic [NCLI-1:0] cl_rsp_valid,
    input logic [NCLI-1:0] cl_rsp_credit
);

  // Start in reset
  logic f_init_q = 1'b1;

  always @(posedge clk) f_init_q <= 1'b0;

  always @(*) begin
    if (f_init_q) assume (!rst_n);
  end

  logic [CLI_W-1:0] f_pick_client;
  logic [NCLI-1:0] f_send;
  logic [NCLI-1:0] f_send_q;

  assign f_pick_client = rp_client[rp_pick_entry*CLI_W+:CLI_W];

  always @(*) begin
    f_send = '0;
    if (rp_pick_valid) f_send[f_pick_client] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_send_q <= '0;
    end else begin
      f_send_q <= f_send;
    end
  end

  // Pick only a done entry, and none in a hold cycle
  a_pick_ready :
  assert property (@(posedge clk) !rst_n || !rp_pick_valid || rp_ready[rp_pick_entry]);
  a_pick_hold :
  assert property (@(posedge clk) !rst_n || !rp_pick_valid || !rp_hold);

  // Send one response a cycle, to the client of the picked entry, in the cycle after the pick
  a_valid :
  assert property (@(posedge clk) !rst_n || (cl_rsp_valid == f_send_q && (cl_rsp_valid & (cl_rsp_valid - 1'b1)) == '0));

  for (genvar c = 0; c < NCLI; c++) begin : g_client
    logic [CRED_W-1:0] f_credit_q;
    logic [CRED_W:0] f_credit_next;
    logic f_usable_q;
    logic [CRED_W-1:0] f_count;

    assign f_count = rp_credit_count[c*CRED_W+:CRED_W];
    assign f_credit_next = f_credit_q + cl_rsp_credit[c] - cl_rsp_valid[c];

    // Count credits at the ports, a response taking one in its valid cycle and a pulse above
    // the maximum being ignored
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        f_credit_q <= '0;
        f_usable_q <= 1'b0;
      end else begin
        f_credit_q <= (f_credit_next > CRED_MAX) ? CRED_MAX[CRED_W-1:0] : f_credit_next[CRED_W-1:0];
        f_usable_q <= f_credit_q != cl_rsp_valid[c];
      end
    end

    // Hold the count of the rules, at most 15
    a_credit_count :
    assert property (@(posedge clk) !rst_n ||
        (f_count + cl_rsp_valid[c] == f_credit_q && f_credit_q <= CRED_MAX));

    // Send a response only on a credit held in the cycle before, returned a cycle earlier still
    a_credit_used :
    assert property (@(posedge clk) !rst_n || !cl_rsp_valid[c] || f_usable_q);
  end

endmodule

bind alb_rsp_port alb_rsp_port_prop #(
    .NCLI(ALB_NCLI),
    .CLI_W(ALB_CLI_W),
    .PEND_N(ALB_PEND_N),
    .PEND_W(ALB_PEND_W),
    .CRED_W(ALB_CRED_W),
    .CRED_MAX(ALB_RSP_CRED_MAX)
) u_prop (
    .clk            (clk),
    .rst_n          (rst_n),
    .rp_ready       (rp_ready),
    .rp_client      (rp_client),
    .rp_hold        (rp_hold),
    .rp_pick_valid  (rp_pick_valid),
    .rp_pick_entry  (rp_pick_entry),
    .rp_credit_count(rp_credit_count),
    .cl_rsp_valid   (cl_rsp_valid),
    .cl_rsp_credit  (cl_rsp_credit)
);
