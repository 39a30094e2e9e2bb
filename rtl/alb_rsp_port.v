// Credit-based response ports

module alb_rsp_port (
    clk,
    rst_n,
    rp_ready,
    rp_client,
    rp_hold,
    rp_pick_valid,
    rp_pick_entry,
    rp_tag,
    rp_fault,
    rp_ppn,
    rp_size,
    rp_span,
    rp_perm,
    rp_credit_count,
    cl_rsp_valid,
    cl_rsp_tag,
    cl_rsp_fault,
    cl_rsp_ppn,
    cl_rsp_size,
    cl_rsp_span,
    cl_rsp_perm,
    cl_rsp_credit,
    pb_in_rsp_sent
);

  // Shared definitions, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Groups of the response picker
  localparam RP_PICK_GROUPS = 4;
  localparam RP_PICK_GROUP_W = 2;

  input wire clk;
  input wire rst_n;

  // Done entries and the payload of the picked one
  input wire [ALB_PEND_N-1:0] rp_ready;
  input wire [ALB_PEND_N*ALB_CLI_W-1:0] rp_client;
  input wire rp_hold;
  output wire rp_pick_valid;
  output wire [ALB_PEND_W-1:0] rp_pick_entry;
  input wire [ALB_TAG_W-1:0] rp_tag;
  input wire [ALB_FAULT_W-1:0] rp_fault;
  input wire [ALB_PPN_W-1:0] rp_ppn;
  input wire [ALB_SIZE_W-1:0] rp_size;
  input wire [ALB_SIZE_W-1:0] rp_span;
  input wire [ALB_PERM_W-1:0] rp_perm;
  output wire [ALB_NCLI*ALB_CRED_W-1:0] rp_credit_count;

  // Client response ports
  output wire [ALB_NCLI-1:0] cl_rsp_valid;
  output wire [ALB_NCLI*ALB_TAG_W-1:0] cl_rsp_tag;
  output wire [ALB_NCLI*ALB_FAULT_W-1:0] cl_rsp_fault;
  output wire [ALB_NCLI*ALB_PPN_W-1:0] cl_rsp_ppn;
  output wire [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_size;
  output wire [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_span;
  output wire [ALB_NCLI*ALB_PERM_W-1:0] cl_rsp_perm;
  input wire [ALB_NCLI-1:0] cl_rsp_credit;
  output wire [ALB_NCLI-1:0] pb_in_rsp_sent;

  reg [ALB_NCLI*ALB_CRED_W-1:0] rp_credit_q;
  reg [ALB_NCLI-1:0] rp_valid_q;
  reg [ALB_TAG_W-1:0] rp_tag_q;
  reg [ALB_FAULT_W-1:0] rp_fault_q;
  reg [ALB_PPN_W-1:0] rp_ppn_q;
  reg [ALB_SIZE_W-1:0] rp_size_q;
  reg [ALB_SIZE_W-1:0] rp_span_q;
  reg [ALB_PERM_W-1:0] rp_perm_q;
  wire [ALB_NCLI-1:0] rp_has_credit;
  wire [ALB_NCLI-1:0] rp_credit_take;
  wire [ALB_PEND_N-1:0] rp_req;
  wire rp_pick_any;
  wire [ALB_CLI_W-1:0] rp_pick_client;
  wire [ALB_NCLI-1:0] rp_send;
  wire rp_fault_any;
  genvar c;
  genvar e;

  // Track response credits per client
  generate
    for (c = 0; c < ALB_NCLI; c = c + 1) begin : g_credit
      assign rp_has_credit[c] = rp_credit_q[c*ALB_CRED_W+:ALB_CRED_W] != {ALB_CRED_W{1'b0}};

      // Ignore a pulse that would raise the count above the maximum
      assign rp_credit_take[c] = cl_rsp_credit[c] &&
                                 (rp_credit_q[c*ALB_CRED_W+:ALB_CRED_W] != ALB_RSP_CRED_MAX[ALB_CRED_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rp_credit_q[c*ALB_CRED_W+:ALB_CRED_W] <= {ALB_CRED_W{1'b0}};
        end else if (rp_credit_take[c] && !rp_send[c]) begin
          rp_credit_q[c*ALB_CRED_W+:ALB_CRED_W] <= rp_credit_q[c*ALB_CRED_W+:ALB_CRED_W] + 1'b1;
        end else if (!rp_credit_take[c] && rp_send[c]) begin
          rp_credit_q[c*ALB_CRED_W+:ALB_CRED_W] <= rp_credit_q[c*ALB_CRED_W+:ALB_CRED_W] - 1'b1;
        end
      end
    end
  endgenerate

  assign rp_credit_count = rp_credit_q;

  // Offer done entries whose client holds a credit
  generate
    for (e = 0; e < ALB_PEND_N; e = e + 1) begin : g_req
      assign rp_req[e] = rp_ready[e] && rp_has_credit[rp_client[e*ALB_CLI_W+:ALB_CLI_W]];
    end
  endgenerate

  alb_rr_tree #(
      .N      (ALB_PEND_N),
      .N_W    (ALB_PEND_W),
      .GROUPS (RP_PICK_GROUPS),
      .GROUP_W(RP_PICK_GROUP_W)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rp_req),
      .advance    (rp_pick_any),
      .grant_valid(rp_pick_any),
      .grant_idx  (rp_pick_entry)
  );

  // Cancel the pick in an INVAL cycle, after arbitration to keep the hold off the long path
  assign rp_pick_valid = rp_pick_any && !rp_hold;
  assign rp_pick_client = rp_client[rp_pick_entry*ALB_CLI_W+:ALB_CLI_W];
  assign rp_send = rp_pick_valid ? ({{(ALB_NCLI - 1) {1'b0}}, 1'b1} << rp_pick_client) : {ALB_NCLI{1'b0}};

  // Register the picked response, zeroed on a fault
  assign rp_fault_any = rp_fault != ALB_FAULT_NONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid_q <= {ALB_NCLI{1'b0}};
      rp_tag_q   <= {ALB_TAG_W{1'b0}};
      rp_fault_q <= ALB_FAULT_NONE;
      rp_ppn_q   <= {ALB_PPN_W{1'b0}};
      rp_size_q  <= {ALB_SIZE_W{1'b0}};
      rp_span_q  <= {ALB_SIZE_W{1'b0}};
      rp_perm_q  <= {ALB_PERM_W{1'b0}};
    end else begin
      rp_valid_q <= rp_send;
      if (rp_pick_valid) begin
        rp_tag_q   <= rp_tag;
        rp_fault_q <= rp_fault;
        rp_ppn_q   <= rp_fault_any ? {ALB_PPN_W{1'b0}} : rp_ppn;
        rp_size_q  <= rp_fault_any ? {ALB_SIZE_W{1'b0}} : rp_size;
        rp_span_q  <= rp_fault_any ? {ALB_SIZE_W{1'b0}} : rp_span;
        rp_perm_q  <= rp_fault_any ? {ALB_PERM_W{1'b0}} : rp_perm;
      end
    end
  end

  // Drive every client with the one response, qualified by its valid
  assign cl_rsp_valid = rp_valid_q;
  assign pb_in_rsp_sent = rp_valid_q;
  assign cl_rsp_tag = {ALB_NCLI{rp_tag_q}};
  assign cl_rsp_fault = {ALB_NCLI{rp_fault_q}};
  assign cl_rsp_ppn = {ALB_NCLI{rp_ppn_q}};
  assign cl_rsp_size = {ALB_NCLI{rp_size_q}};
  assign cl_rsp_span = {ALB_NCLI{rp_span_q}};
  assign cl_rsp_perm = {ALB_NCLI{rp_perm_q}};

endmodule
