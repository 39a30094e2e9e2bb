// Shootdown queues of the clients

module alb_sd_queue (
    clk,
    rst_n,
    rg_cq_client_en,
    sd_arm,
    sd_push,
    sd_push_scope,
    sd_push_ctxid,
    sd_push_asid,
    sd_push_vmid,
    sd_push_va,
    sd_room,
    sd_idle,
    cl_sd_valid,
    cl_sd_ready,
    cl_sd_scope,
    cl_sd_ctxid,
    cl_sd_asid,
    cl_sd_vmid,
    cl_sd_va,
    cl_sd_ack
);

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SD_W = ALB_SCOPE_W + ALB_CTXID_W + ALB_ASID_W + ALB_VMID_W + ALB_VA_W;
  localparam SD_IDX_W = 2;
  localparam SD_CNT_W = 3;
  localparam [SD_CNT_W-1:0] SD_DEPTH = ALB_SD_Q_N;

  input wire clk;
  input wire rst_n;

  // Enabled clients
  input wire [ALB_NCLI-1:0] rg_cq_client_en;

  // One INVAL for every client enabled from its room check to its push
  input wire sd_arm;
  input wire sd_push;
  input wire [ALB_SCOPE_W-1:0] sd_push_scope;
  input wire [ALB_CTXID_W-1:0] sd_push_ctxid;
  input wire [ALB_ASID_W-1:0] sd_push_asid;
  input wire [ALB_VMID_W-1:0] sd_push_vmid;
  input wire [ALB_VA_W-1:0] sd_push_va;
  output wire sd_room;
  output wire sd_idle;

  // Client shootdown ports
  output wire [ALB_NCLI-1:0] cl_sd_valid;
  input wire [ALB_NCLI-1:0] cl_sd_ready;
  output wire [ALB_NCLI*ALB_SCOPE_W-1:0] cl_sd_scope;
  output wire [ALB_NCLI*ALB_CTXID_W-1:0] cl_sd_ctxid;
  output wire [ALB_NCLI*ALB_ASID_W-1:0] cl_sd_asid;
  output wire [ALB_NCLI*ALB_VMID_W-1:0] cl_sd_vmid;
  output wire [ALB_NCLI*ALB_VA_W-1:0] cl_sd_va;
  input wire [ALB_NCLI-1:0] cl_sd_ack;

  integer i;
  genvar c;

  // Shared ring of the latest INVALs
  // A client takes every INVAL in order from the first one armed after its enable, so the
  // INVALs that it has not loaded yet are always the newest ones, and it holds at most four.
  reg [SD_W-1:0] sd_ring[0:ALB_SD_Q_N-1];
  reg [SD_IDX_W-1:0] sd_wr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_wr_q <= {SD_IDX_W{1'b0}};
      for (i = 0; i < ALB_SD_Q_N; i = i + 1) begin
        sd_ring[i] <= {SD_W{1'b0}};
      end
    end else if (sd_push) begin
      sd_wr_q <= sd_wr_q + 1'b1;
      sd_ring[sd_wr_q] <= {sd_push_scope, sd_push_ctxid, sd_push_asid, sd_push_vmid, sd_push_va};
    end
  end

  wire [ALB_NCLI-1:0] sd_room_c;
  wire [ALB_NCLI-1:0] sd_idle_c;

  generate
    for (c = 0; c < ALB_NCLI; c = c + 1) begin : g_client
      reg sd_armed_q;
      reg [SD_CNT_W-1:0] sd_queued_q;
      reg [SD_CNT_W-1:0] sd_wait_q;
      reg sd_valid_q;
      reg [SD_W-1:0] sd_out_q;
      wire sd_en;
      wire sd_hs;
      wire sd_load;
      wire sd_take;
      wire sd_ack_take;
      wire [SD_CNT_W-1:0] sd_total;
      wire [SD_IDX_W-1:0] sd_rd_idx;

      assign sd_en = rg_cq_client_en[c];
      assign sd_hs = sd_valid_q && cl_sd_ready[c];
      assign sd_load = sd_en && (sd_queued_q != {SD_CNT_W{1'b0}}) && (!sd_valid_q || sd_hs);
      assign sd_take = sd_push && sd_armed_q && sd_en;
      assign sd_ack_take = cl_sd_ack[c] && (sd_wait_q != {SD_CNT_W{1'b0}});
      assign sd_total = sd_queued_q + {{(SD_CNT_W - 1) {1'b0}}, sd_valid_q} + sd_wait_q;
      assign sd_rd_idx = sd_wr_q - sd_queued_q[SD_IDX_W-1:0];

      // Arm at the room check
      // A client enabled after the room check misses the INVAL, because its room was not
      // counted and acks owed from before could fill its queue.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sd_armed_q <= 1'b0;
        end else if (!sd_en) begin
          sd_armed_q <= 1'b0;
        end else if (sd_arm) begin
          sd_armed_q <= 1'b1;
        end
      end

      // Count queued INVALs; a disabled client drops them
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sd_queued_q <= {SD_CNT_W{1'b0}};
        end else if (!sd_en) begin
          sd_queued_q <= {SD_CNT_W{1'b0}};
        end else begin
          sd_queued_q <= sd_queued_q + {{(SD_CNT_W - 1) {1'b0}}, sd_take} -
              {{(SD_CNT_W - 1) {1'b0}}, sd_load};
        end
      end

      // Present one shootdown from a register
      // A shootdown already on the port stays there until its handshake, also when the
      // client is disabled, because a valid is never withdrawn.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sd_valid_q <= 1'b0;
          sd_out_q   <= {SD_W{1'b0}};
        end else if (sd_load) begin
          sd_valid_q <= 1'b1;
          sd_out_q   <= sd_ring[sd_rd_idx];
        end else if (sd_hs) begin
          sd_valid_q <= 1'b0;
        end
      end

      // Count acks owed for handed-over shootdowns
      // The count survives a disable, so the first acks after the client is enabled again
      // pay for the old shootdowns and never for a new one.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sd_wait_q <= {SD_CNT_W{1'b0}};
        end else begin
          sd_wait_q <= sd_wait_q + {{(SD_CNT_W - 1) {1'b0}}, sd_hs} -
              {{(SD_CNT_W - 1) {1'b0}}, sd_ack_take};
        end
      end

      assign sd_room_c[c] = !sd_en || (sd_total < SD_DEPTH);
      assign sd_idle_c[c] = !sd_en || (sd_total == {SD_CNT_W{1'b0}});

      // Drive the port
      assign cl_sd_valid[c] = sd_valid_q;
      assign cl_sd_va[c*ALB_VA_W+:ALB_VA_W] = sd_out_q[0+:ALB_VA_W];
      assign cl_sd_vmid[c*ALB_VMID_W+:ALB_VMID_W] = sd_out_q[ALB_VA_W+:ALB_VMID_W];
      assign cl_sd_asid[c*ALB_ASID_W+:ALB_ASID_W] = sd_out_q[ALB_VA_W+ALB_VMID_W+:ALB_ASID_W];
      assign cl_sd_ctxid[c*ALB_CTXID_W+:ALB_CTXID_W] =
          sd_out_q[ALB_VA_W+ALB_VMID_W+ALB_ASID_W+:ALB_CTXID_W];
      assign cl_sd_scope[c*ALB_SCOPE_W+:ALB_SCOPE_W] = sd_out_q[SD_W-1-:ALB_SCOPE_W];
    end
  endgenerate

  assign sd_room = &sd_room_c;
  assign sd_idle = &sd_idle_c;

endmodule
