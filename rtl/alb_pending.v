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
    cc_pb_fill_retry,
    cc_pb_fill_ctx,
    we_pb_free,
    pb_we_starve,
    pb_we_start_valid,
    pb_we_start_walk,
    pb_we_start_ctxid,
    pb_we_start_va,
    pb_we_start_acc,
    pb_we_start_alone,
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
    we_pb_res_write_only,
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
    pb_fq_rec_addr,
    we_pb_res_recov,
    rg_prq_en,
    rg_pb_prq_limit,
    cq_pb_rel_valid,
    cq_pb_rel_kind,
    cq_pb_rel_stag,
    cq_pb_rel_ctxid,
    fq_pb_prq_room,
    fq_pb_prq_err_valid,
    fq_pb_prq_err_stag,
    pb_fq_rec_prq,
    pb_fq_rec_stag,
    pb_fq_prq_ovf
);

  // Shared definitions, of which this unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Slots of the context buffer in dispatch, also read by the bound checker
  localparam PB_SK_N = 4;
  localparam PB_SK_W = 2;

  input wire clk;
  input wire rst_n;

  // Intake
  input wire in_pb_valid;
  input wire [ALB_CLI_W-1:0] in_pb_client;
  input wire [ALB_CTXID_W-1:0] in_pb_ctxid;
  input wire [ALB_VA_W-1:0] in_pb_va;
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
  input wire cc_pb_fill_retry;
  input wire [ALB_CTXB_W-1:0] cc_pb_fill_ctx;

  // Walk start and join
  input wire [ALB_WALK_N-1:0] we_pb_free;
  output wire pb_we_starve;
  output wire pb_we_start_valid;
  output wire [ALB_WALK_W-1:0] pb_we_start_walk;
  output wire [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  output wire [ALB_VA_W-1:0] pb_we_start_va;
  output wire [ALB_ACC_W-1:0] pb_we_start_acc;
  output wire pb_we_start_alone;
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
  input wire [ALB_VA_W-1:0] cq_inv_va;
  input wire sn_pb_inv_valid;
  input wire [ALB_CTXID_W-1:0] sn_pb_inv_ctxid;

  output wire pb_rg_busy;

  // Fault records, one per fault response sent
  input wire we_pb_res_s2;
  input wire [ALB_PA_W-1:0] we_pb_res_addr;
  input wire [ALB_LEVEL_W-1:0] we_pb_res_leaf_level;
  input wire [ALB_PA_W-1:0] we_pb_res_leaf_addr;
  input wire we_pb_res_write_only;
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

  // Stalls and page requests
  input wire we_pb_res_recov;
  input wire rg_prq_en;
  input wire [ALB_PRQ_LIMIT_W-1:0] rg_pb_prq_limit;
  input wire cq_pb_rel_valid;
  input wire [ALB_REL_W-1:0] cq_pb_rel_kind;
  input wire [ALB_STAG_W-1:0] cq_pb_rel_stag;
  input wire [ALB_CTXID_W-1:0] cq_pb_rel_ctxid;
  input wire fq_pb_prq_room;
  input wire fq_pb_prq_err_valid;
  input wire [ALB_STAG_W-1:0] fq_pb_prq_err_stag;
  output wire pb_fq_rec_prq;
  output wire [ALB_STAG_W-1:0] pb_fq_rec_stag;
  output wire pb_fq_prq_ovf;

  // Free count and full flag
  reg [ALB_PEND_W:0] pb_free_count_q;
  wire [ALB_PEND_W:0] pb_free_count_d;

  // Allocation
  wire [ALB_PEND_N-1:0] pb_is_free;
  reg [ALB_PEND_W-1:0] pb_alloc_entry;

  // Dispatch queue and lookup events
  wire [ALB_PEND_W-1:0] dq_head;
  wire dq_push_return;
  wire [ALB_PEND_N-1:0] rt_req;
  wire [ALB_PEND_W-1:0] rt_entry;
  wire lk_accept;
  wire ctx_flush;
  wire lk2_valid_q;
  wire [ALB_PEND_W-1:0] lk2_entry_q;
  wire lk2_drop;
  wire lk_hit;
  wire lk_miss;
  wire lk_fault;
  wire lk_fill_same;
  wire [ALB_PEND_N-1:0] fl_match;
  wire fl_try;
  wire fl_insert;
  wire [ALB_PEND_W-1:0] fl_entry;

  // Dispatch decision
  wire c_valid;
  wire c_drop;
  wire [ALB_PEND_W-1:0] c_entry;
  wire [ALB_VPN_W-1:0] c_vpn;
  wire c_umode;
  wire [ALB_ASID_W-1:0] c_asid;
  wire [ALB_VMID_W-1:0] c_vmid;
  wire [ALB_SIZE_W-1:0] c_inv_size;
  wire c_disabled;
  wire c_bare;
  wire c_finish;
  wire c_joined;
  wire c_started;
  wire [ALB_WALK_W-1:0] c_walk;
  wire [ALB_FAULT_W-1:0] c_fault;
  wire [ALB_PERM_W-1:0] c_bare_perm;
  wire c_stall;

  // Fields of the queue head and of the fill bypass
  wire [ALB_CTXID_W-1:0] head_ctxid;
  wire [ALB_VPN_W-1:0] head_vpn;
  wire [ALB_ACC_W-1:0] head_acc;
  wire head_solo;
  wire [ALB_VPN_W-1:0] fill_vpn;
  wire [ALB_ACC_W-1:0] fill_acc;
  wire fill_solo;

  // Fields of the picked response
  wire [ALB_PEND_N*ALB_CLI_W-1:0] pb_client_q;
  wire [ALB_TAG_W-1:0] pick_tag;
  wire [ALB_FAULT_W-1:0] pick_fault;
  wire [ALB_PPN_W-1:0] pick_ppn;
  wire [ALB_SIZE_W-1:0] pick_size;
  wire [ALB_SIZE_W-1:0] pick_span;
  wire [ALB_PERM_W-1:0] pick_perm;
  wire [ALB_CTXID_W-1:0] pick_ctxid;
  wire [ALB_VPN_W-1:0] pick_vpn;
  wire [ALB_ACC_W-1:0] pick_acc;
  wire [ALB_LEVEL_W-1:0] pick_level;
  wire pick_s2;
  wire [ALB_GPA_W-1:0] pick_gpa;
  wire [ALB_PA_W-1:0] pick_addr;

  // Responses
  wire [ALB_PEND_N-1:0] rp_ready;
  wire rp_pick_valid;
  wire [ALB_PEND_W-1:0] rp_pick_entry;
  // Credit counts are observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_NCLI*ALB_CRED_W-1:0] rp_credit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stall decision and releases
  wire [ALB_PEND_N-1:0] st_cand;
  wire [ALB_PEND_N-1:0] st_stalled;
  wire [ALB_PEND_N-1:0] rl_ctx_match;
  wire [ALB_PEND_N-1:0] rl_retry;
  wire [ALB_PEND_N-1:0] rl_answer;
  wire [ALB_PEND_N-1:0] rl_suppress;
  wire sd_busy;
  wire sd_stall;
  wire sd_refuse;
  wire [ALB_PEND_W-1:0] sd_entry;
  wire [ALB_STAG_W-1:0] sd_stag;
  // The stall count is observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALB_PRQ_LIMIT_W-1:0] sc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ALB_CLI_W-1:0] stall_client;
  wire [ALB_TAG_W-1:0] stall_tag;
  wire [ALB_FAULT_W-1:0] stall_fault;
  wire [ALB_CTXID_W-1:0] stall_ctxid;
  wire [ALB_VPN_W-1:0] stall_vpn;
  wire [ALB_ACC_W-1:0] stall_acc;
  wire [ALB_LEVEL_W-1:0] stall_level;
  wire stall_s2;
  wire [ALB_GPA_W-1:0] stall_gpa;
  wire [ALB_PA_W-1:0] stall_addr;
  wire rec_fault_now;

  integer i;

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

  // Dispatch queue, context lookup and walk start

  alb_pb_dispatch #(
      .PB_SK_N(PB_SK_N),
      .PB_SK_W(PB_SK_W)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_pb_valid        (in_pb_valid),
      .pb_alloc_entry     (pb_alloc_entry),
      .rt_req             (rt_req),
      .fl_match           (fl_match),
      .head_ctxid         (head_ctxid),
      .head_vpn           (head_vpn),
      .head_acc           (head_acc),
      .head_solo          (head_solo),
      .fill_vpn           (fill_vpn),
      .fill_acc           (fill_acc),
      .fill_solo          (fill_solo),
      .rg_pb_en           (rg_pb_en),
      .cc_pb_lk_ready     (cc_pb_lk_ready),
      .cc_pb_lk_rsp_valid (cc_pb_lk_rsp_valid),
      .cc_pb_lk_rsp_status(cc_pb_lk_rsp_status),
      .cc_pb_lk_rsp_ctx   (cc_pb_lk_rsp_ctx),
      .cc_pb_fill_valid   (cc_pb_fill_valid),
      .cc_pb_fill_ctxid   (cc_pb_fill_ctxid),
      .cc_pb_fill_fault   (cc_pb_fill_fault),
      .cc_pb_fill_retry   (cc_pb_fill_retry),
      .cc_pb_fill_ctx     (cc_pb_fill_ctx),
      .cq_inv_valid       (cq_inv_valid),
      .sn_pb_inv_valid    (sn_pb_inv_valid),
      .sn_pb_inv_ctxid    (sn_pb_inv_ctxid),
      .we_pb_free         (we_pb_free),
      .we_pb_open         (we_pb_open),
      .we_pb_join_ok      (we_pb_join_ok),
      .pb_cc_lk_valid     (pb_cc_lk_valid),
      .pb_cc_lk_ctxid     (pb_cc_lk_ctxid),
      .pb_cc_lk_entry     (pb_cc_lk_entry),
      .pb_we_starve       (pb_we_starve),
      .pb_we_start_valid  (pb_we_start_valid),
      .pb_we_start_walk   (pb_we_start_walk),
      .pb_we_start_ctxid  (pb_we_start_ctxid),
      .pb_we_start_va     (pb_we_start_va),
      .pb_we_start_acc    (pb_we_start_acc),
      .pb_we_start_alone  (pb_we_start_alone),
      .pb_we_start_ctx    (pb_we_start_ctx),
      .pb_we_join_valid   (pb_we_join_valid),
      .pb_we_join_walk    (pb_we_join_walk),
      .pb_we_join_acc     (pb_we_join_acc),
      .dq_head            (dq_head),
      .dq_push_return     (dq_push_return),
      .rt_entry           (rt_entry),
      .lk_accept          (lk_accept),
      .ctx_flush          (ctx_flush),
      .lk2_valid_q        (lk2_valid_q),
      .lk2_entry_q        (lk2_entry_q),
      .lk2_drop           (lk2_drop),
      .lk_hit             (lk_hit),
      .lk_miss            (lk_miss),
      .lk_fault           (lk_fault),
      .lk_fill_same       (lk_fill_same),
      .fl_try             (fl_try),
      .fl_insert          (fl_insert),
      .fl_entry           (fl_entry),
      .c_valid            (c_valid),
      .c_drop             (c_drop),
      .c_entry            (c_entry),
      .c_vpn              (c_vpn),
      .c_umode            (c_umode),
      .c_asid             (c_asid),
      .c_vmid             (c_vmid),
      .c_inv_size         (c_inv_size),
      .c_disabled         (c_disabled),
      .c_bare             (c_bare),
      .c_finish           (c_finish),
      .c_joined           (c_joined),
      .c_started          (c_started),
      .c_walk             (c_walk),
      .c_fault            (c_fault),
      .c_bare_perm        (c_bare_perm),
      .c_stall            (c_stall)
  );

  // Entry state machines and fields

  alb_pb_entries u_entries (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_pb_valid         (in_pb_valid),
      .in_pb_client        (in_pb_client),
      .in_pb_ctxid         (in_pb_ctxid),
      .in_pb_va            (in_pb_va),
      .in_pb_acc           (in_pb_acc),
      .in_pb_tag           (in_pb_tag),
      .pb_alloc_entry      (pb_alloc_entry),
      .rg_pb_en            (rg_pb_en),
      .dq_push_return      (dq_push_return),
      .rt_entry            (rt_entry),
      .lk_accept           (lk_accept),
      .dq_head             (dq_head),
      .ctx_flush           (ctx_flush),
      .lk2_valid_q         (lk2_valid_q),
      .lk2_entry_q         (lk2_entry_q),
      .lk2_drop            (lk2_drop),
      .cc_pb_lk_rsp_valid  (cc_pb_lk_rsp_valid),
      .lk_hit              (lk_hit),
      .lk_miss             (lk_miss),
      .lk_fault            (lk_fault),
      .lk_fill_same        (lk_fill_same),
      .cc_pb_fill_valid    (cc_pb_fill_valid),
      .cc_pb_fill_ctxid    (cc_pb_fill_ctxid),
      .cc_pb_fill_fault    (cc_pb_fill_fault),
      .fl_try              (fl_try),
      .fl_insert           (fl_insert),
      .fl_entry            (fl_entry),
      .c_valid             (c_valid),
      .c_drop              (c_drop),
      .c_entry             (c_entry),
      .c_vpn               (c_vpn),
      .c_umode             (c_umode),
      .c_asid              (c_asid),
      .c_vmid              (c_vmid),
      .c_inv_size          (c_inv_size),
      .c_disabled          (c_disabled),
      .c_bare              (c_bare),
      .c_finish            (c_finish),
      .c_joined            (c_joined),
      .c_started           (c_started),
      .c_walk              (c_walk),
      .c_fault             (c_fault),
      .c_bare_perm         (c_bare_perm),
      .c_stall             (c_stall),
      .we_pb_res_valid     (we_pb_res_valid),
      .we_pb_res_walk      (we_pb_res_walk),
      .we_pb_res_kind      (we_pb_res_kind),
      .we_pb_res_fault     (we_pb_res_fault),
      .we_pb_res_recov     (we_pb_res_recov),
      .we_pb_res_ppn       (we_pb_res_ppn),
      .we_pb_res_size      (we_pb_res_size),
      .we_pb_res_span      (we_pb_res_span),
      .we_pb_res_perm      (we_pb_res_perm),
      .we_pb_res_perm2     (we_pb_res_perm2),
      .we_pb_res_gpa       (we_pb_res_gpa),
      .we_pb_res_level     (we_pb_res_level),
      .we_pb_res_s2        (we_pb_res_s2),
      .we_pb_res_addr      (we_pb_res_addr),
      .we_pb_res_leaf_level(we_pb_res_leaf_level),
      .we_pb_res_leaf_addr (we_pb_res_leaf_addr),
      .we_pb_res_write_only(we_pb_res_write_only),
      .cq_inv_valid        (cq_inv_valid),
      .cq_inv_scope        (cq_inv_scope),
      .cq_inv_ctxid        (cq_inv_ctxid),
      .cq_inv_asid         (cq_inv_asid),
      .cq_inv_vmid         (cq_inv_vmid),
      .cq_inv_va           (cq_inv_va),
      .rp_pick_valid       (rp_pick_valid),
      .rp_pick_entry       (rp_pick_entry),
      .cq_pb_rel_ctxid     (cq_pb_rel_ctxid),
      .sd_busy             (sd_busy),
      .sd_stall            (sd_stall),
      .sd_refuse           (sd_refuse),
      .sd_entry            (sd_entry),
      .rl_retry            (rl_retry),
      .rl_answer           (rl_answer),
      .rl_suppress         (rl_suppress),
      .st_cand             (st_cand),
      .st_stalled          (st_stalled),
      .rl_ctx_match        (rl_ctx_match),
      .pb_is_free          (pb_is_free),
      .rt_req              (rt_req),
      .fl_match            (fl_match),
      .rp_ready            (rp_ready),
      .head_ctxid          (head_ctxid),
      .head_vpn            (head_vpn),
      .head_acc            (head_acc),
      .head_solo           (head_solo),
      .fill_vpn            (fill_vpn),
      .fill_acc            (fill_acc),
      .fill_solo           (fill_solo),
      .pb_client_q         (pb_client_q),
      .pick_tag            (pick_tag),
      .pick_fault          (pick_fault),
      .pick_ppn            (pick_ppn),
      .pick_size           (pick_size),
      .pick_span           (pick_span),
      .pick_perm           (pick_perm),
      .pick_ctxid          (pick_ctxid),
      .pick_vpn            (pick_vpn),
      .pick_acc            (pick_acc),
      .pick_level          (pick_level),
      .pick_s2             (pick_s2),
      .pick_gpa            (pick_gpa),
      .pick_addr           (pick_addr),
      .stall_client        (stall_client),
      .stall_tag           (stall_tag),
      .stall_fault         (stall_fault),
      .stall_ctxid         (stall_ctxid),
      .stall_vpn           (stall_vpn),
      .stall_acc           (stall_acc),
      .stall_level         (stall_level),
      .stall_s2            (stall_s2),
      .stall_gpa           (stall_gpa),
      .stall_addr          (stall_addr)
  );

  // Stall decision and releases

  alb_pb_stall u_stall (
      .clk                (clk),
      .rst_n              (rst_n),
      .rg_prq_en          (rg_prq_en),
      .rg_pb_prq_limit    (rg_pb_prq_limit),
      .cq_inv_valid       (cq_inv_valid),
      .cq_pb_rel_valid    (cq_pb_rel_valid),
      .cq_pb_rel_kind     (cq_pb_rel_kind),
      .cq_pb_rel_stag     (cq_pb_rel_stag),
      .fq_pb_prq_room     (fq_pb_prq_room),
      .fq_pb_prq_err_valid(fq_pb_prq_err_valid),
      .fq_pb_prq_err_stag (fq_pb_prq_err_stag),
      .st_cand            (st_cand),
      .st_stalled         (st_stalled),
      .rl_ctx_match       (rl_ctx_match),
      .rec_fault_now      (rec_fault_now),
      .sd_busy            (sd_busy),
      .sd_stall           (sd_stall),
      .sd_refuse          (sd_refuse),
      .sd_entry           (sd_entry),
      .sd_stag            (sd_stag),
      .rl_retry           (rl_retry),
      .rl_answer          (rl_answer),
      .rl_suppress        (rl_suppress),
      .sc_count           (sc_count),
      .pb_fq_prq_ovf      (pb_fq_prq_ovf)
  );

  // Response ports

  alb_rsp_port u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .rp_ready       (rp_ready),
      .rp_client      (pb_client_q),
      .rp_hold        (cq_inv_valid),
      .rp_pick_valid  (rp_pick_valid),
      .rp_pick_entry  (rp_pick_entry),
      .rp_tag         (pick_tag),
      .rp_fault       (pick_fault),
      .rp_ppn         (pick_ppn),
      .rp_size        (pick_size),
      .rp_span        (pick_span),
      .rp_perm        (pick_perm),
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
      rec_ctxid_q <= pick_ctxid;
      rec_vpn_q <= pick_vpn;
      rec_acc_q <= pick_acc;
      rec_level_q <= pick_level;
      rec_s2_q <= pick_s2;
      rec_gpa_q <= pick_gpa;
      rec_addr_q <= pick_addr;
    end
  end

  // Point a context fault at its entry, unless the ID lies beyond the table
  // CTX_BASE and CTX_NUM change only while no request is outstanding, so they are read at send.
  assign rec_ctx_known = {1'b0, rec_ctxid_q} < rg_pb_ctx_num;
  assign rec_ctx_addr = rg_pb_ctx_base
      + {{(ALB_PA_W - ALB_CTXID_W - ALB_LINE_SHIFT) {1'b0}}, rec_ctxid_q, {ALB_LINE_SHIFT{1'b0}}};

  // Report every fault sent but the disabled one
  assign rec_sent = cl_rsp_valid != {ALB_NCLI{1'b0}};
  assign rec_fault_now = rec_sent && (cl_rsp_fault[ALB_FAULT_W-1:0] != ALB_FAULT_NONE)
      && (cl_rsp_fault[ALB_FAULT_W-1:0] != ALB_FAULT_DISABLED);

  // Share the record path with the page request of a stall, which never meets a fault record
  assign pb_fq_rec_valid = rec_fault_now || sd_stall;
  assign pb_fq_rec_prq = sd_stall;
  assign pb_fq_rec_stag = sd_stall ? sd_stag : {ALB_STAG_W{1'b0}};
  assign pb_fq_rec_client = sd_stall ? stall_client : rec_client_q;
  assign pb_fq_rec_tag = sd_stall ? stall_tag : cl_rsp_tag[ALB_TAG_W-1:0];
  assign pb_fq_rec_ctxid = sd_stall ? stall_ctxid : rec_ctxid_q;
  assign pb_fq_rec_va = {sd_stall ? stall_vpn : rec_vpn_q, {ALB_PAGE_SHIFT{1'b0}}};
  assign pb_fq_rec_acc = sd_stall ? stall_acc : rec_acc_q;
  assign pb_fq_rec_cause = sd_stall ? stall_fault : cl_rsp_fault[ALB_FAULT_W-1:0];
  assign pb_fq_rec_level = sd_stall ? stall_level : rec_level_q;
  assign pb_fq_rec_s2 = sd_stall ? stall_s2 : rec_s2_q;
  assign pb_fq_rec_gpa = sd_stall ? stall_gpa : rec_gpa_q;
  // A stall is never a context fault
  assign pb_fq_rec_addr = sd_stall ? stall_addr
      : (pb_fq_rec_cause != ALB_FAULT_CONTEXT) ? rec_addr_q
      : rec_ctx_known ? rec_ctx_addr : {ALB_PA_W{1'b0}};

  // Walk-context starvation of the dispatch head

endmodule
