// Fault queue

module alb_faultq (
    clk,
    rst_n,
    pb_fq_rec_valid,
    pb_fq_rec_client,
    pb_fq_rec_tag,
    pb_fq_rec_ctxid,
    pb_fq_rec_va,
    pb_fq_rec_acc,
    pb_fq_rec_cause,
    pb_fq_rec_level,
    pb_fq_rec_s2,
    pb_fq_rec_gpa,
    pb_fq_rec_addr,
    rg_fq_base,
    rg_fq_log2,
    rg_fq_head,
    rg_fq_en,
    rg_fq_ring_clr,
    fq_rg_tail,
    fq_rg_ovf,
    fq_rg_err,
    fq_ax_wr_valid,
    ax_fq_wr_ready,
    fq_ax_wr_addr,
    fq_ax_wr_data,
    fq_ax_wr_beats,
    fq_ax_wr_strb,
    ax_fq_wr_done,
    ax_fq_wr_err
);

  // Shared definitions, of which this unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Queue of record writes, from acceptance to the write's B
  // Keep the records in flops, because 16 records of 205 bits are below the RAM threshold.
  localparam FQ_N = 16;
  localparam FQ_W = 4;

  // Ring index arithmetic, one bit wider to compare occupancy with the ring size
  localparam FQ_IDX_W = ALB_RING_IDX_W;
  localparam FQ_REC_SHIFT = 5;
  localparam FQ_GPA_PAD_W = ALB_FR_GPA_HI - ALB_FR_GPA_LO + 1 - ALB_GPA_W;
  localparam FQ_ADDR_PAD_W = ALB_FR_ADDR_HI - ALB_FR_ADDR_LO + 1 - ALB_PA_W;

  input wire clk;
  input wire rst_n;

  // Records from the response path
  input wire pb_fq_rec_valid;
  input wire [ALB_CLI_W-1:0] pb_fq_rec_client;
  input wire [ALB_TAG_W-1:0] pb_fq_rec_tag;
  input wire [ALB_CTXID_W-1:0] pb_fq_rec_ctxid;
  // The page offset is zero in the record
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] pb_fq_rec_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_ACC_W-1:0] pb_fq_rec_acc;
  input wire [ALB_FAULT_W-1:0] pb_fq_rec_cause;
  input wire [ALB_LEVEL_W-1:0] pb_fq_rec_level;
  input wire pb_fq_rec_s2;
  input wire [ALB_GPA_W-1:0] pb_fq_rec_gpa;
  input wire [ALB_PA_W-1:0] pb_fq_rec_addr;

  // Registers
  input wire [ALB_PA_W-1:0] rg_fq_base;
  input wire [ALB_RING_LOG2_W-1:0] rg_fq_log2;
  input wire [FQ_IDX_W-1:0] rg_fq_head;
  input wire rg_fq_en;
  input wire rg_fq_ring_clr;
  output wire [FQ_IDX_W-1:0] fq_rg_tail;
  output reg fq_rg_ovf;
  output reg fq_rg_err;

  // Plain write port of the memory master
  output reg fq_ax_wr_valid;
  input wire ax_fq_wr_ready;
  output reg [ALB_PA_W-1:0] fq_ax_wr_addr;
  output wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  output wire fq_ax_wr_beats;
  output wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  input wire ax_fq_wr_done;
  input wire ax_fq_wr_err;

  // Arriving record
  reg in_valid_q;
  reg [ALB_CLI_W-1:0] in_client_q;
  reg [ALB_TAG_W-1:0] in_tag_q;
  reg [ALB_CTXID_W-1:0] in_ctxid_q;
  reg [ALB_VPN_W-1:0] in_vpn_q;
  reg [ALB_ACC_W-1:0] in_acc_q;
  reg [ALB_FAULT_W-1:0] in_cause_q;
  reg [ALB_LEVEL_W-1:0] in_level_q;
  reg in_s2_q;
  reg [ALB_GPA_W-1:0] in_gpa_q;
  reg [ALB_PA_W-1:0] in_addr_q;

  // Record storage
  reg [ALB_CLI_W-1:0] q_client[0:FQ_N-1];
  reg [ALB_TAG_W-1:0] q_tag[0:FQ_N-1];
  reg [ALB_CTXID_W-1:0] q_ctxid[0:FQ_N-1];
  reg [ALB_VPN_W-1:0] q_vpn[0:FQ_N-1];
  reg [ALB_ACC_W-1:0] q_acc[0:FQ_N-1];
  reg [ALB_FAULT_W-1:0] q_cause[0:FQ_N-1];
  reg [ALB_LEVEL_W-1:0] q_level[0:FQ_N-1];
  reg q_s2[0:FQ_N-1];
  reg [ALB_GPA_W-1:0] q_gpa[0:FQ_N-1];
  reg [ALB_PA_W-1:0] q_addr[0:FQ_N-1];

  // Queue pointers: accepted (wr), loaded for writing (iss), waiting for B (rd)
  reg [FQ_W:0] q_wr_q;
  reg [FQ_W:0] q_iss_q;
  reg [FQ_W:0] q_rd_q;
  reg [FQ_W:0] q_wr_d;
  reg [FQ_W:0] q_iss_d;
  reg [FQ_W:0] q_rd_d;
  wire [FQ_W:0] q_live;
  wire [FQ_W:0] q_issued;

  // B responses still owed for writes that no longer count
  reg [FQ_W:0] stale_q;
  reg [FQ_W:0] stale_d;

  // Ring state
  reg [FQ_IDX_W-1:0] tail_q;
  reg [FQ_IDX_W-1:0] idx_q;
  reg [FQ_IDX_W-1:0] tail_d;
  reg [FQ_IDX_W-1:0] idx_d;
  wire [FQ_IDX_W-1:0] ring_mask;
  wire [FQ_IDX_W-1:0] ring_used;
  wire ring_full;

  // Write stage
  reg [ALB_CLI_W-1:0] out_client_q;
  reg [ALB_TAG_W-1:0] out_tag_q;
  reg [ALB_CTXID_W-1:0] out_ctxid_q;
  reg [ALB_VPN_W-1:0] out_vpn_q;
  reg [ALB_ACC_W-1:0] out_acc_q;
  reg [ALB_FAULT_W-1:0] out_cause_q;
  reg [ALB_LEVEL_W-1:0] out_level_q;
  reg out_s2_q;
  reg [ALB_GPA_W-1:0] out_gpa_q;
  wire out_gpa_is_va;
  wire [FQ_GPA_PAD_W-1:0] out_gpa_hi;
  reg [ALB_PA_W-1:0] out_addr_q;

  // Events of the cycle
  wire in_take;
  wire in_drop;
  wire b_stale;
  wire b_ok;
  wire b_bad;
  wire load;
  wire [FQ_W-1:0] load_slot;

  // Register the arriving record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= pb_fq_rec_valid;
    end
  end

  always @(posedge clk) begin
    if (pb_fq_rec_valid) begin
      in_client_q <= pb_fq_rec_client;
      in_tag_q <= pb_fq_rec_tag;
      in_ctxid_q <= pb_fq_rec_ctxid;
      in_vpn_q <= pb_fq_rec_va[ALB_VA_W-1:ALB_PAGE_SHIFT];
      in_acc_q <= pb_fq_rec_acc;
      in_cause_q <= pb_fq_rec_cause;
      in_level_q <= pb_fq_rec_level;
      in_s2_q <= pb_fq_rec_s2;
      in_gpa_q <= pb_fq_rec_s2 ? pb_fq_rec_gpa : {ALB_GPA_W{1'b0}};
      in_addr_q <= pb_fq_rec_addr;
    end
  end

  // Check the ring and the queue for room
  // Every accepted record holds a slot until its write ends, so the ring counts them too.
  assign q_live = q_wr_q - q_rd_q;
  assign q_issued = q_iss_q - q_rd_q;
  assign ring_mask = ~({FQ_IDX_W{1'b1}} << rg_fq_log2);
  assign ring_used = (tail_q - rg_fq_head) & ring_mask;
  assign ring_full = ({1'b0, ring_used} + {{(FQ_IDX_W - FQ_W) {1'b0}}, q_live}) >= {1'b0, ring_mask};

  assign in_take = in_valid_q && rg_fq_en && !rg_fq_ring_clr && (q_live != FQ_N[FQ_W:0]) && !ring_full;
  assign in_drop = in_valid_q && rg_fq_en && !rg_fq_ring_clr && ((q_live == FQ_N[FQ_W:0]) || ring_full);

  // Sort the B responses
  // After a failed write or a ring clear, the B of every write already loaded is owed but ignored.
  assign b_stale = ax_fq_wr_done && (stale_q != {(FQ_W + 1) {1'b0}});
  assign b_ok = ax_fq_wr_done && !b_stale && !ax_fq_wr_err;
  assign b_bad = ax_fq_wr_done && !b_stale && ax_fq_wr_err;

  // Load the next record into the write stage
  // The stage stays idle in a cycle that rewinds the queue, so a load never meets a rewind.
  assign load = rg_fq_en && (q_iss_q != q_wr_q) && !fq_ax_wr_valid && !b_bad && !rg_fq_ring_clr
      && (({1'b0, q_issued} + {1'b0, stale_q}) < FQ_N[FQ_W+1:0]);
  assign load_slot = q_iss_q[FQ_W-1:0];

  // Store accepted records
  always @(posedge clk) begin
    if (in_take) begin
      q_client[q_wr_q[FQ_W-1:0]] <= in_client_q;
      q_tag[q_wr_q[FQ_W-1:0]] <= in_tag_q;
      q_ctxid[q_wr_q[FQ_W-1:0]] <= in_ctxid_q;
      q_vpn[q_wr_q[FQ_W-1:0]] <= in_vpn_q;
      q_acc[q_wr_q[FQ_W-1:0]] <= in_acc_q;
      q_cause[q_wr_q[FQ_W-1:0]] <= in_cause_q;
      q_level[q_wr_q[FQ_W-1:0]] <= in_level_q;
      q_s2[q_wr_q[FQ_W-1:0]] <= in_s2_q;
      q_gpa[q_wr_q[FQ_W-1:0]] <= in_gpa_q;
      q_addr[q_wr_q[FQ_W-1:0]] <= in_addr_q;
    end
  end

  // Advance pointers, tail and write index
  always @(*) begin
    q_wr_d = q_wr_q + {{FQ_W{1'b0}}, in_take};
    q_iss_d = q_iss_q + {{FQ_W{1'b0}}, load};
    q_rd_d = q_rd_q + {{FQ_W{1'b0}}, b_ok};
    stale_d = stale_q - {{FQ_W{1'b0}}, b_stale};
    tail_d = (tail_q + {{(FQ_IDX_W - 1) {1'b0}}, b_ok}) & ring_mask;
    idx_d = (idx_q + {{(FQ_IDX_W - 1) {1'b0}}, load}) & ring_mask;

    // Drop the failed record and write the later ones again from the tail
    if (b_bad) begin
      q_rd_d = q_rd_q + {{FQ_W{1'b0}}, 1'b1};
      q_iss_d = q_rd_q + {{FQ_W{1'b0}}, 1'b1};
      stale_d = q_issued - {{FQ_W{1'b0}}, 1'b1};
      idx_d = tail_q;
    end

    // Drop every record on a ring clear
    if (rg_fq_ring_clr) begin
      q_wr_d = q_wr_q;
      q_iss_d = q_wr_q;
      q_rd_d = q_wr_q;
      stale_d = stale_q + q_issued - {{FQ_W{1'b0}}, ax_fq_wr_done};
      tail_d = {FQ_IDX_W{1'b0}};
      idx_d = {FQ_IDX_W{1'b0}};
    end else if (!rg_fq_en) begin
      // Discard records not yet loaded while records are disabled
      q_wr_d = q_iss_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr_q <= {(FQ_W + 1) {1'b0}};
      q_iss_q <= {(FQ_W + 1) {1'b0}};
      q_rd_q <= {(FQ_W + 1) {1'b0}};
      stale_q <= {(FQ_W + 1) {1'b0}};
      tail_q <= {FQ_IDX_W{1'b0}};
      idx_q <= {FQ_IDX_W{1'b0}};
    end else begin
      q_wr_q <= q_wr_d;
      q_iss_q <= q_iss_d;
      q_rd_q <= q_rd_d;
      stale_q <= stale_d;
      tail_q <= tail_d;
      idx_q <= idx_d;
    end
  end

  // Write stage, held until the memory master takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_ax_wr_valid <= 1'b0;
      fq_ax_wr_addr <= {ALB_PA_W{1'b0}};
    end else if (load) begin
      fq_ax_wr_valid <= 1'b1;
      fq_ax_wr_addr <= rg_fq_base + {{(ALB_PA_W - FQ_IDX_W - FQ_REC_SHIFT) {1'b0}}, idx_q, {FQ_REC_SHIFT{1'b0}}};
    end else if (ax_fq_wr_ready) begin
      fq_ax_wr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_client_q <= q_client[load_slot];
      out_tag_q <= q_tag[load_slot];
      out_ctxid_q <= q_ctxid[load_slot];
      out_vpn_q <= q_vpn[load_slot];
      out_acc_q <= q_acc[load_slot];
      out_cause_q <= q_cause[load_slot];
      out_level_q <= q_level[load_slot];
      out_s2_q <= q_s2[load_slot];
      out_gpa_q <= q_gpa[load_slot];
      out_addr_q <= q_addr[load_slot];
    end
  end

  // Take the GPA bits above the second-stage width from the VA when the GPA is the VA. A GPA
  // wider than 59 bits is only ever a VA under a bare first stage, which faults for its width.
  // Every other GPA of a record is below 2^56, while a VA of the other modes with any of bits
  // 63:59 set has bits 58:56 set as well, so no other GPA equals its VA there.
  assign out_gpa_is_va = out_s2_q
      && (out_gpa_q[ALB_GPA_W-1:ALB_PAGE_SHIFT] == out_vpn_q[ALB_GPA_W-ALB_PAGE_SHIFT-1:0]);
  assign out_gpa_hi = out_gpa_is_va ? out_vpn_q[ALB_VA_W-ALB_PAGE_SHIFT-1:ALB_GPA_W-ALB_PAGE_SHIFT]
      : {FQ_GPA_PAD_W{1'b0}};

  // Lay out the record, two beats with every strobe
  assign fq_ax_wr_data = {
    {FQ_ADDR_PAD_W{1'b0}},
    out_addr_q,
    out_gpa_hi,
    out_gpa_q,
    out_vpn_q,
    {ALB_PAGE_SHIFT{1'b0}},
    {(ALB_FR_VA_LO - ALB_FR_CTXID_HI - 1) {1'b0}},
    out_ctxid_q,
    {(ALB_FR_CTXID_LO - ALB_FR_TAG_HI - 1) {1'b0}},
    out_tag_q,
    {(ALB_FR_TAG_LO - ALB_FR_LEVEL_HI - 1) {1'b0}},
    out_level_q,
    out_client_q,
    {(ALB_FR_CLIENT_LO - ALB_FR_S2 - 1) {1'b0}},
    out_s2_q,
    out_acc_q,
    out_cause_q
  };
  assign fq_ax_wr_beats = 1'b1;
  assign fq_ax_wr_strb = {(ALB_WR_BEATS_MAX * ALB_AXI_STRB_W) {1'b1}};

  // Report the tail and the flag events
  assign fq_rg_tail = tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_rg_ovf <= 1'b0;
      fq_rg_err <= 1'b0;
    end else begin
      fq_rg_ovf <= in_drop;
      fq_rg_err <= b_bad;
    end
  end

endmodule
