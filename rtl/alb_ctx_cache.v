// Context cache

module alb_ctx_cache (
    clk,
    rst_n,
    pb_cc_lk_valid,
    cc_pb_lk_ready,
    pb_cc_lk_ctxid,
    pb_cc_lk_entry,
    cc_pb_lk_rsp_valid,
    cc_pb_lk_rsp_entry,
    cc_pb_lk_rsp_status,
    cc_pb_lk_rsp_ctx,
    cc_pb_fill_valid,
    cc_pb_fill_ctxid,
    cc_pb_fill_fault,
    cc_pb_fill_retry,
    cc_pb_fill_ctx,
    rg_cc_base,
    rg_cc_num,
    cc_ax_rd_valid,
    ax_cc_rd_ready,
    cc_ax_rd_addr,
    cc_ax_rd_tag,
    ax_cc_r_valid,
    ax_cc_r_tag,
    ax_cc_r_data,
    ax_cc_r_beat,
    ax_cc_r_last,
    ax_cc_r_err,
    cq_inv_valid,
    cq_inv_scope,
    cq_inv_ctxid,
    sn_cc_inv_valid,
    sn_cc_inv_line
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Lookup answer codes
  localparam CC_ST_W = 2;
  localparam CC_ST_HIT = 2'd0;
  localparam CC_ST_MISS = 2'd1;
  localparam CC_ST_FAULT = 2'd2;
  localparam CC_ST_RETRY = 2'd3;

  // Fetch slots
  localparam CC_SLOT_W = 2;
  localparam CC_SLOT_STATE_W = 2;
  localparam CC_SLOT_IDLE = 2'd0;
  localparam CC_SLOT_REQ = 2'd1;
  localparam CC_SLOT_WAIT = 2'd2;

  // Entry layout and checks
  localparam CC_B0_W = ALB_AXI_DATA_W;
  localparam CC_B1_W = ALB_CTX_B1_USED_W;
  localparam CC_HORDER_CODE_W = 3;
  localparam [ALB_S1MODE_W-1:0] CC_S1MODE_MAX = ALB_S1_HASHED;
  localparam [4:0] CC_HLOG2_MAX = ALB_HASH_LOG2_MAX;
  localparam [3:0] CC_HBOUND_MAX = ALB_HASH_BOUND_MAX;
  localparam [2:0] CC_HNPROBE_MAX = ALB_HASH_PROBE_MAX;
  localparam [CC_HORDER_CODE_W-1:0] CC_HSIZE_MAX = ALB_SIZE_512G;

  input wire clk;
  input wire rst_n;

  // Lookup from the pending buffer
  input wire pb_cc_lk_valid;
  output wire cc_pb_lk_ready;
  input wire [ALB_CTXID_W-1:0] pb_cc_lk_ctxid;
  input wire [ALB_PEND_W-1:0] pb_cc_lk_entry;
  output wire cc_pb_lk_rsp_valid;
  output wire [ALB_PEND_W-1:0] cc_pb_lk_rsp_entry;
  output wire [CC_ST_W-1:0] cc_pb_lk_rsp_status;
  output wire [ALB_CTXB_W-1:0] cc_pb_lk_rsp_ctx;

  // Fill notice, with the installed bundle
  output wire cc_pb_fill_valid;
  output wire [ALB_CTXID_W-1:0] cc_pb_fill_ctxid;
  output wire cc_pb_fill_fault;
  output wire cc_pb_fill_retry;
  output wire [ALB_CTXB_W-1:0] cc_pb_fill_ctx;

  // Context table registers
  // Bits below the line offset are zero in the base register.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] rg_cc_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_CTX_NUM_W-1:0] rg_cc_num;

  // Read port to the memory master
  output wire cc_ax_rd_valid;
  input wire ax_cc_rd_ready;
  output wire [ALB_PA_W-1:0] cc_ax_rd_addr;
  output wire [ALB_RD_TAG_W-1:0] cc_ax_rd_tag;

  // Read beats, always accepted
  // Beat 1 above the used fields and the upper tag bits are not needed.
  input wire ax_cc_r_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_RD_TAG_W-1:0] ax_cc_r_tag;
  input wire [ALB_AXI_DATA_W-1:0] ax_cc_r_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_BEAT_IDX_W-1:0] ax_cc_r_beat;
  input wire ax_cc_r_last;
  input wire ax_cc_r_err;

  // Invalidation
  input wire cq_inv_valid;
  input wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  input wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  input wire sn_cc_inv_valid;
  input wire [ALB_LINE_W-1:0] sn_cc_inv_line;

  integer i;

  // Entry tags, source lines and valid bits
  reg [ALB_CC_N-1:0] cc_valid;
  reg [ALB_CTXID_W-1:0] cc_tag[0:ALB_CC_N-1];
  reg [ALB_LINE_W-1:0] cc_line[0:ALB_CC_N-1];
  reg [ALB_CC_W-1:0] cc_rr_ptr;
  reg cc_rd_hold_q;
  reg [CC_SLOT_W-1:0] cc_rd_hold_idx_q;

  // Fetch slots
  reg [CC_SLOT_STATE_W-1:0] cc_slot_state[0:ALB_CC_FETCH_N-1];
  reg [ALB_CTXID_W-1:0] cc_slot_ctxid[0:ALB_CC_FETCH_N-1];
  reg [ALB_LINE_W-1:0] cc_slot_line[0:ALB_CC_FETCH_N-1];
  reg [ALB_CC_FETCH_N-1:0] cc_slot_poison;
  reg [ALB_CC_FETCH_N-1:0] cc_slot_err;
  reg [CC_B0_W-1:0] cc_slot_beat0[0:ALB_CC_FETCH_N-1];
  reg [CC_B1_W-1:0] cc_slot_beat1[0:ALB_CC_FETCH_N-1];

  // Slot reservation for a context refused for lack of a slot
  reg cc_resv_valid_q;
  reg [ALB_CTXID_W-1:0] cc_resv_ctxid_q;

  // Lookup pipeline
  reg cc_ready_q;
  reg cc_valid_s1;
  reg [ALB_CTXID_W-1:0] cc_ctxid_s1;
  reg [ALB_PEND_W-1:0] cc_entry_s1;
  reg cc_valid_s2;
  reg [ALB_PEND_W-1:0] cc_entry_s2;
  reg [CC_ST_W-1:0] cc_status_s2;

  // Fill notice
  reg cc_fill_valid_q;
  reg [ALB_CTXID_W-1:0] cc_fill_ctxid_q;
  reg cc_fill_fault_q;
  reg cc_fill_retry_q;
  reg [CC_SLOT_W-1:0] cc_fill_slot_q;

  // Combinational lookup signals
  reg [ALB_CC_N-1:0] cc_hit_vec_s1;
  reg [ALB_CC_W-1:0] cc_hit_idx_s1;
  wire cc_hit_s1;
  wire cc_hit_killed_s1;
  wire cc_beyond_s1;
  wire [ALB_LINE_W-1:0] cc_line_s1;
  reg [ALB_CC_FETCH_N-1:0] cc_slot_match_s1;
  reg [ALB_CC_FETCH_N-1:0] cc_slot_idle;
  reg [ALB_CC_FETCH_N-1:0] cc_slot_req;
  reg cc_free_any;
  reg [CC_SLOT_W-1:0] cc_free_idx;
  wire cc_alloc_s1;
  wire cc_needs_slot_s1;
  wire cc_resv_own_s1;
  wire cc_resv_other_s1;
  wire cc_resv_set_s1;
  wire cc_resv_clear_s1;
  reg [CC_ST_W-1:0] cc_status_s1;

  // Combinational invalidation signals
  wire cq_inv_all;
  wire cq_inv_ctx;
  reg [ALB_CC_N-1:0] cc_inv_vec;
  reg [ALB_CC_FETCH_N-1:0] cc_slot_inv;

  // Combinational fetch signals
  reg cc_rd_any;
  reg [CC_SLOT_W-1:0] cc_rd_idx;
  wire cc_rd_fire;
  wire [CC_SLOT_W-1:0] cc_r_slot;
  wire cc_r_done;
  wire cc_r_poisoned;
  wire cc_r_finish;
  wire cc_r_give_up;
  wire cc_r_end;
  reg [ALB_CC_FETCH_N-1:0] cc_slot_end;
  reg [CC_B0_W-1:0] cc_r_beat0;
  reg [CC_B1_W-1:0] cc_r_beat1;
  wire cc_r_fault;
  wire cc_install;

  // Combinational entry checks
  wire [ALB_S1MODE_W-1:0] cc_chk_s1mode;
  wire [4:0] cc_chk_hlog2;
  wire [3:0] cc_chk_hbound;
  wire [2:0] cc_chk_hnprobe;
  wire [ALB_CTX_HORDER_HI-ALB_CTX_HORDER_LO:0] cc_chk_horder;
  reg cc_chk_horder_bad;
  wire cc_chk_hashed_bad;
  wire cc_chk_bad;

  // Combinational replacement signals
  reg cc_victim_free;
  reg [ALB_CC_W-1:0] cc_victim_free_idx;
  wire [ALB_CC_W-1:0] cc_victim_idx;

  // Payload read data
  wire [ALB_CTXB_W-1:0] cc_ram_rd_data;

  // Decode invalidation scope
  assign cq_inv_all = cq_inv_valid && (cq_inv_scope == ALB_SCOPE_ALL);
  assign cq_inv_ctx = cq_inv_valid && (cq_inv_scope == ALB_SCOPE_CTX);

  // Match invalidations against entries
  always @(*) begin
    for (i = 0; i < ALB_CC_N; i = i + 1) begin
      cc_inv_vec[i] = cq_inv_all || (cq_inv_ctx && (cc_tag[i] == cq_inv_ctxid)) ||
          (sn_cc_inv_valid && (cc_line[i] == sn_cc_inv_line));
    end
  end

  // Match invalidations against fetch slots
  always @(*) begin
    for (i = 0; i < ALB_CC_FETCH_N; i = i + 1) begin
      cc_slot_inv[i] = cq_inv_all || (cq_inv_ctx && (cc_slot_ctxid[i] == cq_inv_ctxid)) ||
          (sn_cc_inv_valid && (cc_slot_line[i] == sn_cc_inv_line));
    end
  end

  // Accept one lookup per cycle once out of reset
  assign cc_pb_lk_ready = cc_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_ready_q  <= 1'b0;
      cc_valid_s1 <= 1'b0;
      cc_ctxid_s1 <= {ALB_CTXID_W{1'b0}};
      cc_entry_s1 <= {ALB_PEND_W{1'b0}};
    end else begin
      cc_ready_q  <= 1'b1;
      cc_valid_s1 <= pb_cc_lk_valid && cc_ready_q;
      if (pb_cc_lk_valid && cc_ready_q) begin
        cc_ctxid_s1 <= pb_cc_lk_ctxid;
        cc_entry_s1 <= pb_cc_lk_entry;
      end
    end
  end

  // Compare all tags
  always @(*) begin
    for (i = 0; i < ALB_CC_N; i = i + 1) begin
      cc_hit_vec_s1[i] = cc_valid[i] && (cc_tag[i] == cc_ctxid_s1);
    end
  end

  // Encode the one-hot hit
  always @(*) begin
    cc_hit_idx_s1 = {ALB_CC_W{1'b0}};
    for (i = 0; i < ALB_CC_N; i = i + 1) begin
      if (cc_hit_vec_s1[i]) begin
        cc_hit_idx_s1 = cc_hit_idx_s1 | i[ALB_CC_W-1:0];
      end
    end
  end

  assign cc_hit_s1 = |cc_hit_vec_s1;

  // An entry invalidated while its hit is read is answered RETRY, because the RAM
  // returns the entry as it was before the invalidation.
  assign cc_hit_killed_s1 = |(cc_hit_vec_s1 & cc_inv_vec);

  // Check the context ID against the table size
  assign cc_beyond_s1 = ({1'b0, cc_ctxid_s1} >= rg_cc_num);

  // Form the source line of the entry
  assign cc_line_s1 = rg_cc_base[ALB_PA_W-1:ALB_LINE_SHIFT] + {{(ALB_LINE_W-ALB_CTXID_W){1'b0}}, cc_ctxid_s1};

  // Compare fetch slots and find a free one
  always @(*) begin
    cc_free_any = 1'b0;
    cc_free_idx = {CC_SLOT_W{1'b0}};
    for (i = 0; i < ALB_CC_FETCH_N; i = i + 1) begin
      cc_slot_idle[i] = (cc_slot_state[i] == CC_SLOT_IDLE);
      cc_slot_req[i] = (cc_slot_state[i] == CC_SLOT_REQ);
      cc_slot_match_s1[i] = !cc_slot_idle[i] && (cc_slot_ctxid[i] == cc_ctxid_s1);
    end
    for (i = ALB_CC_FETCH_N - 1; i >= 0; i = i - 1) begin
      if (cc_slot_idle[i]) begin
        cc_free_any = 1'b1;
        cc_free_idx = i[CC_SLOT_W-1:0];
      end
    end
  end

  // Match the lookup against the reservation
  assign cc_needs_slot_s1 = cc_valid_s1 && !cc_beyond_s1 && !cc_hit_s1 && !(|cc_slot_match_s1);
  assign cc_resv_own_s1 = cc_resv_valid_q && (cc_resv_ctxid_q == cc_ctxid_s1);
  assign cc_resv_other_s1 = cc_resv_valid_q && !cc_resv_own_s1;

  // Decide the answer
  // A slot that ends in this cycle sends its notice before the MISS answer would
  // leave, so that lookup is answered RETRY instead.
  always @(*) begin
    if (cc_beyond_s1) begin
      cc_status_s1 = CC_ST_FAULT;
    end else if (cc_hit_s1) begin
      cc_status_s1 = cc_hit_killed_s1 ? CC_ST_RETRY : CC_ST_HIT;
    end else if (|(cc_slot_match_s1 & cc_slot_end)) begin
      cc_status_s1 = CC_ST_RETRY;
    end else if (|cc_slot_match_s1) begin
      cc_status_s1 = CC_ST_MISS;
    end else if (cc_free_any && !cc_resv_other_s1) begin
      cc_status_s1 = CC_ST_MISS;
    end else begin
      cc_status_s1 = CC_ST_RETRY;
    end
  end

  assign cc_alloc_s1 = cc_needs_slot_s1 && cc_free_any && !cc_resv_other_s1;

  // Reserve the next free slot for a context refused for lack of one
  // While the reservation is held, other contexts allocate nothing and a poisoned fetch gives
  // its slot up, so the reserved context gets a slot however often other entries are
  // rewritten. Any answer but RETRY to the reserved context clears it, and a RETRY sends
  // the request back to dispatch, so its lookup always comes again.
  assign cc_resv_set_s1 = cc_needs_slot_s1 && !cc_free_any && !cc_resv_valid_q;
  assign cc_resv_clear_s1 = cc_valid_s1 && cc_resv_own_s1 && (cc_status_s1 != CC_ST_RETRY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_resv_valid_q <= 1'b0;
      cc_resv_ctxid_q <= {ALB_CTXID_W{1'b0}};
    end else if (cc_resv_set_s1) begin
      cc_resv_valid_q <= 1'b1;
      cc_resv_ctxid_q <= cc_ctxid_s1;
    end else if (cc_resv_clear_s1) begin
      cc_resv_valid_q <= 1'b0;
    end
  end

  // Register the answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_valid_s2  <= 1'b0;
      cc_entry_s2  <= {ALB_PEND_W{1'b0}};
      cc_status_s2 <= CC_ST_HIT;
    end else begin
      cc_valid_s2 <= cc_valid_s1;
      if (cc_valid_s1) begin
        cc_entry_s2  <= cc_entry_s1;
        cc_status_s2 <= cc_status_s1;
      end
    end
  end

  assign cc_pb_lk_rsp_valid = cc_valid_s2;
  assign cc_pb_lk_rsp_entry = cc_entry_s2;
  assign cc_pb_lk_rsp_status = cc_status_s2;
  assign cc_pb_lk_rsp_ctx = cc_ram_rd_data;

  // Pick the next slot to issue, holding a refused one
  always @(*) begin
    cc_rd_any = 1'b0;
    cc_rd_idx = {CC_SLOT_W{1'b0}};
    for (i = ALB_CC_FETCH_N - 1; i >= 0; i = i - 1) begin
      if (cc_slot_req[i]) begin
        cc_rd_any = 1'b1;
        cc_rd_idx = i[CC_SLOT_W-1:0];
      end
    end
    if (cc_rd_hold_q) begin
      cc_rd_idx = cc_rd_hold_idx_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_rd_hold_q <= 1'b0;
      cc_rd_hold_idx_q <= {CC_SLOT_W{1'b0}};
    end else begin
      cc_rd_hold_q <= cc_rd_any && !ax_cc_rd_ready;
      cc_rd_hold_idx_q <= cc_rd_idx;
    end
  end

  assign cc_ax_rd_valid = cc_rd_any;
  assign cc_ax_rd_addr = {cc_slot_line[cc_rd_idx], {ALB_LINE_SHIFT{1'b0}}};
  assign cc_ax_rd_tag = {{(ALB_RD_TAG_W - CC_SLOT_W) {1'b0}}, cc_rd_idx};
  assign cc_rd_fire = cc_rd_any && ax_cc_rd_ready;

  // Route the beat to its slot
  assign cc_r_slot = ax_cc_r_tag[CC_SLOT_W-1:0];
  assign cc_r_done = ax_cc_r_valid && ax_cc_r_last && (cc_slot_state[cc_r_slot] == CC_SLOT_WAIT);
  assign cc_r_poisoned = cc_slot_poison[cc_r_slot] || cc_slot_inv[cc_r_slot];
  assign cc_r_finish = cc_r_done && !cc_r_poisoned;
  assign cc_r_give_up = cc_r_done && cc_r_poisoned && cc_resv_valid_q;
  assign cc_r_end = cc_r_finish || cc_r_give_up;

  always @(*) begin
    for (i = 0; i < ALB_CC_FETCH_N; i = i + 1) begin
      cc_slot_end[i] = cc_r_end && (cc_r_slot == i[CC_SLOT_W-1:0]);
    end
  end

  // Assemble the entry, forwarding a beat that arrives with the last one
  always @(*) begin
    cc_r_beat0 = cc_slot_beat0[cc_r_slot];
    cc_r_beat1 = cc_slot_beat1[cc_r_slot];
    if (ax_cc_r_beat == 2'd0) begin
      cc_r_beat0 = ax_cc_r_data;
    end
    if (ax_cc_r_beat == 2'd1) begin
      cc_r_beat1 = ax_cc_r_data[CC_B1_W-1:0];
    end
  end

  // Check the entry
  assign cc_chk_s1mode  = cc_r_beat0[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO];
  assign cc_chk_hlog2   = cc_r_beat1[ALB_CTX_HLOG2_HI:ALB_CTX_HLOG2_LO];
  assign cc_chk_hbound  = cc_r_beat1[ALB_CTX_HBOUND_HI:ALB_CTX_HBOUND_LO];
  assign cc_chk_hnprobe = cc_r_beat1[ALB_CTX_HNPROBE_HI:ALB_CTX_HNPROBE_LO];
  assign cc_chk_horder  = cc_r_beat1[ALB_CTX_HORDER_HI:ALB_CTX_HORDER_LO];

  always @(*) begin
    cc_chk_horder_bad = 1'b0;
    for (i = 0; i < ALB_HASH_PROBE_MAX; i = i + 1) begin
      if ((i < cc_chk_hnprobe) &&
          (cc_chk_horder[i*CC_HORDER_CODE_W+:CC_HORDER_CODE_W] > CC_HSIZE_MAX)) begin
        cc_chk_horder_bad = 1'b1;
      end
    end
  end

  assign cc_chk_hashed_bad = (cc_chk_hlog2 > CC_HLOG2_MAX) || (cc_chk_hbound == 4'd0) ||
      (cc_chk_hbound > CC_HBOUND_MAX) || (cc_chk_hnprobe == 3'd0) ||
      (cc_chk_hnprobe > CC_HNPROBE_MAX) || cc_chk_horder_bad;

  assign cc_chk_bad = !cc_r_beat0[ALB_CTX_V] || (cc_chk_s1mode > CC_S1MODE_MAX) ||
      cc_r_beat0[ALB_CTX_RSVD0] || ((cc_chk_s1mode == ALB_S1_HASHED) && cc_chk_hashed_bad);

  assign cc_r_fault = cc_slot_err[cc_r_slot] || ax_cc_r_err || cc_chk_bad;
  assign cc_install = cc_r_finish && !cc_r_fault;

  // Update fetch slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ALB_CC_FETCH_N; i = i + 1) begin
        cc_slot_state[i] <= CC_SLOT_IDLE;
        cc_slot_ctxid[i] <= {ALB_CTXID_W{1'b0}};
        cc_slot_line[i]  <= {ALB_LINE_W{1'b0}};
      end
      cc_slot_poison <= {ALB_CC_FETCH_N{1'b0}};
      cc_slot_err <= {ALB_CC_FETCH_N{1'b0}};
    end else begin
      for (i = 0; i < ALB_CC_FETCH_N; i = i + 1) begin
        // Start a fetch
        if (cc_alloc_s1 && (cc_free_idx == i[CC_SLOT_W-1:0])) begin
          cc_slot_state[i] <= CC_SLOT_REQ;
          cc_slot_ctxid[i] <= cc_ctxid_s1;
          cc_slot_line[i] <= cc_line_s1;
          cc_slot_poison[i] <= 1'b0;
          cc_slot_err[i] <= 1'b0;
        end

        // Hand the read to the memory master
        if (cc_rd_fire && (cc_rd_idx == i[CC_SLOT_W-1:0])) begin
          cc_slot_state[i] <= CC_SLOT_WAIT;
        end

        // Poison an issued fetch whose line or context is invalidated
        if (cc_slot_inv[i] && ((cc_slot_state[i] == CC_SLOT_WAIT) ||
                               (cc_rd_fire && (cc_rd_idx == i[CC_SLOT_W-1:0])))) begin
          cc_slot_poison[i] <= 1'b1;
        end

        // Collect errors
        if (ax_cc_r_valid && (cc_r_slot == i[CC_SLOT_W-1:0]) && ax_cc_r_err) begin
          cc_slot_err[i] <= 1'b1;
        end

        // End the fetch on its last beat, or issue a poisoned one again unless a
        // reservation waits for its slot
        if (cc_r_done && (cc_r_slot == i[CC_SLOT_W-1:0])) begin
          cc_slot_err[i] <= 1'b0;
          cc_slot_poison[i] <= 1'b0;
          cc_slot_state[i] <= cc_slot_end[i] ? CC_SLOT_IDLE : CC_SLOT_REQ;
        end
      end
    end
  end

  // Capture the two used beats
  always @(posedge clk) begin
    if (ax_cc_r_valid && (ax_cc_r_beat == 2'd0)) begin
      cc_slot_beat0[cc_r_slot] <= ax_cc_r_data;
    end
    if (ax_cc_r_valid && (ax_cc_r_beat == 2'd1)) begin
      cc_slot_beat1[cc_r_slot] <= ax_cc_r_data[CC_B1_W-1:0];
    end
  end

  // Send the fill notice, or the retry notice of a fetch given up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_fill_valid_q <= 1'b0;
      cc_fill_ctxid_q <= {ALB_CTXID_W{1'b0}};
      cc_fill_fault_q <= 1'b0;
      cc_fill_retry_q <= 1'b0;
      cc_fill_slot_q  <= {CC_SLOT_W{1'b0}};
    end else begin
      cc_fill_valid_q <= cc_r_end;
      cc_fill_retry_q <= cc_r_give_up;
      if (cc_r_end) begin
        cc_fill_ctxid_q <= cc_slot_ctxid[cc_r_slot];
        cc_fill_fault_q <= cc_r_finish && cc_r_fault;
        cc_fill_slot_q  <= cc_r_slot;
      end
    end
  end

  assign cc_pb_fill_valid = cc_fill_valid_q;
  assign cc_pb_fill_ctxid = cc_fill_ctxid_q;
  assign cc_pb_fill_fault = cc_fill_fault_q;
  assign cc_pb_fill_retry = cc_fill_retry_q;

  // Pass the bundle from the slot that filled
  // The slot is idle in the notice cycle, so its captured beats still hold the entry that
  // was installed, and no register copy of the bundle is needed.
  assign cc_pb_fill_ctx   = {cc_slot_beat1[cc_fill_slot_q], cc_slot_beat0[cc_fill_slot_q]};

  // Choose the victim, an invalid entry first
  always @(*) begin
    cc_victim_free = 1'b0;
    cc_victim_free_idx = {ALB_CC_W{1'b0}};
    for (i = ALB_CC_N - 1; i >= 0; i = i - 1) begin
      if (!cc_valid[i]) begin
        cc_victim_free = 1'b1;
        cc_victim_free_idx = i[ALB_CC_W-1:0];
      end
    end
  end

  assign cc_victim_idx = cc_victim_free ? cc_victim_free_idx : cc_rr_ptr;

  // Update entry tags, lines and valid bits
  // An install wins over an invalidation of the old entry in its place.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_valid  <= {ALB_CC_N{1'b0}};
      cc_rr_ptr <= {ALB_CC_W{1'b0}};
      for (i = 0; i < ALB_CC_N; i = i + 1) begin
        cc_tag[i]  <= {ALB_CTXID_W{1'b0}};
        cc_line[i] <= {ALB_LINE_W{1'b0}};
      end
    end else begin
      cc_valid <= cc_valid & ~cc_inv_vec;
      if (cc_install) begin
        cc_valid[cc_victim_idx] <= 1'b1;
        cc_tag[cc_victim_idx]   <= cc_slot_ctxid[cc_r_slot];
        cc_line[cc_victim_idx]  <= cc_slot_line[cc_r_slot];
        if (!cc_victim_free) begin
          cc_rr_ptr <= cc_rr_ptr + 1'b1;
        end
      end
    end
  end

  // Context payload
  alb_ram_1r1w #(
      .DEPTH (ALB_CC_N),
      .ADDR_W(ALB_CC_W),
      .WIDTH (ALB_CTXB_W)
  ) u_payload (
      .clk    (clk),
      .wr_en  (cc_install),
      .wr_addr(cc_victim_idx),
      .wr_data({cc_r_beat1, cc_r_beat0}),
      .rd_en  (cc_valid_s1),
      .rd_addr(cc_hit_idx_s1),
      .rd_data(cc_ram_rd_data)
  );

endmodule
