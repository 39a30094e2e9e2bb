// Table-line buffer

module alb_line_buf (
    clk,
    rst_n,
    we_lb_req_valid,
    we_lb_req_walk,
    we_lb_req_addr,
    we_lb_req_bucket,
    we_lb_req_keep,
    we_lb_leave,
    lb_we_rsp_valid,
    lb_we_rsp_walk,
    lb_we_rsp_status,
    lb_we_rsp_data,
    lb_we_take_s0,
    lb_we_beat_valid,
    lb_we_beat_walks,
    lb_we_beat_data,
    lb_we_beat_err,
    lb_we_retry_wake,
    lb_we_line_valid,
    lb_we_line_walk,
    lb_we_rsp_line,
    lb_we_wait_poison,
    lb_ax_rd_valid,
    ax_lb_rd_ready,
    lb_ax_rd_addr,
    lb_ax_rd_tag,
    ax_lb_rd_id,
    ax_lb_r_data,
    m_axi_rvalid,
    m_axi_rid,
    m_axi_rresp,
    m_axi_rlast,
    ax_lb_inv_valid,
    ax_lb_inv_line,
    sn_lb_inv_valid,
    sn_lb_inv_line,
    cq_inv_all
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LB_BEAT_SHIFT = ALB_LINE_SHIFT - ALB_BEAT_IDX_W;
  localparam LB_HALF_BIT = LB_BEAT_SHIFT - 1;
  localparam LB_WAKE_DELAY = 3;

  input wire clk;
  input wire rst_n;

  // Walk engine requests and answers
  input wire we_lb_req_valid;
  input wire [ALB_WALK_W-1:0] we_lb_req_walk;
  input wire [ALB_PA_W-1:0] we_lb_req_addr;
  input wire we_lb_req_bucket;
  input wire we_lb_req_keep;
  input wire [ALB_WALK_N-1:0] we_lb_leave;
  output reg lb_we_rsp_valid;
  output reg [ALB_WALK_W-1:0] lb_we_rsp_walk;
  output reg [ALB_LB_ST_W-1:0] lb_we_rsp_status;
  output wire [ALB_PTE_W-1:0] lb_we_rsp_data;

  // Beat delivery to waiting walks, decided a cycle ahead
  output wire [ALB_WALK_N-1:0] lb_we_take_s0;
  output wire lb_we_beat_valid;
  output wire [ALB_WALK_N-1:0] lb_we_beat_walks;
  output wire [ALB_AXI_DATA_W-1:0] lb_we_beat_data;
  output wire lb_we_beat_err;
  output wire lb_we_retry_wake;

  // Whole-line answers to bucket requests
  output reg lb_we_line_valid;
  output reg [ALB_WALK_W-1:0] lb_we_line_walk;
  output wire [ALB_LINE_BITS-1:0] lb_we_rsp_line;

  // Walks that wait on a poisoned fill
  output reg [ALB_WALK_N-1:0] lb_we_wait_poison;

  // Line reads to the memory master
  output wire lb_ax_rd_valid;
  input wire ax_lb_rd_ready;
  output wire [ALB_PA_W-1:0] lb_ax_rd_addr;
  output wire [ALB_RD_TAG_W-1:0] lb_ax_rd_tag;
  input wire [ALB_RD_TAG_W-1:0] ax_lb_rd_id;
  input wire [ALB_AXI_DATA_W-1:0] ax_lb_r_data;

  // R channel at the port; bit 0 of the response does not separate an error
  input wire m_axi_rvalid;
  input wire [ALB_RD_TAG_W-1:0] m_axi_rid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_rlast;

  // Invalidations
  input wire ax_lb_inv_valid;
  input wire [ALB_LINE_W-1:0] ax_lb_inv_line;
  input wire sn_lb_inv_valid;
  input wire [ALB_LINE_W-1:0] sn_lb_inv_line;
  input wire cq_inv_all;

  // Line state
  reg [ALB_LB_N-1:0] lb_valid_q;
  reg [ALB_LB_N-1:0] lb_fill_q;
  reg [ALB_LB_N-1:0] lb_poison;
  reg [ALB_BEAT_IDX_W-1:0] lb_crit[0:ALB_LB_N-1];
  reg [ALB_BEATS-1:0] lb_done[0:ALB_LB_N-1];

  // Waiting walks, one line and beat each
  reg [ALB_WALK_N-1:0] lb_wait_v;
  reg [ALB_WALK_N-1:0] lb_wait_bucket;
  reg [ALB_WALK_N-1:0] lb_dlv_pend_q;
  wire [ALB_WALK_N-1:0] lb_dlv_pend;
  reg [ALB_LB_W-1:0] lb_wait_line[0:ALB_WALK_N-1];
  reg [ALB_BEAT_IDX_W-1:0] lb_wait_beat[0:ALB_WALK_N-1];

  // Line deliveries to bucket waiters
  wire [ALB_LB_N-1:0] lb_dlv_pin;
  reg [ALB_LB_N-1:0] lb_dlv_pin_q;
  wire [ALB_LB_N-1:0] lb_dlv_pin_now;
  reg [ALB_WALK_W-1:0] lb_dlv_pick;
  wire lb_dlv_go;
  wire lb_dlv_now_s0;
  wire [ALB_WALK_N-1:0] lb_dlv_new;

  // Stage 1 and 2 of the answer pipeline
  reg lb_req_s1;
  wire lb_valid_s1;
  reg [ALB_WALK_W-1:0] lb_walk_s1;
  reg lb_match_valid_s1;
  reg lb_match_fill_s1;
  reg lb_part_hit_s1;
  reg lb_inv_req_s1;
  reg lb_victim_any_s1;
  reg lb_dlv_now_s1;
  wire lb_hit_any_s1;
  wire lb_want_s1;
  wire lb_retry_s1;
  wire lb_attach_s1;
  wire lb_wait_s1;
  wire [ALB_LB_ST_W-1:0] lb_status_s1;
  reg [ALB_LB_W-1:0] lb_match_idx_s1;
  wire [ALB_LB_W-1:0] lb_idx_s1;
  reg [ALB_BEAT_IDX_W-1:0] lb_beat_s1;
  reg lb_half_s1;
  reg [ALB_LINE_W-1:0] lb_line_s1;
  reg lb_bucket_s1;
  reg lb_dlv_s1;
  reg [ALB_WALK_W-1:0] lb_dlv_walk_s1;
  reg [ALB_LB_W-1:0] lb_dlv_idx_s1;
  reg [ALB_BEAT_IDX_W-1:0] lb_beat_s2;
  reg lb_half_s2;
  reg lb_bypass_s2;
  reg [ALB_PTE_W-1:0] lb_bypass_data_s2;

  reg [LB_WAKE_DELAY-1:0] lb_wake_pipe;

  // Allocation of the previous cycle
  wire lb_new_valid;
  reg [ALB_LB_W-1:0] lb_new_idx;
  reg [ALB_LB_N-1:0] lb_new_oh;
  reg [ALB_LINE_W-1:0] lb_new_line;
  reg [ALB_BEAT_IDX_W-1:0] lb_new_beat;

  // Line read again one cycle after its burst
  reg lb_again_s1;
  wire lb_again;
  reg [ALB_LB_W-1:0] lb_again_idx_s1;
  wire [ALB_LB_N-1:0] lb_again_oh;

  // Invalidation matches of the previous cycle, and the lines whose read is not yet issued
  wire [ALB_LB_N-1:0] lb_rd_unissued;
  reg [ALB_LB_N-1:0] lb_inv_hit_q;
  reg [ALB_LB_N-1:0] lb_inv_keep_q;

  integer i;
  integer j;
  genvar g;

  // Request fields
  wire [ALB_LINE_W-1:0] lb_req_line_s0;
  wire [ALB_BEAT_IDX_W-1:0] lb_req_beat_s0;
  wire [ALB_WALK_N-1:0] lb_req_walk_oh_s0;

  assign lb_req_line_s0 = we_lb_req_addr[ALB_PA_W-1:ALB_LINE_SHIFT];
  assign lb_req_beat_s0 = we_lb_req_addr[ALB_LINE_SHIFT-1:LB_BEAT_SHIFT];
  assign lb_req_walk_oh_s0 = we_lb_req_valid ? ({{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << we_lb_req_walk) :
      {ALB_WALK_N{1'b0}};

  // Keep the line and next beat of each read ID, written when the read is issued, so that a beat
  // is placed from its ID at the port without the memory master's table
  reg [ALB_RD_IDS-1:0] lb_id_own;
  reg [ALB_LB_W-1:0] lb_id_line[0:ALB_RD_IDS-1];
  reg [ALB_BEAT_IDX_W-1:0] lb_id_beat[0:ALB_RD_IDS-1];
  wire lb_rd_taken;

  assign lb_rd_taken = lb_ax_rd_valid && ax_lb_rd_ready;

  // Look at each read ID's line from the registers, ahead of the beat, so that the ID at the
  // port only selects: the line, whether its beat is poisoned or completes the line, and the
  // walks that wait on its line and beat
  reg [ALB_LB_N-1:0] lb_id_line_oh[0:ALB_RD_IDS-1];
  reg [ALB_RD_IDS-1:0] lb_id_poison;
  reg [ALB_RD_IDS-1:0] lb_id_fills;
  reg [ALB_BEATS-1:0] lb_id_beat_oh[0:ALB_RD_IDS-1];
  reg [ALB_WALK_N-1:0] lb_id_on_line[0:ALB_RD_IDS-1];
  reg [ALB_WALK_N-1:0] lb_id_on_beat[0:ALB_RD_IDS-1];

  always @(*) begin
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      lb_id_line_oh[i] = {{(ALB_LB_N - 1) {1'b0}}, 1'b1} << lb_id_line[i];
      lb_id_beat_oh[i] = {{(ALB_BEATS - 1) {1'b0}}, 1'b1} << lb_id_beat[i];
      lb_id_poison[i] = lb_poison[lb_id_line[i]] ||
          (lb_inv_hit_q[lb_id_line[i]] && !lb_inv_keep_q[lb_id_line[i]]);
      lb_id_fills[i] = &(lb_done[lb_id_line[i]] | lb_id_beat_oh[i]);
      for (j = 0; j < ALB_WALK_N; j = j + 1) begin
        lb_id_on_line[i][j] = lb_wait_v[j] && (lb_wait_line[j] == lb_id_line[i]);
        lb_id_on_beat[i][j] = lb_id_on_line[i][j] && !lb_wait_bucket[j] &&
            (lb_wait_beat[j] == lb_id_beat[i]);
      end
    end
  end

  // Place the beat at the port
  wire [ALB_RD_IDS-1:0] lb_r_sel_s0;
  wire lb_r_valid_s0;
  reg [ALB_LB_N-1:0] lb_r_line_oh_s0;
  reg [ALB_LB_W-1:0] lb_r_line_s0;
  reg [ALB_BEAT_IDX_W-1:0] lb_r_beat_s0;
  reg [ALB_BEATS-1:0] lb_r_beat_oh_s0;
  reg [ALB_WALK_N-1:0] lb_wait_on_line;
  reg [ALB_WALK_N-1:0] lb_wait_on_beat;
  wire lb_r_last_s0;
  wire lb_r_err_s0;

  // Decode the ID in two parts, which keeps the load on the port low
  localparam LB_ID_LO_W = 3;
  localparam LB_ID_HI_W = ALB_RD_TAG_W - LB_ID_LO_W;
  wire [(1<<LB_ID_LO_W)-1:0] lb_r_id_lo_oh;
  wire [(1<<LB_ID_HI_W)-1:0] lb_r_id_hi_oh;

  assign lb_r_id_lo_oh = {{((1 << LB_ID_LO_W) - 1) {1'b0}}, m_axi_rvalid} << m_axi_rid[LB_ID_LO_W-1:0];
  assign lb_r_id_hi_oh = {{((1 << LB_ID_HI_W) - 1) {1'b0}}, 1'b1} <<
      m_axi_rid[ALB_RD_TAG_W-1:LB_ID_LO_W];

  genvar gi;
  generate
    for (gi = 0; gi < ALB_RD_IDS; gi = gi + 1) begin : g_id_sel
      assign lb_r_sel_s0[gi] = lb_r_id_hi_oh[gi>>LB_ID_LO_W] &&
          lb_r_id_lo_oh[gi%(1<<LB_ID_LO_W)] && lb_id_own[gi];
    end
  endgenerate
  assign lb_r_valid_s0 = |lb_r_sel_s0;
  assign lb_r_last_s0 = m_axi_rlast;
  assign lb_r_err_s0 = m_axi_rresp[1];

  // Take the waiters of the beat through a decode of the ID of their own, without the ID's owned
  // and poison flags, which are applied to each ID's waiters from registers ahead of the beat.
  // The beat's other decisions load the selects of the owned IDs, which keeps that load off the
  // path from the ID to the walk engine's check pick.
  wire [ALB_RD_IDS-1:0] lb_r_id_oh;
  reg [ALB_WALK_N-1:0] lb_id_take_line[0:ALB_RD_IDS-1];
  reg [ALB_WALK_N-1:0] lb_id_take_beat[0:ALB_RD_IDS-1];

  generate
    for (gi = 0; gi < ALB_RD_IDS; gi = gi + 1) begin : g_id_take
      assign lb_r_id_oh[gi] = lb_r_id_hi_oh[gi>>LB_ID_LO_W] && lb_r_id_lo_oh[gi%(1<<LB_ID_LO_W)];
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      lb_id_take_line[i] = (lb_id_own[i] && !lb_id_poison[i]) ? lb_id_on_line[i] :
          {ALB_WALK_N{1'b0}};
      lb_id_take_beat[i] = (lb_id_own[i] && !lb_id_poison[i]) ? lb_id_on_beat[i] :
          {ALB_WALK_N{1'b0}};
    end
  end

  always @(*) begin
    lb_r_line_oh_s0 = {ALB_LB_N{1'b0}};
    lb_r_line_s0 = {ALB_LB_W{1'b0}};
    lb_r_beat_s0 = {ALB_BEAT_IDX_W{1'b0}};
    lb_r_beat_oh_s0 = {ALB_BEATS{1'b0}};
    lb_wait_on_line = {ALB_WALK_N{1'b0}};
    lb_wait_on_beat = {ALB_WALK_N{1'b0}};
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      lb_r_line_oh_s0 = lb_r_line_oh_s0 | ({ALB_LB_N{lb_r_sel_s0[i]}} & lb_id_line_oh[i]);
      lb_r_line_s0 = lb_r_line_s0 | ({ALB_LB_W{lb_r_sel_s0[i]}} & lb_id_line[i]);
      lb_r_beat_s0 = lb_r_beat_s0 | ({ALB_BEAT_IDX_W{lb_r_sel_s0[i]}} & lb_id_beat[i]);
      lb_r_beat_oh_s0 = lb_r_beat_oh_s0 | ({ALB_BEATS{lb_r_sel_s0[i]}} & lb_id_beat_oh[i]);
      lb_wait_on_line = lb_wait_on_line | ({ALB_WALK_N{lb_r_id_oh[i]}} & lb_id_take_line[i]);
      lb_wait_on_beat = lb_wait_on_beat | ({ALB_WALK_N{lb_r_id_oh[i]}} & lb_id_take_beat[i]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_id_own <= {ALB_RD_IDS{1'b0}};
      for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
        lb_id_line[i] <= {ALB_LB_W{1'b0}};
        lb_id_beat[i] <= {ALB_BEAT_IDX_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
        if (lb_rd_taken && (ax_lb_rd_id == i[ALB_RD_TAG_W-1:0])) begin
          lb_id_own[i]  <= 1'b1;
          lb_id_line[i] <= lb_ax_rd_tag[ALB_LB_W-1:0];
          lb_id_beat[i] <= lb_ax_rd_addr[ALB_LINE_SHIFT-1:LB_BEAT_SHIFT];
        end else if (lb_r_sel_s0[i]) begin
          lb_id_beat[i] <= lb_id_beat[i] + 1'b1;
          if (lb_r_last_s0) begin
            lb_id_own[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Compare the line tags
  wire [ALB_LB_N*ALB_LINE_W-1:0] lb_tag_flat;
  wire [ALB_LB_N*ALB_BEATS-1:0] lb_done_flat;
  // Only the bound checker reads the tags here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_LINE_W-1:0] lb_tag[0:ALB_LB_N-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ALB_LB_N-1:0] lb_new_at;
  wire [ALB_LB_N-1:0] lb_valid;
  wire [ALB_LB_N-1:0] lb_fill;
  wire [ALB_LB_N-1:0] lb_inv_hit;
  wire [ALB_LB_N-1:0] lb_inv_apply;
  wire lb_inv_req_s0;
  wire lb_inv_s1;
  wire [ALB_LB_W-1:0] lb_match_idx_s0;
  wire lb_match_valid_s0;
  wire lb_match_fill_s0;
  wire lb_part_hit_s0;
  wire lb_attach_r_s0;
  wire lb_r_good;
  wire [ALB_LB_N-1:0] lb_r_line_oh;
  reg lb_r_good_q;
  reg [ALB_LB_W-1:0] lb_r_line_q;
  reg [ALB_BEAT_IDX_W-1:0] lb_r_beat_q;
  reg lb_r_err_q;

  generate
    for (g = 0; g < ALB_LB_N; g = g + 1) begin : g_line
      assign lb_tag[g] = lb_tag_flat[g*ALB_LINE_W+:ALB_LINE_W];
      assign lb_done_flat[g*ALB_BEATS+:ALB_BEATS] = lb_done[g];
    end
  endgenerate

  alb_lb_match u_match (
      .clk              (clk),
      .lb_valid_q       (lb_valid_q),
      .lb_fill_q        (lb_fill_q),
      .lb_poison        (lb_poison),
      .lb_done_flat     (lb_done_flat),
      .lb_again_oh      (lb_again_oh),
      .lb_inv_hit_q     (lb_inv_hit_q),
      .lb_new_valid     (lb_new_valid),
      .lb_new_idx       (lb_new_idx),
      .lb_new_oh        (lb_new_oh),
      .lb_new_line      (lb_new_line),
      .we_lb_req_valid  (we_lb_req_valid),
      .we_lb_req_bucket (we_lb_req_bucket),
      .lb_req_line_s0   (lb_req_line_s0),
      .lb_req_beat_s0   (lb_req_beat_s0),
      .lb_line_s1       (lb_line_s1),
      .lb_r_line_oh_s0  (lb_r_line_oh_s0),
      .ax_lb_inv_valid  (ax_lb_inv_valid),
      .ax_lb_inv_line   (ax_lb_inv_line),
      .sn_lb_inv_valid  (sn_lb_inv_valid),
      .sn_lb_inv_line   (sn_lb_inv_line),
      .cq_inv_all       (cq_inv_all),
      .lb_tag_flat      (lb_tag_flat),
      .lb_new_at        (lb_new_at),
      .lb_valid         (lb_valid),
      .lb_fill          (lb_fill),
      .lb_inv_hit       (lb_inv_hit),
      .lb_inv_apply     (lb_inv_apply),
      .lb_inv_req_s0    (lb_inv_req_s0),
      .lb_inv_s1        (lb_inv_s1),
      .lb_match_idx_s0  (lb_match_idx_s0),
      .lb_match_valid_s0(lb_match_valid_s0),
      .lb_match_fill_s0 (lb_match_fill_s0),
      .lb_part_hit_s0   (lb_part_hit_s0),
      .lb_attach_r_s0   (lb_attach_r_s0)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_inv_hit_q  <= {ALB_LB_N{1'b0}};
      lb_inv_keep_q <= {ALB_LB_N{1'b0}};
    end else begin
      lb_inv_hit_q  <= lb_inv_hit;
      lb_inv_keep_q <= lb_inv_hit & lb_fill & lb_rd_unissued;
    end
  end

  // Classify the beat at the port. An invalidation that arrives in this cycle is applied to the
  // line in the next, so the beat still reaches its waiters, which the record of consumed lines
  // replays, and the line's later beats are poisoned. A last beat in that cycle does not make
  // the line valid, so the line is read again for the walks still waiting or attaching to it.
  reg [ALB_RD_IDS-1:0] lb_id_inv;

  always @(*) begin
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      lb_id_inv[i] = lb_inv_hit[lb_id_line[i]];
    end
  end

  wire lb_r_poison;
  // Only the bound checkers read the error class of the beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire lb_r_bad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lb_r_line_oh = lb_r_line_oh_s0;
  // Take the invalidation match without the allocation bypass, because no beat arrives for a
  // line allocated in this cycle, and this keeps lb_new_valid off the beat broadcast
  assign lb_r_poison = |(lb_r_sel_s0 & lb_id_poison);
  assign lb_r_good = lb_r_valid_s0 && !lb_r_err_s0 && !lb_r_poison;
  assign lb_r_bad = lb_r_valid_s0 && lb_r_err_s0 && !lb_r_poison;

  // Choose a victim round-robin, free lines first. The victim is registered with every request,
  // and the pointer moves past it only once the allocation is decided in the next cycle. Every
  // term of the choice comes from registers, so the pin of a queued delivery is registered too.
  localparam LB_PICK_N = 2 * ALB_LB_N;
  localparam LB_PICK_W = ALB_LB_W + 1;

  wire [ALB_LB_N-1:0] lb_free;
  wire [ALB_LB_N-1:0] lb_victim_req;
  wire [ALB_LB_N-1:0] lb_victim_above;
  reg [ALB_LB_N-1:0] lb_victim_mask;
  reg [ALB_LB_N-1:0] lb_victim_oh;
  reg [ALB_LB_W-1:0] lb_victim_idx;
  reg [LB_PICK_N-1:0] lb_pick_any;
  reg [LB_PICK_W-1:0] lb_pick_idx[0:LB_PICK_N-1];
  integer k;

  assign lb_free = ~lb_fill & ~lb_valid & ~lb_dlv_pin;
  assign lb_victim_req = (|lb_free) ? lb_free : (~lb_fill & ~lb_dlv_pin);
  assign lb_victim_above = lb_victim_req & lb_victim_mask;

  // Find the first line at or above the pointer, else the first overall, as the lowest set bit
  // of both vectors side by side. Pairs are merged in place, level by level, into a balanced
  // tree rather than a ripple through the lines.
  always @(*) begin
    for (i = 0; i < LB_PICK_N; i = i + 1) begin
      lb_pick_any[i] = (i < ALB_LB_N) ? lb_victim_above[i%ALB_LB_N] : lb_victim_req[i%ALB_LB_N];
      lb_pick_idx[i] = {LB_PICK_W{1'b0}};
    end
    for (k = 0; k < LB_PICK_W; k = k + 1) begin
      for (i = 0; i < (LB_PICK_N >> (k + 1)); i = i + 1) begin
        lb_pick_idx[i] = lb_pick_any[2*i] ? lb_pick_idx[2*i] :
            (lb_pick_idx[2*i+1] | ({{(LB_PICK_W - 1) {1'b0}}, 1'b1} << k));
        lb_pick_any[i] = lb_pick_any[2*i] || lb_pick_any[2*i+1];
      end
    end
    lb_victim_idx = lb_pick_any[0] ? lb_pick_idx[0][ALB_LB_W-1:0] : {ALB_LB_W{1'b0}};
    lb_victim_oh  = lb_pick_any[0] ? ({{(ALB_LB_N - 1) {1'b0}}, 1'b1} << lb_victim_idx) :
        {ALB_LB_N{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_victim_mask <= {ALB_LB_N{1'b1}};
    end else if (lb_new_valid) begin
      lb_victim_mask <= ~((lb_new_oh << 1) - 1'b1) & ~lb_new_oh;
    end
  end

  // See a walk that asked in the previous cycle through its answer, because its waiter state
  // is written one cycle late to keep the allocation off the waiter registers
  wire [ALB_WALK_N-1:0] lb_walk_oh_s1;
  wire [ALB_WALK_N-1:0] lb_wait_now;
  reg [ALB_LB_W-1:0] lb_wait_at[0:ALB_WALK_N-1];

  assign lb_walk_oh_s1 = {{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << lb_walk_s1;
  assign lb_wait_now = lb_valid_s1 ?
      ((lb_wait_v & ~lb_walk_oh_s1) | (lb_wait_s1 ? lb_walk_oh_s1 : {ALB_WALK_N{1'b0}})) :
      lb_wait_v;

  always @(*) begin
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      lb_wait_at[i] = (lb_valid_s1 && lb_walk_oh_s1[i]) ? lb_idx_s1 : lb_wait_line[i];
    end
  end

  // Find the waiters of the beat at the port from the waiter registers alone, which keeps the
  // answer's decision off the walk engine's check pick. A walk attached by this cycle's decision
  // takes the beat one cycle late, and a walk attached in the next cycle has its answer turned
  // into a HIT from the registered beat instead. An error leaves either waiting for the read
  // made again.
  wire lb_conv_s1;
  wire lb_mask_s1;
  wire lb_late_s0;
  wire [ALB_WALK_N-1:0] lb_take_s0;
  wire [ALB_WALK_N-1:0] lb_beat_walks;
  reg [ALB_WALK_N-1:0] lb_beat_walks_q;

  // Compare each read ID's line with the answer's line, both the allocated and the matched one,
  // and find whether a good last beat of the ID completes its line. Only registers and the
  // invalidation match feed these, so the ID at the port only selects.
  reg [ALB_RD_IDS-1:0] lb_id_new_line;
  reg [ALB_RD_IDS-1:0] lb_id_match_line;
  reg [ALB_RD_IDS-1:0] lb_id_beat_s1;
  reg [ALB_RD_IDS-1:0] lb_id_full;

  always @(*) begin
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      lb_id_new_line[i] = !lb_id_poison[i] && (lb_id_line[i] == lb_new_idx);
      lb_id_match_line[i] = !lb_id_poison[i] && (lb_id_line[i] == lb_match_idx_s1);
      lb_id_beat_s1[i] = !lb_bucket_s1 && (lb_id_beat[i] == lb_beat_s1);
      lb_id_full[i] = !lb_id_poison[i] && lb_id_fills[i] && !lb_id_inv[i];
    end
  end

  // Select them with the ID at the port
  reg  lb_r_new_on;
  reg  lb_r_new_beat;
  reg  lb_r_match_on;
  reg  lb_r_match_beat;
  wire lb_r_fills;

  always @(*) begin
    lb_r_new_on = 1'b0;
    lb_r_new_beat = 1'b0;
    lb_r_match_on = 1'b0;
    lb_r_match_beat = 1'b0;
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      lb_r_new_on = lb_r_new_on || (lb_r_sel_s0[i] && lb_id_new_line[i]);
      lb_r_new_beat = lb_r_new_beat || (lb_r_sel_s0[i] && lb_id_new_line[i] && lb_id_beat_s1[i]);
      lb_r_match_on = lb_r_match_on || (lb_r_sel_s0[i] && lb_id_match_line[i]);
      lb_r_match_beat = lb_r_match_beat ||
          (lb_r_sel_s0[i] && lb_id_match_line[i] && lb_id_beat_s1[i]);
    end
  end

  assign lb_r_fills = |(lb_r_sel_s0 & lb_id_full);

  // Leave out the waiters of a poisoned ID before the ID selects them, and apply the error bit
  // last, which keeps the beat's classification off the path from the ID to the check pick
  wire lb_r_s1_on;
  wire lb_r_s1_beat;

  assign lb_r_s1_on = lb_want_s1 ? lb_r_new_on : lb_r_match_on;
  assign lb_r_s1_beat = lb_want_s1 ? lb_r_new_beat : lb_r_match_beat;

  assign lb_take_s0 = lb_r_err_s0 ? lb_wait_on_line : lb_wait_on_beat;
  assign lb_late_s0 = lb_wait_s1 && !lb_conv_s1 && (lb_r_err_s0 ? lb_r_s1_on : lb_r_s1_beat);
  assign lb_beat_walks = lb_take_s0 | (lb_late_s0 ? lb_walk_oh_s1 : {ALB_WALK_N{1'b0}});

  assign lb_mask_s1 = lb_valid_s1 && (lb_status_s1 == ALB_LB_WAIT) && (lb_idx_s1 == lb_r_line_q);
  assign lb_conv_s1 = lb_mask_s1 && !lb_bucket_s1 && lb_r_good_q && (lb_beat_s1 == lb_r_beat_q);

  // Register the beat beside its data, which the memory master registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_beat_walks_q <= {ALB_WALK_N{1'b0}};
      lb_r_good_q <= 1'b0;
      lb_r_line_q <= {ALB_LB_W{1'b0}};
      lb_r_beat_q <= {ALB_BEAT_IDX_W{1'b0}};
      lb_r_err_q <= 1'b0;
    end else begin
      lb_beat_walks_q <= lb_beat_walks;
      lb_r_good_q <= lb_r_good;
      if (lb_r_valid_s0) begin
        lb_r_line_q <= lb_r_line_s0;
        lb_r_beat_q <= lb_r_beat_s0;
        lb_r_err_q  <= lb_r_err_s0;
      end
    end
  end

  // Leave out a walk that made a request or left its wait in cycle 0
  // The leave is registered here rather than taken out of the beat's walks at the port, which
  // keeps it off the path from the R channel.
  wire [ALB_WALK_N-1:0] lb_beat_walks_s1;
  reg [ALB_WALK_N-1:0] lb_leave_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_leave_q <= {ALB_WALK_N{1'b0}};
    end else begin
      lb_leave_q <= we_lb_leave;
    end
  end

  assign lb_beat_walks_s1 = lb_beat_walks_q & ~lb_leave_q &
      ~(lb_req_s1 ? lb_walk_oh_s1 : {ALB_WALK_N{1'b0}});
  assign lb_we_take_s0 = lb_take_s0;
  assign lb_we_beat_valid = |lb_beat_walks_s1;
  assign lb_we_beat_walks = lb_beat_walks_s1;
  assign lb_we_beat_data = ax_lb_r_data;
  assign lb_we_beat_err = lb_r_err_q;

  // Decide the end of a burst. An error beat reaches every walk waiting on its line, and a good
  // last beat completes its line unless invalidated in its cycle, so the walks left on the line
  // are found for each read ID ahead of the beat, counting those that take a good beat, which
  // only makes a spare read. A walk that asks or leaves in this cycle has left.
  wire [ALB_WALK_N-1:0] lb_wait_left;
  reg [ALB_RD_IDS-1:0] lb_id_left;
  wire lb_r_left;
  wire lb_r_end;
  wire lb_r_end_good;
  wire lb_r_full;
  wire lb_reissue;
  wire lb_release;

  assign lb_wait_left = lb_wait_now & ~lb_req_walk_oh_s0 & ~we_lb_leave;

  always @(*) begin
    for (i = 0; i < ALB_RD_IDS; i = i + 1) begin
      lb_id_left[i] = 1'b0;
      for (j = 0; j < ALB_WALK_N; j = j + 1) begin
        lb_id_left[i] = lb_id_left[i] || (lb_wait_left[j] && (lb_wait_at[j] == lb_id_line[i]));
      end
    end
  end

  assign lb_r_left = |(lb_r_sel_s0 & lb_id_left);

  // Form the end of the burst from the selected ID's flags side by side. An error beat releases
  // every waiter of its line unless the ID is poisoned, so only a poisoned ID reads again after
  // one.
  assign lb_r_end = lb_r_valid_s0 && lb_r_last_s0;
  assign lb_r_end_good = lb_r_last_s0 && !lb_r_err_s0;
  assign lb_r_full = lb_r_end_good && lb_r_fills;
  assign lb_reissue = lb_r_last_s0 && lb_r_left && (lb_r_err_s0 ? lb_r_poison : !lb_r_fills);
  assign lb_release = lb_r_end && !lb_reissue;

  // Read a line again one cycle late when only a request attaching in the cycle of its last
  // beat waits for it, which keeps the tag compare off the line state. The line counts as
  // filling in between, so it can be neither chosen as a victim nor allocated twice.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_again_s1 <= 1'b0;
      lb_again_idx_s1 <= {ALB_LB_W{1'b0}};
    end else begin
      lb_again_s1 <= lb_r_end && lb_attach_r_s0 &&
          (lb_r_err_s0 ? !(lb_r_left && lb_r_poison) : (!lb_r_left && !lb_r_fills));
      lb_again_idx_s1 <= lb_r_line_s0;
    end
  end

  assign lb_again = lb_again_s1 && we_lb_req_keep;
  assign lb_again_oh = lb_again ? ({{(ALB_LB_N - 1) {1'b0}}, 1'b1} << lb_again_idx_s1) :
      {ALB_LB_N{1'b0}};

  // Hand a completed line to its bucket waiters, including a bucket request attaching now. The
  // walk whose waiter state is written late takes its line from the answer.
  reg [ALB_WALK_N-1:0] lb_dlv_line;

  always @(*) begin
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      lb_dlv_line[i] = lb_r_fills && lb_wait_bucket[i] && ((lb_valid_s1 && lb_walk_oh_s1[i]) ?
          (lb_wait_s1 && lb_r_s1_on) : lb_wait_on_line[i]);
    end
  end

  assign lb_dlv_new = lb_r_end_good ? (lb_dlv_line & ~lb_req_walk_oh_s0 & ~we_lb_leave) :
      {ALB_WALK_N{1'b0}};
  assign lb_dlv_now_s0 = we_lb_req_bucket && lb_attach_r_s0 && lb_r_full;

  // Deliver one line per cycle, lowest walk first, and keep its line from being replaced
  // A bucket request served in the cycle of its line's last beat is queued one cycle late
  assign lb_dlv_pend = lb_dlv_pend_q |
      ((lb_valid_s1 && lb_dlv_now_s1) ? lb_walk_oh_s1 : {ALB_WALK_N{1'b0}});
  assign lb_dlv_go = |lb_dlv_pend;

  always @(*) begin
    lb_dlv_pick = {ALB_WALK_W{1'b0}};
    for (i = ALB_WALK_N - 1; i >= 0; i = i - 1) begin
      if (lb_dlv_pend[i]) begin
        lb_dlv_pick = i[ALB_WALK_W-1:0];
      end
    end
  end

  // Pin the line of every queued delivery from registers. A delivery queued by a last beat is
  // pinned from the next cycle, while its line still fills in this one, and the lines with
  // bucket waiters are found ahead of the beat. A delivery still queued after this cycle keeps
  // its pin, and a bucket request served in the cycle of its line's last beat is pinned from its
  // registered match, whose line also still fills in that cycle.
  reg [ALB_LB_N-1:0] lb_line_bucket;
  reg [ALB_LB_N-1:0] lb_dlv_pin_keep;
  wire [ALB_WALK_N-1:0] lb_dlv_stay;

  assign lb_dlv_stay = lb_dlv_pend & ~lb_req_walk_oh_s0 & ~we_lb_leave &
      ~(lb_dlv_go ? ({{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << lb_dlv_pick) : {ALB_WALK_N{1'b0}});

  always @(*) begin
    lb_line_bucket  = {ALB_LB_N{1'b0}};
    lb_dlv_pin_keep = {ALB_LB_N{1'b0}};
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      if (lb_wait_left[i] && lb_wait_bucket[i]) begin
        lb_line_bucket[lb_wait_at[i]] = 1'b1;
      end
      if (lb_dlv_stay[i]) begin
        lb_dlv_pin_keep[lb_wait_at[i]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_dlv_pin_q <= {ALB_LB_N{1'b0}};
    end else begin
      lb_dlv_pin_q <= lb_dlv_pin_keep |
          (lb_r_full ? (lb_r_line_oh_s0 & lb_line_bucket) : {ALB_LB_N{1'b0}});
    end
  end

  assign lb_dlv_pin_now = (lb_valid_s1 && lb_dlv_now_s1) ?
      ({{(ALB_LB_N - 1) {1'b0}}, 1'b1} << lb_match_idx_s1) : {ALB_LB_N{1'b0}};
  assign lb_dlv_pin = lb_dlv_pin_q | lb_dlv_pin_now;

  // Update line state at the end of the allocation's decision cycle, to keep the decision off
  // the wide line enables. Until then the line is seen as filling through lb_new_at, and its
  // poison and done bits are already clear because a line that is not filling never has them set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_valid_q <= {ALB_LB_N{1'b0}};
      lb_fill_q  <= {ALB_LB_N{1'b0}};
      lb_poison  <= {ALB_LB_N{1'b0}};
      for (i = 0; i < ALB_LB_N; i = i + 1) begin
        lb_crit[i] <= {ALB_BEAT_IDX_W{1'b0}};
        lb_done[i] <= {ALB_BEATS{1'b0}};
      end
    end else begin
      for (i = 0; i < ALB_LB_N; i = i + 1) begin
        if (lb_new_at[i]) begin
          lb_valid_q[i] <= 1'b0;
          lb_fill_q[i]  <= 1'b1;
          lb_poison[i]  <= 1'b0;
          lb_crit[i]    <= lb_new_beat;
          lb_done[i]    <= {ALB_BEATS{1'b0}};
        end else if (lb_r_line_oh[i] && lb_r_last_s0) begin
          lb_valid_q[i] <= lb_r_full;
          lb_fill_q[i]  <= lb_reissue;
          lb_poison[i]  <= 1'b0;
          lb_done[i]    <= {ALB_BEATS{1'b0}};
        end else begin
          if (lb_inv_apply[i]) begin
            lb_valid_q[i] <= 1'b0;
          end
          if (lb_again_oh[i]) begin
            lb_fill_q[i] <= 1'b1;
          end
          if (lb_fill_q[i] && ((lb_inv_apply[i] && !lb_inv_keep_q[i]) ||
                               (lb_r_line_oh[i] && lb_r_err_s0))) begin
            lb_poison[i] <= 1'b1;
          end
          if (lb_r_line_oh[i] && lb_r_good) begin
            lb_done[i] <= lb_done[i] | lb_r_beat_oh_s0;
          end
        end
      end
    end
  end

  // Register the victim and the line of every request
  always @(posedge clk) begin
    lb_new_idx  <= lb_victim_idx;
    lb_new_oh   <= lb_victim_oh;
    lb_new_line <= lb_req_line_s0;
    lb_new_beat <= lb_req_beat_s0;
  end

  // Release waiters. A request or a leave clears a walk first, then a line delivery or a beat
  // releases it. Those two come from the ID at the port and are applied last.
  wire [ALB_WALK_N-1:0] lb_wait_stay;
  wire [ALB_WALK_N-1:0] lb_wait_keep;
  wire [ALB_WALK_N-1:0] lb_dlv_hold;
  reg  [ALB_WALK_N-1:0] lb_dlv_next;

  assign lb_wait_stay = ~lb_req_walk_oh_s0 & ~we_lb_leave;
  assign lb_wait_keep = lb_wait_now & lb_wait_stay &
      ~(lb_conv_s1 ? lb_walk_oh_s1 : {ALB_WALK_N{1'b0}});
  assign lb_dlv_hold = lb_dlv_pend_q & lb_wait_stay;

  always @(*) begin
    for (i = 0; i < ALB_WALK_N; i = i + 1) begin
      lb_dlv_next[i] = (lb_conv_s1 && lb_walk_oh_s1[i]) ? lb_dlv_hold[i] : lb_dlv_stay[i];
    end
  end

  // Register waiters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_wait_v <= {ALB_WALK_N{1'b0}};
      lb_wait_bucket <= {ALB_WALK_N{1'b0}};
      lb_dlv_pend_q <= {ALB_WALK_N{1'b0}};
      for (i = 0; i < ALB_WALK_N; i = i + 1) begin
        lb_wait_line[i] <= {ALB_LB_W{1'b0}};
        lb_wait_beat[i] <= {ALB_BEAT_IDX_W{1'b0}};
      end
    end else begin
      lb_wait_v <= lb_wait_keep & ~lb_dlv_new & ~lb_beat_walks;
      lb_dlv_pend_q <= lb_dlv_new | (lb_beat_walks & lb_dlv_hold) | (~lb_beat_walks & lb_dlv_next);
      for (i = 0; i < ALB_WALK_N; i = i + 1) begin
        if (lb_req_walk_oh_s0[i]) begin
          lb_wait_bucket[i] <= we_lb_req_bucket;
          lb_wait_beat[i]   <= lb_req_beat_s0;
        end
        if (lb_valid_s1 && lb_walk_oh_s1[i]) begin
          lb_wait_line[i] <= lb_idx_s1;
        end
      end
    end
  end

  // Flag the walks that wait on a poisoned fill, which gives them no beat before it is read again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_we_wait_poison <= {ALB_WALK_N{1'b0}};
    end else begin
      for (i = 0; i < ALB_WALK_N; i = i + 1) begin
        lb_we_wait_poison[i] <= lb_wait_v[i] && lb_poison[lb_wait_line[i]];
      end
    end
  end

  // Queue the line reads
  wire [ALB_LB_N*ALB_BEAT_IDX_W-1:0] lb_crit_flat;

  generate
    for (g = 0; g < ALB_LB_N; g = g + 1) begin : g_crit
      assign lb_crit_flat[g*ALB_BEAT_IDX_W+:ALB_BEAT_IDX_W] = lb_crit[g];
    end
  endgenerate

  alb_lb_read u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .lb_new_valid  (lb_new_valid),
      .lb_new_idx    (lb_new_idx),
      .lb_new_at     (lb_new_at),
      .lb_new_line   (lb_new_line),
      .lb_new_beat   (lb_new_beat),
      .lb_again_oh   (lb_again_oh),
      .lb_reissue    (lb_reissue),
      .lb_r_line_oh  (lb_r_line_oh),
      .lb_tag_flat   (lb_tag_flat),
      .lb_crit_flat  (lb_crit_flat),
      .lb_ax_rd_valid(lb_ax_rd_valid),
      .ax_lb_rd_ready(ax_lb_rd_ready),
      .lb_ax_rd_addr (lb_ax_rd_addr),
      .lb_ax_rd_tag  (lb_ax_rd_tag),
      .lb_rd_unissued(lb_rd_unissued)
  );

  // Carry the answer to stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_req_s1 <= 1'b0;
      lb_walk_s1 <= {ALB_WALK_W{1'b0}};
      lb_match_valid_s1 <= 1'b0;
      lb_match_fill_s1 <= 1'b0;
      lb_part_hit_s1 <= 1'b0;
      lb_inv_req_s1 <= 1'b0;
      lb_victim_any_s1 <= 1'b0;
      lb_dlv_now_s1 <= 1'b0;
      lb_match_idx_s1 <= {ALB_LB_W{1'b0}};
      lb_beat_s1 <= {ALB_BEAT_IDX_W{1'b0}};
      lb_half_s1 <= 1'b0;
      lb_line_s1 <= {ALB_LINE_W{1'b0}};
      lb_bucket_s1 <= 1'b0;
    end else begin
      lb_req_s1 <= we_lb_req_valid;
      lb_match_valid_s1 <= lb_match_valid_s0;
      lb_match_fill_s1 <= lb_match_fill_s0;
      lb_part_hit_s1 <= lb_part_hit_s0;
      lb_inv_req_s1 <= lb_inv_req_s0;
      lb_victim_any_s1 <= |lb_victim_req;
      lb_dlv_now_s1 <= lb_dlv_now_s0;
      lb_match_idx_s1 <= lb_match_idx_s0;
      if (we_lb_req_valid) begin
        lb_walk_s1 <= we_lb_req_walk;
        lb_bucket_s1 <= we_lb_req_bucket;
        lb_beat_s1 <= lb_req_beat_s0;
        lb_half_s1 <= we_lb_req_addr[LB_HALF_BIT];
        lb_line_s1 <= lb_req_line_s0;
      end
    end
  end

  // Drop a request that its walk withdraws in this cycle. The walk engine sends the next PTE's
  // read before its check is done and keeps it only when the PTE passed, so a dropped request
  // must neither allocate, attach nor answer. Its waiter updates of the request cycle only touch
  // a walk that has its PTE and waits for nothing.
  assign lb_valid_s1 = lb_req_s1 && we_lb_req_keep;

  // Decide the answer and the allocation. Only a filling line can be a partial hit, so the
  // arriving beat stays out of the allocation.
  assign lb_hit_any_s1 = lb_valid_s1 && !lb_inv_req_s1 &&
      (lb_match_valid_s1 || (!lb_bucket_s1 && lb_part_hit_s1));
  assign lb_want_s1 = lb_valid_s1 && !lb_match_fill_s1 && (lb_inv_req_s1 || !lb_match_valid_s1);
  assign lb_new_valid = lb_want_s1 && lb_victim_any_s1;
  assign lb_retry_s1 = lb_want_s1 && !lb_victim_any_s1;
  assign lb_attach_s1 = lb_valid_s1 && lb_match_fill_s1 && !lb_hit_any_s1;
  assign lb_wait_s1 = (lb_attach_s1 || lb_new_valid) && !lb_dlv_now_s1;

  // A delivery takes every bank in this cycle, so a hit is sent back as a RETRY
  assign lb_status_s1 = (lb_hit_any_s1 && !lb_dlv_s1) ? ALB_LB_HIT :
      (lb_retry_s1 || lb_hit_any_s1) ? ALB_LB_RETRY : ALB_LB_WAIT;

  // Take the line of the answer from the allocation or the match of the request cycle
  assign lb_idx_s1 = lb_want_s1 ? lb_new_idx : lb_match_idx_s1;

  // Read the hit beat; a hit whose line is invalidated before its answer becomes a RETRY
  wire lb_hit_s1;
  wire lb_kill_s1;
  wire [ALB_BEATS-1:0] lb_bank_rd_s1;
  wire [ALB_BEATS*ALB_AXI_DATA_W-1:0] lb_bank_data_s2;

  assign lb_hit_s1 = lb_valid_s1 && (lb_status_s1 == ALB_LB_HIT);
  assign lb_kill_s1 = lb_hit_s1 && lb_inv_s1;
  assign lb_bank_rd_s1 = (lb_hit_s1 && !lb_bucket_s1) ?
      ({{(ALB_BEATS - 1) {1'b0}}, 1'b1} << lb_beat_s1) :
      ((lb_hit_s1 || lb_dlv_s1) ? {ALB_BEATS{1'b1}} : {ALB_BEATS{1'b0}});

  // Carry the delivery picked in the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_dlv_s1 <= 1'b0;
      lb_dlv_walk_s1 <= {ALB_WALK_W{1'b0}};
      lb_dlv_idx_s1 <= {ALB_LB_W{1'b0}};
      lb_we_line_valid <= 1'b0;
      lb_we_line_walk <= {ALB_WALK_W{1'b0}};
    end else begin
      lb_dlv_s1 <= lb_dlv_go && !we_lb_leave[lb_dlv_pick];
      lb_dlv_walk_s1 <= lb_dlv_pick;
      lb_dlv_idx_s1 <= lb_wait_at[lb_dlv_pick];
      lb_we_line_valid <= lb_dlv_s1 && !we_lb_leave[lb_dlv_walk_s1];
      lb_we_line_walk <= lb_dlv_walk_s1;
    end
  end

  // Size the banks as one array, so that the wrapper builds them from macros
  generate
    for (g = 0; g < ALB_BEATS; g = g + 1) begin : g_bank
      alb_ram_1r1w #(
          .DEPTH     (ALB_LB_N),
          .ADDR_W    (ALB_LB_W),
          .WIDTH     (ALB_AXI_DATA_W),
          .ARRAY_BITS(ALB_BEATS * ALB_LB_N * ALB_AXI_DATA_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (lb_r_good_q && (lb_r_beat_q == g)),
          .wr_addr(lb_r_line_q),
          .wr_data(ax_lb_r_data),
          .rd_en  (lb_bank_rd_s1[g]),
          .rd_addr(lb_dlv_s1 ? lb_dlv_idx_s1 : lb_idx_s1),
          .rd_data(lb_bank_data_s2[g*ALB_AXI_DATA_W+:ALB_AXI_DATA_W])
      );
    end
  endgenerate

  // Carry the answer to stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_we_rsp_valid <= 1'b0;
      lb_we_rsp_walk <= {ALB_WALK_W{1'b0}};
      lb_we_rsp_status <= ALB_LB_HIT;
      lb_beat_s2 <= {ALB_BEAT_IDX_W{1'b0}};
      lb_half_s2 <= 1'b0;
      lb_bypass_s2 <= 1'b0;
      lb_bypass_data_s2 <= {ALB_PTE_W{1'b0}};
    end else begin
      lb_we_rsp_valid <= lb_valid_s1;
      if (lb_valid_s1) begin
        lb_we_rsp_walk <= lb_walk_s1;
        lb_we_rsp_status <= lb_kill_s1 ? ALB_LB_RETRY : lb_conv_s1 ? ALB_LB_HIT : lb_status_s1;
        lb_beat_s2 <= lb_beat_s1;
        lb_half_s2 <= lb_half_s1;
        lb_bypass_s2 <= lb_conv_s1;
        lb_bypass_data_s2 <= lb_half_s1 ? ax_lb_r_data[ALB_AXI_DATA_W-1:ALB_PTE_W] :
            ax_lb_r_data[ALB_PTE_W-1:0];
      end
    end
  end

  // Select the PTE
  wire [ALB_AXI_DATA_W-1:0] lb_beat_data_s2;

  assign lb_beat_data_s2 = lb_bank_data_s2[lb_beat_s2*ALB_AXI_DATA_W+:ALB_AXI_DATA_W];
  assign lb_we_rsp_line = lb_bank_data_s2;
  assign lb_we_rsp_data = lb_bypass_s2 ? lb_bypass_data_s2 :
      lb_half_s2 ? lb_beat_data_s2[ALB_AXI_DATA_W-1:ALB_PTE_W] : lb_beat_data_s2[ALB_PTE_W-1:0];

  // Wake retried walks after a line leaves filling or a hit is withdrawn, late enough to follow
  // any RETRY answer that saw the old state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_wake_pipe <= {LB_WAKE_DELAY{1'b0}};
    end else begin
      lb_wake_pipe <= {lb_wake_pipe[LB_WAKE_DELAY-2:0], lb_release || lb_kill_s1} |
          {{(LB_WAKE_DELAY - 2) {1'b0}}, lb_dlv_s1 && lb_hit_any_s1, 1'b0};
    end
  end

  assign lb_we_retry_wake = lb_wake_pipe[LB_WAKE_DELAY-1];

endmodule
