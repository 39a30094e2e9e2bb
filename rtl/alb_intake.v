// Request intake

module alb_intake (
    clk,
    rst_n,
    cl_req_valid,
    cl_req_ready,
    cl_req_ctxid,
    cl_req_va,
    cl_req_acc,
    cl_req_tag,
    rg_in_limit,
    rg_in_weight,
    in_pb_valid,
    in_pb_client,
    in_pb_ctxid,
    in_pb_va,
    in_pb_acc,
    in_pb_tag,
    pb_in_full,
    pb_in_rsp_sent
);

  // Shared definitions, of which this unit uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // Client request ports
  input wire [ALB_NCLI-1:0] cl_req_valid;
  output wire [ALB_NCLI-1:0] cl_req_ready;
  input wire [ALB_NCLI*ALB_CTXID_W-1:0] cl_req_ctxid;
  input wire [ALB_NCLI*ALB_VA_W-1:0] cl_req_va;
  input wire [ALB_NCLI*ALB_ACC_W-1:0] cl_req_acc;
  input wire [ALB_NCLI*ALB_TAG_W-1:0] cl_req_tag;

  // Configuration
  input wire [ALB_NCLI*ALB_CRED_W-1:0] rg_in_limit;
  input wire [ALB_NCLI*ALB_WEIGHT_W-1:0] rg_in_weight;

  // Accepted request to the pending buffer
  output reg in_pb_valid;
  output reg [ALB_CLI_W-1:0] in_pb_client;
  output reg [ALB_CTXID_W-1:0] in_pb_ctxid;
  output reg [ALB_VA_W-1:0] in_pb_va;
  output reg [ALB_ACC_W-1:0] in_pb_acc;
  output reg [ALB_TAG_W-1:0] in_pb_tag;

  // Pending-buffer status
  // The intake's own counts keep an entry for every request it accepts, so the full flag is
  // observed only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire pb_in_full;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_NCLI-1:0] pb_in_rsp_sent;

  reg [ALB_NCLI*ALB_CRED_W-1:0] in_out_q;
  reg in_live_q;
  reg [ALB_PEND_W-1:0] in_shared_q;
  reg [ALB_PEND_W-1:0] in_shared_freed;
  wire [ALB_PEND_W-1:0] in_shared_d;
  wire [ALB_NCLI-1:0] in_below_limit;
  wire [ALB_NCLI-1:0] in_beyond_first;
  wire [ALB_NCLI-1:0] in_sent_shared;
  wire [ALB_NCLI-1:0] in_takes_shared;
  wire in_shared_room;
  wire [ALB_NCLI-1:0] in_req;
  wire [ALB_NCLI-1:0] in_grant;
  wire [ALB_CLI_W-1:0] in_grant_idx;
  wire [ALB_NCLI-1:0] in_accept;
  wire in_accept_any;
  integer i;
  genvar c;

  // Compare outstanding counts against limits
  generate
    for (c = 0; c < ALB_NCLI; c = c + 1) begin : g_limit
      assign in_below_limit[c] = in_out_q[c*ALB_CRED_W+:ALB_CRED_W] < rg_in_limit[c*ALB_CRED_W+:ALB_CRED_W];
    end
  endgenerate

  // Find the clients whose next request takes a shared entry
  // A response frees its entry in its own cycle, so a request of the same client accepted in
  // that cycle takes a shared entry only when two or more were outstanding.
  generate
    for (c = 0; c < ALB_NCLI; c = c + 1) begin : g_shared
      assign in_beyond_first[c] = in_out_q[c*ALB_CRED_W+1+:ALB_CRED_W-1] != {(ALB_CRED_W - 1) {1'b0}};
      assign in_sent_shared[c] = pb_in_rsp_sent[c] && in_beyond_first[c];
      assign in_takes_shared[c] = in_beyond_first[c]
          || ((in_out_q[c*ALB_CRED_W+:ALB_CRED_W] != {ALB_CRED_W{1'b0}}) && !pb_in_rsp_sent[c]);
    end
  endgenerate

  // Count the shared entries that leave with this cycle's responses
  always @(*) begin
    in_shared_freed = {ALB_PEND_W{1'b0}};
    for (i = 0; i < ALB_NCLI; i = i + 1) begin
      in_shared_freed = in_shared_freed + {{(ALB_PEND_W - 1) {1'b0}}, in_sent_shared[i]};
    end
  end

  // Leave room in the shared entries while the count is below its size or a response frees one
  assign in_shared_room = (in_shared_q < ALB_PEND_SHARED[ALB_PEND_W-1:0])
      || (in_sent_shared != {ALB_NCLI{1'b0}});

  // Hold every port off until the first edge after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_live_q <= 1'b0;
    end else begin
      in_live_q <= 1'b1;
    end
  end

  // Take a client's first request whatever the others hold
  assign in_req = cl_req_valid & in_below_limit & (~in_takes_shared | {ALB_NCLI{in_shared_room}})
      & {ALB_NCLI{in_live_q}};

  alb_wrr_arb #(
      .N       (ALB_NCLI),
      .N_W     (ALB_CLI_W),
      .WEIGHT_W(ALB_WEIGHT_W)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (in_req),
      .weight   (rg_in_weight),
      .advance  (in_accept_any),
      .grant    (in_grant),
      .grant_idx(in_grant_idx)
  );

  assign in_accept = in_grant & in_req;
  assign in_accept_any = |in_req;
  assign cl_req_ready = in_accept;

  // Count outstanding requests per client
  generate
    for (c = 0; c < ALB_NCLI; c = c + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_out_q[c*ALB_CRED_W+:ALB_CRED_W] <= {ALB_CRED_W{1'b0}};
        end else if (in_accept[c] && !pb_in_rsp_sent[c]) begin
          in_out_q[c*ALB_CRED_W+:ALB_CRED_W] <= in_out_q[c*ALB_CRED_W+:ALB_CRED_W] + 1'b1;
        end else if (!in_accept[c] && pb_in_rsp_sent[c]) begin
          in_out_q[c*ALB_CRED_W+:ALB_CRED_W] <= in_out_q[c*ALB_CRED_W+:ALB_CRED_W] - 1'b1;
        end
      end
    end
  endgenerate

  // Count the requests beyond each client's first
  assign in_shared_d = in_shared_q - in_shared_freed
      + {{(ALB_PEND_W - 1) {1'b0}}, (in_accept & in_takes_shared) != {ALB_NCLI{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_shared_q <= {ALB_PEND_W{1'b0}};
    end else begin
      in_shared_q <= in_shared_d;
    end
  end

  // Register the accepted request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pb_valid <= 1'b0;
    end else begin
      in_pb_valid <= in_accept_any;
    end
  end

  always @(posedge clk) begin
    if (in_accept_any) begin
      in_pb_client <= in_grant_idx;
      in_pb_ctxid <= cl_req_ctxid[in_grant_idx*ALB_CTXID_W+:ALB_CTXID_W];
      in_pb_va <= cl_req_va[in_grant_idx*ALB_VA_W+:ALB_VA_W];
      in_pb_acc <= cl_req_acc[in_grant_idx*ALB_ACC_W+:ALB_ACC_W];
      in_pb_tag <= cl_req_tag[in_grant_idx*ALB_TAG_W+:ALB_TAG_W];
    end
  end

endmodule
