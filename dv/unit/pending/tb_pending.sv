// Pending buffer unit test

module tb_pending;

  // Sizes
  localparam int NCLI = 16;
  localparam int CLI_W = 4;
  localparam int TAG_W = 8;
  localparam int CTXID_W = 16;
  localparam int VA_W = 64;
  localparam int ACC_W = 2;
  localparam int PEND_W = 6;
  localparam int WALK_N = 16;
  // Cycles that the dispatch head waits for a walk context before the starve output rises
  localparam int STARVE_CYCLES = 512;
  localparam int STORM_BOUND = 40;
  localparam int WALK_W = 4;
  localparam int CTXB_W = 200;
  localparam int FAULT_W = 4;
  localparam int PPN_W = 44;
  localparam int SIZE_W = 3;
  localparam int PERM_W = 8;
  localparam int GPA_W = 59;
  localparam int LEVEL_W = 3;
  localparam int SCOPE_W = 3;
  localparam int ASID_W = 16;
  localparam int VMID_W = 14;
  localparam int CRED_MAX = 15;
  localparam int STAG_W = 14;
  localparam int GEN_W = 8;
  localparam int PEND_N = 64;

  // Encodings
  localparam logic [1:0] ACC_R = 2'd0;
  localparam logic [1:0] ACC_W_ = 2'd1;
  localparam logic [1:0] ACC_X = 2'd2;
  localparam logic [3:0] F_NONE = 4'd0;
  localparam logic [3:0] F_PAGE = 4'd1;
  localparam logic [3:0] F_GUEST = 4'd2;
  localparam logic [3:0] F_ACCESS = 4'd3;
  localparam logic [3:0] F_CONTEXT = 4'd4;
  localparam logic [3:0] F_DISABLED = 4'd6;
  localparam logic [2:0] SZ_4K = 3'd0;
  localparam logic [2:0] SZ_64K = 3'd1;
  localparam logic [2:0] SZ_2M = 3'd2;
  localparam logic [2:0] SZ_1G = 3'd3;
  localparam logic [2:0] SC_VA = 3'd0;
  localparam logic [2:0] SC_ASID = 3'd1;
  localparam logic [2:0] SC_VMID = 3'd2;
  localparam logic [2:0] SC_CTX = 3'd3;
  localparam logic [2:0] SC_ALL = 3'd4;
  localparam logic [1:0] LK_HIT = 2'd0;
  localparam logic [1:0] LK_MISS = 2'd1;
  localparam logic [1:0] LK_FAULT = 2'd2;
  localparam logic [1:0] LK_RETRY = 2'd3;
  localparam logic [1:0] REL_RETRY = 2'd0;
  localparam logic [1:0] REL_ABORT = 2'd1;
  localparam logic [1:0] REL_TERM = 2'd2;
  localparam int P_V = 0;
  localparam int P_R = 1;
  localparam int P_W = 2;
  localparam int P_X = 3;
  localparam int P_U = 4;
  localparam int P_G = 5;
  localparam int P_A = 6;
  localparam int P_D = 7;

  // Context kinds in the context-cache model
  localparam int K_OK = 0;
  localparam int K_LOOKUP_FAULT = 1;
  localparam int K_FILL_FAULT = 2;
  localparam int NCTX = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic in_pb_valid;
  logic [CLI_W-1:0] in_pb_client;
  logic [CTXID_W-1:0] in_pb_ctxid;
  logic [VA_W-1:0] in_pb_va;
  logic [ACC_W-1:0] in_pb_acc;
  logic [TAG_W-1:0] in_pb_tag;
  logic pb_in_full;
  logic [NCLI-1:0] pb_in_rsp_sent;
  logic rg_pb_en;
  logic pb_cc_lk_valid;
  logic cc_pb_lk_ready;
  logic [CTXID_W-1:0] pb_cc_lk_ctxid;
  logic [PEND_W-1:0] pb_cc_lk_entry;
  logic cc_pb_lk_rsp_valid;
  logic [PEND_W-1:0] cc_pb_lk_rsp_entry;
  logic [1:0] cc_pb_lk_rsp_status;
  logic [CTXB_W-1:0] cc_pb_lk_rsp_ctx;
  logic cc_pb_fill_valid;
  logic [CTXID_W-1:0] cc_pb_fill_ctxid;
  logic cc_pb_fill_fault;
  logic cc_pb_fill_retry;
  logic [CTXB_W-1:0] cc_pb_fill_ctx;
  logic [WALK_N-1:0] we_pb_free;
  logic pb_we_starve;
  logic pb_we_start_valid;
  logic [WALK_W-1:0] pb_we_start_walk;
  logic [CTXID_W-1:0] pb_we_start_ctxid;
  logic [VA_W-1:0] pb_we_start_va;
  logic [ACC_W-1:0] pb_we_start_acc;
  logic [CTXB_W-1:0] pb_we_start_ctx;
  logic [WALK_N-1:0] we_pb_open;
  logic pb_we_join_valid;
  logic [WALK_W-1:0] pb_we_join_walk;
  logic [ACC_W-1:0] pb_we_join_acc;
  logic we_pb_join_ok;
  logic we_pb_res_valid;
  logic [WALK_W-1:0] we_pb_res_walk;
  logic we_pb_res_kind;
  logic [FAULT_W-1:0] we_pb_res_fault;
  logic [PPN_W-1:0] we_pb_res_ppn;
  logic [SIZE_W-1:0] we_pb_res_size;
  logic [SIZE_W-1:0] we_pb_res_span;
  logic [PERM_W-1:0] we_pb_res_perm;
  logic [PERM_W-1:0] we_pb_res_perm2;
  logic [GPA_W-1:0] we_pb_res_gpa;
  logic [LEVEL_W-1:0] we_pb_res_level;
  logic [NCLI-1:0] cl_rsp_valid;
  logic [NCLI*TAG_W-1:0] cl_rsp_tag;
  logic [NCLI*FAULT_W-1:0] cl_rsp_fault;
  logic [NCLI*PPN_W-1:0] cl_rsp_ppn;
  logic [NCLI*SIZE_W-1:0] cl_rsp_size;
  logic [NCLI*SIZE_W-1:0] cl_rsp_span;
  logic [NCLI*PERM_W-1:0] cl_rsp_perm;
  logic [NCLI-1:0] cl_rsp_credit;
  logic cq_inv_valid;
  logic [SCOPE_W-1:0] cq_inv_scope;
  logic [CTXID_W-1:0] cq_inv_ctxid;
  logic [ASID_W-1:0] cq_inv_asid;
  logic [VMID_W-1:0] cq_inv_vmid;
  logic [VA_W-1:0] cq_inv_va;

  // INVALs and snoops of the context-cache model, which take the place of the test's INVAL
  logic mdl_inv_valid;
  logic [CTXID_W-1:0] mdl_inv_ctxid;
  logic sn_pb_inv_valid;
  logic [CTXID_W-1:0] sn_pb_inv_ctxid;
  wire dut_inv_valid = cq_inv_valid || mdl_inv_valid;
  wire [SCOPE_W-1:0] dut_inv_scope = mdl_inv_valid ? SC_CTX : cq_inv_scope;
  wire [CTXID_W-1:0] dut_inv_ctxid = mdl_inv_valid ? mdl_inv_ctxid : cq_inv_ctxid;
  logic pb_rg_busy;
  logic we_pb_res_s2;
  logic we_pb_res_write_only;
  logic [55:0] we_pb_res_addr;
  logic [55:0] rg_pb_ctx_base;
  logic [16:0] rg_pb_ctx_num;
  logic pb_fq_rec_valid;
  logic [CLI_W-1:0] pb_fq_rec_client;
  logic [TAG_W-1:0] pb_fq_rec_tag;
  logic [CTXID_W-1:0] pb_fq_rec_ctxid;
  logic [VA_W-1:0] pb_fq_rec_va;
  logic [ACC_W-1:0] pb_fq_rec_acc;
  logic [FAULT_W-1:0] pb_fq_rec_cause;
  logic [LEVEL_W-1:0] pb_fq_rec_level;
  logic pb_fq_rec_s2;
  logic [GPA_W-1:0] pb_fq_rec_gpa;
  logic [55:0] pb_fq_rec_addr;
  logic we_pb_res_recov;
  logic rg_prq_en;
  logic [6:0] rg_pb_prq_limit;
  logic cq_pb_rel_valid;
  logic [1:0] cq_pb_rel_kind;
  logic [STAG_W-1:0] cq_pb_rel_stag;
  logic [CTXID_W-1:0] cq_pb_rel_ctxid;
  logic fq_pb_prq_room;
  logic fq_pb_prq_err_valid;
  logic [STAG_W-1:0] fq_pb_prq_err_stag;
  logic pb_fq_rec_prq;
  logic [STAG_W-1:0] pb_fq_rec_stag;
  logic pb_fq_prq_ovf;

  alb_pending u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_pb_valid        (in_pb_valid),
      .in_pb_client       (in_pb_client),
      .in_pb_ctxid        (in_pb_ctxid),
      .in_pb_va           (in_pb_va),
      .in_pb_acc          (in_pb_acc),
      .in_pb_tag          (in_pb_tag),
      .pb_in_full         (pb_in_full),
      .pb_in_rsp_sent     (pb_in_rsp_sent),
      .rg_pb_en           (rg_pb_en),
      .pb_cc_lk_valid     (pb_cc_lk_valid),
      .cc_pb_lk_ready     (cc_pb_lk_ready),
      .pb_cc_lk_ctxid     (pb_cc_lk_ctxid),
      .pb_cc_lk_entry     (pb_cc_lk_entry),
      .cc_pb_lk_rsp_valid (cc_pb_lk_rsp_valid),
      .cc_pb_lk_rsp_entry (cc_pb_lk_rsp_entry),
      .cc_pb_lk_rsp_status(cc_pb_lk_rsp_status),
      .cc_pb_lk_rsp_ctx   (cc_pb_lk_rsp_ctx),
      .cc_pb_fill_valid   (cc_pb_fill_valid),
      .cc_pb_fill_ctxid   (cc_pb_fill_ctxid),
      .cc_pb_fill_fault   (cc_pb_fill_fault),
      .cc_pb_fill_retry   (cc_pb_fill_retry),
      .cc_pb_fill_ctx     (cc_pb_fill_ctx),
      .we_pb_free         (we_pb_free),
      .pb_we_starve       (pb_we_starve),
      .pb_we_start_valid  (pb_we_start_valid),
      .pb_we_start_walk   (pb_we_start_walk),
      .pb_we_start_ctxid  (pb_we_start_ctxid),
      .pb_we_start_va     (pb_we_start_va),
      .pb_we_start_acc    (pb_we_start_acc),
      .pb_we_start_ctx    (pb_we_start_ctx),
      .we_pb_open         (we_pb_open),
      .pb_we_join_valid   (pb_we_join_valid),
      .pb_we_join_walk    (pb_we_join_walk),
      .pb_we_join_acc     (pb_we_join_acc),
      .we_pb_join_ok      (we_pb_join_ok),
      .we_pb_res_valid    (we_pb_res_valid),
      .we_pb_res_walk     (we_pb_res_walk),
      .we_pb_res_kind     (we_pb_res_kind),
      .we_pb_res_fault    (we_pb_res_fault),
      .we_pb_res_ppn      (we_pb_res_ppn),
      .we_pb_res_size     (we_pb_res_size),
      .we_pb_res_span     (we_pb_res_span),
      .we_pb_res_perm     (we_pb_res_perm),
      .we_pb_res_perm2    (we_pb_res_perm2),
      .we_pb_res_gpa      (we_pb_res_gpa),
      .we_pb_res_level    (we_pb_res_level),
      .cl_rsp_valid       (cl_rsp_valid),
      .cl_rsp_tag         (cl_rsp_tag),
      .cl_rsp_fault       (cl_rsp_fault),
      .cl_rsp_ppn         (cl_rsp_ppn),
      .cl_rsp_size        (cl_rsp_size),
      .cl_rsp_span        (cl_rsp_span),
      .cl_rsp_perm        (cl_rsp_perm),
      .cl_rsp_credit      (cl_rsp_credit),
      .cq_inv_valid       (dut_inv_valid),
      .cq_inv_scope       (dut_inv_scope),
      .cq_inv_ctxid       (dut_inv_ctxid),
      .cq_inv_asid        (cq_inv_asid),
      .cq_inv_vmid        (cq_inv_vmid),
      .cq_inv_va          (cq_inv_va),
      .sn_pb_inv_valid    (sn_pb_inv_valid),
      .sn_pb_inv_ctxid    (sn_pb_inv_ctxid),
      .pb_rg_busy         (pb_rg_busy),
      .we_pb_res_s2       (we_pb_res_s2),
      .we_pb_res_addr     (we_pb_res_addr),
      .we_pb_res_leaf_level(we_pb_res_level),
      .we_pb_res_leaf_addr(we_pb_res_addr),
      .we_pb_res_write_only(we_pb_res_write_only),
      .rg_pb_ctx_base     (rg_pb_ctx_base),
      .rg_pb_ctx_num      (rg_pb_ctx_num),
      .pb_fq_rec_valid    (pb_fq_rec_valid),
      .pb_fq_rec_client   (pb_fq_rec_client),
      .pb_fq_rec_tag      (pb_fq_rec_tag),
      .pb_fq_rec_ctxid    (pb_fq_rec_ctxid),
      .pb_fq_rec_va       (pb_fq_rec_va),
      .pb_fq_rec_acc      (pb_fq_rec_acc),
      .pb_fq_rec_cause    (pb_fq_rec_cause),
      .pb_fq_rec_level    (pb_fq_rec_level),
      .pb_fq_rec_s2       (pb_fq_rec_s2),
      .pb_fq_rec_gpa      (pb_fq_rec_gpa),
      .pb_fq_rec_addr     (pb_fq_rec_addr),
      .we_pb_res_recov    (we_pb_res_recov),
      .rg_prq_en          (rg_prq_en),
      .rg_pb_prq_limit    (rg_pb_prq_limit),
      .cq_pb_rel_valid    (cq_pb_rel_valid),
      .cq_pb_rel_kind     (cq_pb_rel_kind),
      .cq_pb_rel_stag     (cq_pb_rel_stag),
      .cq_pb_rel_ctxid    (cq_pb_rel_ctxid),
      .fq_pb_prq_room     (fq_pb_prq_room),
      .fq_pb_prq_err_valid(fq_pb_prq_err_valid),
      .fq_pb_prq_err_stag (fq_pb_prq_err_stag),
      .pb_fq_rec_prq      (pb_fq_rec_prq),
      .pb_fq_rec_stag     (pb_fq_rec_stag),
      .pb_fq_prq_ovf      (pb_fq_prq_ovf)
  );


  // ---------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL %0t (cycle %0d): %s", $time, cycle, what);
    end
  endfunction

  typedef struct packed {
    logic [3:0]  fault;
    logic [43:0] ppn;
    logic [2:0]  size;
    logic [2:0]  span;
    logic [7:0]  perm;
  } rsp_t;

  typedef struct packed {
    logic [3:0]  fault;
    logic [43:0] ppn;
    logic [2:0]  size;
    logic [2:0]  span;
    logic [7:0]  perm;
    logic [7:0]  perm2;
    logic        recov;
  } walk_res_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [CTXID_W-1:0] ctxid;
    logic [VA_W-1:0] va;
    logic [ACC_W-1:0] acc;
    bit en;
    bit fixed;
    rsp_t exp;
    int sent_cycle;
    bit stalled;
    logic [STAG_W-1:0] stag;
    rsp_t stall_exp;
    bit nostall;
    bit answered;
    bit stall_leaf_fails;
  } req_t;

  req_t outstanding[NCLI][$];
  int tag_next[NCLI];
  int responses = 0;
  int requests = 0;
  int records = 0;

  // Context table of the model
  logic [2:0] ctx_s1[NCTX];
  logic [1:0] ctx_s2[NCTX];
  bit ctx_umode[NCTX];
  logic [ASID_W-1:0] ctx_asid[NCTX];
  logic [VMID_W-1:0] ctx_vmid[NCTX];
  int ctx_kind[NCTX];
  bit ctx_stall[NCTX];

  // Directed page results, else a hash of the page
  walk_res_t page_over[logic [CTXID_W+51:0]];

  function automatic logic [CTXB_W-1:0] ctx_bundle(int id);
    logic [CTXB_W-1:0] b;
    b = '0;
    b[0] = 1'b1;
    b[3:1] = ctx_s1[id];
    b[5:4] = ctx_s2[id];
    b[6] = 1'b1;
    b[7] = 1'b1;
    b[23:8] = ctx_asid[id];
    b[37:24] = ctx_vmid[id];
    b[81:38] = 44'h123_4567_89AB + 44'(id);
    b[125:82] = 44'h0FE_DCBA_9876 + 44'(id);
    b[126] = ctx_umode[id];
    b[199] = ctx_stall[id];
    return b;
  endfunction

  // Mark a bundle with the snoop generation of its line
  function automatic logic [CTXB_W-1:0] gen_bundle(int id, int gen);
    return ctx_bundle(id) ^ (CTXB_W'(gen % 256) << 100);
  endfunction

  function automatic logic [31:0] mix(logic [63:0] x);
    logic [63:0] h;
    h = x * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    return h[63:32] ^ h[31:0];
  endfunction

  // Walk result of a page, as the walk-engine model reports it
  function automatic walk_res_t page_result(logic [CTXID_W-1:0] ctxid, logic [51:0] vpn);
    walk_res_t r;
    logic [31:0] h;
    logic [31:0] g;
    logic [CTXID_W+51:0] key;
    key = {ctxid, vpn};
    if (page_over.exists(key)) return page_over[key];
    h = mix({ctxid[11:0], vpn});
    g = mix({vpn[51:0], ctxid[11:0]} ^ 64'h5555);
    r = '0;
    r.ppn = {g[11:0], h};
    case (h[3:0])
      4'd0: r.fault = F_PAGE;
      4'd1: r.fault = F_ACCESS;
      default: r.fault = F_NONE;
    endcase
    r.size = (h[6:4] < 3'd4) ? SZ_4K : (h[6:4] == 3'd4) ? SZ_64K : (h[6:4] < 3'd7) ? SZ_2M : SZ_1G;
    r.span = r.size;
    r.perm[P_V] = 1'b1;
    r.perm[P_R] = g[0] | g[1];
    r.perm[P_W] = g[2];
    r.perm[P_X] = g[3] & g[4];
    r.perm[P_U] = (ctxid < NCTX && g[5:4] != 2'b00) ? ctx_umode[ctxid] : g[6];
    r.perm[P_G] = g[7];
    r.perm[P_A] = g[9:8] != 2'b00;
    r.perm[P_D] = g[11:10] != 2'b00;
    r.perm2 = (g[14:12] != 3'b000) ? 8'hFF : (8'h01 | 8'(g[22:15]));
    r.recov = (r.fault == F_PAGE) && h[20];
    return r;
  endfunction

  // Fault details of a page's walk, as the walk-engine model reports them
  typedef struct packed {
    logic [2:0]  level;
    logic        s2;
    logic [58:0] gpa;
    logic [55:0] addr;
  } detail_t;

  localparam logic [55:0] CTX_BASE = 56'h00_0123_4567_8AC0;

  function automatic detail_t walk_detail(logic [CTXID_W-1:0] ctxid, logic [51:0] vpn);
    detail_t d;
    logic [31:0] h;
    logic [31:0] g;
    h = mix({vpn, ctxid[11:0]} ^ 64'h3C3C_0000_1234);
    g = mix({ctxid[11:0], vpn} ^ 64'hA5A5);
    d.level = h[2:0];
    d.s2 = h[3];
    d.gpa = {h[26:0], g};
    d.addr = {g[23:0], h[31:3], 3'b000};
    return d;
  endfunction

  // Whether a request fails the first-stage leaf that its walk result carries
  function automatic bit leaf_fails(req_t q);
    walk_res_t r;
    bit ok1;
    r = page_result(q.ctxid, q.va[63:12]);
    case (q.acc)
      ACC_R:   ok1 = r.perm[P_R];
      ACC_W_:  ok1 = r.perm[P_W] && r.perm[P_D];
      ACC_X:   ok1 = r.perm[P_X];
      default: ok1 = 1'b0;
    endcase
    ok1 = ok1 && r.perm[P_A] && (r.perm[P_U] == ctx_umode[int'(q.ctxid)]);
    return r.perm[P_V] && !ok1;
  endfunction

  // Expected fault record of a response; a request failing the first-stage leaf names that leaf,
  // which this bench gives the walk's level and address
  task automatic check_record(int c, req_t q, rsp_t exp);
    bit want;
    bit fault_rec;
    detail_t d;
    int id;
    logic [2:0] level;
    bit s2;
    logic [58:0] gpa;
    logic [55:0] addr;
    id = int'(q.ctxid);
    want = exp.fault != F_NONE && exp.fault != F_DISABLED;
    fault_rec = pb_fq_rec_valid && !pb_fq_rec_prq;
    check(fault_rec == want, $sformatf(
          "client %0d tag %0d fault %0d: record valid %0d", c, q.tag, exp.fault, fault_rec));
    if (!want || !fault_rec) return;
    check(pb_fq_rec_stag == '0, "fault record carries no stall tag");
    level = '0;
    s2 = 1'b0;
    gpa = '0;
    addr = '0;
    if (exp.fault == F_CONTEXT) begin
      if (id < int'(rg_pb_ctx_num)) addr = CTX_BASE + 56'(id) * 56'd64;
    end else if (!(ctx_s1[id] == 3'd0 && ctx_s2[id] == 2'd0)) begin
      d = walk_detail(q.ctxid, q.va[63:12]);
      level = d.level;
      s2 = d.s2 || (exp.fault == F_GUEST);
      gpa = d.gpa;
      addr = d.addr;
      if (q.answered ? q.stall_leaf_fails : leaf_fails(q)) begin
        s2  = 1'b0;
        gpa = '0;
      end
    end
    check(pb_fq_rec_client == c && pb_fq_rec_tag == q.tag && pb_fq_rec_ctxid == q.ctxid &&
          pb_fq_rec_va == {q.va[63:12], 12'h000} && pb_fq_rec_acc == q.acc &&
          pb_fq_rec_cause == exp.fault && pb_fq_rec_level == level && pb_fq_rec_s2 == s2 &&
          pb_fq_rec_gpa == gpa && pb_fq_rec_addr == addr,
          $sformatf({"client %0d tag %0d ctx %0d va %h: record client %0d tag %0d ctx %0d va %h",
                     " acc %0d cause %0d level %0d s2 %0d gpa %h addr %h, expected level %0d",
                     " s2 %0d gpa %h addr %h"},
                    c, q.tag, q.ctxid, q.va, pb_fq_rec_client, pb_fq_rec_tag, pb_fq_rec_ctxid,
                    pb_fq_rec_va, pb_fq_rec_acc, pb_fq_rec_cause, pb_fq_rec_level, pb_fq_rec_s2,
                    pb_fq_rec_gpa, pb_fq_rec_addr, level, s2, gpa, addr));
    records++;
  endtask

  // Expected response from the contract
  function automatic rsp_t expect_rsp(req_t q);
    rsp_t x;
    walk_res_t r;
    bit ok1;
    bit ok2;
    bit allow2;
    int id;
    x  = '0;
    id = int'(q.ctxid);
    if (!q.en) begin
      x.fault = F_DISABLED;
      return x;
    end
    if (id >= NCTX || ctx_kind[id] != K_OK) begin
      x.fault = F_CONTEXT;
      return x;
    end
    if (ctx_s1[id] == 3'd0 && ctx_s2[id] == 2'd0) begin
      if (q.va[63:56] != 8'd0) begin
        x.fault = F_ACCESS;
        return x;
      end
      x.ppn  = q.va[55:12];
      x.size = SZ_4K;
      x.span = SZ_4K;
      x.perm = {1'b1, 1'b1, 1'b0, ctx_umode[id], 1'b1, 1'b1, 1'b1, 1'b1};
      return x;
    end
    if (ctx_s1[id] > 3'd4) begin
      x.fault = F_CONTEXT;
      return x;
    end
    r = page_result(q.ctxid, q.va[63:12]);
    case (q.acc)
      ACC_R:   ok1 = r.perm[P_R];
      ACC_W_:  ok1 = r.perm[P_W] && r.perm[P_D];
      ACC_X:   ok1 = r.perm[P_X];
      default: ok1 = 1'b0;
    endcase
    ok1 = ok1 && r.perm[P_A] && (r.perm[P_U] == ctx_umode[id]);
    case (q.acc)
      ACC_R:   allow2 = r.perm2[P_R];
      ACC_W_:  allow2 = r.perm2[P_W];
      ACC_X:   allow2 = r.perm2[P_X];
      default: allow2 = 1'b0;
    endcase
    allow2 = allow2 && r.perm2[P_U];
    // A walk fault that carries a first-stage leaf goes only to requests passing its check, and
    // one that carries the final second-stage leaf only to requests that leaf allows, A and D
    // aside
    if (r.fault != F_NONE && !(r.perm[P_V] && !ok1) && !(r.perm2[P_V] && ok1 && !allow2)) begin
      x.fault = r.fault;
      return x;
    end
    case (q.acc)
      ACC_R:   ok2 = r.perm2[P_R];
      ACC_W_:  ok2 = r.perm2[P_W] && r.perm2[P_D];
      ACC_X:   ok2 = r.perm2[P_X];
      default: ok2 = 1'b0;
    endcase
    ok2 = ok2 && r.perm2[P_A] && r.perm2[P_U];
    if (!ok1) begin
      x.fault = F_PAGE;
      return x;
    end
    if (!ok2) begin
      x.fault = F_GUEST;
      return x;
    end
    x.ppn = r.ppn;
    x.size = r.size;
    x.span = r.span;
    x.perm = {
      r.perm[P_D] & r.perm2[P_D],
      1'b1,
      r.perm[P_G],
      r.perm[P_U],
      r.perm[P_X] & r.perm2[P_X],
      r.perm[P_W] & r.perm2[P_W],
      r.perm[P_R] & r.perm2[P_R],
      1'b1
    };
    return x;
  endfunction

  // Whether the expected fault is recoverable: the walk's own mark when its fault reaches the
  // request, else any fault of the request's own check
  function automatic bit expect_recov(req_t q);
    rsp_t x;
    walk_res_t r;
    bit ok1;
    bit allow2;
    int id;
    x = expect_rsp(q);
    id = int'(q.ctxid);
    if (x.fault == F_NONE || x.fault == F_DISABLED || x.fault == F_CONTEXT) return 1'b0;
    if (ctx_s1[id] == 3'd0 && ctx_s2[id] == 2'd0) return 1'b0;
    r = page_result(q.ctxid, q.va[63:12]);
    case (q.acc)
      ACC_R:   ok1 = r.perm[P_R];
      ACC_W_:  ok1 = r.perm[P_W] && r.perm[P_D];
      ACC_X:   ok1 = r.perm[P_X];
      default: ok1 = 1'b0;
    endcase
    ok1 = ok1 && r.perm[P_A] && (r.perm[P_U] == ctx_umode[id]);
    case (q.acc)
      ACC_R:   allow2 = r.perm2[P_R];
      ACC_W_:  allow2 = r.perm2[P_W];
      ACC_X:   allow2 = r.perm2[P_X];
      default: allow2 = 1'b0;
    endcase
    allow2 = allow2 && r.perm2[P_U];
    if (r.fault != F_NONE && !(r.perm[P_V] && !ok1) && !(r.perm2[P_V] && ok1 && !allow2)) begin
      return r.recov;
    end
    return 1'b1;
  endfunction

  // Whether the request's fault must go to a stall decision
  function automatic bit stallable(req_t q);
    int id;
    id = int'(q.ctxid);
    if (id >= NCTX || q.nostall || q.answered) return 1'b0;
    return ctx_stall[id] && expect_recov(q);
  endfunction

  function automatic int total_outstanding();
    int n;
    n = 0;
    for (int c = 0; c < NCLI; c++) n += outstanding[c].size();
    return n;
  endfunction

  // ---------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------

  req_t send_q[$];
  int send_client_q[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_pb_valid <= 1'b0;
    end else if (!pb_in_full && send_q.size() != 0) begin
      req_t q;
      int   c;
      q = send_q.pop_front();
      c = send_client_q.pop_front();
      q.tag = TAG_W'(tag_next[c]);
      tag_next[c] = (tag_next[c] + 1) % 256;
      q.en = rg_pb_en;
      q.sent_cycle = cycle + 1;
      outstanding[c].push_back(q);
      requests++;
      in_pb_valid <= 1'b1;
      in_pb_client <= CLI_W'(c);
      in_pb_ctxid <= q.ctxid;
      in_pb_va <= q.va;
      in_pb_acc <= q.acc;
      in_pb_tag <= q.tag;
    end else begin
      in_pb_valid <= 1'b0;
    end
  end

  task automatic send(int c, int ctxid, logic [63:0] va, logic [1:0] acc);
    req_t q;
    q = '{default: '0};
    q.ctxid = CTXID_W'(ctxid);
    q.va = va;
    q.acc = acc;
    q.fixed = 1'b0;
    send_q.push_back(q);
    send_client_q.push_back(c);
  endtask

  task automatic send_fixed(int c, int ctxid, logic [63:0] va, logic [1:0] acc, rsp_t exp);
    req_t q;
    q = '{default: '0};
    q.ctxid = CTXID_W'(ctxid);
    q.va = va;
    q.acc = acc;
    q.fixed = 1'b1;
    q.exp = exp;
    send_q.push_back(q);
    send_client_q.push_back(c);
  endtask

  // ---------------------------------------------------------------------
  // Clients: credits and response checks
  // ---------------------------------------------------------------------

  int cap[NCLI];
  int held[NCLI];
  int buffered[NCLI];
  int credit_rate = 60;
  int rsp_cycle_last = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cl_rsp_credit <= '0;
      for (int c = 0; c < NCLI; c++) begin
        held[c] = 0;
        buffered[c] = 0;
      end
    end else begin
      logic [NCLI-1:0] credit;
      credit = '0;
      for (int c = 0; c < NCLI; c++) begin
        if (cl_rsp_valid[c]) begin
          rsp_t got;
          int   found;
          held[c]--;
          buffered[c]++;
          responses++;
          rsp_cycle_last = cycle;
          got.fault = cl_rsp_fault[c*FAULT_W+:FAULT_W];
          got.ppn = cl_rsp_ppn[c*PPN_W+:PPN_W];
          got.size = cl_rsp_size[c*SIZE_W+:SIZE_W];
          got.span = cl_rsp_span[c*SIZE_W+:SIZE_W];
          got.perm = cl_rsp_perm[c*PERM_W+:PERM_W];
          found = -1;
          for (int i = 0; i < outstanding[c].size(); i++) begin
            if (outstanding[c][i].tag == cl_rsp_tag[c*TAG_W+:TAG_W]) found = i;
          end
          check(found >= 0, $sformatf(
                "client %0d response with unknown tag %0d", c, cl_rsp_tag[c*TAG_W+:TAG_W]));
          if (found >= 0) begin
            req_t q;
            rsp_t exp;
            q   = outstanding[c][found];
            exp = q.fixed ? q.exp : expect_rsp(q);
            check(!q.stalled, $sformatf("client %0d tag %0d: response while stalled", c, q.tag));
            if (stallable(q)) begin
              stall_answered++;
              check(!stall_sure, $sformatf(
                    "client %0d tag %0d ctx %0d va %h: stallable fault answered", c, q.tag,
                    q.ctxid, q.va));
            end
            check(got == exp, $sformatf(
                  "client %0d tag %0d ctx %0d va %h acc %0d: got f%0d ppn %h sz %0d sp %0d p %h, expected f%0d ppn %h sz %0d sp %0d p %h",
                  c,
                  q.tag,
                  q.ctxid,
                  q.va,
                  q.acc,
                  got.fault,
                  got.ppn,
                  got.size,
                  got.span,
                  got.perm,
                  exp.fault,
                  exp.ppn,
                  exp.size,
                  exp.span,
                  exp.perm
                  ));
            check_record(c, q, exp);
            outstanding[c].delete(found);
          end
        end
        if (buffered[c] > 0 && $urandom_range(0, 1) == 1) buffered[c]--;
        if (held[c] + buffered[c] < cap[c] && $urandom_range(1, 100) <= credit_rate) begin
          credit[c] = 1'b1;
          held[c]++;
        end
      end
      cl_rsp_credit <= credit;
    end
  end

  // ---------------------------------------------------------------------
  // Stall model: releases, page-request records and overflows
  // ---------------------------------------------------------------------

  bit stall_sure = 1'b0;
  int stall_answered = 0;
  int stalls = 0;
  int ovf_count = 0;
  int rel_retries = 0;
  int rel_answers = 0;
  int rel_suppressed = 0;
  int stalled_now = 0;
  logic [GEN_W-1:0] gen_model[PEND_N];
  int room_rate = 100;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < PEND_N; e++) gen_model[e] = '0;
      stalled_now = 0;
      fq_pb_prq_room <= 1'b0;
    end else begin
      int found_c;
      int found_i;
      int stalled_before;
      logic [PEND_W-1:0] idx;
      stalled_before = stalled_now;

      // Apply the releases of the cycle to the entries stalled before it
      for (int c = 0; c < NCLI; c++) begin
        for (int i = 0; i < outstanding[c].size(); i++) begin
          if (outstanding[c][i].stalled) begin
            bit tag_hit;
            bit answer;
            bit retry;
            bit suppress;
            tag_hit = cq_pb_rel_valid && cq_pb_rel_stag == outstanding[c][i].stag;
            answer = (tag_hit && cq_pb_rel_kind == REL_ABORT) ||
                (cq_pb_rel_valid && cq_pb_rel_kind == REL_TERM &&
                 cq_pb_rel_ctxid == outstanding[c][i].ctxid);
            retry = tag_hit && cq_pb_rel_kind == REL_RETRY;
            suppress = !rg_prq_en ||
                (fq_pb_prq_err_valid && fq_pb_prq_err_stag == outstanding[c][i].stag);
            if (answer) begin
              outstanding[c][i].stalled = 1'b0;
              outstanding[c][i].fixed = 1'b1;
              outstanding[c][i].exp = outstanding[c][i].stall_exp;
              outstanding[c][i].answered = 1'b1;
              rel_answers++;
              stalled_now--;
            end else if (retry) begin
              outstanding[c][i].stalled = 1'b0;
              rel_retries++;
              stalled_now--;
            end else if (suppress) begin
              outstanding[c][i].stalled = 1'b0;
              outstanding[c][i].nostall = 1'b1;
              rel_suppressed++;
              stalled_now--;
            end
          end
        end
      end

      // Take the page request of a new stall
      if (pb_fq_rec_valid && pb_fq_rec_prq) begin
        found_c = -1;
        found_i = -1;
        idx = pb_fq_rec_stag[PEND_W-1:0];
        for (int i = 0; i < outstanding[pb_fq_rec_client].size(); i++) begin
          if (outstanding[pb_fq_rec_client][i].tag == pb_fq_rec_tag) begin
            found_c = int'(pb_fq_rec_client);
            found_i = i;
          end
        end
        check(found_i >= 0, $sformatf("page request for unknown client %0d tag %0d",
                                      pb_fq_rec_client, pb_fq_rec_tag));
        check(rg_prq_en && fq_pb_prq_room && stalled_before < int'(rg_pb_prq_limit),
              $sformatf("stall with enable %0d room %0d, %0d stalled, limit %0d", rg_prq_en,
                        fq_pb_prq_room, stalled_before, rg_pb_prq_limit));
        check(pb_fq_rec_stag[STAG_W-1:PEND_W] == gen_model[idx] + 1'b1, $sformatf(
              "entry %0d stalls with generation %0d after %0d", idx,
              pb_fq_rec_stag[STAG_W-1:PEND_W], gen_model[idx]));
        gen_model[idx] = pb_fq_rec_stag[STAG_W-1:PEND_W];
        if (found_i >= 0) begin
          req_t q;
          rsp_t x;
          detail_t d;
          bit s2;
          q = outstanding[found_c][found_i];
          x = expect_rsp(q);
          check(!q.stalled && stallable(q), $sformatf(
                "client %0d tag %0d ctx %0d va %h acc %0d: stalled, stallable %0d", found_c,
                q.tag, q.ctxid, q.va, q.acc, stallable(q)));
          for (int c = 0; c < NCLI; c++) begin
            for (int i = 0; i < outstanding[c].size(); i++) begin
              check(!(outstanding[c][i].stalled && outstanding[c][i].stag[PEND_W-1:0] == idx),
                    $sformatf("entry %0d stalled twice", idx));
            end
          end
          d = walk_detail(q.ctxid, q.va[63:12]);
          s2 = leaf_fails(q) ? 1'b0 : (d.s2 || x.fault == F_GUEST);
          check(pb_fq_rec_ctxid == q.ctxid && pb_fq_rec_va == {q.va[63:12], 12'h000} &&
                pb_fq_rec_acc == q.acc && pb_fq_rec_cause == x.fault &&
                pb_fq_rec_level == d.level && pb_fq_rec_s2 == s2 &&
                pb_fq_rec_gpa == (leaf_fails(q) ? '0 : d.gpa) && pb_fq_rec_addr == d.addr,
                $sformatf("client %0d tag %0d: page request fields cause %0d expected %0d",
                          found_c, q.tag, pb_fq_rec_cause, x.fault));
          outstanding[found_c][found_i].stalled = 1'b1;
          outstanding[found_c][found_i].stag = pb_fq_rec_stag;
          outstanding[found_c][found_i].stall_exp = x;
          outstanding[found_c][found_i].stall_leaf_fails = leaf_fails(q);
          stalls++;
          stalled_now++;
        end
      end

      if (pb_fq_prq_ovf) ovf_count++;
      check(!(pb_fq_prq_ovf && !rg_prq_en), "overflow with the ring disabled");
      check(!pb_fq_rec_prq || pb_fq_rec_valid, "page request flag without a record");
      check(stalled_before == int'(u_dut.u_stall.sc_count), $sformatf(
            "%0d entries stalled, %0d modelled", u_dut.u_stall.sc_count, stalled_before));
      fq_pb_prq_room <= $urandom_range(1, 100) <= room_rate;
    end
  end

  // Release by command or by record error, for one cycle
  task automatic release_cmd(logic [1:0] kind, logic [STAG_W-1:0] stag, int ctxid);
    @(posedge clk);
    cq_pb_rel_valid <= 1'b1;
    cq_pb_rel_kind <= kind;
    cq_pb_rel_stag <= stag;
    cq_pb_rel_ctxid <= CTXID_W'(ctxid);
    @(posedge clk);
    cq_pb_rel_valid <= 1'b0;
  endtask

  task automatic release_err(logic [STAG_W-1:0] stag);
    @(posedge clk);
    fq_pb_prq_err_valid <= 1'b1;
    fq_pb_prq_err_stag <= stag;
    @(posedge clk);
    fq_pb_prq_err_valid <= 1'b0;
  endtask

  // Find the stall tag of a stalled request, or -1
  function automatic int stag_of(int c, int ctxid, logic [63:0] va);
    for (int i = 0; i < outstanding[c].size(); i++) begin
      if (outstanding[c][i].stalled && outstanding[c][i].ctxid == CTXID_W'(ctxid) &&
          outstanding[c][i].va[63:12] == va[63:12]) begin
        return int'(outstanding[c][i].stag);
      end
    end
    return -1;
  endfunction

  // Whether a request other than stalled ones is outstanding for a page, so that its page may
  // not change
  function automatic bit page_live(logic [CTXID_W-1:0] ctxid, logic [63:0] va);
    for (int c = 0; c < NCLI; c++) begin
      foreach (outstanding[c][i]) begin
        if (!outstanding[c][i].stalled && outstanding[c][i].ctxid == ctxid &&
            outstanding[c][i].va[63:12] == va[63:12]) begin
          return 1'b1;
        end
      end
    end
    foreach (send_q[i]) begin
      if (send_q[i].ctxid == ctxid && send_q[i].va[63:12] == va[63:12]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_stalled(int n, string name);
    int t;
    t = 0;
    while (stalled_now != n && t < 2000) begin
      @(posedge clk);
      t++;
    end
    wait_cycles(2);
    check(stalled_now == n, $sformatf("%s: %0d stalled, expected %0d", name, stalled_now, n));
  endtask

  // ---------------------------------------------------------------------
  // Context-cache model
  // ---------------------------------------------------------------------

  int lk_ready_rate = 100;
  int lk_retry_rate = 0;
  int fill_kill_rate = 0;
  int snoop_rate = 0;

  // Snoop generations of the context lines, as the cache model has applied them. Each bundle
  // that the model sends carries the generation it was read at, so that a walk start can tell a
  // bundle read before a later snoop.
  int cc_gen[NCTX];

  // Snoops of the contexts storm_lo to storm_hi, one every cycle, in turn
  bit storm = 1'b0;
  int storm_lo = 4;
  int storm_hi = 7;
  int storm_next = 4;

  // Snoops of one context at set cycles after its lookup is accepted. Offset 0 holds every
  // lookup until the context's own is presented, then accepts it in the cycle of the snoop.
  logic [CTXID_W-1:0] hz_ctxid = '1;
  int hz_offsets[$];
  bit hz_hold = 1'b0;
  int hz_due[$];
  int hz_lookups = 0;
  int hz_snoops = 0;
  int hazards = 0;
  bit hz_fill_snoop = 1'b0;
  int fill_kills = 0;
  int fill_retry_rate = 0;
  bit fill_retry_once = 1'b0;
  int fill_retries = 0;
  int fill_retry_cycle = -1;
  logic [CTXID_W-1:0] fill_retry_ctxid;
  bit cached[NCTX];
  int fill_due[NCTX];
  logic p1_valid;
  logic [PEND_W-1:0] p1_entry;
  logic [CTXID_W-1:0] p1_ctxid;
  int lookups = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cc_pb_lk_ready <= 1'b0;
      cc_pb_lk_rsp_valid <= 1'b0;
      cc_pb_fill_valid <= 1'b0;
      cc_pb_fill_retry <= 1'b0;
      mdl_inv_valid <= 1'b0;
      sn_pb_inv_valid <= 1'b0;
      p1_valid <= 1'b0;
      for (int i = 0; i < NCTX; i++) begin
        cached[i]   = 1'b0;
        fill_due[i] = -1;
      end
    end else begin
      bit fired;
      int id;
      bit p1_cached;
      int p1_gen;
      bit hz_now;
      p1_valid <= pb_cc_lk_valid && cc_pb_lk_ready;
      p1_entry <= pb_cc_lk_entry;
      p1_ctxid <= pb_cc_lk_ctxid;
      if (pb_cc_lk_valid && cc_pb_lk_ready) lookups++;
      cc_pb_lk_ready <= $urandom_range(1, 100) <= lk_ready_rate;

      // Read the entry of the lookup in its first stage, ahead of a snoop sent now. The cache
      // then answers from the RAM as it was, so a snoop in the answer cycle leaves it stale.
      p1_cached = p1_valid && int'(p1_ctxid) < NCTX && cached[int'(p1_ctxid) % NCTX];
      p1_gen = p1_valid ? cc_gen[int'(p1_ctxid) % NCTX] : 0;

      // Time the snoops of one context from its lookup
      hz_now = 1'b0;
      for (int i = 0; i < hz_due.size(); i++) hz_due[i]--;
      if (pb_cc_lk_valid && cc_pb_lk_ready && pb_cc_lk_ctxid == hz_ctxid) begin
        hz_lookups++;
        if (hz_offsets.size() != 0) begin
          foreach (hz_offsets[i]) hz_due.push_back(hz_offsets[i] - 1);
          hz_offsets.delete();
        end
      end
      if (hz_hold) begin
        cc_pb_lk_ready <= 1'b0;
        if (pb_cc_lk_valid && pb_cc_lk_ctxid == hz_ctxid && !cc_pb_lk_ready) begin
          cc_pb_lk_ready <= 1'b1;
          hz_hold = 1'b0;
          hz_now = 1'b1;
        end
      end
      while (hz_due.size() != 0 && hz_due[0] <= 0) begin
        if (hz_due[0] == 0) hz_now = 1'b1;
        void'(hz_due.pop_front());
      end

      // Send one due fill notice
      // Now and then a snoop of the context line or an INVAL of the context comes in the
      // notice cycle. The entry is then dropped, and the notice carries a bundle with another
      // root, which no walk may start with.
      // A retry notice gives the fetch up: no bundle, no fault, nothing installed
      fired = 1'b0;
      cc_pb_fill_valid <= 1'b0;
      cc_pb_fill_retry <= 1'b0;
      mdl_inv_valid <= 1'b0;
      sn_pb_inv_valid <= 1'b0;
      for (int i = 0; i < NCTX; i++) begin
        if (!fired && fill_due[i] >= 0 && fill_due[i] <= cycle + 1 &&
            (fill_retry_once || $urandom_range(1, 100) <= fill_retry_rate)) begin
          fired = 1'b1;
          fill_due[i] = -1;
          fill_retry_once = 1'b0;
          fill_retries++;
          fill_retry_cycle = cycle + 1;
          fill_retry_ctxid = CTXID_W'(i);
          cc_pb_fill_valid <= 1'b1;
          cc_pb_fill_retry <= 1'b1;
          cc_pb_fill_ctxid <= CTXID_W'(i);
          cc_pb_fill_fault <= 1'b0;
          cc_pb_fill_ctx   <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        end else if (!fired && fill_due[i] >= 0 && fill_due[i] <= cycle + 1) begin
          bit kill;
          kill = !hz_now && (($urandom_range(1, 100) <= fill_kill_rate) ||
                             (hz_fill_snoop && CTXID_W'(i) == hz_ctxid));
          fired = 1'b1;
          fill_due[i] = -1;
          cc_pb_fill_valid <= 1'b1;
          cc_pb_fill_ctxid <= CTXID_W'(i);
          cc_pb_fill_fault <= ctx_kind[i] == K_FILL_FAULT;
          cc_pb_fill_ctx   <= gen_bundle(i, cc_gen[i]) ^ (kill ? CTXB_W'(1) << 38 : '0);
          cached[i] = (ctx_kind[i] == K_OK) && !kill;
          if (kill && (hz_fill_snoop || $urandom_range(0, 1))) begin
            if (hz_fill_snoop) begin
              hz_snoops++;
              hz_fill_snoop = 1'b0;
            end
            sn_pb_inv_valid <= 1'b1;
            sn_pb_inv_ctxid <= CTXID_W'(i);
            cc_gen[i]++;
          end else if (kill) begin
            mdl_inv_valid <= 1'b1;
            mdl_inv_ctxid <= CTXID_W'(i);
          end
          if (kill) fill_kills++;
        end
      end

      // Snoop a context line at random, at a set time or in a storm
      // A timed snoop goes before the others.
      if (hz_now) begin
        id = int'(hz_ctxid);
        hz_snoops++;
        sn_pb_inv_valid <= 1'b1;
        sn_pb_inv_ctxid <= CTXID_W'(id);
        cached[id] = 1'b0;
        cc_gen[id]++;
      end else if (!fired && storm) begin
        id = storm_next;
        storm_next = (storm_next == storm_hi) ? storm_lo : storm_next + 1;
        sn_pb_inv_valid <= 1'b1;
        sn_pb_inv_ctxid <= CTXID_W'(id);
        cached[id] = 1'b0;
        cc_gen[id]++;
      end else if (!fired && $urandom_range(1, 1000) <= snoop_rate) begin
        id = $urandom_range(0, NCTX - 1);
        sn_pb_inv_valid <= 1'b1;
        sn_pb_inv_ctxid <= CTXID_W'(id);
        cached[id] = 1'b0;
        cc_gen[id]++;
      end

      // Answer the lookup accepted last cycle
      cc_pb_lk_rsp_valid <= p1_valid;
      cc_pb_lk_rsp_entry <= p1_entry;
      cc_pb_lk_rsp_ctx   <= 'x;
      if (p1_valid) begin
        id = int'(p1_ctxid);
        if (id >= NCTX || ctx_kind[id] == K_LOOKUP_FAULT) begin
          cc_pb_lk_rsp_status <= LK_FAULT;
        end else if ($urandom_range(1, 100) <= lk_retry_rate) begin
          cc_pb_lk_rsp_status <= LK_RETRY;
        end else if (p1_cached) begin
          cc_pb_lk_rsp_status <= LK_HIT;
          cc_pb_lk_rsp_ctx <= gen_bundle(id, p1_gen);
        end else begin
          cc_pb_lk_rsp_status <= LK_MISS;
          if (fill_due[id] < 0) fill_due[id] = cycle + 2 + $urandom_range(0, 15);
          else if (fill_due[id] < cycle + 2) fill_due[id] = cycle + 2;
        end
      end

      // Drop cached contexts on a context or global INVAL
      if (dut_inv_valid && (dut_inv_scope == SC_ALL || dut_inv_scope == SC_CTX)) begin
        for (int i = 0; i < NCTX; i++) begin
          if (dut_inv_scope == SC_ALL || dut_inv_ctxid == CTXID_W'(i)) cached[i] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Walk-engine model
  // ---------------------------------------------------------------------

  int close_min = 2;
  int close_max = 30;
  int redo_rate = 0;
  bit redo_once = 1'b0;
  bit write_only_once = 1'b0;
  bit refuse_join = 1'b0;
  bit hold_walks = 1'b0;
  bit busy[WALK_N];
  bit wopen[WALK_N];
  bit wdone[WALK_N];
  int close_cnt[WALK_N];
  int res_cnt[WALK_N];
  logic [CTXID_W-1:0] wk_ctxid[WALK_N];
  logic [51:0] wk_vpn[WALK_N];
  logic [WALK_N-1:0] closing_now;
  int starts = 0;
  int joins = 0;
  int redos = 0;
  int results = 0;
  int start_page_count[logic [CTXID_W+51:0]];
  int last_res_cycle = 0;
  int dut_gen[NCTX];

  always_comb begin
    for (int w = 0; w < WALK_N; w++) begin
      closing_now[w] = wopen[w] && (close_cnt[w] == 0 || (refuse_join && pb_we_join_valid
                                                          && pb_we_join_walk == WALK_W'(w)));
    end
    we_pb_join_ok = pb_we_join_valid && wopen[pb_we_join_walk] && !closing_now[pb_we_join_walk];
  end

  always @(posedge clk) begin
    // Count the snoops that the unit has seen, up to the cycle that ends now
    if (sn_pb_inv_valid && int'(sn_pb_inv_ctxid) < NCTX) dut_gen[int'(sn_pb_inv_ctxid)]++;
    if (!rst_n) begin
      we_pb_free <= '1;
      we_pb_open <= '0;
      we_pb_res_valid <= 1'b0;
      we_pb_res_write_only <= 1'b0;
      for (int w = 0; w < WALK_N; w++) begin
        busy[w] = 1'b0;
        wopen[w] = 1'b0;
        wdone[w] = 1'b0;
        close_cnt[w] = 0;
        res_cnt[w] = 0;
      end
    end else begin
      bit res_sent;
      logic [WALK_N-1:0] free_next;
      logic [WALK_N-1:0] open_next;
      if (we_pb_join_ok) joins++;

      // Retire walks and report one result a cycle
      res_sent = 1'b0;
      we_pb_res_valid <= 1'b0;
      we_pb_res_write_only <= 1'b0;
      for (int w = 0; w < WALK_N; w++) begin
        if (busy[w] && wdone[w]) begin
          if (res_cnt[w] > 0) begin
            res_cnt[w]--;
          end else if (!res_sent) begin
            walk_res_t r;
            res_sent = 1'b1;
            r = page_result(wk_ctxid[w], wk_vpn[w]);
            we_pb_res_valid <= 1'b1;
            we_pb_res_walk  <= WALK_W'(w);
            we_pb_res_kind  <= 1'b0;
            if (redo_once || ($urandom_range(1, 100) <= redo_rate)) begin
              we_pb_res_kind <= 1'b1;
              redo_once = 1'b0;
              redos++;
            end
            if (write_only_once && r.fault != F_NONE) begin
              we_pb_res_write_only <= 1'b1;
              write_only_once = 1'b0;
            end
            we_pb_res_fault <= r.fault;
            we_pb_res_recov <= r.recov && (r.fault != F_NONE);
            we_pb_res_ppn   <= r.ppn;
            we_pb_res_size  <= r.size;
            we_pb_res_span  <= r.span;
            we_pb_res_perm  <= r.perm;
            we_pb_res_perm2 <= r.perm2;
            begin
              detail_t d;
              d = walk_detail(wk_ctxid[w], wk_vpn[w]);
              we_pb_res_gpa   <= d.gpa;
              we_pb_res_level <= d.level;
              we_pb_res_s2    <= d.s2;
              we_pb_res_addr  <= d.addr;
            end
            results++;
            last_res_cycle = cycle + 1;
            busy[w] = 1'b0;
            wdone[w] = 1'b0;
          end
        end
      end

      // Close walks at their leaf check
      for (int w = 0; w < WALK_N; w++) begin
        if (closing_now[w]) begin
          wopen[w]   = 1'b0;
          wdone[w]   = 1'b1;
          res_cnt[w] = $urandom_range(0, 3);
        end else if (wopen[w] && !hold_walks) begin
          close_cnt[w]--;
        end
      end

      // Start walks
      if (pb_we_start_valid) begin
        int w;
        logic [CTXID_W+51:0] key;
        w = int'(pb_we_start_walk);
        check(!busy[w], "start in a busy walk context");
        busy[w] = 1'b1;
        wopen[w] = 1'b1;
        wdone[w] = 1'b0;
        close_cnt[w] = $urandom_range(close_min, close_max);
        wk_ctxid[w] = pb_we_start_ctxid;
        wk_vpn[w] = pb_we_start_va[63:12];
        check(pb_we_start_va[11:0] == 12'd0, "start VA page aligned");
        check(pb_we_start_ctx == gen_bundle(int'(pb_we_start_ctxid) % NCTX,
                                            dut_gen[int'(pb_we_start_ctxid) % NCTX]),
              $sformatf("start context bundle of context %0d, read after its last snoop",
                        pb_we_start_ctxid));
        starts++;
        key = {pb_we_start_ctxid, pb_we_start_va[63:12]};
        if (start_page_count.exists(key)) start_page_count[key]++;
        else start_page_count[key] = 1;
      end

      // Show free and open walks from the next cycle; a walk frees the cycle after its result
      for (int w = 0; w < WALK_N; w++) begin
        free_next[w] = !busy[w];
        open_next[w] = wopen[w];
      end
      we_pb_free <= free_next;
      we_pb_open <= open_next;
    end
  end

  function automatic int page_starts(int ctxid, logic [63:0] va);
    logic [CTXID_W+51:0] key;
    key = {CTXID_W'(ctxid), va[63:12]};
    return start_page_count.exists(key) ? start_page_count[key] : 0;
  endfunction

  // ---------------------------------------------------------------------
  // INVAL driver
  // ---------------------------------------------------------------------

  task automatic inval(logic [2:0] scope, int ctxid, logic [15:0] asid, logic [13:0] vmid,
                       logic [63:0] va);
    @(posedge clk);
    cq_inv_valid <= 1'b1;
    cq_inv_scope <= scope;
    cq_inv_ctxid <= CTXID_W'(ctxid);
    cq_inv_asid <= asid;
    cq_inv_vmid <= vmid;
    cq_inv_va <= va;
    @(posedge clk);
    cq_inv_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_caps(int n);
    for (int c = 0; c < NCLI; c++) cap[c] = n;
  endtask

  // Wait until every request is answered
  task automatic drain(string name, int limit = 20000);
    int t;
    t = 0;
    while ((send_q.size() != 0 || total_outstanding() != 0) && t < limit) begin
      @(posedge clk);
      t++;
    end
    check(total_outstanding() == 0 && send_q.size() == 0, $sformatf(
          "%s: all requests answered (%0d left)", name, total_outstanding()));
    wait_cycles(4);
    check(!pb_rg_busy, $sformatf("%s: busy clear when idle", name));
  endtask

  function automatic rsp_t ok_rsp(logic [43:0] ppn, logic [2:0] size, logic [7:0] perm);
    rsp_t x;
    x.fault = F_NONE;
    x.ppn   = ppn;
    x.size  = size;
    x.span  = size;
    x.perm  = perm;
    return x;
  endfunction

  function automatic rsp_t fault_rsp(logic [3:0] f);
    rsp_t x;
    x = '0;
    x.fault = f;
    return x;
  endfunction

  function automatic walk_res_t leaf(logic [43:0] ppn, logic [2:0] size, logic [7:0] perm);
    walk_res_t r;
    r.fault = F_NONE;
    r.ppn   = ppn;
    r.size  = size;
    r.span  = size;
    r.perm  = perm;
    r.perm2 = 8'hFF;
    r.recov = 1'b0;
    return r;
  endfunction

  function automatic walk_res_t walk_fault(logic [3:0] f);
    walk_res_t r;
    r = '0;
    r.fault = f;
    r.perm2 = 8'hFF;
    return r;
  endfunction

  function automatic walk_res_t recov_fault(logic [3:0] f);
    walk_res_t r;
    r = walk_fault(f);
    r.recov = 1'b1;
    return r;
  endfunction

  task automatic set_page(int ctxid, logic [63:0] va, walk_res_t r);
    page_over[{CTXID_W'(ctxid), va[63:12]}] = r;
  endtask

  // Fixed context table
  task automatic setup_contexts();
    for (int i = 0; i < NCTX; i++) begin
      ctx_kind[i] = K_OK;
      ctx_stall[i] = 1'b0;
      ctx_umode[i] = i[0];
      ctx_asid[i] = 16'(16'h100 + i);
      ctx_vmid[i] = 14'(14'h20 + i);
      ctx_s2[i] = 2'd0;
    end
    ctx_s1[0] = 3'd1;
    ctx_s1[1] = 3'd1;
    ctx_s1[2] = 3'd2;
    ctx_s1[3] = 3'd2;
    ctx_s1[4] = 3'd3;
    ctx_s1[5] = 3'd3;
    ctx_s1[6] = 3'd0;
    ctx_s1[7] = 3'd2;
    ctx_s2[7] = 2'd2;
    ctx_s1[8] = 3'd4;
    ctx_s1[9] = 3'd1;
    ctx_kind[9] = K_LOOKUP_FAULT;
    ctx_s1[10] = 3'd1;
    ctx_kind[10] = K_FILL_FAULT;
    ctx_s1[11] = 3'd0;
    ctx_s2[11] = 2'd1;
  endtask

  // Use up a client's credits so that it holds none
  task automatic starve(int c);
    int rounds;
    cap[c] = 0;
    wait_cycles(4);
    rounds = 0;
    while (held[c] != 0 && rounds < 4) begin
      for (int i = held[c]; i > 0; i--) send(c, 6, 64'(i) << 12, ACC_R);
      drain("starve");
      rounds++;
    end
    check(held[c] == 0, $sformatf("client %0d starved of credits", c));
  endtask

  // Budget: a walk starts the cycle after the fill notice of its context
  bit fill_check = 1'b0;
  int fill_cycle = -1;
  int fill_start_lat = -1;

  always @(posedge clk) begin
    if (fill_check && pb_we_start_valid && fill_cycle >= 0 && fill_start_lat < 0) begin
      fill_start_lat = cycle - fill_cycle;
    end
    if (fill_check && cc_pb_fill_valid && !cc_pb_fill_fault) fill_cycle = cycle;
  end

  // Budgets: lookup the cycle after allocation, response two cycles after the result
  bit lat_check = 1'b0;
  int lat_lookups = 0;
  int lat_rsps = 0;
  logic in_pb_valid_d;
  logic [1:0] res_done_d;

  always @(posedge clk) begin
    in_pb_valid_d <= in_pb_valid;
    res_done_d <= {res_done_d[0], we_pb_res_valid && !we_pb_res_kind};
    if (lat_check && in_pb_valid_d) begin
      check(pb_cc_lk_valid, "lookup valid the cycle after in_pb_valid");
      lat_lookups++;
    end
    if (lat_check && res_done_d[1]) begin
      check(cl_rsp_valid != '0, "response valid two cycles after the result");
      lat_rsps++;
    end
  end

  // Starve output, lookups and starts after a retry notice, and results, by cycle
  int starve_rise = -1;
  int starve_fall = -1;
  int starve_cycles = 0;
  int retry_lookups = 0;
  int retry_starts_early = 0;
  int redo_res_cycle = -1;
  int redo_res_walk = -1;

  always @(posedge clk) begin
    if (rst_n && pb_we_starve) starve_cycles++;
    if (rst_n && pb_we_starve && starve_rise < 0) starve_rise = cycle;
    if (rst_n && !pb_we_starve && starve_rise >= 0 && starve_fall < 0) starve_fall = cycle;
    if (pb_cc_lk_valid && cc_pb_lk_ready && fill_retry_cycle >= 0 &&
        pb_cc_lk_ctxid == fill_retry_ctxid) begin
      retry_lookups++;
    end
    if (pb_we_start_valid && fill_retry_cycle >= 0 && cycle <= fill_retry_cycle + 2 &&
        pb_we_start_ctxid == fill_retry_ctxid) begin
      retry_starts_early++;
    end
    if (we_pb_res_valid && we_pb_res_kind && redo_res_cycle < 0) begin
      redo_res_cycle = cycle;
      redo_res_walk  = int'(we_pb_res_walk);
    end
  end

  // First cycle of a lookup handshake and of a walk start of one context
  int lk_seen_cycle = -1;
  int start_seen_cycle = -1;
  int start_seen_walk = -1;
  logic [CTXID_W-1:0] seen_ctxid = '1;
  logic [51:0] seen_vpn = '0;

  always @(posedge clk) begin
    if (pb_cc_lk_valid && cc_pb_lk_ready && pb_cc_lk_ctxid == seen_ctxid && lk_seen_cycle < 0) begin
      lk_seen_cycle = cycle;
    end
    if (pb_we_start_valid && pb_we_start_ctxid == seen_ctxid && pb_we_start_va[63:12] == seen_vpn &&
        start_seen_cycle < 0) begin
      start_seen_cycle = cycle;
      start_seen_walk  = int'(pb_we_start_walk);
    end
  end

  // Count the lookups and the snoops dropped in the lookup stages and the context buffer
  int stage_drops = 0;
  int slot_drops = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.lk2_drop) stage_drops++;
    if (rst_n && u_dut.c_drop) slot_drops++;
  end

  // Snoop the line of context 2 at set cycles after its lookup is accepted, and check that the
  // request went back for a new lookup exactly when a snoop named it after acceptance
  task automatic snoop_hazard(string name, int offsets[$], bit hold, bit fill_snoop,
                              int blocker_walks, int exp_lookups);
    int n;
    int t0;
    logic [63:0] va;
    va = 64'h0000_0000_6100_0000 + 64'(hazards) * 64'h1000;
    hazards++;
    $display("pending: snoop of the own context line, %s", name);

    // Fill the cache with context 2, or drop it for a fill notice
    if (fill_snoop) begin
      inval(SC_CTX, 2, '0, '0, '0);
      wait_cycles(4);
    end else begin
      send(0, 2, va + 64'h0800_0000, ACC_R);
      drain({name, " warm"});
    end

    // Keep every walk context busy, so that a blocker waits at the head of the buffer
    if (blocker_walks != 0) begin
      hold_walks = 1'b1;
      n = starts;
      for (int i = 0; i < WALK_N; i++) send(i % NCLI, 3, va + 64'h1000_0000 + 64'(i) * 64'h1000, ACC_R);
      t0 = cycle;
      while (starts < n + WALK_N && cycle < t0 + 400) wait_cycles(1);
      check(starts == n + WALK_N, {name, ": every walk context taken"});
      send(1, 3, va + 64'h2000_0000, ACC_R);
      wait_cycles(8);
    end

    hz_ctxid = 2;
    hz_lookups = 0;
    hz_snoops = 0;
    hz_offsets = offsets;
    hz_hold = hold;
    hz_fill_snoop = fill_snoop;
    n = slot_drops + stage_drops;
    send(2, 2, va, ACC_R);
    if (blocker_walks != 0) begin
      wait_cycles(20);
      hold_walks = 1'b0;
    end
    drain(name);
    check(hz_snoops == ((offsets.size() != 0) ? offsets.size() : 1), $sformatf(
          "%s: %0d snoops sent", name, hz_snoops));
    // A lookup sent back may meet the fill notice of its own dropped MISS and go round again
    check(exp_lookups == 1 ? hz_lookups == 1 : hz_lookups >= exp_lookups, $sformatf(
          "%s: %0d lookups, expected %s%0d", name, hz_lookups, exp_lookups == 1 ? "" : "at least ",
          exp_lookups));
    hz_ctxid = '1;
    hz_hold = 1'b0;
    hz_fill_snoop = 1'b0;
    hz_offsets.delete();
    hz_due.delete();
  endtask

  // Random requests, INVALs, retries, redos and backpressure
  task automatic random_traffic(int ncycles);
    int n;
    close_min = 2;
    close_max = 40;
    redo_rate = 5;
    lk_retry_rate = 5;
    lk_ready_rate = 80;
    fill_kill_rate = 20;
    fill_retry_rate = 10;
    snoop_rate = 5;
    for (int c = 0; c < NCLI; c++) cap[c] = $urandom_range(0, 15);
    n = 0;
    for (int k = 0; k < ncycles; k++) begin
      int id;
      int pg;
      logic [63:0] va;
      @(posedge clk);
      if (send_q.size() < 4 && $urandom_range(1, 100) <= 70) begin
        id = $urandom_range(0, NCTX);
        pg = $urandom_range(0, 15);
        va = {$urandom, $urandom};
        va = (id == 6) ? ((va[0] ? 64'h0 : va & 64'hFF00_0000_0000_0000) | 64'(pg) << 12)
            : (64'h0000_0000_0040_0000 + 64'(pg) * 64'h1000 + 64'(va[11:0]));
        send($urandom_range(0, NCLI - 1), id, va, 2'($urandom_range(0, 2)));
        n++;
      end
      if ($urandom_range(1, 1000) <= 8) begin
        logic [2:0] sc;
        sc = 3'($urandom_range(0, 5));
        cq_inv_valid <= 1'b1;
        cq_inv_scope <= sc;
        cq_inv_ctxid <= CTXID_W'($urandom_range(0, NCTX - 1));
        cq_inv_asid <= 16'(16'h100 + $urandom_range(0, NCTX - 1));
        cq_inv_vmid <= 14'($urandom_range(0, 1) ? 0 : $urandom_range(0, 63));
        cq_inv_va <= 64'h0000_0000_0040_0000 + 64'($urandom_range(0, 15)) * 64'h1000;
      end else begin
        cq_inv_valid <= 1'b0;
      end
      if (k % 500 == 499) begin
        for (int c = 0; c < NCLI; c++) cap[c] = $urandom_range(0, 15);
        $display("pending: random cycle %0d, %0d requests, %0d responses", k + 1, requests,
                 responses);
      end
    end
  endtask

  // Reset in mid-traffic; credits return and a request follows at once
  int dropped = 0;
  int full_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && pb_in_full) full_cycles++;
  end

  task automatic reset_mid();
    random_traffic(400);
    @(posedge clk);
    cq_inv_valid <= 1'b0;
    rst_n <= 1'b0;
    wait_cycles(3);
    dropped += total_outstanding();
    for (int c = 0; c < NCLI; c++) begin
      outstanding[c].delete();
      tag_next[c] = 0;
    end
    send_q.delete();
    send_client_q.delete();
    send(0, 0, 64'h0000_0000_0040_0000, ACC_R);
    send(1, 6, 64'h0000_0000_0040_0000, ACC_R);
    @(negedge clk);
    rst_n = 1'b1;
    cl_rsp_credit = '1;
    for (int c = 0; c < NCLI; c++) held[c] = 1;
    drain("after reset");
  endtask

  localparam logic [7:0] PERM_RWXUAD = 8'hDF;
  localparam logic [7:0] PERM_RWXAD = 8'hCF;

  // ---------------------------------------------------------------------
  // Stall tests
  // ---------------------------------------------------------------------

  localparam logic [63:0] STALL_VA = 64'h0000_0000_9000_0000;

  function automatic logic [63:0] stall_va(int i);
    return STALL_VA + 64'(i) * 64'h1000;
  endfunction

  // Tag of a stalled request, checked to exist
  function automatic logic [STAG_W-1:0] tag_of(int c, int ctxid, logic [63:0] va);
    int t;
    t = stag_of(c, ctxid, va);
    check(t >= 0, $sformatf("client %0d ctx %0d va %h stalled", c, ctxid, va));
    return STAG_W'(t);
  endfunction

  task automatic stall_setup();
    for (int i = 0; i < NCTX; i++) ctx_stall[i] = 1'b0;
    ctx_stall[2] = 1'b1;
    ctx_stall[3] = 1'b1;
    close_min = 4;
    close_max = 10;
    room_rate = 100;
    @(posedge clk);
    rg_prq_en <= 1'b1;
    rg_pb_prq_limit <= 7'd64;
    stall_sure = 1'b1;
    wait_cycles(2);
  endtask

  task automatic stall_directed();
    int n;
    int ovf0;
    int answered0;
    logic [STAG_W-1:0] t;
    logic [STAG_W-1:0] t2;

    stall_setup();

    // Stall walk faults and own-check faults; answer the others
    $display("pending: stall and RESUME RETRY");
    set_page(2, stall_va(0), recov_fault(F_PAGE));
    set_page(2, stall_va(1), leaf(44'h501, SZ_4K, 8'hC3));
    set_page(2, stall_va(2), walk_fault(F_PAGE));
    set_page(2, stall_va(3), walk_fault(F_ACCESS));
    send(1, 2, stall_va(0), ACC_R);
    send(2, 2, stall_va(1), ACC_W_);
    send(3, 2, stall_va(2), ACC_R);
    send(4, 2, stall_va(3), ACC_R);
    wait_stalled(2, "stall");
    wait_cycles(100);
    check(outstanding[1].size() == 1 && outstanding[2].size() == 1, "stalled requests wait");
    check(outstanding[3].size() == 0 && outstanding[4].size() == 0,
          "unrecoverable faults answered");
    check(pb_rg_busy, "busy while stalled");
    check(ovf_count == 0, "no overflow");
    set_page(2, stall_va(0), leaf(44'h600, SZ_4K, PERM_RWXAD));
    set_page(2, stall_va(1), leaf(44'h601, SZ_4K, PERM_RWXAD));
    n = starts;
    release_cmd(REL_RETRY, tag_of(1, 2, stall_va(0)), 0);
    release_cmd(REL_RETRY, tag_of(2, 2, stall_va(1)), 0);
    drain("retry");
    check(starts == n + 2, "retried requests walk again");

    // ABORT sends the stored fault, whatever INVALs come around it
    $display("pending: RESUME ABORT around INVALs");
    set_page(3, stall_va(4), recov_fault(F_GUEST));
    send(5, 3, stall_va(4), ACC_R);
    wait_stalled(1, "abort");
    inval(SC_CTX, 3, '0, '0, '0);
    inval(SC_ALL, 0, '0, '0, '0);
    wait_cycles(20);
    check(stalled_now == 1 && outstanding[5].size() == 1, "INVAL leaves a stalled entry alone");
    set_page(3, stall_va(4), leaf(44'h700, SZ_4K, PERM_RWXUAD));
    n = starts;
    release_cmd(REL_ABORT, tag_of(5, 3, stall_va(4)), 0);
    inval(SC_ALL, 0, '0, '0, '0);
    drain("abort");
    check(starts == n, "an aborted request does not walk again");

    // STALL_TERM answers every stalled entry of its context
    $display("pending: STALL_TERM");
    for (int i = 5; i < 9; i++) set_page((i < 8) ? 3 : 2, stall_va(i), recov_fault(F_PAGE));
    send(6, 3, stall_va(5), ACC_R);
    send(7, 3, stall_va(6), ACC_W_);
    send(8, 3, stall_va(7), ACC_X);
    send(9, 2, stall_va(8), ACC_R);
    wait_stalled(4, "term");
    release_cmd(REL_TERM, '0, 3);
    wait_cycles(60);
    check(outstanding[6].size() == 0 && outstanding[7].size() == 0 &&
          outstanding[8].size() == 0, "context's stalled entries answered");
    check(outstanding[9].size() == 1 && stalled_now == 1, "other context still stalled");
    set_page(2, stall_va(8), leaf(44'h608, SZ_4K, PERM_RWXAD));
    release_cmd(REL_RETRY, tag_of(9, 2, stall_va(8)), 0);
    drain("term");

    // Stale tags are ignored, and a retry that faults again stalls with a new generation
    $display("pending: stale tags and generations");
    set_page(2, stall_va(9), recov_fault(F_PAGE));
    send(10, 2, stall_va(9), ACC_R);
    wait_stalled(1, "stale");
    t = tag_of(10, 2, stall_va(9));
    release_cmd(REL_RETRY, t ^ (STAG_W'(1) << PEND_W), 0);
    release_cmd(REL_ABORT, t ^ STAG_W'(1), 0);
    release_cmd(REL_TERM, t, 5);
    release_cmd(2'd3, t, 2);
    release_err(t + (STAG_W'(1) << PEND_W));
    wait_cycles(50);
    check(stalled_now == 1 && outstanding[10].size() == 1, "stale tags ignored");
    n = stalls;
    release_cmd(REL_RETRY, t, 0);
    wait_cycles(100);
    check(stalls == n + 1 && stalled_now == 1, "retry that faults again stalls again");
    t2 = tag_of(10, 2, stall_va(9));
    check(t2[PEND_W-1:0] == t[PEND_W-1:0] && t2 != t, "same entry, new generation");
    release_cmd(REL_ABORT, t, 0);
    release_err(t);
    wait_cycles(30);
    check(stalled_now == 1, "old generation ignored");
    release_cmd(REL_ABORT, t2, 0);
    drain("stale");

    // A page request's write error walks the entry again with stalling suppressed
    $display("pending: record error");
    set_page(2, stall_va(10), recov_fault(F_PAGE));
    send(11, 2, stall_va(10), ACC_R);
    wait_stalled(1, "record error");
    n = stalls;
    ovf0 = ovf_count;
    release_err(tag_of(11, 2, stall_va(10)));
    drain("record error");
    check(stalls == n && ovf_count == ovf0, "suppressed entry answered, not stalled");

    // Disabling the ring walks every stalled entry again with stalling suppressed
    $display("pending: ring disable");
    for (int i = 11; i < 14; i++) set_page(2 + i % 2, stall_va(i), recov_fault(F_PAGE));
    send(12, 2 + 11 % 2, stall_va(11), ACC_R);
    send(13, 2, stall_va(12), ACC_R);
    send(14, 3, stall_va(13), ACC_W_);
    wait_stalled(3, "disable");
    n = rel_suppressed;
    ovf0 = ovf_count;
    @(posedge clk);
    rg_prq_en <= 1'b0;
    drain("disable");
    check(rel_suppressed == n + 3 && ovf_count == ovf0, "disable releases without overflow");
    @(posedge clk);
    rg_prq_en <= 1'b1;

    // The limit refuses stalls, answered with the overflow flag
    $display("pending: stall limit");
    stall_sure = 1'b0;
    ovf0 = ovf_count;
    answered0 = stall_answered;
    @(posedge clk);
    rg_pb_prq_limit <= 7'd2;
    for (int i = 14; i < 19; i++) begin
      set_page(2, stall_va(i), recov_fault(F_PAGE));
      send(i - 14, 2, stall_va(i), ACC_R);
    end
    wait_stalled(2, "limit");
    wait_cycles(100);
    check(total_outstanding() == 2, "requests over the limit answered");
    check(ovf_count == ovf0 + 3 && stall_answered == answered0 + 3, $sformatf(
          "three overflows at the limit (%0d, %0d)", ovf_count - ovf0, stall_answered - answered0));
    release_cmd(REL_TERM, '0, 2);
    drain("limit");
    @(posedge clk);
    rg_pb_prq_limit <= 7'd64;

    // No room refuses stalls
    $display("pending: no room");
    room_rate = 0;
    ovf0 = ovf_count;
    for (int i = 19; i < 22; i++) begin
      set_page(3, stall_va(i), recov_fault(F_PAGE));
      send(i - 19, 3, stall_va(i), ACC_R);
    end
    drain("room");
    check(ovf_count == ovf0 + 3 && stalled_now == 0, "three overflows without room");
    room_rate = 100;
    stall_sure = 1'b1;

    // A client without response credits stalls all the same
    $display("pending: stalls of a client without credits");
    starve(12);
    for (int i = 22; i < 26; i++) begin
      set_page(2, stall_va(i), recov_fault(F_PAGE));
      send(12, 2, stall_va(i), ACC_R);
    end
    send(12, 6, 64'h0000_0000_7300_0000, ACC_R);
    wait_stalled(4, "no credits");
    check(outstanding[12].size() == 5, "no response without credits");
    release_cmd(REL_TERM, '0, 2);
    cap[12] = 15;
    drain("no credits");
    stall_sure = 1'b0;
  endtask

  // Random stalls and releases among other traffic
  task automatic stall_random(int ncycles);
    close_min = 2;
    close_max = 30;
    redo_rate = 3;
    lk_retry_rate = 3;
    fill_kill_rate = 0;
    snoop_rate = 0;
    room_rate = 80;
    for (int i = 0; i < NCTX; i++) ctx_stall[i] = (i < 6) && $urandom_range(0, 2) != 0;
    for (int c = 0; c < NCLI; c++) cap[c] = $urandom_range(0, 15);
    stall_sure = 1'b0;
    @(posedge clk);
    rg_prq_en <= 1'b1;
    rg_pb_prq_limit <= 7'($urandom_range(1, 64));
    for (int k = 0; k < ncycles; k++) begin
      int id;
      int pick;
      @(posedge clk);
      cq_pb_rel_valid <= 1'b0;
      fq_pb_prq_err_valid <= 1'b0;
      cq_inv_valid <= 1'b0;
      rg_prq_en <= 1'b1;
      if (send_q.size() < 4 && $urandom_range(1, 100) <= 60) begin
        id = $urandom_range(0, 7);
        send($urandom_range(0, NCLI - 1), id, 64'h0000_0000_0040_0000 +
             64'($urandom_range(0, 23)) * 64'h1000, 2'($urandom_range(0, 2)));
      end
      pick = $urandom_range(1, 1000);
      if (pick <= 40) begin
        // Release a stalled request by its tag
        for (int c = 0; c < NCLI; c++) begin
          foreach (outstanding[c][i]) begin
            if (outstanding[c][i].stalled && $urandom_range(0, 3) == 0) begin
              cq_pb_rel_valid <= 1'b1;
              cq_pb_rel_kind <= ($urandom_range(0, 2) != 0) ? REL_RETRY : REL_ABORT;
              cq_pb_rel_stag <= outstanding[c][i].stag;
              if ($urandom_range(0, 1) &&
                  !page_live(outstanding[c][i].ctxid, outstanding[c][i].va)) begin
                set_page(int'(outstanding[c][i].ctxid), outstanding[c][i].va,
                         leaf(44'($urandom), SZ_4K, ctx_umode[int'(outstanding[c][i].ctxid)] ?
                              PERM_RWXUAD : PERM_RWXAD));
              end
            end
          end
        end
      end else if (pick <= 45) begin
        cq_pb_rel_valid <= 1'b1;
        cq_pb_rel_kind <= REL_TERM;
        cq_pb_rel_ctxid <= CTXID_W'($urandom_range(0, 7));
      end else if (pick <= 55) begin
        // A stale or random tag
        cq_pb_rel_valid <= 1'b1;
        cq_pb_rel_kind <= 2'($urandom_range(0, 3));
        cq_pb_rel_stag <= STAG_W'($urandom);
        cq_pb_rel_ctxid <= CTXID_W'($urandom_range(0, 7));
      end
      if ($urandom_range(1, 1000) <= 10) begin
        for (int c = 0; c < NCLI; c++) begin
          foreach (outstanding[c][i]) begin
            if (outstanding[c][i].stalled) begin
              fq_pb_prq_err_valid <= 1'b1;
              fq_pb_prq_err_stag <= outstanding[c][i].stag;
            end
          end
        end
      end
      if ($urandom_range(1, 1000) <= 3) rg_prq_en <= 1'b0;
      if ($urandom_range(1, 1000) <= 5) begin
        cq_inv_valid <= 1'b1;
        cq_inv_scope <= 3'($urandom_range(0, 4));
        cq_inv_ctxid <= CTXID_W'($urandom_range(0, 7));
        cq_inv_asid <= 16'(16'h100 + $urandom_range(0, 7));
        cq_inv_vmid <= 14'($urandom_range(0, 1) ? 0 : $urandom_range(0, 63));
        cq_inv_va <= 64'h0000_0000_0040_0000 + 64'($urandom_range(0, 23)) * 64'h1000;
      end
      if ($urandom_range(1, 1000) <= 2) rg_pb_prq_limit <= 7'($urandom_range(1, 64));
      if (k % 500 == 499) begin
        for (int c = 0; c < NCLI; c++) cap[c] = $urandom_range(0, 15);
        $display("pending: stall cycle %0d, %0d stalls, %0d stalled, %0d overflows", k + 1,
                 stalls, stalled_now, ovf_count);
      end
    end
    @(posedge clk);
    cq_pb_rel_valid <= 1'b0;
    fq_pb_prq_err_valid <= 1'b0;
    cq_inv_valid <= 1'b0;
    // Disable the ring to release every stalled entry, and drain
    rg_prq_en <= 1'b0;
    set_caps(15);
    drain("stall random", 40000);
    for (int i = 0; i < NCTX; i++) ctx_stall[i] = 1'b0;
  endtask

  // Reset while entries are stalled; generations start again from zero
  task automatic stall_reset();
    $display("pending: reset in mid-stall");
    stall_setup();
    set_page(2, stall_va(30), recov_fault(F_PAGE));
    set_page(3, stall_va(31), recov_fault(F_PAGE));
    send(1, 2, stall_va(30), ACC_R);
    send(2, 3, stall_va(31), ACC_R);
    wait_stalled(2, "before reset");
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(3);
    dropped += total_outstanding();
    for (int c = 0; c < NCLI; c++) begin
      outstanding[c].delete();
      tag_next[c] = 0;
    end
    @(negedge clk);
    rst_n = 1'b1;
    cl_rsp_credit = '1;
    for (int c = 0; c < NCLI; c++) held[c] = 1;
    wait_cycles(2);
    check(!pb_rg_busy && stalled_now == 0, "nothing stalled after reset");
    send(1, 2, stall_va(30), ACC_R);
    wait_stalled(1, "after reset");
    check(tag_of(1, 2, stall_va(30))[STAG_W-1:PEND_W] == 8'd1, "generation restarts at reset");
    release_cmd(REL_TERM, '0, 2);
    drain("after reset stall");
    stall_sure = 1'b0;
    @(posedge clk);
    rg_prq_en <= 1'b0;
  endtask


  initial begin
    int   seed;
    int   n;
    int   t0;
    rsp_t e;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("pending: seed %0d", seed);
    setup_contexts();
    rg_pb_en = 1'b1;
    rg_pb_ctx_base = CTX_BASE;
    rg_pb_ctx_num = 17'(NCTX);
    cq_inv_valid = 1'b0;
    cq_inv_scope = '0;
    cq_inv_ctxid = '0;
    cq_inv_asid = '0;
    cq_inv_vmid = '0;
    cq_inv_va = '0;
    in_pb_valid = 1'b0;
    rg_prq_en = 1'b0;
    rg_pb_prq_limit = 7'd32;
    cq_pb_rel_valid = 1'b0;
    cq_pb_rel_kind = REL_RETRY;
    cq_pb_rel_stag = '0;
    cq_pb_rel_ctxid = '0;
    fq_pb_prq_err_valid = 1'b0;
    fq_pb_prq_err_stag = '0;
    for (int c = 0; c < NCLI; c++) tag_next[c] = 0;
    set_caps(15);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(4);

    // Budget: an empty queue looks up the cycle after allocation
    $display("pending: lookup and response latency");
    wait_cycles(20);
    lat_check = 1'b1;
    for (int i = 0; i < 4; i++) begin
      send(i, i, 64'h0000_0000_1234_5000, ACC_R);
      drain("latency");
    end
    lat_check = 1'b0;
    check(lat_lookups == 4 && lat_rsps == 4, $sformatf(
          "latency measured (%0d, %0d)", lat_lookups, lat_rsps));

    // Fill notice to walk start, with every context dropped first
    $display("pending: fill notice to walk start");
    inval(SC_ALL, 0, '0, '0, '0);
    wait_cycles(4);
    fill_check = 1'b1;
    send(3, 2, 64'h0000_0000_5000_0000, ACC_R);
    drain("fill latency");
    fill_check = 1'b0;
    check(fill_start_lat == 1, $sformatf(
          "walk start %0d cycles after the fill notice, budget 1", fill_start_lat));

    // Miss, fill and context faults
    $display("pending: context miss, fill and faults");
    for (int i = 0; i < NCTX; i++) begin
      send(i % NCLI, i, 64'h0000_0000_4000_0000 + 64'(i) * 64'h1000, ACC_R);
      send((i + 1) % NCLI, i, 64'h0000_0000_4000_0000 + 64'(i) * 64'h1000, ACC_W_);
    end
    send(2, 40, 64'h1000, ACC_R);
    drain("contexts");

    // Join a walk started the previous cycle
    $display("pending: join of a walk started the cycle before");
    close_min = 40;
    close_max = 40;
    set_page(2, 64'h0000_0000_7000_0000, leaf(44'h77, SZ_4K, 8'hC3));
    n = joins;
    send(1, 2, 64'h0000_0000_7000_0000, ACC_R);
    send(2, 2, 64'h0000_0000_7000_0123, ACC_W_);
    drain("join previous cycle");
    check(page_starts(2, 64'h0000_0000_7000_0000) == 1, "one walk for two requests");
    check(joins == n + 1, "second request joined");

    // Join a walk started well before
    $display("pending: join of an older walk");
    set_page(2, 64'h0000_0000_7080_0000, leaf(44'h78, SZ_64K, 8'hC7));
    n = joins;
    send(3, 2, 64'h0000_0000_7080_0000, ACC_W_);
    wait_cycles(12);
    send(4, 2, 64'h0000_0000_7080_0000, ACC_R);
    drain("join older");
    check(page_starts(2, 64'h0000_0000_7080_0000) == 1,
          "one walk for an older and a newer request");
    check(joins == n + 1, "newer request joined");

    // Join refused at leaf close
    $display("pending: join refused at leaf close");
    close_min   = 20;
    close_max   = 20;
    refuse_join = 1'b1;
    set_page(2, 64'h0000_0000_7100_0000, leaf(44'h71, SZ_2M, 8'hCF));
    send(1, 2, 64'h0000_0000_7100_0000, ACC_R);
    wait_cycles(8);
    send(2, 2, 64'h0000_0000_7100_0000, ACC_X);
    drain("join refused");
    refuse_join = 1'b0;
    check(page_starts(2, 64'h0000_0000_7100_0000) == 2, "refused join starts its own walk");

    // REDO returns attached requests to the queue
    $display("pending: redo");
    close_min = 10;
    close_max = 10;
    set_page(3, 64'h0000_0000_7200_0000, leaf(44'h72, SZ_4K, PERM_RWXUAD));
    redo_once = 1'b1;
    send(4, 3, 64'h0000_0000_7200_0000, ACC_R);
    send(5, 3, 64'h0000_0000_7200_0000, ACC_W_);
    drain("redo");
    check(page_starts(3, 64'h0000_0000_7200_0000) == 2, "redo walks again");

    // A fault for the writes only sends the read and execute requests back
    $display("pending: fault for the writes only");
    begin
      walk_res_t r;
      r = leaf(44'h74, SZ_4K, PERM_RWXUAD);
      r.fault = F_GUEST;
      set_page(3, 64'h0000_0000_7400_0000, r);
    end
    write_only_once = 1'b1;
    send(4, 3, 64'h0000_0000_7400_0000, ACC_R);
    send(5, 3, 64'h0000_0000_7400_0000, ACC_W_);
    send(6, 3, 64'h0000_0000_7400_0000, ACC_X);
    drain("write only");
    check(page_starts(3, 64'h0000_0000_7400_0000) == 3, "read and execute walk again, each alone");

    // A request sent back by a fault for the writes only joins no open walk of its page
    $display("pending: walk alone, never joining");
    begin
      walk_res_t r;
      r = leaf(44'h7A, SZ_4K, PERM_RWXUAD);
      r.fault = F_GUEST;
      set_page(3, 64'h0000_0000_7A00_0000, r);
    end
    close_min = 30;
    close_max = 30;
    n = joins;
    write_only_once = 1'b1;
    send(4, 3, 64'h0000_0000_7A00_0000, ACC_W_);
    wait_cycles(8);
    send(5, 3, 64'h0000_0000_7A00_0000, ACC_R);
    wait_cycles(8);
    // The second write is refused at the first walk's leaf and opens a long walk of its own,
    // which is open when the read comes back
    close_min = 60;
    close_max = 60;
    refuse_join = 1'b1;
    send(6, 3, 64'h0000_0000_7A00_0000, ACC_W_);
    t0 = cycle;
    while (page_starts(3, 64'h0000_0000_7A00_0000) < 2 && cycle < t0 + 200) wait_cycles(1);
    refuse_join = 1'b0;
    drain("walk alone");
    check(page_starts(3, 64'h0000_0000_7A00_0000) == 3, "returned read starts its own walk");
    check(joins == n + 1, $sformatf("only the first read joined (%0d joins)", joins - n));

    // No request joins the walk of a request that walks alone
    $display("pending: walk alone, never joined");
    begin
      walk_res_t r;
      r = leaf(44'h7B, SZ_4K, PERM_RWXUAD);
      r.fault = F_GUEST;
      set_page(3, 64'h0000_0000_7B00_0000, r);
    end
    close_min = 10;
    close_max = 10;
    n = joins;
    write_only_once = 1'b1;
    send(4, 3, 64'h0000_0000_7B00_0000, ACC_W_);
    wait_cycles(4);
    send(5, 3, 64'h0000_0000_7B00_0000, ACC_R);
    wait_cycles(2);
    close_min = 60;
    close_max = 60;
    t0 = cycle;
    while (page_starts(3, 64'h0000_0000_7B00_0000) < 2 && cycle < t0 + 200) wait_cycles(1);
    check(page_starts(3, 64'h0000_0000_7B00_0000) == 2, "returned read starts its own walk");
    wait_cycles(4);
    send(6, 3, 64'h0000_0000_7B00_0010, ACC_R);
    send(7, 3, 64'h0000_0000_7B00_0020, ACC_X);
    drain("walk alone joined");
    check(page_starts(3, 64'h0000_0000_7B00_0000) == 3, "later requests open a walk of their own");
    check(joins == n + 2, $sformatf("later requests join each other only (%0d joins)", joins - n));

    // Every walk context held: starve rises after the head's limit of waiting, and the walk
    // context that a REDO frees goes to the head at once
    $display("pending: head starved of walk contexts");
    close_min = 5;
    close_max = 5;
    hold_walks = 1'b1;
    n = starts;
    for (int i = 0; i < WALK_N; i++) begin
      send(i % NCLI, 2, 64'h0000_0000_7C00_0000 + 64'(i) * 64'h1000, ACC_R);
    end
    t0 = cycle;
    while (starts < n + WALK_N && cycle < t0 + 400) wait_cycles(1);
    check(starts == n + WALK_N, "every walk context taken");
    wait_cycles(STARVE_CYCLES + 100);
    check(starve_rise < 0, "no starve while nobody waits");
    seen_ctxid = 2;
    seen_vpn = 64'h0000_0000_7D00_0000 >> 12;
    lk_seen_cycle = -1;
    start_seen_cycle = -1;
    send(3, 2, 64'h0000_0000_7D00_0000, ACC_R);
    t0 = cycle;
    while (starve_rise < 0 && cycle < t0 + STARVE_CYCLES + 400) wait_cycles(1);
    // The head waits from the cycle after the lookup answer
    check(lk_seen_cycle >= 0 && starve_rise == lk_seen_cycle + 3 + STARVE_CYCLES, $sformatf(
          "starve %0d cycles after the head began to wait, budget %0d",
          starve_rise - lk_seen_cycle - 3, STARVE_CYCLES));
    wait_cycles(100);
    check(starve_fall < 0 && starve_cycles == cycle - starve_rise, $sformatf(
          "starve held while every walk context stays held (%0d of %0d cycles)", starve_cycles,
          cycle - starve_rise));
    redo_res_cycle = -1;
    redo_once = 1'b1;
    close_cnt[5] = 0;
    t0 = cycle;
    while (start_seen_cycle < 0 && cycle < t0 + 400) wait_cycles(1);
    check(redo_res_walk == 5 && start_seen_walk == 5 && start_seen_cycle == redo_res_cycle,
          $sformatf("starved head starts in the freed walk context %0d cycles after the REDO",
                    start_seen_cycle - redo_res_cycle));
    wait_cycles(2);
    check(starve_fall == start_seen_cycle + 1, $sformatf(
          "starve falls %0d cycles after the start, budget 1", starve_fall - start_seen_cycle));
    hold_walks = 1'b0;
    drain("starved head");
    seen_ctxid = '1;
    check(starve_cycles == starve_fall - starve_rise, "starve low after the walks drained");

    // A retry notice sends every parked entry of its context back to look up again, and no
    // walk starts from it
    $display("pending: fill notice with retry");
    close_min = 10;
    close_max = 10;
    inval(SC_CTX, 3, '0, '0, '0);
    wait_cycles(4);
    fill_retry_once = 1'b1;
    retry_lookups = 0;
    for (int i = 0; i < 3; i++) begin
      send(i, 3, 64'h0000_0000_7E00_0000 + 64'(i) * 64'h1000, ACC_R);
    end
    drain("retry notice");
    check(fill_retries == 1 && fill_retry_ctxid == 3, "one retry notice sent");
    check(retry_lookups >= 3, $sformatf("%0d lookups after the retry notice", retry_lookups));
    check(retry_starts_early == 0, "no walk started from the retry notice");
    fill_retry_cycle = -1;

    // Snoops of other contexts' lines on every cycle never send back a request of a context
    // that nobody writes. It is looked up once and starts its walk within STORM_BOUND cycles.
    $display("pending: snoops of other contexts on every cycle");
    close_min = 4;
    close_max = 4;
    send(0, 2, 64'h0000_0000_6000_0000, ACC_R);
    drain("storm warm");
    storm = 1'b1;
    n = stage_drops + slot_drops;
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < 8; i++) begin
        send((i + 1) % NCLI, 4 + i % 4, 64'h0000_0000_6800_0000 + 64'(r * 8 + i) * 64'h1000,
             ACC_R);
      end
      wait_cycles(12);
      hz_ctxid = 2;
      hz_lookups = 0;
      seen_ctxid = 2;
      seen_vpn = (64'h0000_0000_6000_0000 >> 12) + 52'(r + 1);
      start_seen_cycle = -1;
      t0 = cycle;
      send(0, 2, 64'h0000_0000_6000_0000 + 64'(r + 1) * 64'h1000, ACC_R);
      while (start_seen_cycle < 0 && cycle < t0 + 400) wait_cycles(1);
      check(start_seen_cycle >= 0 && start_seen_cycle - t0 <= STORM_BOUND, $sformatf(
            "walk start %0d cycles after the request amid the storm, budget %0d",
            start_seen_cycle - t0, STORM_BOUND));
      $display("pending: storm round %0d, walk start %0d cycles after the request", r,
               start_seen_cycle - t0);
      check(hz_lookups == 1, $sformatf("%0d lookups of the unwritten context amid the storm",
                                       hz_lookups));
      hz_ctxid = '1;
      seen_ctxid = '1;
    end
    check(stage_drops + slot_drops > n, $sformatf(
          "storm dropped other lookups and slots (%0d)", stage_drops + slot_drops - n));
    $display("pending: storm dropped %0d lookups and %0d slots", stage_drops,
             slot_drops);
    storm = 1'b0;
    drain("storm");

    // A snoop of the own context line after the lookup was accepted sends it back, at every
    // stage. One in the cycle of acceptance is applied by the cache before its tag compare.
    snoop_hazard("in the cycle of acceptance", '{}, 1'b1, 1'b0, 0, 1);
    snoop_hazard("in the first lookup stage", '{1}, 1'b0, 1'b0, 0, 2);
    snoop_hazard("in the answer cycle", '{2}, 1'b0, 1'b0, 0, 2);
    snoop_hazard("at the head in its dispatch cycle", '{3}, 1'b0, 1'b0, 0, 2);
    snoop_hazard("in two consecutive cycles, lookup stages", '{1, 2}, 1'b0, 1'b0, 0, 2);
    snoop_hazard("in two consecutive cycles, answer and head", '{2, 3}, 1'b0, 1'b0, 0, 2);
    snoop_hazard("behind a waiting head", '{6}, 1'b0, 1'b0, 1, 2);
    snoop_hazard("behind a waiting head, twice", '{5, 6}, 1'b0, 1'b0, 1, 2);
    snoop_hazard("with the fill notice that passes the lookup", '{}, 1'b0, 1'b1, 0, 2);
    check(stage_drops >= 6 && slot_drops >= 4, $sformatf(
          "%0d answers and %0d slots dropped by snoops", stage_drops, slot_drops));

    // A fault that carries the final second-stage leaf goes to the requests that leaf allows
    $display("pending: fault with the final second-stage leaf");
    begin
      walk_res_t r;
      // Leaf allows the read and the write, with A and D clear
      r = leaf(44'h75, SZ_4K, PERM_RWXUAD);
      r.fault = F_ACCESS;
      r.perm2 = 8'h17;
      set_page(7, 64'h0000_0000_7500_0000, r);
      // First-stage leaf refuses the execute, second-stage leaf the write
      r = leaf(44'h76, SZ_4K, 8'hD7);
      r.fault = F_ACCESS;
      r.perm2 = 8'h13;
      set_page(7, 64'h0000_0000_7600_0000, r);
    end
    send_fixed(4, 7, 64'h0000_0000_7500_0000, ACC_R, fault_rsp(F_ACCESS));
    send_fixed(5, 7, 64'h0000_0000_7500_0000, ACC_W_, fault_rsp(F_ACCESS));
    send_fixed(6, 7, 64'h0000_0000_7500_0000, ACC_X, fault_rsp(F_GUEST));
    send_fixed(7, 7, 64'h0000_0000_7600_0000, ACC_R, fault_rsp(F_ACCESS));
    send_fixed(8, 7, 64'h0000_0000_7600_0000, ACC_W_, fault_rsp(F_GUEST));
    send_fixed(9, 7, 64'h0000_0000_7600_0000, ACC_X, fault_rsp(F_PAGE));
    drain("second-stage leaf fault");
    check(page_starts(7, 64'h0000_0000_7500_0000) == 1 &&
          page_starts(7, 64'h0000_0000_7600_0000) == 1, "one walk for each page");

    // Per-request checks on shared walks
    $display("pending: per-request checks");
    close_min = 6;
    close_max = 12;
    for (int p = 0; p < 256; p++) begin
      logic [63:0] va;
      walk_res_t r;
      va = 64'h0000_0000_6000_0000 + 64'(p) * 64'h1000;
      r = leaf(44'(p * 3), SZ_4K, 8'(p) | 8'h01);
      r.perm2 = (p % 5 == 0) ? 8'(p * 7) | 8'h01 : 8'hFF;
      set_page(p % 2, va, r);
      send(p % NCLI, p % 2, va, ACC_R);
      send((p + 3) % NCLI, p % 2, va, ACC_W_);
      send((p + 7) % NCLI, p % 2, va, ACC_X);
    end
    drain("checks");

    // No response without a credit
    $display("pending: zero credits held");
    starve(5);
    for (int i = 0; i < 12; i++) send(5, 2, 64'h0000_0000_7300_0000 + 64'(i) * 64'h1000, ACC_R);
    wait_cycles(300);
    check(outstanding[5].size() == 12, "no response to a client with no credits");
    cap[5] = 2;
    drain("credits");

    // INVAL turns back done entries in scope
    $display("pending: INVAL turn-back of done entries");
    close_min = 4;
    close_max = 8;
    starve(3);
    set_page(0, 64'h0000_0000_4020_1000, leaf(44'h111, SZ_2M, 8'hCB));
    set_page(0, 64'h0000_0000_4060_1000, leaf(44'h222, SZ_4K, 8'hCB));
    set_page(0, 64'h0000_0000_4080_1000, leaf(44'h333, SZ_2M, 8'hCB));
    set_page(0, 64'h0000_0000_8000_3000, walk_fault(F_PAGE));
    set_page(0, 64'h0000_0001_0000_3000, walk_fault(F_PAGE));
    set_page(2, 64'h0000_0000_4020_1000, leaf(44'h444, SZ_4K, 8'hCB));
    send_fixed(3, 0, 64'h0000_0000_4020_1000, ACC_R, ok_rsp(44'h911, SZ_2M, 8'hCB));
    send_fixed(3, 0, 64'h0000_0000_4060_1000, ACC_R, ok_rsp(44'h222, SZ_4K, 8'hCB));
    send_fixed(3, 0, 64'h0000_0000_4080_1000, ACC_R, ok_rsp(44'h333, SZ_2M, 8'hCB));
    send_fixed(3, 0, 64'h0000_0000_8000_3000, ACC_R, ok_rsp(44'h955, SZ_4K, 8'hCB));
    send_fixed(3, 0, 64'h0000_0001_0000_3000, ACC_R, fault_rsp(F_PAGE));
    send_fixed(3, 2, 64'h0000_0000_4020_1000, ACC_R, ok_rsp(44'h444, SZ_4K, 8'hCB));
    wait_cycles(150);
    check(outstanding[3].size() == 6, "held responses wait for credits");
    set_page(0, 64'h0000_0000_4020_1000, leaf(44'h911, SZ_2M, 8'hCB));
    set_page(0, 64'h0000_0000_4060_1000, leaf(44'h922, SZ_4K, 8'hCB));
    set_page(0, 64'h0000_0000_4080_1000, leaf(44'h933, SZ_2M, 8'hCB));
    set_page(0, 64'h0000_0000_8000_3000, leaf(44'h955, SZ_4K, 8'hCB));
    set_page(0, 64'h0000_0001_0000_3000, leaf(44'h966, SZ_4K, 8'hCB));
    set_page(2, 64'h0000_0000_4020_1000, leaf(44'h944, SZ_4K, 8'hCB));
    n = starts;
    // VA in the 2 MiB span, outside the 4 KiB and 64 KiB pages
    inval(SC_VA, 0, 16'h100, 14'h0, 64'h0000_0000_4031_5000);
    // VA outside a 4 KiB span
    inval(SC_VA, 0, 16'h100, 14'h0, 64'h0000_0000_4060_5000);
    // Right VA, other ASID
    inval(SC_VA, 0, 16'h1FF, 14'h0, 64'h0000_0000_4080_1000);
    // Queued fault matched at 1 GiB in Sv39
    inval(SC_VA, 0, 16'h100, 14'h0, 64'h0000_0000_8010_0000);
    // Queued fault, other 1 GiB
    inval(SC_VA, 0, 16'h100, 14'h0, 64'h0000_0001_4000_0000);
    wait_cycles(100);
    check(starts == n + 2, $sformatf("two entries walked again (%0d)", starts - n));
    cap[3] = 15;
    drain("inval turn-back");

    // Disabled block
    $display("pending: disabled fault");
    rg_pb_en <= 1'b0;
    wait_cycles(2);
    for (int i = 0; i < NCTX; i++) send(i, i, 64'h0000_0000_5000_0000, ACC_R);
    drain("disabled");
    rg_pb_en <= 1'b1;
    wait_cycles(2);

    // Both stages bare
    $display("pending: bare");
    send(0, 6, 64'h0000_0000_DEAD_B000, ACC_W_);
    send(1, 6, 64'h00FF_FFFF_FFFF_F000, ACC_X);
    send(2, 6, 64'h0100_0000_0000_0000, ACC_R);
    send(3, 6, 64'h8000_0000_0000_1000, ACC_R);
    drain("bare");

    // Stalls and their releases
    stall_directed();
    @(posedge clk);
    rg_prq_en <= 1'b0;
    for (int i = 0; i < NCTX; i++) ctx_stall[i] = 1'b0;

    // Random traffic with INVALs, retries, redos and backpressure
    $display("pending: random traffic");
    random_traffic(6000);
    cq_inv_valid <= 1'b0;
    set_caps(15);
    drain("random", 40000);
    $display("pending: %0d fill notices killed by a snoop or INVAL in their cycle", fill_kills);
    $display("pending: %0d retry notices", fill_retries);
    check(fill_retries > 1, "retry notices in random traffic");
    check(fill_kills > 0, "fill notices killed in their cycle");
    $display("pending: %0d requests, %0d responses, %0d starts, %0d joins, %0d redos", requests,
             responses, starts, joins, redos);
    check(requests == responses, "one response per request");
    check(records > 0, $sformatf("%0d fault records checked", records));
    $display("pending: %0d fault records checked", records);

    $display("pending: random stalls");
    stall_random(5000);
    $display("pending: %0d stalls, %0d retries, %0d answers, %0d suppressed, %0d overflows",
             stalls, rel_retries, rel_answers, rel_suppressed, ovf_count);
    check(stalls > 0 && rel_retries > 0 && rel_answers > 0 && rel_suppressed > 0,
          "random stalls released every way");

    $display("pending: reset in mid-traffic");
    reset_mid();
    set_caps(15);
    drain("reset", 40000);
    stall_reset();
    check(requests == responses + dropped, "one response per request after reset");
    $display("pending: %0d dropped by reset, %0d cycles full", dropped, full_cycles);

    // Count the failed assertions of the bound checkers
    failed += alb_chk_pkg::failures();
    $display("pending: %0d checks passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pending: failures");
    $finish;
  end

  // Stop a hung run
  initial begin
    #10ms;
    $fatal(1, "pending: timeout");
  end

endmodule
