// Pending-buffer dispatch

module alb_pb_dispatch (
    clk,
    rst_n,
    in_pb_valid,
    pb_alloc_entry,
    rt_req,
    fl_match,
    head_ctxid,
    head_vpn,
    head_acc,
    head_solo,
    fill_vpn,
    fill_acc,
    fill_solo,
    rg_pb_en,
    cc_pb_lk_ready,
    cc_pb_lk_rsp_valid,
    cc_pb_lk_rsp_status,
    cc_pb_lk_rsp_ctx,
    cc_pb_fill_valid,
    cc_pb_fill_ctxid,
    cc_pb_fill_fault,
    cc_pb_fill_retry,
    cc_pb_fill_ctx,
    cq_inv_valid,
    sn_pb_inv_valid,
    sn_pb_inv_ctxid,
    we_pb_free,
    we_pb_open,
    we_pb_join_ok,
    pb_cc_lk_valid,
    pb_cc_lk_ctxid,
    pb_cc_lk_entry,
    pb_we_starve,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_acc,
    pb_we_start_alone,
    pb_we_start_ctx,
    pb_we_join_valid,
    pb_we_join_walk,
    pb_we_join_acc,
    dq_head,
    dq_push_return,
    rt_entry,
    lk_accept,
    ctx_flush,
    lk2_valid_q,
    lk2_entry_q,
    lk2_drop,
    lk_hit,
    lk_miss,
    lk_fault,
    lk_fill_same,
    fl_try,
    fl_insert,
    fl_entry,
    c_valid,
    c_drop,
    c_entry,
    c_vpn,
    c_umode,
    c_asid,
    c_vmid,
    c_inv_size,
    c_disabled,
    c_bare,
    c_finish,
    c_joined,
    c_started,
    c_walk,
    c_fault,
    c_bare_perm,
    c_stall
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Context lookup answers
  localparam PB_LK_HIT = 2'd0;
  localparam PB_LK_MISS = 2'd1;
  localparam PB_LK_FAULT = 2'd2;

  // Groups of the entry pickers
  localparam PB_PICK_GROUPS = 4;
  localparam PB_PICK_GROUP_W = 2;

  // Context buffer between lookup and walk start, sized by the pending buffer
  parameter PB_SK_N = 4;
  parameter PB_SK_W = 2;
  localparam PB_SK_FILL_ROOM = PB_SK_N - 2;

  // Cycles that the head waits for a walk context before the walk engine must free one
  // Walks started together also end together, so at full load the head can wait about 400
  // cycles with no replay at all. The count lags the wait by two register stages, so it stops
  // two short of the limit.
  localparam PB_STARVE_CYCLES = 512;
  localparam PB_STARVE_COUNT = PB_STARVE_CYCLES - 2;
  localparam PB_STARVE_W = 9;

  // Bits of VA above the physical address in a bare context
  localparam PB_BARE_HI_W = ALB_VA_W - ALB_PA_W;

  input wire clk;
  input wire rst_n;

  // Allocation and entry fields
  input wire in_pb_valid;
  input wire [ALB_PEND_W-1:0] pb_alloc_entry;
  input wire [ALB_PEND_N-1:0] rt_req;
  input wire [ALB_PEND_N-1:0] fl_match;
  input wire [ALB_CTXID_W-1:0] head_ctxid;
  input wire [ALB_VPN_W-1:0] head_vpn;
  input wire [ALB_ACC_W-1:0] head_acc;
  input wire head_solo;
  input wire [ALB_VPN_W-1:0] fill_vpn;
  input wire [ALB_ACC_W-1:0] fill_acc;
  input wire fill_solo;
  input wire rg_pb_en;

  // Context lookup
  input wire cc_pb_lk_ready;
  input wire cc_pb_lk_rsp_valid;
  input wire [1:0] cc_pb_lk_rsp_status;
  input wire [ALB_CTXB_W-1:0] cc_pb_lk_rsp_ctx;
  input wire cc_pb_fill_valid;
  input wire [ALB_CTXID_W-1:0] cc_pb_fill_ctxid;
  input wire cc_pb_fill_fault;
  input wire cc_pb_fill_retry;
  input wire [ALB_CTXB_W-1:0] cc_pb_fill_ctx;

  // Invalidation
  input wire cq_inv_valid;
  input wire sn_pb_inv_valid;
  input wire [ALB_CTXID_W-1:0] sn_pb_inv_ctxid;

  // Walk start and join
  input wire [ALB_WALK_N-1:0] we_pb_free;
  input wire [ALB_WALK_N-1:0] we_pb_open;
  input wire we_pb_join_ok;

  // Context lookup request
  output wire pb_cc_lk_valid;
  output wire [ALB_CTXID_W-1:0] pb_cc_lk_ctxid;
  output wire [ALB_PEND_W-1:0] pb_cc_lk_entry;

  // Walk start and join requests
  output reg pb_we_starve;
  output wire pb_we_start_valid;
  output wire [ALB_WALK_W-1:0] pb_we_start_walk;
  output wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  output wire [ALB_VA_W-1:0] pb_we_start_va;
  output wire [ALB_ACC_W-1:0] pb_we_start_acc;
  output wire pb_we_start_alone;
  output wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  output wire pb_we_join_valid;
  output wire [ALB_WALK_W-1:0] pb_we_join_walk;
  output wire [ALB_ACC_W-1:0] pb_we_join_acc;

  // Queue and lookup events of the entries
  output wire [ALB_PEND_W-1:0] dq_head;
  output wire dq_push_return;
  output wire [ALB_PEND_W-1:0] rt_entry;
  output wire lk_accept;
  output wire ctx_flush;
  output reg lk2_valid_q;
  output reg [ALB_PEND_W-1:0] lk2_entry_q;
  output wire lk2_drop;
  output wire lk_hit;
  output wire lk_miss;
  output wire lk_fault;
  output wire lk_fill_same;
  output wire fl_try;
  output wire fl_insert;
  output reg [ALB_PEND_W-1:0] fl_entry;

  // Dispatch decision of the head entry
  output wire c_valid;
  output wire c_drop;
  output wire [ALB_PEND_W-1:0] c_entry;
  output wire [ALB_VPN_W-1:0] c_vpn;
  output wire c_umode;
  output wire [ALB_ASID_W-1:0] c_asid;
  output wire [ALB_VMID_W-1:0] c_vmid;
  output wire [ALB_SIZE_W-1:0] c_inv_size;
  output wire c_disabled;
  output wire c_bare;
  output wire c_finish;
  output wire c_joined;
  output wire c_started;
  output wire [ALB_WALK_W-1:0] c_walk;
  output wire [ALB_FAULT_W-1:0] c_fault;
  output wire [ALB_PERM_W-1:0] c_bare_perm;
  output wire c_stall;

  // Dispatch queue
  reg [ALB_PEND_W-1:0] dq_mem[0:ALB_PEND_N-1];
  reg [ALB_PEND_W-1:0] dq_wr_q;
  reg [ALB_PEND_W-1:0] dq_rd_q;
  reg [ALB_PEND_W:0] dq_count_q;
  wire dq_push_alloc;
  wire dq_pop;
  wire [ALB_PEND_W-1:0] dq_wr_second;

  // Return picker
  wire rt_valid;

  // Context lookup in flight
  reg lk1_valid_q;
  reg [ALB_PEND_W-1:0] lk1_entry_q;
  reg [ALB_CTXID_W-1:0] lk1_ctxid_q;
  reg [ALB_CTXID_W-1:0] lk2_ctxid_q;
  reg [ALB_VPN_W-1:0] lk1_vpn_q;
  reg [ALB_VPN_W-1:0] lk2_vpn_q;
  reg [ALB_ACC_W-1:0] lk1_acc_q;
  reg [ALB_ACC_W-1:0] lk2_acc_q;
  reg lk1_solo_q;
  reg lk2_solo_q;
  reg lk2_snooped_q;
  wire lk1_snooped;
  wire lk2_snooped;
  wire lk_space;
  wire lk_answer;

  // Fill bypass of the lookup
  wire fl_kill;

  // Context buffer
  reg [ALB_PEND_W-1:0] sk_entry_q[0:PB_SK_N-1];
  reg [ALB_CTXID_W-1:0] sk_ctxid_q[0:PB_SK_N-1];
  reg [ALB_VPN_W-1:0] sk_vpn_q[0:PB_SK_N-1];
  reg [ALB_ACC_W-1:0] sk_acc_q[0:PB_SK_N-1];
  reg [ALB_CTXB_W-1:0] sk_ctx_q[0:PB_SK_N-1];
  reg [PB_SK_N-1:0] sk_solo_q;
  reg [PB_SK_N-1:0] sk_stale_q;
  wire [PB_SK_N-1:0] sk_snooped;
  wire [PB_SK_N-1:0] sk_push_slot;
  wire sk_any;
  wire c_head_stale;
  reg [PB_SK_W-1:0] sk_wr_q;
  reg [PB_SK_W-1:0] sk_rd_q;
  reg [PB_SK_W:0] sk_count_q;
  wire [PB_SK_W-1:0] sk_fill_slot;
  wire [1:0] sk_push;

  // Dispatch decision
  wire [ALB_CTXID_W-1:0] c_ctxid;
  wire [ALB_ACC_W-1:0] c_acc;
  wire [ALB_CTXB_W-1:0] c_ctx;
  wire c_solo;
  wire [ALB_S1MODE_W-1:0] c_s1mode;
  wire [ALB_S2MODE_W-1:0] c_s2mode;
  wire c_bare_fault;
  wire c_unsupported;
  wire c_radix;
  reg c_no_join_q;
  wire [PB_SK_N*ALB_WALK_N-1:0] sk_match;
  wire [ALB_WALK_N-1:0] c_match;
  reg [ALB_WALK_W-1:0] c_match_walk;
  wire c_join_try;
  wire c_refused;
  wire c_start_try;
  wire [ALB_WALK_N-1:0] c_free;
  reg [ALB_WALK_W-1:0] c_free_walk;
  wire c_pop;

  // Wait of the head for a walk context
  reg c_wait_walk_q;
  reg [PB_STARVE_W-1:0] c_wait_count_q;
  wire c_walk_free;

  // Own copy of each walk
  reg [ALB_CTXID_W-1:0] wk_ctxid_q[0:ALB_WALK_N-1];
  reg [ALB_VPN_W-1:0] wk_vpn_q[0:ALB_WALK_N-1];
  reg [ALB_WALK_N-1:0] wk_started_q;
  reg [ALB_WALK_N-1:0] wk_solo_q;
  wire [ALB_WALK_N-1:0] wk_open;


  integer i;
  genvar w;
  genvar s;

  // Dispatch queue, taking an allocation and a return in one cycle

  assign dq_push_alloc = in_pb_valid;
  assign dq_push_return = rt_valid;
  assign dq_head = dq_mem[dq_rd_q];
  assign dq_wr_second = dq_wr_q + {{(ALB_PEND_W - 1) {1'b0}}, dq_push_alloc};

  alb_rr_tree #(
      .N      (ALB_PEND_N),
      .N_W    (ALB_PEND_W),
      .GROUPS (PB_PICK_GROUPS),
      .GROUP_W(PB_PICK_GROUP_W)
  ) u_return (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rt_req),
      .advance    (dq_push_return),
      .grant_valid(rt_valid),
      .grant_idx  (rt_entry)
  );

  always @(posedge clk) begin
    if (dq_push_alloc) begin
      dq_mem[dq_wr_q] <= pb_alloc_entry;
    end
    if (dq_push_return) begin
      dq_mem[dq_wr_second] <= rt_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wr_q <= {ALB_PEND_W{1'b0}};
      dq_rd_q <= {ALB_PEND_W{1'b0}};
      dq_count_q <= {(ALB_PEND_W + 1) {1'b0}};
    end else begin
      dq_wr_q <= dq_wr_q + {{(ALB_PEND_W - 1) {1'b0}}, dq_push_alloc}
          + {{(ALB_PEND_W - 1) {1'b0}}, dq_push_return};
      dq_rd_q <= dq_rd_q + {{(ALB_PEND_W - 1) {1'b0}}, dq_pop};
      dq_count_q <= dq_count_q + {{ALB_PEND_W{1'b0}}, dq_push_alloc}
          + {{ALB_PEND_W{1'b0}}, dq_push_return} - {{ALB_PEND_W{1'b0}}, dq_pop};
    end
  end

  // Context lookup

  // Issue only with room for every answer in flight
  // The room never shrinks while a lookup waits, so valid holds until ready.
  assign lk_space = ({1'b0, sk_count_q} + {2'b00, lk1_valid_q} + {2'b00, lk2_valid_q})
      < PB_SK_N[PB_SK_W+1:0];
  assign pb_cc_lk_valid = (dq_count_q != {(ALB_PEND_W + 1) {1'b0}}) && lk_space;
  assign pb_cc_lk_entry = dq_head;
  assign pb_cc_lk_ctxid = head_ctxid;
  assign lk_accept = pb_cc_lk_valid && cc_pb_lk_ready;
  assign dq_pop = lk_accept;

  // Drop every context answer in flight and buffered on an INVAL
  assign ctx_flush = cq_inv_valid;

  // Match a snoop of a context line against each lookup stage
  // A stage that the snoop names is dropped at the answer, so that only the answer stage tells
  // the entries. The lookup accepted in the snoop cycle needs no mark, because the cache applies
  // the snoop before it compares the tags.
  assign lk1_snooped = sn_pb_inv_valid && lk1_valid_q && (lk1_ctxid_q == sn_pb_inv_ctxid);
  assign lk2_snooped = sn_pb_inv_valid && (lk2_ctxid_q == sn_pb_inv_ctxid);
  assign lk2_drop = lk2_valid_q && (lk2_snooped_q || lk2_snooped);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk1_valid_q   <= 1'b0;
      lk2_valid_q   <= 1'b0;
      lk2_snooped_q <= 1'b0;
    end else begin
      lk1_valid_q   <= lk_accept && !ctx_flush;
      lk2_valid_q   <= lk1_valid_q && !ctx_flush;
      lk2_snooped_q <= lk1_snooped;
    end
  end

  always @(posedge clk) begin
    if (lk_accept) begin
      lk1_entry_q <= dq_head;
      lk1_ctxid_q <= head_ctxid;
      lk1_vpn_q   <= head_vpn;
      lk1_acc_q   <= head_acc;
      lk1_solo_q  <= head_solo;
    end
    if (lk1_valid_q) begin
      lk2_entry_q <= lk1_entry_q;
      lk2_ctxid_q <= lk1_ctxid_q;
      lk2_vpn_q   <= lk1_vpn_q;
      lk2_acc_q   <= lk1_acc_q;
      lk2_solo_q  <= lk1_solo_q;
    end
  end

  // Take the answer
  // An INVAL or a snoop of the context line in the answer cycle makes it stale, and the entry is
  // looked up again.
  assign lk_answer = lk2_valid_q && cc_pb_lk_rsp_valid && !ctx_flush && !lk2_drop;
  assign lk_hit = lk_answer && (cc_pb_lk_rsp_status == PB_LK_HIT);
  assign lk_miss = lk_answer && (cc_pb_lk_rsp_status == PB_LK_MISS);
  assign lk_fault = lk_answer && (cc_pb_lk_rsp_status == PB_LK_FAULT);
  assign lk_fill_same = cc_pb_fill_valid && (cc_pb_fill_ctxid == lk2_ctxid_q);

  // Pass one parked entry of a fill straight to the context buffer
  // The fill notice carries the bundle, so the lowest parked entry of that context skips the
  // second lookup. It goes only into room that no lookup in flight or about to issue has
  // counted on, behind a hit answered in the same cycle. A snoop of the context line in the
  // notice cycle kills the bypass, because the cache drops the installed entry in that cycle
  // and the bundle is stale. An INVAL kills it through the flush. A retry notice carries no
  // bundle, so every parked entry of its context looks up again.
  always @(*) begin
    fl_entry = {ALB_PEND_W{1'b0}};
    for (i = ALB_PEND_N - 1; i >= 0; i = i - 1) begin
      if (fl_match[i]) begin
        fl_entry = i[ALB_PEND_W-1:0];
      end
    end
  end

  assign fl_try = cc_pb_fill_valid && !cc_pb_fill_fault && !cc_pb_fill_retry &&
      (({1'b0, sk_count_q} + {{(PB_SK_W + 1) {1'b0}}, lk1_valid_q} +
        {{(PB_SK_W + 1) {1'b0}}, lk2_valid_q}) <= PB_SK_FILL_ROOM[PB_SK_W+1:0]);
  assign fl_kill = sn_pb_inv_valid && (sn_pb_inv_ctxid == cc_pb_fill_ctxid);
  assign fl_insert = fl_try && (fl_match != {ALB_PEND_N{1'b0}}) && !ctx_flush && !fl_kill;

  // Context buffer, flushed by an INVAL

  assign sk_push = {1'b0, lk_hit} + {1'b0, fl_insert};
  assign sk_fill_slot = sk_wr_q + {{(PB_SK_W - 1) {1'b0}}, lk_hit};

  // Mark a buffered bundle stale when a snoop names its context
  // A slot written in the snoop cycle is never named, because the lookup answer and the fill
  // bypass are both dropped by that snoop. The mark of a free slot is cleared by its next push.
  generate
    for (s = 0; s < PB_SK_N; s = s + 1) begin : g_stale
      assign sk_snooped[s]   = sn_pb_inv_valid && (sk_ctxid_q[s] == sn_pb_inv_ctxid);
      assign sk_push_slot[s] = (lk_hit && (sk_wr_q == s)) || (fl_insert && (sk_fill_slot == s));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_stale_q <= {PB_SK_N{1'b0}};
    end else begin
      sk_stale_q <= (sk_stale_q | sk_snooped) & ~sk_push_slot;
    end
  end

  always @(posedge clk) begin
    if (lk_hit) begin
      sk_entry_q[sk_wr_q] <= lk2_entry_q;
      sk_ctxid_q[sk_wr_q] <= lk2_ctxid_q;
      sk_vpn_q[sk_wr_q]   <= lk2_vpn_q;
      sk_acc_q[sk_wr_q]   <= lk2_acc_q;
      sk_ctx_q[sk_wr_q]   <= cc_pb_lk_rsp_ctx;
      sk_solo_q[sk_wr_q]  <= lk2_solo_q;
    end
    if (fl_insert) begin
      sk_entry_q[sk_fill_slot] <= fl_entry;
      sk_ctxid_q[sk_fill_slot] <= cc_pb_fill_ctxid;
      sk_vpn_q[sk_fill_slot]   <= fill_vpn;
      sk_acc_q[sk_fill_slot]   <= fill_acc;
      sk_ctx_q[sk_fill_slot]   <= cc_pb_fill_ctx;
      sk_solo_q[sk_fill_slot]  <= fill_solo;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sk_wr_q <= {PB_SK_W{1'b0}};
      sk_rd_q <= {PB_SK_W{1'b0}};
      sk_count_q <= {(PB_SK_W + 1) {1'b0}};
    end else if (ctx_flush) begin
      sk_wr_q <= {PB_SK_W{1'b0}};
      sk_rd_q <= {PB_SK_W{1'b0}};
      sk_count_q <= {(PB_SK_W + 1) {1'b0}};
    end else begin
      sk_wr_q <= sk_wr_q + sk_push;
      sk_rd_q <= sk_rd_q + {{(PB_SK_W - 1) {1'b0}}, c_pop};
      sk_count_q <= sk_count_q + {{(PB_SK_W - 1) {1'b0}}, sk_push} - {{PB_SK_W{1'b0}}, c_pop};
    end
  end

  // Dispatch decision at the head of the context buffer
  // A head whose bundle is stale, or named by a snoop in this cycle, is popped without dispatch,
  // and its entry looks the context up again.
  assign sk_any = (sk_count_q != {(PB_SK_W + 1) {1'b0}}) && !ctx_flush;
  assign c_head_stale = sk_stale_q[sk_rd_q] || sk_snooped[sk_rd_q];
  assign c_valid = sk_any && !c_head_stale;
  assign c_drop = sk_any && c_head_stale;
  assign c_entry = sk_entry_q[sk_rd_q];
  assign c_ctxid = sk_ctxid_q[sk_rd_q];
  assign c_vpn = sk_vpn_q[sk_rd_q];
  assign c_acc = sk_acc_q[sk_rd_q];
  assign c_ctx = sk_ctx_q[sk_rd_q];
  assign c_solo = sk_solo_q[sk_rd_q];

  assign c_s1mode = c_ctx[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO];
  assign c_s2mode = c_ctx[ALB_CTX_S2MODE_HI:ALB_CTX_S2MODE_LO];
  assign c_umode = c_ctx[ALB_CTX_UMODE];
  assign c_stall = c_ctx[ALB_CTXB_STALL];
  assign c_asid = c_ctx[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO];
  assign c_vmid = (c_s2mode == ALB_S2_BARE) ? {ALB_VMID_W{1'b0}} : c_ctx[ALB_CTX_VMID_HI:ALB_CTX_VMID_LO];

  // Match queued faults at the largest leaf of the mode
  assign c_inv_size = ((c_s1mode == ALB_S1_SV39) ||
                       ((c_s1mode == ALB_S1_BARE) && (c_s2mode == ALB_S2_SV39X4))) ? ALB_SIZE_1G :
                                                                                   ALB_SIZE_512G;

  // Classify the context
  assign c_disabled = !rg_pb_en;
  assign c_bare = (c_s1mode == ALB_S1_BARE) && (c_s2mode == ALB_S2_BARE);
  assign c_bare_fault = c_vpn[ALB_VPN_W-1-:PB_BARE_HI_W] != {PB_BARE_HI_W{1'b0}};
  assign c_unsupported = (c_s1mode > ALB_S1_HASHED);
  assign c_radix = !c_disabled && !c_bare && !c_unsupported;
  assign c_finish = c_valid && !c_radix;

  assign c_fault = c_disabled ? ALB_FAULT_DISABLED
      : c_bare ? (c_bare_fault ? ALB_FAULT_ACCESS : ALB_FAULT_NONE)
      : ALB_FAULT_CONTEXT;
  assign c_bare_perm = {
    1'b1,  // D
    1'b1,  // A
    1'b0,  // G
    c_umode,  // U
    1'b1,  // X
    1'b1,  // W
    1'b1,  // R
    1'b1  // V
  };

  // Compare with every open walk, including one started last cycle, except a walk started by an
  // entry that walks alone
  assign wk_open = (we_pb_open | wk_started_q) & ~wk_solo_q;

  // Compare every slot with every walk copy and select the head's row, to keep the head's select
  // off the compare inputs
  generate
    for (s = 0; s < PB_SK_N; s = s + 1) begin : g_slot_match
      for (w = 0; w < ALB_WALK_N; w = w + 1) begin : g_match
        assign sk_match[s*ALB_WALK_N+w] = (wk_ctxid_q[w] == sk_ctxid_q[s]) &&
            (wk_vpn_q[w] == sk_vpn_q[s]);
      end
    end
  endgenerate

  assign c_match = wk_open & sk_match[sk_rd_q*ALB_WALK_N+:ALB_WALK_N];

  always @(*) begin
    c_match_walk = {ALB_WALK_W{1'b0}};
    c_free_walk  = {ALB_WALK_W{1'b0}};
    for (i = ALB_WALK_N - 1; i >= 0; i = i - 1) begin
      if (c_match[i]) begin
        c_match_walk = i[ALB_WALK_W-1:0];
      end
      if (c_free[i]) begin
        c_free_walk = i[ALB_WALK_W-1:0];
      end
    end
  end

  // Join an open walk, unless the head walks alone
  assign c_join_try = c_valid && c_radix && (c_match != {ALB_WALK_N{1'b0}}) && !c_no_join_q &&
      !c_solo;
  assign c_joined = c_join_try && we_pb_join_ok;
  assign c_refused = c_join_try && !c_joined;

  assign pb_we_join_valid = c_join_try;
  assign pb_we_join_walk = c_match_walk;
  assign pb_we_join_acc = c_acc;

  // Start a walk in a free context, else stall
  assign c_start_try = c_valid && c_radix &&
      ((c_match == {ALB_WALK_N{1'b0}}) || c_no_join_q || c_solo);
  assign c_free = we_pb_free & ~wk_started_q;
  assign c_started = c_start_try && (c_free != {ALB_WALK_N{1'b0}});

  assign pb_we_start_valid = c_started;
  assign pb_we_start_walk = c_free_walk;
  assign pb_we_start_ctxid = c_ctxid;
  assign pb_we_start_va = {c_vpn, {ALB_PAGE_SHIFT{1'b0}}};
  assign pb_we_start_acc = c_acc;
  assign pb_we_start_alone = c_solo;
  assign pb_we_start_ctx = c_ctx;

  assign c_pop = c_finish || c_joined || c_started || c_drop;
  assign c_walk = c_joined ? c_match_walk : c_free_walk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_no_join_q  <= 1'b0;
      wk_started_q <= {ALB_WALK_N{1'b0}};
    end else begin
      c_no_join_q <= c_refused || (c_no_join_q && !c_pop && !ctx_flush);
      wk_started_q <= c_started ? ({{(ALB_WALK_N - 1) {1'b0}}, 1'b1} << c_free_walk)
          : {ALB_WALK_N{1'b0}};
    end
  end

  // Record the started walk for later joins
  always @(posedge clk) begin
    if (c_started) begin
      wk_ctxid_q[c_free_walk] <= c_ctxid;
      wk_vpn_q[c_free_walk]   <= c_vpn;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_solo_q <= {ALB_WALK_N{1'b0}};
    end else if (c_started) begin
      wk_solo_q[c_free_walk] <= c_solo;
    end
  end

  // Count the cycles in which the head waits for a walk context
  // The wait is taken from a register to keep the counter off the join compare. Any free walk
  // context clears the count, and an INVAL that empties the context buffer or a stale head that
  // is dropped meanwhile only holds it, so neither can hide a head that keeps waiting.
  assign c_walk_free = c_free != {ALB_WALK_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_wait_walk_q  <= 1'b0;
      c_wait_count_q <= {PB_STARVE_W{1'b0}};
      pb_we_starve   <= 1'b0;
    end else begin
      c_wait_walk_q <= c_start_try && !c_walk_free;
      if (c_walk_free) begin
        c_wait_count_q <= {PB_STARVE_W{1'b0}};
      end else if (c_wait_walk_q && (c_wait_count_q != PB_STARVE_COUNT[PB_STARVE_W-1:0])) begin
        c_wait_count_q <= c_wait_count_q + {{(PB_STARVE_W - 1) {1'b0}}, 1'b1};
      end
      pb_we_starve <= c_wait_walk_q && !c_walk_free &&
          (c_wait_count_q == PB_STARVE_COUNT[PB_STARVE_W-1:0]);
    end
  end

endmodule
