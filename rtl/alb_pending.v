// Pending buffer and dispatch

module alb_pending (
    clk,
    rst_n,
    in_pb_valid,
    in_pb_client,
    in_pb_ctxid,
    in_pb_va,
    in_pb_acc,
    in_pb_tag,
    pb_in_full,
    pb_in_rsp_sent,
    rg_pb_en,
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
    cc_pb_fill_ctx,
    we_pb_free,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_acc,
    pb_we_start_ctx,
    we_pb_open,
    pb_we_join_valid,
    pb_we_join_walk,
    pb_we_join_acc,
    we_pb_join_ok,
    we_pb_res_valid,
    we_pb_res_walk,
    we_pb_res_kind,
    we_pb_res_fault,
    we_pb_res_ppn,
    we_pb_res_size,
    we_pb_res_span,
    we_pb_res_perm,
    we_pb_res_perm2,
    we_pb_res_gpa,
    we_pb_res_level,
    cl_rsp_valid,
    cl_rsp_tag,
    cl_rsp_fault,
    cl_rsp_ppn,
    cl_rsp_size,
    cl_rsp_span,
    cl_rsp_perm,
    cl_rsp_credit,
    cq_inv_valid,
    cq_inv_scope,
    cq_inv_ctxid,
    cq_inv_asid,
    cq_inv_vmid,
    cq_inv_va,
    sn_pb_inv_valid,
    sn_pb_inv_ctxid,
    pb_rg_busy,
    we_pb_res_s2,
    we_pb_res_addr,
    we_pb_res_leaf_level,
    we_pb_res_leaf_addr,
    rg_pb_ctx_base,
    rg_pb_ctx_num,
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
    pb_fq_rec_addr
);

  // Shared definitions, of which this unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Entry states
  localparam PB_ST_W = 3;
  localparam PB_ST_FREE = 3'd0;
  localparam PB_ST_QUEUED = 3'd1;
  localparam PB_ST_LOOKUP = 3'd2;
  localparam PB_ST_CTXQ = 3'd3;
  localparam PB_ST_PARKED = 3'd4;
  localparam PB_ST_WALK = 3'd5;
  localparam PB_ST_DONE = 3'd6;
  localparam PB_ST_RETURN = 3'd7;

  // Context lookup answers and result kinds
  localparam PB_LK_HIT = 2'd0;
  localparam PB_LK_MISS = 2'd1;
  localparam PB_LK_FAULT = 2'd2;
  localparam PB_RES_DONE = 1'b0;
  localparam PB_RES_REDO = 1'b1;

  // Groups of the entry pickers
  localparam PB_PICK_GROUPS = 4;
  localparam PB_PICK_GROUP_W = 2;

  // Context buffer between lookup and walk start
  localparam PB_SK_N = 4;
  localparam PB_SK_W = 2;
  localparam PB_SK_FILL_ROOM = PB_SK_N - 2;

  // Bits of VA above the physical address in a bare context
  localparam PB_BARE_HI_W = ALB_VA_W - ALB_PA_W;
  localparam PB_PPN_VPN_W = ALB_PPN_W;

  // VPN bit where each page size starts
  localparam PB_VPN_64K = 4;
  localparam PB_VPN_2M = 9;
  localparam PB_VPN_1G = 18;
  localparam PB_VPN_512G = 27;

  input wire clk;
  input wire rst_n;

  // Intake
  input wire in_pb_valid;
  input wire [ALB_CLI_W-1:0] in_pb_client;
  input wire [ALB_CTXID_W-1:0] in_pb_ctxid;
  // The page offset is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] in_pb_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_ACC_W-1:0] in_pb_acc;
  input wire [ALB_TAG_W-1:0] in_pb_tag;
  output reg pb_in_full;
  output wire [ALB_NCLI-1:0] pb_in_rsp_sent;
  input wire rg_pb_en;

  // Context lookup
  output wire pb_cc_lk_valid;
  input wire cc_pb_lk_ready;
  output wire [ALB_CTXID_W-1:0] pb_cc_lk_ctxid;
  output wire [ALB_PEND_W-1:0] pb_cc_lk_entry;
  input wire cc_pb_lk_rsp_valid;
  // The answer's entry is known from the fixed latency and checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PEND_W-1:0] cc_pb_lk_rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] cc_pb_lk_rsp_status;
  input wire [ALB_CTXB_W-1:0] cc_pb_lk_rsp_ctx;
  input wire cc_pb_fill_valid;
  input wire [ALB_CTXID_W-1:0] cc_pb_fill_ctxid;
  input wire cc_pb_fill_fault;
  input wire [ALB_CTXB_W-1:0] cc_pb_fill_ctx;

  // Walk start and join
  input wire [ALB_WALK_N-1:0] we_pb_free;
  output wire pb_we_start_valid;
  output wire [ALB_WALK_W-1:0] pb_we_start_walk;
  output wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  output wire [ALB_VA_W-1:0] pb_we_start_va;
  output wire [ALB_ACC_W-1:0] pb_we_start_acc;
  output wire [ALB_CTXB_W-1:0] pb_we_start_ctx;
  input wire [ALB_WALK_N-1:0] we_pb_open;
  output wire pb_we_join_valid;
  output wire [ALB_WALK_W-1:0] pb_we_join_walk;
  output wire [ALB_ACC_W-1:0] pb_we_join_acc;
  input wire we_pb_join_ok;

  // Walk results
  input wire we_pb_res_valid;
  input wire [ALB_WALK_W-1:0] we_pb_res_walk;
  input wire we_pb_res_kind;
  input wire [ALB_FAULT_W-1:0] we_pb_res_fault;
  input wire [ALB_PPN_W-1:0] we_pb_res_ppn;
  input wire [ALB_SIZE_W-1:0] we_pb_res_size;
  input wire [ALB_SIZE_W-1:0] we_pb_res_span;
  input wire [ALB_PERM_W-1:0] we_pb_res_perm;
  input wire [ALB_PERM_W-1:0] we_pb_res_perm2;
  input wire [ALB_GPA_W-1:0] we_pb_res_gpa;
  input wire [ALB_LEVEL_W-1:0] we_pb_res_level;

  // Client response ports
  output wire [ALB_NCLI-1:0] cl_rsp_valid;
  output wire [ALB_NCLI*ALB_TAG_W-1:0] cl_rsp_tag;
  output wire [ALB_NCLI*ALB_FAULT_W-1:0] cl_rsp_fault;
  output wire [ALB_NCLI*ALB_PPN_W-1:0] cl_rsp_ppn;
  output wire [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_size;
  output wire [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_span;
  output wire [ALB_NCLI*ALB_PERM_W-1:0] cl_rsp_perm;
  input wire [ALB_NCLI-1:0] cl_rsp_credit;

  // Invalidation
  input wire cq_inv_valid;
  input wire [ALB_SCOPE_W-1:0] cq_inv_scope;
  input wire [ALB_CTXID_W-1:0] cq_inv_ctxid;
  input wire [ALB_ASID_W-1:0] cq_inv_asid;
  input wire [ALB_VMID_W-1:0] cq_inv_vmid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_VA_W-1:0] cq_inv_va;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sn_pb_inv_valid;
  input wire [ALB_CTXID_W-1:0] sn_pb_inv_ctxid;

  output wire pb_rg_busy;

  // Fault records, one per fault response sent
  input wire we_pb_res_s2;
  input wire [ALB_PA_W-1:0] we_pb_res_addr;
  input wire [ALB_LEVEL_W-1:0] we_pb_res_leaf_level;
  input wire [ALB_PA_W-1:0] we_pb_res_leaf_addr;
  input wire [ALB_PA_W-1:0] rg_pb_ctx_base;
  input wire [ALB_CTX_NUM_W-1:0] rg_pb_ctx_num;
  output wire pb_fq_rec_valid;
  output wire [ALB_CLI_W-1:0] pb_fq_rec_client;
  output wire [ALB_TAG_W-1:0] pb_fq_rec_tag;
  output wire [ALB_CTXID_W-1:0] pb_fq_rec_ctxid;
  output wire [ALB_VA_W-1:0] pb_fq_rec_va;
  output wire [ALB_ACC_W-1:0] pb_fq_rec_acc;
  output wire [ALB_FAULT_W-1:0] pb_fq_rec_cause;
  output wire [ALB_LEVEL_W-1:0] pb_fq_rec_level;
  output wire pb_fq_rec_s2;
  output wire [ALB_GPA_W-1:0] pb_fq_rec_gpa;
  output wire [ALB_PA_W-1:0] pb_fq_rec_addr;

  // Entry state, matched in parallel
  reg [PB_ST_W-1:0] pb_state_q[0:ALB_PEND_N-1];
  reg [ALB_CTXID_W-1:0] pb_ctxid_q[0:ALB_PEND_N-1];
  reg [ALB_VPN_W-1:0] pb_vpn_q[0:ALB_PEND_N-1];
  reg [ALB_ASID_W-1:0] pb_asid_q[0:ALB_PEND_N-1];
  reg [ALB_VMID_W-1:0] pb_vmid_q[0:ALB_PEND_N-1];
  reg [ALB_SIZE_W-1:0] pb_inv_size_q[0:ALB_PEND_N-1];
  reg [ALB_PEND_N-1:0] pb_known_q;
  reg [ALB_PEND_N-1:0] pb_umode_q;
  reg [ALB_WALK_W-1:0] pb_walk_q[0:ALB_PEND_N-1];
  reg [ALB_PEND_N*ALB_CLI_W-1:0] pb_client_q;

  // Entry payload
  reg [ALB_ACC_W-1:0] pb_acc_q[0:ALB_PEND_N-1];
  reg [ALB_TAG_W-1:0] pb_tag_q[0:ALB_PEND_N-1];
  reg [ALB_FAULT_W-1:0] pb_fault_q[0:ALB_PEND_N-1];
  reg [ALB_PPN_W-1:0] pb_ppn_q[0:ALB_PEND_N-1];
  reg [ALB_SIZE_W-1:0] pb_size_q[0:ALB_PEND_N-1];
  reg [ALB_SIZE_W-1:0] pb_span_q[0:ALB_PEND_N-1];
  reg [ALB_PERM_W-1:0] pb_perm_q[0:ALB_PEND_N-1];

  // Fault details of the entry's walk
  reg [ALB_LEVEL_W-1:0] pb_flevel_q[0:ALB_PEND_N-1];
  reg [ALB_PEND_N-1:0] pb_fs2_q;
  reg [ALB_GPA_W-1:0] pb_fgpa_q[0:ALB_PEND_N-1];
  reg [ALB_PA_W-1:0] pb_faddr_q[0:ALB_PEND_N-1];

  // Free count and full flag
  reg [ALB_PEND_W:0] pb_free_count_q;
  wire [ALB_PEND_W:0] pb_free_count_d;

  // Allocation
  wire [ALB_PEND_N-1:0] pb_is_free;
  reg [ALB_PEND_W-1:0] pb_alloc_entry;

  // Dispatch queue
  reg [ALB_PEND_W-1:0] dq_mem[0:ALB_PEND_N-1];
  reg [ALB_PEND_W-1:0] dq_wr_q;
  reg [ALB_PEND_W-1:0] dq_rd_q;
  reg [ALB_PEND_W:0] dq_count_q;
  wire dq_push_alloc;
  wire dq_push_return;
  wire dq_pop;
  wire [ALB_PEND_W-1:0] dq_head;
  wire [ALB_PEND_W-1:0] dq_wr_second;

  // Return picker
  wire [ALB_PEND_N-1:0] rt_req;
  wire rt_valid;
  wire [ALB_PEND_W-1:0] rt_entry;

  // Context lookup in flight
  reg lk1_valid_q;
  reg lk2_valid_q;
  reg [ALB_PEND_W-1:0] lk1_entry_q;
  reg [ALB_PEND_W-1:0] lk2_entry_q;
  reg [ALB_CTXID_W-1:0] lk1_ctxid_q;
  reg [ALB_CTXID_W-1:0] lk2_ctxid_q;
  reg [ALB_VPN_W-1:0] lk1_vpn_q;
  reg [ALB_VPN_W-1:0] lk2_vpn_q;
  reg [ALB_ACC_W-1:0] lk1_acc_q;
  reg [ALB_ACC_W-1:0] lk2_acc_q;
  wire lk_space;
  wire lk_accept;
  wire lk_answer;
  wire ctx_flush;
  reg sn_ctx_hit;
  reg [PB_SK_W-1:0] sk_off;
  wire lk_hit;
  wire lk_miss;
  wire lk_fault;
  wire lk_fill_same;

  // Fill bypass of the lookup
  wire [ALB_PEND_N-1:0] fl_match;
  reg [ALB_PEND_W-1:0] fl_entry;
  wire fl_try;
  wire fl_kill;
  wire fl_insert;

  // Context buffer
  reg [ALB_PEND_W-1:0] sk_entry_q[0:PB_SK_N-1];
  reg [ALB_CTXID_W-1:0] sk_ctxid_q[0:PB_SK_N-1];
  reg [ALB_VPN_W-1:0] sk_vpn_q[0:PB_SK_N-1];
  reg [ALB_ACC_W-1:0] sk_acc_q[0:PB_SK_N-1];
  reg [ALB_CTXB_W-1:0] sk_ctx_q[0:PB_SK_N-1];
  reg [PB_SK_W-1:0] sk_wr_q;
  reg [PB_SK_W-1:0] sk_rd_q;
  reg [PB_SK_W:0] sk_count_q;
  wire [PB_SK_W-1:0] sk_fill_slot;
  wire [1:0] sk_push;

  // Dispatch decision
  wire c_valid;
  wire [ALB_PEND_W-1:0] c_entry;
  wire [ALB_CTXID_W-1:0] c_ctxid;
  wire [ALB_VPN_W-1:0] c_vpn;
  wire [ALB_ACC_W-1:0] c_acc;
  wire [ALB_CTXB_W-1:0] c_ctx;
  wire [ALB_S1MODE_W-1:0] c_s1mode;
  wire [ALB_S2MODE_W-1:0] c_s2mode;
  wire c_umode;
  wire [ALB_ASID_W-1:0] c_asid;
  wire [ALB_VMID_W-1:0] c_vmid;
  wire [ALB_SIZE_W-1:0] c_inv_size;
  wire c_disabled;
  wire c_bare;
  wire c_bare_fault;
  wire c_unsupported;
  wire c_radix;
  wire c_finish;
  reg c_no_join_q;
  wire [ALB_WALK_N-1:0] c_match;
  reg [ALB_WALK_W-1:0] c_match_walk;
  wire c_join_try;
  wire c_joined;
  wire c_refused;
  wire c_start_try;
  wire [ALB_WALK_N-1:0] c_free;
  reg [ALB_WALK_W-1:0] c_free_walk;
  wire c_started;
  wire c_pop;
  wire [ALB_WALK_W-1:0] c_walk;
  wire [ALB_FAULT_W-1:0] c_fault;
  wire [ALB_PERM_W-1:0] c_bare_perm;

  // Own copy of each walk
  reg [ALB_CTXID_W-1:0] wk_ctxid_q[0:ALB_WALK_N-1];
  reg [ALB_VPN_W-1:0] wk_vpn_q[0:ALB_WALK_N-1];
  reg [ALB_WALK_N-1:0] wk_started_q;
  wire [ALB_WALK_N-1:0] wk_open;

  // Results
  wire res_back;
  wire res_done;
  wire res_ok_r1;
  wire res_ok_w1;
  wire res_ok_x1;
  wire res_ok_r2;
  wire res_ok_w2;
  wire res_ok_x2;
  wire [ALB_PERM_W-1:0] res_perm;

  // Invalidation match
  wire [ALB_VPN_W-1:0] inv_vpn;

  // Responses
  wire [ALB_PEND_N-1:0] rp_ready;
  wire rp_pick_valid;
  wire [ALB_PEND_W-1:0] rp_pick_entry;
  // Credit counts are observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_NCLI*ALB_CRED_W-1:0] rp_credit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  integer i;
  genvar e;
  genvar w;

  // Allocation and occupancy

  // Find the lowest free entry
  always @(*) begin
    pb_alloc_entry = {ALB_PEND_W{1'b0}};
    for (i = ALB_PEND_N - 1; i >= 0; i = i - 1) begin
      if (pb_is_free[i]) begin
        pb_alloc_entry = i[ALB_PEND_W-1:0];
      end
    end
  end

  // Count free entries
  // Full is raised early enough that a request accepted while it is low still finds an entry.
  assign pb_free_count_d = pb_free_count_q - {{ALB_PEND_W{1'b0}}, in_pb_valid}
      + {{ALB_PEND_W{1'b0}}, rp_pick_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_free_count_q <= ALB_PEND_N[ALB_PEND_W:0];
      pb_in_full <= 1'b0;
    end else begin
      pb_free_count_q <= pb_free_count_d;
      pb_in_full <= pb_in_full ? (pb_free_count_d == {(ALB_PEND_W + 1) {1'b0}})
          : (pb_free_count_d < {{(ALB_PEND_W - 1) {1'b0}}, 2'd2});
    end
  end

  assign pb_rg_busy = pb_free_count_q != ALB_PEND_N[ALB_PEND_W:0];

  // Write the request fields at allocation
  always @(posedge clk) begin
    if (in_pb_valid) begin
      pb_ctxid_q[pb_alloc_entry] <= in_pb_ctxid;
      pb_vpn_q[pb_alloc_entry]   <= in_pb_va[ALB_VA_W-1:ALB_PAGE_SHIFT];
      pb_acc_q[pb_alloc_entry]   <= in_pb_acc;
      pb_tag_q[pb_alloc_entry]   <= in_pb_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pb_client_q <= {(ALB_PEND_N * ALB_CLI_W) {1'b0}};
    end else if (in_pb_valid) begin
      pb_client_q[pb_alloc_entry*ALB_CLI_W+:ALB_CLI_W] <= in_pb_client;
    end
  end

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
  assign pb_cc_lk_ctxid = pb_ctxid_q[dq_head];
  assign lk_accept = pb_cc_lk_valid && cc_pb_lk_ready;
  assign dq_pop = lk_accept;

  // Drop the context answers in flight and buffered on an INVAL, or on a snoop of the line of
  // one of their entries
  always @(*) begin
    sn_ctx_hit = (lk1_valid_q && (lk1_ctxid_q == sn_pb_inv_ctxid)) ||
                 (lk2_valid_q && (lk2_ctxid_q == sn_pb_inv_ctxid));
    for (i = 0; i < PB_SK_N; i = i + 1) begin
      sk_off = i[PB_SK_W-1:0] - sk_rd_q;
      if ({1'b0, sk_off} < sk_count_q) begin
        sn_ctx_hit = sn_ctx_hit || (sk_ctxid_q[i] == sn_pb_inv_ctxid);
      end
    end
  end
  assign ctx_flush = cq_inv_valid || (sn_pb_inv_valid && sn_ctx_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk1_valid_q <= 1'b0;
      lk2_valid_q <= 1'b0;
    end else begin
      lk1_valid_q <= lk_accept && !ctx_flush;
      lk2_valid_q <= lk1_valid_q && !ctx_flush;
    end
  end

  always @(posedge clk) begin
    if (lk_accept) begin
      lk1_entry_q <= dq_head;
      lk1_ctxid_q <= pb_ctxid_q[dq_head];
      lk1_vpn_q   <= pb_vpn_q[dq_head];
      lk1_acc_q   <= pb_acc_q[dq_head];
    end
    if (lk1_valid_q) begin
      lk2_entry_q <= lk1_entry_q;
      lk2_ctxid_q <= lk1_ctxid_q;
      lk2_vpn_q   <= lk1_vpn_q;
      lk2_acc_q   <= lk1_acc_q;
    end
  end

  // Take the answer
  // An INVAL in the answer cycle makes it stale, and the entry is looked up again.
  assign lk_answer = lk2_valid_q && cc_pb_lk_rsp_valid && !ctx_flush;
  assign lk_hit = lk_answer && (cc_pb_lk_rsp_status == PB_LK_HIT);
  assign lk_miss = lk_answer && (cc_pb_lk_rsp_status == PB_LK_MISS);
  assign lk_fault = lk_answer && (cc_pb_lk_rsp_status == PB_LK_FAULT);
  assign lk_fill_same = cc_pb_fill_valid && (cc_pb_fill_ctxid == lk2_ctxid_q);

  // Pass one parked entry of a fill straight to the context buffer
  // The fill notice carries the bundle, so the lowest parked entry of that context skips the
  // second lookup. It goes only into room that no lookup in flight or about to issue has
  // counted on, behind a hit answered in the same cycle. A snoop of the context line in the
  // notice cycle kills the bypass, because the cache drops the installed entry in that cycle
  // and the bundle is stale. An INVAL kills it through the flush.
  always @(*) begin
    fl_entry = {ALB_PEND_W{1'b0}};
    for (i = ALB_PEND_N - 1; i >= 0; i = i - 1) begin
      if (fl_match[i]) begin
        fl_entry = i[ALB_PEND_W-1:0];
      end
    end
  end

  assign fl_try = cc_pb_fill_valid && !cc_pb_fill_fault &&
      (({1'b0, sk_count_q} + {{(PB_SK_W + 1) {1'b0}}, lk1_valid_q} +
        {{(PB_SK_W + 1) {1'b0}}, lk2_valid_q}) <= PB_SK_FILL_ROOM[PB_SK_W+1:0]);
  assign fl_kill = sn_pb_inv_valid && (sn_pb_inv_ctxid == cc_pb_fill_ctxid);
  assign fl_insert = fl_try && (fl_match != {ALB_PEND_N{1'b0}}) && !ctx_flush && !fl_kill;

  // Context buffer, flushed by an INVAL

  assign sk_push = {1'b0, lk_hit} + {1'b0, fl_insert};
  assign sk_fill_slot = sk_wr_q + {{(PB_SK_W - 1) {1'b0}}, lk_hit};

  always @(posedge clk) begin
    if (lk_hit) begin
      sk_entry_q[sk_wr_q] <= lk2_entry_q;
      sk_ctxid_q[sk_wr_q] <= lk2_ctxid_q;
      sk_vpn_q[sk_wr_q]   <= lk2_vpn_q;
      sk_acc_q[sk_wr_q]   <= lk2_acc_q;
      sk_ctx_q[sk_wr_q]   <= cc_pb_lk_rsp_ctx;
    end
    if (fl_insert) begin
      sk_entry_q[sk_fill_slot] <= fl_entry;
      sk_ctxid_q[sk_fill_slot] <= cc_pb_fill_ctxid;
      sk_vpn_q[sk_fill_slot]   <= pb_vpn_q[fl_entry];
      sk_acc_q[sk_fill_slot]   <= pb_acc_q[fl_entry];
      sk_ctx_q[sk_fill_slot]   <= cc_pb_fill_ctx;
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

  assign c_valid = (sk_count_q != {(PB_SK_W + 1) {1'b0}}) && !ctx_flush;
  assign c_entry = sk_entry_q[sk_rd_q];
  assign c_ctxid = sk_ctxid_q[sk_rd_q];
  assign c_vpn = sk_vpn_q[sk_rd_q];
  assign c_acc = sk_acc_q[sk_rd_q];
  assign c_ctx = sk_ctx_q[sk_rd_q];

  assign c_s1mode = c_ctx[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO];
  assign c_s2mode = c_ctx[ALB_CTX_S2MODE_HI:ALB_CTX_S2MODE_LO];
  assign c_umode = c_ctx[ALB_CTX_UMODE];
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

  // Compare with every open walk, including one started last cycle
  assign wk_open = we_pb_open | wk_started_q;

  generate
    for (w = 0; w < ALB_WALK_N; w = w + 1) begin : g_match
      assign c_match[w] = wk_open[w] && (wk_ctxid_q[w] == c_ctxid) && (wk_vpn_q[w] == c_vpn);
    end
  endgenerate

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

  // Join an open walk
  assign c_join_try = c_valid && c_radix && (c_match != {ALB_WALK_N{1'b0}}) && !c_no_join_q;
  assign c_joined = c_join_try && we_pb_join_ok;
  assign c_refused = c_join_try && !c_joined;

  assign pb_we_join_valid = c_join_try;
  assign pb_we_join_walk = c_match_walk;
  assign pb_we_join_acc = c_acc;

  // Start a walk in a free context, else stall
  assign c_start_try = c_valid && c_radix && ((c_match == {ALB_WALK_N{1'b0}}) || c_no_join_q);
  assign c_free = we_pb_free & ~wk_started_q;
  assign c_started = c_start_try && (c_free != {ALB_WALK_N{1'b0}});

  assign pb_we_start_valid = c_started;
  assign pb_we_start_walk = c_free_walk;
  assign pb_we_start_ctxid = c_ctxid;
  assign pb_we_start_va = {c_vpn, {ALB_PAGE_SHIFT{1'b0}}};
  assign pb_we_start_acc = c_acc;
  assign pb_we_start_ctx = c_ctx;

  assign c_pop = c_finish || c_joined || c_started;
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

  // Walk results, checked per attached request

  assign res_back = we_pb_res_valid && ((we_pb_res_kind == PB_RES_REDO) || cq_inv_valid);
  assign res_done = we_pb_res_valid && (we_pb_res_kind == PB_RES_DONE) && !cq_inv_valid;

  assign res_ok_r1 = we_pb_res_perm[ALB_PTE_R] && we_pb_res_perm[ALB_PTE_A];
  assign res_ok_w1 = we_pb_res_perm[ALB_PTE_WRITE] && we_pb_res_perm[ALB_PTE_A] && we_pb_res_perm[ALB_PTE_D];
  assign res_ok_x1 = we_pb_res_perm[ALB_PTE_X] && we_pb_res_perm[ALB_PTE_A];
  assign res_ok_r2 = we_pb_res_perm2[ALB_PTE_R] && we_pb_res_perm2[ALB_PTE_A] && we_pb_res_perm2[ALB_PTE_U];
  assign res_ok_w2 = we_pb_res_perm2[ALB_PTE_WRITE] && we_pb_res_perm2[ALB_PTE_A]
      && we_pb_res_perm2[ALB_PTE_D] && we_pb_res_perm2[ALB_PTE_U];
  assign res_ok_x2 = we_pb_res_perm2[ALB_PTE_X] && we_pb_res_perm2[ALB_PTE_A] && we_pb_res_perm2[ALB_PTE_U];

  // Merge both stages into the response permissions
  assign res_perm = {
    we_pb_res_perm[ALB_PTE_D] & we_pb_res_perm2[ALB_PTE_D],
    1'b1,
    we_pb_res_perm[ALB_PTE_G],
    we_pb_res_perm[ALB_PTE_U],
    we_pb_res_perm[ALB_PTE_X] & we_pb_res_perm2[ALB_PTE_X],
    we_pb_res_perm[ALB_PTE_WRITE] & we_pb_res_perm2[ALB_PTE_WRITE],
    we_pb_res_perm[ALB_PTE_R] & we_pb_res_perm2[ALB_PTE_R],
    1'b1
  };

  assign inv_vpn = cq_inv_va[ALB_VA_W-1:ALB_PAGE_SHIFT];

  // Entry state machines

  generate
    for (e = 0; e < ALB_PEND_N; e = e + 1) begin : g_entry
      wire [PB_ST_W-1:0] st;
      wire alloc_here;
      wire pop_here;
      wire answer_here;
      wire c_here;
      wire parked_fill;
      wire attached;
      wire acc_ok1;
      wire acc_ok2;
      wire umode_ok;
      wire [ALB_FAULT_W-1:0] res_fault_e;
      wire res_s1_fail;
      wire [ALB_VPN_W-1:0] va_diff;
      wire [ALB_SIZE_W-1:0] isz;
      wire va_in_page;
      wire asid_eq;
      wire vmid_eq;
      wire inv_scope_hit;
      wire inv_hit;
      reg [PB_ST_W-1:0] st_d;

      assign st = pb_state_q[e];
      assign pb_is_free[e] = st == PB_ST_FREE;
      // Send released entries straight to the queue, unless a fill may bypass the lookup
      assign rt_req[e] = (st == PB_ST_RETURN)
          || ((st == PB_ST_PARKED) && parked_fill && !cc_pb_fill_fault && !fl_try);
      assign fl_match[e] = (st == PB_ST_PARKED) && parked_fill;
      assign rp_ready[e] = st == PB_ST_DONE;

      assign alloc_here = in_pb_valid && (pb_alloc_entry == e);
      assign pop_here = lk_accept && (dq_head == e);
      assign answer_here = lk2_valid_q && (lk2_entry_q == e);
      assign c_here = c_valid && (c_entry == e);
      assign parked_fill = cc_pb_fill_valid && (cc_pb_fill_ctxid == pb_ctxid_q[e]);
      assign attached = we_pb_res_valid && (pb_walk_q[e] == we_pb_res_walk);

      // Check the access against both stages
      // Check the reserved access code as a read
      assign acc_ok1 = (pb_acc_q[e] == ALB_ACC_WRITE) ? res_ok_w1
          : (pb_acc_q[e] == ALB_ACC_EXEC) ? res_ok_x1 : res_ok_r1;
      assign acc_ok2 = (pb_acc_q[e] == ALB_ACC_WRITE) ? res_ok_w2
          : (pb_acc_q[e] == ALB_ACC_EXEC) ? res_ok_x2 : res_ok_r2;
      assign umode_ok = pb_umode_q[e] == we_pb_res_perm[ALB_PTE_U];
      // A walk fault that carries the first-stage leaf goes only to requests passing its check
      assign res_s1_fail = we_pb_res_perm[ALB_PTE_V] && !(acc_ok1 && umode_ok);
      assign res_fault_e = ((we_pb_res_fault != ALB_FAULT_NONE) &&
                            !(we_pb_res_perm[ALB_PTE_V] && !(acc_ok1 && umode_ok))) ? we_pb_res_fault
          : !(acc_ok1 && umode_ok) ? ALB_FAULT_PAGE
          : !acc_ok2 ? ALB_FAULT_GUEST_PAGE : ALB_FAULT_NONE;

      // Match the INVAL scope, by VA within the entry's page
      assign va_diff = pb_vpn_q[e] ^ inv_vpn;
      assign isz = pb_inv_size_q[e];
      assign va_in_page = !(|va_diff[ALB_VPN_W-1:PB_VPN_512G])
          && ((isz >= ALB_SIZE_512G) || !(|va_diff[PB_VPN_512G-1:PB_VPN_1G]))
          && ((isz >= ALB_SIZE_1G) || !(|va_diff[PB_VPN_1G-1:PB_VPN_2M]))
          && ((isz >= ALB_SIZE_2M) || !(|va_diff[PB_VPN_2M-1:PB_VPN_64K]))
          && ((isz >= ALB_SIZE_64K) || !(|va_diff[PB_VPN_64K-1:0]));
      assign asid_eq = pb_asid_q[e] == cq_inv_asid;
      assign vmid_eq = pb_vmid_q[e] == cq_inv_vmid;
      assign inv_scope_hit = (cq_inv_scope == ALB_SCOPE_VA) ? (pb_known_q[e] && asid_eq && vmid_eq && va_in_page)
          : (cq_inv_scope == ALB_SCOPE_ASID) ? (pb_known_q[e] && asid_eq && vmid_eq)
          : (cq_inv_scope == ALB_SCOPE_VMID) ? (pb_known_q[e] && vmid_eq)
          : (cq_inv_scope == ALB_SCOPE_CTX) ? (pb_ctxid_q[e] == cq_inv_ctxid)
          : 1'b1;
      assign inv_hit = cq_inv_valid && inv_scope_hit;

      // Next state
      always @(*) begin
        st_d = st;
        case (st)
          PB_ST_FREE: begin
            if (alloc_here) begin
              st_d = PB_ST_QUEUED;
            end
          end
          PB_ST_QUEUED: begin
            if (pop_here) begin
              st_d = ctx_flush ? PB_ST_RETURN : PB_ST_LOOKUP;
            end
          end
          PB_ST_LOOKUP: begin
            if (ctx_flush) begin
              st_d = PB_ST_RETURN;
            end else if (answer_here) begin
              if (!cc_pb_lk_rsp_valid) begin
                st_d = PB_ST_RETURN;
              end else if (lk_hit) begin
                st_d = PB_ST_CTXQ;
              end else if (lk_fault) begin
                st_d = PB_ST_DONE;
              end else if (lk_miss && !lk_fill_same) begin
                st_d = PB_ST_PARKED;
              end else if (lk_miss && cc_pb_fill_fault) begin
                st_d = PB_ST_DONE;
              end else begin
                // RETRY, or a fill notice racing the MISS
                st_d = PB_ST_RETURN;
              end
            end
          end
          PB_ST_CTXQ: begin
            if (ctx_flush) begin
              st_d = PB_ST_RETURN;
            end else if (c_here && c_finish) begin
              st_d = PB_ST_DONE;
            end else if (c_here && (c_joined || c_started)) begin
              st_d = PB_ST_WALK;
            end
          end
          PB_ST_PARKED: begin
            if (parked_fill && cc_pb_fill_fault) begin
              st_d = PB_ST_DONE;
            end else if (parked_fill && fl_insert && (fl_entry == e)) begin
              st_d = PB_ST_CTXQ;
            end else if (parked_fill) begin
              st_d = (dq_push_return && (rt_entry == e)) ? PB_ST_QUEUED : PB_ST_RETURN;
            end
          end
          PB_ST_WALK: begin
            if (attached && res_back) begin
              st_d = PB_ST_RETURN;
            end else if (attached && res_done) begin
              st_d = PB_ST_DONE;
            end
          end
          PB_ST_DONE: begin
            if (inv_hit) begin
              st_d = PB_ST_RETURN;
            end else if (rp_pick_valid && (rp_pick_entry == e)) begin
              st_d = PB_ST_FREE;
            end
          end
          default: begin
            if (dq_push_return && (rt_entry == e)) begin
              st_d = PB_ST_QUEUED;
            end
          end
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pb_state_q[e] <= PB_ST_FREE;
          pb_known_q[e] <= 1'b0;
          pb_umode_q[e] <= 1'b0;
        end else begin
          pb_state_q[e] <= st_d;
          if ((st == PB_ST_LOOKUP) && (st_d == PB_ST_DONE)) begin
            pb_known_q[e] <= 1'b0;
          end else if ((st == PB_ST_PARKED) && (st_d == PB_ST_DONE)) begin
            pb_known_q[e] <= 1'b0;
          end else if ((st == PB_ST_CTXQ) && (st_d != PB_ST_CTXQ) && (st_d != PB_ST_RETURN)) begin
            pb_known_q[e] <= !c_disabled;
            pb_umode_q[e] <= c_umode;
          end
        end
      end

      // Context fields and results
      always @(posedge clk) begin
        if ((st == PB_ST_CTXQ) && (st_d != PB_ST_CTXQ) && (st_d != PB_ST_RETURN)) begin
          pb_asid_q[e] <= c_asid;
          pb_vmid_q[e] <= c_vmid;
          pb_inv_size_q[e] <= c_bare ? ALB_SIZE_4K : c_inv_size;
          pb_walk_q[e] <= c_walk;
          pb_fault_q[e] <= c_fault;
          pb_ppn_q[e] <= c_vpn[PB_PPN_VPN_W-1:0];
          pb_size_q[e] <= ALB_SIZE_4K;
          pb_span_q[e] <= ALB_SIZE_4K;
          pb_perm_q[e] <= c_bare_perm;
        end else if (((st == PB_ST_LOOKUP) || (st == PB_ST_PARKED)) && (st_d == PB_ST_DONE)) begin
          // Report a disabled block ahead of a context fault
          pb_fault_q[e] <= rg_pb_en ? ALB_FAULT_CONTEXT : ALB_FAULT_DISABLED;
        end else if ((st == PB_ST_WALK) && (st_d == PB_ST_DONE)) begin
          pb_fault_q[e] <= res_fault_e;
          pb_ppn_q[e]   <= we_pb_res_ppn;
          pb_size_q[e]  <= we_pb_res_size;
          pb_span_q[e]  <= we_pb_res_span;
          pb_perm_q[e]  <= res_perm;
          if (res_fault_e == ALB_FAULT_NONE) begin
            pb_inv_size_q[e] <= we_pb_res_span;
          end
        end
      end

      // Keep the walk's fault details for the record, none for a fault without a walk
      // A guest-page fault from the request's own check was found in the second stage, and a
      // request that fails the first-stage leaf names that leaf.
      always @(posedge clk) begin
        if ((st == PB_ST_WALK) && (st_d == PB_ST_DONE) && res_s1_fail) begin
          pb_flevel_q[e] <= we_pb_res_leaf_level;
          pb_fs2_q[e] <= 1'b0;
          pb_fgpa_q[e] <= {ALB_GPA_W{1'b0}};
          pb_faddr_q[e] <= we_pb_res_leaf_addr;
        end else if ((st == PB_ST_WALK) && (st_d == PB_ST_DONE)) begin
          pb_flevel_q[e] <= we_pb_res_level;
          pb_fs2_q[e] <= we_pb_res_s2 || (res_fault_e == ALB_FAULT_GUEST_PAGE);
          pb_fgpa_q[e] <= we_pb_res_gpa;
          pb_faddr_q[e] <= we_pb_res_addr;
        end else if ((st != PB_ST_DONE) && (st_d == PB_ST_DONE)) begin
          pb_flevel_q[e] <= {ALB_LEVEL_W{1'b0}};
          pb_fs2_q[e] <= 1'b0;
          pb_fgpa_q[e] <= {ALB_GPA_W{1'b0}};
          pb_faddr_q[e] <= {ALB_PA_W{1'b0}};
        end
      end
    end
  endgenerate

  // Response ports

  alb_rsp_port u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .rp_ready       (rp_ready),
      .rp_client      (pb_client_q),
      .rp_hold        (cq_inv_valid),
      .rp_pick_valid  (rp_pick_valid),
      .rp_pick_entry  (rp_pick_entry),
      .rp_tag         (pb_tag_q[rp_pick_entry]),
      .rp_fault       (pb_fault_q[rp_pick_entry]),
      .rp_ppn         (pb_ppn_q[rp_pick_entry]),
      .rp_size        (pb_size_q[rp_pick_entry]),
      .rp_span        (pb_span_q[rp_pick_entry]),
      .rp_perm        (pb_perm_q[rp_pick_entry]),
      .rp_credit_count(rp_credit_count),
      .cl_rsp_valid   (cl_rsp_valid),
      .cl_rsp_tag     (cl_rsp_tag),
      .cl_rsp_fault   (cl_rsp_fault),
      .cl_rsp_ppn     (cl_rsp_ppn),
      .cl_rsp_size    (cl_rsp_size),
      .cl_rsp_span    (cl_rsp_span),
      .cl_rsp_perm    (cl_rsp_perm),
      .cl_rsp_credit  (cl_rsp_credit),
      .pb_in_rsp_sent (pb_in_rsp_sent)
  );

  // Fault record of the response being sent

  reg [ALB_CLI_W-1:0] rec_client_q;
  reg [ALB_CTXID_W-1:0] rec_ctxid_q;
  reg [ALB_VPN_W-1:0] rec_vpn_q;
  reg [ALB_ACC_W-1:0] rec_acc_q;
  reg [ALB_LEVEL_W-1:0] rec_level_q;
  reg rec_s2_q;
  reg [ALB_GPA_W-1:0] rec_gpa_q;
  reg [ALB_PA_W-1:0] rec_addr_q;
  wire rec_sent;
  wire rec_ctx_known;
  wire [ALB_PA_W-1:0] rec_ctx_addr;

  // Load the picked entry's fields with the response registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_client_q <= {ALB_CLI_W{1'b0}};
      rec_ctxid_q <= {ALB_CTXID_W{1'b0}};
      rec_vpn_q <= {ALB_VPN_W{1'b0}};
      rec_acc_q <= {ALB_ACC_W{1'b0}};
      rec_level_q <= {ALB_LEVEL_W{1'b0}};
      rec_s2_q <= 1'b0;
      rec_gpa_q <= {ALB_GPA_W{1'b0}};
      rec_addr_q <= {ALB_PA_W{1'b0}};
    end else if (rp_pick_valid) begin
      rec_client_q <= pb_client_q[rp_pick_entry*ALB_CLI_W+:ALB_CLI_W];
      rec_ctxid_q <= pb_ctxid_q[rp_pick_entry];
      rec_vpn_q <= pb_vpn_q[rp_pick_entry];
      rec_acc_q <= pb_acc_q[rp_pick_entry];
      rec_level_q <= pb_flevel_q[rp_pick_entry];
      rec_s2_q <= pb_fs2_q[rp_pick_entry];
      rec_gpa_q <= pb_fgpa_q[rp_pick_entry];
      rec_addr_q <= pb_faddr_q[rp_pick_entry];
    end
  end

  // Point a context fault at its entry, unless the ID lies beyond the table
  // CTX_BASE and CTX_NUM change only while no request is outstanding, so they are read at send.
  assign rec_ctx_known = {1'b0, rec_ctxid_q} < rg_pb_ctx_num;
  assign rec_ctx_addr = rg_pb_ctx_base
      + {{(ALB_PA_W - ALB_CTXID_W - ALB_LINE_SHIFT) {1'b0}}, rec_ctxid_q, {ALB_LINE_SHIFT{1'b0}}};

  // Report every fault but the disabled one
  assign rec_sent = cl_rsp_valid != {ALB_NCLI{1'b0}};
  assign pb_fq_rec_valid = rec_sent && (pb_fq_rec_cause != ALB_FAULT_NONE)
      && (pb_fq_rec_cause != ALB_FAULT_DISABLED);
  assign pb_fq_rec_client = rec_client_q;
  assign pb_fq_rec_tag = cl_rsp_tag[ALB_TAG_W-1:0];
  assign pb_fq_rec_ctxid = rec_ctxid_q;
  assign pb_fq_rec_va = {rec_vpn_q, {ALB_PAGE_SHIFT{1'b0}}};
  assign pb_fq_rec_acc = rec_acc_q;
  assign pb_fq_rec_cause = cl_rsp_fault[ALB_FAULT_W-1:0];
  assign pb_fq_rec_level = rec_level_q;
  assign pb_fq_rec_s2 = rec_s2_q;
  assign pb_fq_rec_gpa = rec_gpa_q;
  assign pb_fq_rec_addr = (pb_fq_rec_cause != ALB_FAULT_CONTEXT) ? rec_addr_q
      : rec_ctx_known ? rec_ctx_addr : {ALB_PA_W{1'b0}};

endmodule
