// Command queue processor

module alb_cmdq (
    clk,
    rst_n,
    rg_cq_base,
    rg_cq_log2,
    rg_cq_tail,
    rg_cq_en,
    rg_cq_err,
    rg_cq_client_en,
    rg_cq_ring_clr,
    cq_rg_busy,
    cq_rg_head,
    cq_rg_err,
    cq_rg_err_code,
    cq_rg_cmd_irq,
    cq_ax_rd_valid,
    ax_cq_rd_ready,
    cq_ax_rd_addr,
    cq_ax_rd_tag,
    ax_cq_r_valid,
    ax_cq_r_tag,
    ax_cq_r_data,
    ax_cq_r_beat,
    ax_cq_r_last,
    ax_cq_r_err,
    cq_ax_wr_valid,
    ax_cq_wr_ready,
    cq_ax_wr_addr,
    cq_ax_wr_data,
    cq_ax_wr_beats,
    cq_ax_wr_strb,
    ax_cq_wr_done,
    ax_cq_wr_err,
    we_cq_amo_new,
    we_cq_amo_new_walk,
    ax_cq_amo_done,
    ax_cq_amo_done_walk,
    cq_inv_valid,
    cq_inv_scope,
    cq_inv_ctxid,
    cq_inv_asid,
    cq_inv_vmid,
    cq_inv_va,
    cq_inv_all,
    wc_busy,
    cq_pb_rel_valid,
    cq_pb_rel_kind,
    cq_pb_rel_stag,
    cq_pb_rel_ctxid,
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
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CQ_BUF_N = ALB_CMDQ_AHEAD;
  localparam CQ_SLOT_W = 2;
  localparam CQ_CNT_W = 3;
  localparam CQ_CMD_SHIFT = 4;
  localparam CQ_WORD_W = 32;
  localparam CQ_WSTRB_W = 4;

  // Executor states
  localparam CQ_ST_W = 3;
  localparam [CQ_ST_W-1:0] CQ_IDLE = 3'd0;
  localparam [CQ_ST_W-1:0] CQ_INV_ROOM = 3'd1;
  localparam [CQ_ST_W-1:0] CQ_INV_APPLY = 3'd2;
  localparam [CQ_ST_W-1:0] CQ_SYNC_WAIT = 3'd3;
  localparam [CQ_ST_W-1:0] CQ_SYNC_WR = 3'd4;
  localparam [CQ_ST_W-1:0] CQ_SYNC_B = 3'd5;
  localparam [CQ_ST_W-1:0] CQ_STOP = 3'd6;
  localparam [CQ_ST_W-1:0] CQ_REL = 3'd7;

  // Cycles from an INVAL's application by which its walk-cache cascade has ended
  localparam CQ_AGE_W = 4;
  localparam [CQ_AGE_W-1:0] CQ_CASCADE_LAST = 4'd11;

  input wire clk;
  input wire rst_n;

  // Registers
  input wire [ALB_PA_W-1:0] rg_cq_base;
  input wire [ALB_RING_LOG2_W-1:0] rg_cq_log2;
  input wire [ALB_RING_IDX_W-1:0] rg_cq_tail;
  input wire rg_cq_en;
  input wire rg_cq_err;
  input wire [ALB_NCLI-1:0] rg_cq_client_en;
  input wire rg_cq_ring_clr;
  output wire cq_rg_busy;
  output wire [ALB_RING_IDX_W-1:0] cq_rg_head;
  output wire cq_rg_err;
  output reg [ALB_CMDQ_CODE_W-1:0] cq_rg_err_code;
  output wire cq_rg_cmd_irq;

  // Command fetch
  output wire cq_ax_rd_valid;
  input wire ax_cq_rd_ready;
  output wire [ALB_PA_W-1:0] cq_ax_rd_addr;
  output wire [ALB_RD_TAG_W-1:0] cq_ax_rd_tag;
  input wire ax_cq_r_valid;
  // The tag names one of two buffers
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_RD_TAG_W-1:0] ax_cq_r_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_AXI_DATA_W-1:0] ax_cq_r_data;
  input wire [ALB_BEAT_IDX_W-1:0] ax_cq_r_beat;
  input wire ax_cq_r_last;
  input wire ax_cq_r_err;

  // Completion write
  output wire cq_ax_wr_valid;
  input wire ax_cq_wr_ready;
  output wire [ALB_PA_W-1:0] cq_ax_wr_addr;
  output wire [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] cq_ax_wr_data;
  output wire cq_ax_wr_beats;
  output wire [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] cq_ax_wr_strb;
  input wire ax_cq_wr_done;
  input wire ax_cq_wr_err;

  // AtomicCompares in flight
  input wire we_cq_amo_new;
  input wire [ALB_WALK_W-1:0] we_cq_amo_new_walk;
  input wire ax_cq_amo_done;
  input wire [ALB_WALK_W-1:0] ax_cq_amo_done_walk;

  // INVAL broadcast to the holders
  output reg cq_inv_valid;
  output wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  output wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  output wire [ALB_ASID_W-1:0] cq_inv_asid;
  output wire [ALB_VMID_W-1:0] cq_inv_vmid;
  output wire [ALB_VA_W-1:0] cq_inv_va;
  output wire cq_inv_all;
  input wire wc_busy;

  // Releases of stalled entries to the pending buffer
  output wire cq_pb_rel_valid;
  output wire [ALB_REL_W-1:0] cq_pb_rel_kind;
  output wire [ALB_STAG_W-1:0] cq_pb_rel_stag;
  output wire [ALB_CTXID_W-1:0] cq_pb_rel_ctxid;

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

  reg [CQ_ST_W-1:0] cq_state_q;
  reg [ALB_RING_IDX_W-1:0] cq_head_q;
  reg [ALB_RING_IDX_W-1:0] cq_fetch_q;
  reg cq_flushing_q;
  wire [ALB_RING_IDX_W-1:0] cq_mask;
  wire cq_flush;
  wire cq_start;
  wire cq_done;
  wire cq_err_fetch;
  wire cq_err_cmd;
  wire cq_err_write;

  assign cq_mask = ~({ALB_RING_IDX_W{1'b1}} << rg_cq_log2);

  // ---------------------------------------------------------------------------
  // Fetch buffers

  // Each buffer holds one read of up to four slots of a line, taken in ring order
  reg [CQ_BUF_N-1:0] cq_buf_busy_q;
  reg [CQ_BUF_N-1:0] cq_buf_full_q;
  reg [CQ_BUF_N-1:0] cq_buf_err_q;
  reg [CQ_BUF_N-1:0] cq_buf_drop_q;
  reg [CQ_CNT_W-1:0] cq_buf_left_q[0:CQ_BUF_N-1];
  reg [ALB_AXI_DATA_W-1:0] cq_buf_data_q[0:CQ_BUF_N*ALB_BEATS-1];
  reg cq_buf_wr_q;
  reg cq_buf_rd_q;
  reg cq_rd_valid_q;
  reg [ALB_PA_W-1:0] cq_rd_addr_q;
  reg cq_rd_tag_q;

  // Size the next read from the slots that the tail covers
  wire [ALB_RING_IDX_W-1:0] cq_avail;
  wire [CQ_CNT_W-1:0] cq_line_left;
  wire [CQ_CNT_W-1:0] cq_fetch_cnt;
  wire [ALB_RING_IDX_W-1:0] cq_fetch_next;
  wire [ALB_PA_W-1:0] cq_fetch_addr;
  wire cq_fetch_ok;
  wire cq_alloc;

  assign cq_avail = (rg_cq_tail - cq_fetch_q) & cq_mask;
  assign cq_line_left = 3'd4 - {1'b0, cq_fetch_q[CQ_SLOT_W-1:0]};
  assign cq_fetch_cnt = (cq_avail < {{(ALB_RING_IDX_W - CQ_CNT_W) {1'b0}}, cq_line_left}) ?
      cq_avail[CQ_CNT_W-1:0] : cq_line_left;
  assign cq_fetch_next = (cq_fetch_q + {{(ALB_RING_IDX_W - CQ_CNT_W) {1'b0}}, cq_fetch_cnt}) &
      cq_mask;
  assign cq_fetch_addr = rg_cq_base + {
    {(ALB_PA_W - ALB_RING_IDX_W - CQ_CMD_SHIFT) {1'b0}},
    cq_fetch_q[ALB_RING_IDX_W-1:CQ_SLOT_W],
    {(CQ_SLOT_W + CQ_CMD_SHIFT) {1'b0}}
  };
  assign cq_fetch_ok = rg_cq_en && (cq_state_q != CQ_STOP) && !cq_flushing_q && !cq_flush &&
      (cq_avail != {ALB_RING_IDX_W{1'b0}});
  assign cq_alloc = cq_fetch_ok && !cq_buf_busy_q[cq_buf_wr_q] &&
      (!cq_rd_valid_q || ax_cq_rd_ready);

  // Issue one read at a time to the memory master
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_rd_valid_q <= 1'b0;
      cq_rd_addr_q  <= {ALB_PA_W{1'b0}};
      cq_rd_tag_q   <= 1'b0;
    end else if (cq_alloc) begin
      cq_rd_valid_q <= 1'b1;
      cq_rd_addr_q  <= cq_fetch_addr;
      cq_rd_tag_q   <= cq_buf_wr_q;
    end else if (ax_cq_rd_ready) begin
      cq_rd_valid_q <= 1'b0;
    end
  end

  assign cq_ax_rd_valid = cq_rd_valid_q;
  assign cq_ax_rd_addr  = cq_rd_addr_q;
  assign cq_ax_rd_tag   = {{(ALB_RD_TAG_W - 1) {1'b0}}, cq_rd_tag_q};

  // Take the beats of a read
  wire cq_r_buf;

  assign cq_r_buf = ax_cq_r_tag[0];

  always @(posedge clk) begin
    if (ax_cq_r_valid) begin
      cq_buf_data_q[{cq_r_buf, ax_cq_r_beat}] <= ax_cq_r_data;
    end
  end

  // Track the state of each buffer
  // A flush drops every buffer. One whose read is still in flight stays busy until its
  // last beat, so no beat of an old read can reach a new one.
  wire [CQ_BUF_N-1:0] cq_buf_take;

  assign cq_buf_take = cq_start ? ({{(CQ_BUF_N - 1) {1'b0}}, 1'b1} << cq_buf_rd_q) :
      {CQ_BUF_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_buf_busy_q <= {CQ_BUF_N{1'b0}};
      cq_buf_full_q <= {CQ_BUF_N{1'b0}};
      cq_buf_err_q  <= {CQ_BUF_N{1'b0}};
      cq_buf_drop_q <= {CQ_BUF_N{1'b0}};
      cq_buf_wr_q   <= 1'b0;
      cq_buf_rd_q   <= 1'b0;
      for (i = 0; i < CQ_BUF_N; i = i + 1) begin
        cq_buf_left_q[i] <= {CQ_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < CQ_BUF_N; i = i + 1) begin
        if (cq_alloc && (cq_buf_wr_q == i[0])) begin
          cq_buf_busy_q[i] <= 1'b1;
          cq_buf_full_q[i] <= 1'b0;
          cq_buf_err_q[i]  <= 1'b0;
          cq_buf_drop_q[i] <= 1'b0;
          cq_buf_left_q[i] <= cq_fetch_cnt;
        end else begin
          if (ax_cq_r_valid && (cq_r_buf == i[0])) begin
            cq_buf_err_q[i] <= cq_buf_err_q[i] || ax_cq_r_err;
            if (ax_cq_r_last) begin
              cq_buf_full_q[i] <= 1'b1;
              if (cq_buf_drop_q[i] || cq_flush) begin
                cq_buf_busy_q[i] <= 1'b0;
              end
            end
          end
          if (cq_flush) begin
            cq_buf_drop_q[i] <= 1'b1;
            if (cq_buf_full_q[i]) begin
              cq_buf_busy_q[i] <= 1'b0;
            end
          end else if (cq_buf_take[i]) begin
            cq_buf_left_q[i] <= cq_buf_left_q[i] - 1'b1;
            if (cq_buf_left_q[i] == 3'd1) begin
              cq_buf_busy_q[i] <= 1'b0;
            end
          end
        end
      end
      if (cq_flushing_q && (cq_buf_busy_q == {CQ_BUF_N{1'b0}})) begin
        cq_buf_wr_q <= 1'b0;
        cq_buf_rd_q <= 1'b0;
      end else begin
        if (cq_alloc) begin
          cq_buf_wr_q <= !cq_buf_wr_q;
        end
        if (cq_start && !cq_flush && (cq_buf_left_q[cq_buf_rd_q] == 3'd1)) begin
          cq_buf_rd_q <= !cq_buf_rd_q;
        end
      end
    end
  end

  // Restart the fetch at the head once every read has drained
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_flushing_q <= 1'b0;
      cq_fetch_q <= {ALB_RING_IDX_W{1'b0}};
    end else begin
      if (cq_flush) begin
        cq_flushing_q <= 1'b1;
      end else if (cq_buf_busy_q == {CQ_BUF_N{1'b0}}) begin
        cq_flushing_q <= 1'b0;
      end
      if (cq_flushing_q && (cq_buf_busy_q == {CQ_BUF_N{1'b0}})) begin
        cq_fetch_q <= cq_head_q;
      end else if (cq_alloc) begin
        cq_fetch_q <= cq_fetch_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Executor

  // Read the command at the head
  wire [ALB_CMD_BITS-1:0] cq_cmd;
  wire cq_cmd_ready;
  wire cq_cmd_err;
  wire [ALB_OP_W-1:0] cq_cmd_op;
  wire [ALB_SCOPE_W-1:0] cq_cmd_scope;
  wire cq_cmd_inval;
  wire cq_cmd_sync;
  wire cq_cmd_rel;

  assign cq_cmd = cq_buf_data_q[{cq_buf_rd_q, cq_head_q[CQ_SLOT_W-1:0]}];
  assign cq_cmd_ready = cq_buf_busy_q[cq_buf_rd_q] && cq_buf_full_q[cq_buf_rd_q] &&
      !cq_buf_drop_q[cq_buf_rd_q] && !cq_flushing_q;
  assign cq_cmd_err = cq_buf_err_q[cq_buf_rd_q];
  assign cq_cmd_op = cq_cmd[ALB_CMD_OP_HI:ALB_CMD_OP_LO];
  assign cq_cmd_scope = cq_cmd[ALB_CMD_SCOPE_HI:ALB_CMD_SCOPE_LO];
  assign cq_cmd_inval = (cq_cmd_op == ALB_OP_INVAL) && (cq_cmd_scope <= ALB_SCOPE_ALL);
  assign cq_cmd_sync = cq_cmd_op == ALB_OP_SYNC;
  assign cq_cmd_rel = (cq_cmd_op == ALB_OP_RESUME) || (cq_cmd_op == ALB_OP_STALL_TERM);

  // Start a command only while enabled, and never after an error
  assign cq_start = (cq_state_q == CQ_IDLE) && rg_cq_en && cq_cmd_ready;
  assign cq_err_fetch = cq_start && cq_cmd_err;
  assign cq_err_cmd = cq_start && !cq_cmd_err && !cq_cmd_inval && !cq_cmd_sync && !cq_cmd_rel;

  // Hold the started command
  reg [ALB_CMD_BITS-1:0] cq_cmd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_cmd_q <= {ALB_CMD_BITS{1'b0}};
    end else if (cq_start) begin
      cq_cmd_q <= cq_cmd;
    end
  end

  wire cq_sync_wr;
  wire cq_sync_irq;
  wire [ALB_PA_W-1:0] cq_sync_addr;
  wire [CQ_WORD_W-1:0] cq_sync_data;

  assign cq_sync_wr   = cq_cmd_q[ALB_CMD_SYNC_WR];
  assign cq_sync_irq  = cq_cmd_q[ALB_CMD_SYNC_IRQ];
  assign cq_sync_addr = {cq_cmd_q[ALB_CMD_SYNC_ADDR_LO+ALB_PA_W-1:ALB_CMD_SYNC_ADDR_LO+2], 2'b00};
  assign cq_sync_data = cq_cmd_q[ALB_CMD_SYNC_DATA_HI:ALB_CMD_SYNC_DATA_LO];

  // Collect the AtomicCompares that a SYNC must wait for
  // A walk has at most one AtomicCompare, tracked from its creation in the walk engine (before
  // it has an ID) to its response. An INVAL owes every one that exists during its application.
  reg [ALB_WALK_N-1:0] cq_amo_out_q;
  reg [ALB_WALK_N-1:0] cq_amo_owed_q;
  wire [ALB_WALK_N-1:0] cq_amo_set;
  wire [ALB_WALK_N-1:0] cq_amo_clr;
  wire cq_amo_take;

  assign cq_amo_set = we_cq_amo_new ?
      ({{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << we_cq_amo_new_walk) : {ALB_WALK_N{1'b0}};
  assign cq_amo_clr = ax_cq_amo_done ?
      ({{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << ax_cq_amo_done_walk) : {ALB_WALK_N{1'b0}};
  assign cq_amo_take = cq_state_q == CQ_INV_APPLY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_amo_out_q  <= {ALB_WALK_N{1'b0}};
      cq_amo_owed_q <= {ALB_WALK_N{1'b0}};
    end else begin
      cq_amo_out_q  <= (cq_amo_out_q & ~cq_amo_clr) | cq_amo_set;
      cq_amo_owed_q <= ((cq_amo_owed_q | (cq_amo_take ? cq_amo_out_q : {ALB_WALK_N{1'b0}})) &
          ~cq_amo_clr) | (cq_amo_take ? cq_amo_set : {ALB_WALK_N{1'b0}});
    end
  end

  // Step the executor
  wire cq_sd_room;
  wire cq_sd_idle;
  wire cq_sd_arm;
  wire cq_sd_push;
  wire cq_inv_applied;
  wire cq_sync_ready;

  // Count the cycles since the INVAL's application
  // The walk cache reports any invalidation in progress, so snoops and replacements of other work
  // could keep it busy without a gap. The INVAL's own cascade ends within CQ_CASCADE_LAST cycles,
  // as a snoop's does, so the INVAL is applied by then whatever the walk cache reports.
  reg [CQ_AGE_W-1:0] cq_inv_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_inv_age_q <= {CQ_AGE_W{1'b0}};
    end else if (cq_state_q != CQ_INV_APPLY) begin
      cq_inv_age_q <= {CQ_AGE_W{1'b0}};
    end else if (cq_inv_age_q != CQ_CASCADE_LAST) begin
      cq_inv_age_q <= cq_inv_age_q + 1'b1;
    end
  end

  assign cq_inv_applied = (cq_state_q == CQ_INV_APPLY) && !cq_inv_valid &&
      (!wc_busy || (cq_inv_age_q == CQ_CASCADE_LAST));
  assign cq_sd_arm = (cq_state_q == CQ_INV_ROOM) && cq_sd_room;
  assign cq_sd_push = cq_inv_applied;
  assign cq_sync_ready = (cq_state_q == CQ_SYNC_WAIT) && cq_sd_idle &&
      (cq_amo_owed_q == {ALB_WALK_N{1'b0}});
  assign cq_err_write = (cq_state_q == CQ_SYNC_B) && ax_cq_wr_done && ax_cq_wr_err;
  assign cq_done = cq_inv_applied || (cq_state_q == CQ_REL) || (cq_sync_ready && !cq_sync_wr) ||
      ((cq_state_q == CQ_SYNC_B) && ax_cq_wr_done && !ax_cq_wr_err);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_state_q   <= CQ_IDLE;
      cq_inv_valid <= 1'b0;
    end else begin
      cq_inv_valid <= 1'b0;
      case (cq_state_q)
        CQ_IDLE: begin
          if (cq_err_fetch || cq_err_cmd) begin
            cq_state_q <= CQ_STOP;
          end else if (cq_start) begin
            cq_state_q <= cq_cmd_inval ? CQ_INV_ROOM : cq_cmd_rel ? CQ_REL : CQ_SYNC_WAIT;
          end
        end
        CQ_INV_ROOM: begin
          if (cq_sd_room) begin
            cq_state_q   <= CQ_INV_APPLY;
            cq_inv_valid <= 1'b1;
          end
        end
        CQ_INV_APPLY: begin
          if (cq_inv_applied) begin
            cq_state_q <= CQ_IDLE;
          end
        end
        CQ_REL: begin
          cq_state_q <= CQ_IDLE;
        end
        CQ_SYNC_WAIT: begin
          if (cq_sync_ready) begin
            cq_state_q <= cq_sync_wr ? CQ_SYNC_WR : CQ_IDLE;
          end
        end
        CQ_SYNC_WR: begin
          if (ax_cq_wr_ready) begin
            cq_state_q <= CQ_SYNC_B;
          end
        end
        CQ_SYNC_B: begin
          if (ax_cq_wr_done) begin
            cq_state_q <= ax_cq_wr_err ? CQ_STOP : CQ_IDLE;
          end
        end
        CQ_STOP: begin
          if (!rg_cq_err) begin
            cq_state_q <= CQ_IDLE;
          end
        end
        default: cq_state_q <= CQ_IDLE;
      endcase
    end
  end

  // Move the head past each completed command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_head_q <= {ALB_RING_IDX_W{1'b0}};
    end else if (rg_cq_ring_clr) begin
      cq_head_q <= {ALB_RING_IDX_W{1'b0}};
    end else if (cq_done) begin
      cq_head_q <= (cq_head_q + 1'b1) & cq_mask;
    end
  end

  // Drop fetched commands on an error, a ring reset, or while stopped or disabled and idle
  assign cq_flush = rg_cq_ring_clr || cq_err_fetch || cq_err_cmd || cq_err_write ||
      (cq_state_q == CQ_STOP) || (!rg_cq_en && (cq_state_q == CQ_IDLE));

  // Report errors and completions to the registers
  assign cq_rg_err = cq_err_fetch || cq_err_cmd || cq_err_write;

  always @(*) begin
    cq_rg_err_code = ALB_CMDQ_ERR_NONE;
    if (cq_err_fetch) begin
      cq_rg_err_code = ALB_CMDQ_ERR_FETCH;
    end else if (cq_err_cmd) begin
      cq_rg_err_code = ALB_CMDQ_ERR_OPCODE;
    end else if (cq_err_write) begin
      cq_rg_err_code = ALB_CMDQ_ERR_WRITE;
    end
  end

  assign cq_rg_cmd_irq = cq_sync_irq && (((cq_state_q == CQ_SYNC_WAIT) && cq_sync_ready &&
      !cq_sync_wr) || ((cq_state_q == CQ_SYNC_B) && ax_cq_wr_done && !ax_cq_wr_err));
  assign cq_rg_head = cq_head_q;
  assign cq_rg_busy = ((cq_state_q != CQ_IDLE) && (cq_state_q != CQ_STOP)) ||
      (cq_buf_busy_q & ~cq_buf_full_q) != {CQ_BUF_N{1'b0}} || cq_rd_valid_q ||
      (rg_cq_en && (cq_state_q != CQ_STOP) && (cq_head_q != (rg_cq_tail & cq_mask)));

  // Drive the INVAL broadcast from the held command
  assign cq_inv_scope = cq_cmd_q[ALB_CMD_SCOPE_HI:ALB_CMD_SCOPE_LO];
  assign cq_inv_ctxid = cq_cmd_q[ALB_CMD_CTXID_HI:ALB_CMD_CTXID_LO];
  assign cq_inv_asid = cq_cmd_q[ALB_CMD_ASID_HI:ALB_CMD_ASID_LO];
  assign cq_inv_vmid = cq_cmd_q[ALB_CMD_VMID_HI:ALB_CMD_VMID_LO];
  assign cq_inv_va = cq_cmd_q[ALB_CMD_VA_HI:ALB_CMD_VA_LO];
  assign cq_inv_all = cq_inv_valid && (cq_inv_scope == ALB_SCOPE_ALL);

  // Write the completion word into its lanes of the beat
  wire [1:0] cq_lane;

  assign cq_lane = cq_sync_addr[3:2];
  assign cq_ax_wr_valid = cq_state_q == CQ_SYNC_WR;
  assign cq_ax_wr_addr = cq_sync_addr;
  assign cq_ax_wr_beats = 1'b0;
  assign cq_ax_wr_data = {
    {ALB_AXI_DATA_W{1'b0}}, {{(ALB_AXI_DATA_W - CQ_WORD_W) {1'b0}}, cq_sync_data} << {cq_lane, 5'd0}
  };
  assign cq_ax_wr_strb = {
    {ALB_AXI_STRB_W{1'b0}},
    {{(ALB_AXI_STRB_W - CQ_WSTRB_W) {1'b0}}, {CQ_WSTRB_W{1'b1}}} << {cq_lane, 2'd0}
  };

  // Release stalled entries from the held command, one cycle in ring order
  wire cq_rel_term;

  assign cq_rel_term = cq_cmd_q[ALB_CMD_OP_HI:ALB_CMD_OP_LO] == ALB_OP_STALL_TERM;
  assign cq_pb_rel_valid = cq_state_q == CQ_REL;
  assign cq_pb_rel_kind = cq_rel_term ? ALB_REL_TERM :
      cq_cmd_q[ALB_CMD_RESUME_ABORT] ? ALB_REL_ABORT : ALB_REL_RETRY;
  assign cq_pb_rel_stag = cq_cmd_q[ALB_CMD_STAG_HI:ALB_CMD_STAG_LO];
  assign cq_pb_rel_ctxid = cq_cmd_q[ALB_CMD_CTXID_HI:ALB_CMD_CTXID_LO];

  // ---------------------------------------------------------------------------
  // Shootdowns

  alb_sd_queue u_sd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .rg_cq_client_en(rg_cq_client_en),
      .sd_arm(cq_sd_arm),
      .sd_push(cq_sd_push),
      .sd_push_scope(cq_inv_scope),
      .sd_push_ctxid(cq_inv_ctxid),
      .sd_push_asid(cq_inv_asid),
      .sd_push_vmid(cq_inv_vmid),
      .sd_push_va(cq_inv_va),
      .sd_room(cq_sd_room),
      .sd_idle(cq_sd_idle),
      .cl_sd_valid(cl_sd_valid),
      .cl_sd_ready(cl_sd_ready),
      .cl_sd_scope(cl_sd_scope),
      .cl_sd_ctxid(cl_sd_ctxid),
      .cl_sd_asid(cl_sd_asid),
      .cl_sd_vmid(cl_sd_vmid),
      .cl_sd_va(cl_sd_va),
      .cl_sd_ack(cl_sd_ack)
  );

endmodule
