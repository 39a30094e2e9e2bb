// Client agents and response scoreboard

module tb_clients
  import alb_params_pkg::*;
  import alb_fields_pkg::*;
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [            ALB_NCLI-1:0] req_valid,
    input  logic [            ALB_NCLI-1:0] req_ready,
    output logic [ALB_NCLI*ALB_CTXID_W-1:0] req_ctxid,
    output logic [   ALB_NCLI*ALB_VA_W-1:0] req_va,
    output logic [  ALB_NCLI*ALB_ACC_W-1:0] req_acc,
    output logic [  ALB_NCLI*ALB_TAG_W-1:0] req_tag,

    input  logic [             ALB_NCLI-1:0] rsp_valid,
    input  logic [   ALB_NCLI*ALB_TAG_W-1:0] rsp_tag,
    input  logic [ ALB_NCLI*ALB_FAULT_W-1:0] rsp_fault,
    input  logic [   ALB_NCLI*ALB_PPN_W-1:0] rsp_ppn,
    input  logic [  ALB_NCLI*ALB_SIZE_W-1:0] rsp_size,
    input  logic [  ALB_NCLI*ALB_SIZE_W-1:0] rsp_span,
    input  logic [  ALB_NCLI*ALB_PERM_W-1:0] rsp_perm,
    output logic [             ALB_NCLI-1:0] rsp_credit,

    input  logic [             ALB_NCLI-1:0] sd_valid,
    output logic [             ALB_NCLI-1:0] sd_ready,
    input  logic [ALB_NCLI*ALB_SCOPE_W-1:0] sd_scope,
    input  logic [ALB_NCLI*ALB_CTXID_W-1:0] sd_ctxid,
    input  logic [ALB_NCLI*ALB_ASID_W-1:0] sd_asid,
    input  logic [ALB_NCLI*ALB_VMID_W-1:0] sd_vmid,
    input  logic [ALB_NCLI*ALB_VA_W-1:0] sd_va,
    output logic [             ALB_NCLI-1:0] sd_ack
);

  // An ack pulse with no shootdown outstanding, which the block ignores
  logic [ALB_NCLI-1:0] sd_ack_stray;

  localparam int N = ALB_NCLI;
  localparam int TAGS = 1 << ALB_TAG_W;

  // Knobs per client, set by the test
  int unsigned gap_max[N];
  int unsigned slots[N];
  int unsigned drain_pct[N];
  int unsigned release_pct[N];
  bit hold[N];
  int unsigned extra_pulses[N];
  int unsigned limit[N];
  int unsigned sd_ready_pct = 80;
  int unsigned sd_stray_pct;
  int unsigned sd_delay_min[N];
  int unsigned sd_delay_max[N];
  bit sd_block[N];
  bit drive_in_reset;
  longint unsigned seed = 1;
  bit quiet;

  // Requests waiting to be sent
  req_t queue[N][$];

  // Request presented at the next reset edge, so that its valid rises in a chosen cycle
  bit armed[N];
  req_t armed_req[N];

  // Scoreboard
  bit out_valid[N][TAGS];
  req_t out_req[N][TAGS];
  longint unsigned out_cycle[N][TAGS];
  int unsigned out_count[N];
  int unsigned total_outstanding;
  int unsigned accepted[N];
  int unsigned answered[N];
  int unsigned fault_count[8];
  int unsigned size_count[8];
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle[N];
  longint unsigned last_rsp_cycle;
  longint unsigned last_latency[N];
  longint unsigned last_progress;
  int unsigned dropped_by_reset;
  int unsigned total_answered;

  // Requests accepted and answered per context, and the longest wait of an answered one
  int unsigned ctx_accepted[int unsigned];
  int unsigned ctx_answered[int unsigned];
  longint unsigned ctx_worst[int unsigned];

  // Waits counted from a settle point (0 while unset): cycles to each response from the later of
  // its acceptance and that point, checked against a bound when one is set
  longint unsigned settle_from;
  longint unsigned settle_bound;
  longint unsigned settle_worst;
  int unsigned settle_answered;
  bit out_late[N][TAGS];

  // Credit and buffer state
  int unsigned credits_held[N];
  int unsigned buf_used[N];
  int unsigned unreported[N];
  int unsigned sd_seen[N];
  int unsigned tag_next[N];

  longint unsigned rng;
  int unsigned gap_left[N];

  // TLB slice: every translation and fault received, until a shootdown drops it
  typedef struct {
    bit [15:0] ctxid;
    bit [63:0] va;
    bit [2:0] span;
    bit [3:0] fault;
    longint unsigned cycle;
  } held_t;

  typedef struct {
    bit [2:0] scope;
    bit [15:0] ctxid;
    bit [15:0] asid;
    bit [13:0] vmid;
    bit [63:0] va;
    longint unsigned cycle;
    longint unsigned due;
  } shootdown_t;

  // Fault response, for the fault-record check
  typedef struct {
    int unsigned client;
    int unsigned tag;
    bit [15:0] ctxid;
    bit [63:0] va;
    bit [1:0] acc;
    int unsigned fault;
    longint unsigned t_accept;
    longint unsigned t_rsp;
    bit loose;
  } fault_rsp_t;

  int unsigned tlb_max = 512;
  held_t tlb[N][$];
  shootdown_t sd_q[N][$];
  int unsigned sd_acked[N];
  longint unsigned sd_last_ack_cycle;
  longint unsigned sd_last_handshake_cycle;
  int unsigned tlb_dropped;
  fault_rsp_t fault_log[$];
  bit log_faults;

  // Page requests: a stalled request takes no response, one answered by ABORT or STALL_TERM
  // carries its stored fault, and one sent to walk again is checked from its release
  bit prq_watch;
  bit prq_hold[N][TAGS];
  bit prq_stored[N][TAGS];
  bit [3:0] prq_stored_fault[N][TAGS];
  longint unsigned prq_from[N][TAGS];
  prq_rsp_t prq_rsp_log[$];

  function automatic int unsigned draw(int unsigned n);
    if (n == 0) return 0;
    rng = xs_step(rng);
    return int'(rng % n);
  endfunction

  initial begin
    req_valid = '0;
    req_ctxid = '0;
    req_va = '0;
    req_acc = '0;
    req_tag = '0;
    rsp_credit = '0;
    sd_ready = '0;
    sd_ack = '0;
    sd_ack_stray = '0;
    for (int i = 0; i < N; i++) begin
      gap_max[i] = 0;
      slots[i] = 15;
      drain_pct[i] = 100;
      release_pct[i] = 100;
      sd_delay_min[i] = 0;
      sd_delay_max[i] = 8;
      hold[i] = 0;
      extra_pulses[i] = 0;
      limit[i] = ALB_CCFG_LIMIT_RESET;
    end
  end

  function automatic int unsigned pending_requests();
    int unsigned n;
    n = 0;
    for (int i = 0; i < N; i++) n += queue[i].size() + (req_valid[i] ? 1 : 0);
    return n;
  endfunction

  function automatic void push(int unsigned client, req_t r);
    queue[client].push_back(r);
  endfunction

  function automatic void clear_stats();
    for (int i = 0; i < N; i++) begin
      accepted[i] = 0;
      answered[i] = 0;
    end
    for (int k = 0; k < 8; k++) begin
      fault_count[k] = 0;
      size_count[k] = 0;
    end
    first_accept_cycle = 0;
  endfunction

  function automatic longint unsigned settle_wait(int unsigned i, int unsigned tag);
    return cycle_now - (out_cycle[i][tag] > settle_from ? out_cycle[i][tag] : settle_from);
  endfunction

  // Check one response
  function automatic void take_response(int unsigned i);
    int unsigned tag;
    int unsigned fault;
    longint unsigned ppn;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    req_t r;
    int rc;
    bit use_model;
    bit check_fault;
    bit check_ppn;
    bit [3:0] exp_fault;
    tag = rsp_tag[i*ALB_TAG_W+:ALB_TAG_W];
    fault = rsp_fault[i*ALB_FAULT_W+:ALB_FAULT_W];
    ppn = 64'(rsp_ppn[i*ALB_PPN_W+:ALB_PPN_W]);
    size = rsp_size[i*ALB_SIZE_W+:ALB_SIZE_W];
    span = rsp_span[i*ALB_SIZE_W+:ALB_SIZE_W];
    perm = rsp_perm[i*ALB_PERM_W+:ALB_PERM_W];
    last_progress = cycle_now;
    if (credits_held[i] == 0) tb_fail($sformatf("client %0d: response without a credit (tag %0d)", i, tag));
    else credits_held[i]--;
    buf_used[i]++;
    if (!out_valid[i][tag]) begin
      tb_fail($sformatf("client %0d: response for tag %0d that is not outstanding (fault %0d ppn %h)",
                        i, tag, fault, ppn));
      return;
    end
    r = out_req[i][tag];
    out_valid[i][tag] = 0;
    out_count[i]--;
    total_outstanding--;
    answered[i]++;
    total_answered++;
    last_rsp_cycle = cycle_now;
    last_latency[i] = cycle_now - out_cycle[i][tag];
    if (!ctx_answered.exists(r.ctxid)) begin
      ctx_answered[r.ctxid] = 0;
      ctx_worst[r.ctxid] = 0;
    end
    ctx_answered[r.ctxid]++;
    if (last_latency[i] > ctx_worst[r.ctxid]) ctx_worst[r.ctxid] = last_latency[i];
    if (settle_from != 0) begin
      settle_answered++;
      if (settle_wait(i, tag) > settle_worst) settle_worst = settle_wait(i, tag);
      if (settle_bound != 0 && settle_wait(i, tag) > settle_bound && !out_late[i][tag])
        tb_fail($sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: answered %0d cycles after the settle point at %0d, bound %0d",
                          i, tag, r.ctxid, r.va, r.acc, out_cycle[i][tag], settle_wait(i, tag), settle_from,
                          settle_bound));
    end
    fault_count[fault[2:0]]++;
    if (fault == 0) size_count[size[2:0]]++;
    if (fault > ALB_FAULT_DISABLED) tb_fail($sformatf("client %0d tag %0d: fault code %0d", i, tag, fault));
    if (fault != 0 && (ppn != 0 || size != 0 || span != 0 || perm != 0))
      tb_fail($sformatf("client %0d tag %0d: fault %0d with nonzero fields", i, tag, fault));
    // The model does not see injected AXI errors, so such requests carry the test's own result
    use_model = !r.no_model;
    check_fault = r.check_fault;
    check_ppn = r.check_ppn;
    exp_fault = r.exp_fault;
    if (r.err_check) begin
      // A context fetch fails on an error in any beat. A table walk that caused the read fails only
      // when the first beat, which holds its PTE, carries the error.
      check_fault = 1;
      if (!mem_err_beat.exists(r.err_line)) begin
        tb_fail($sformatf("client %0d tag %0d: no read of line %h carried the injected error", i, tag,
                          r.err_line << 6));
      end else if (r.err_ctx) begin
        use_model = 0;
        exp_fault = ALB_FAULT_CONTEXT;
      end else if (r.err_waiter) begin
        // A walk waiting on the line fails unless its own beat came before the error. Whether a
        // waiting walk takes its PTE from an earlier OKAY beat is left open, so then both results pass.
        if (mem_err_beat[r.err_line] <= r.err_pos) begin
          use_model = 0;
          exp_fault = ALB_FAULT_ACCESS;
        end else begin
          check_fault = 0;
          use_model = fault != ALB_FAULT_ACCESS;
        end
      end else if (mem_err_beat[r.err_line] == 0) begin
        use_model = 0;
        exp_fault = ALB_FAULT_ACCESS;
      end else begin
        exp_fault = ALB_FAULT_NONE;
      end
      if (!quiet)
        $display("[%0d] client %0d tag %0d: line %h erred from beat %0d, fault %0d expected, %0d seen",
                 cycle_now, i, tag, r.err_line << 6, mem_err_beat.exists(r.err_line) ?
                 mem_err_beat[r.err_line] : 99, exp_fault, fault);
    end
    if (prq_hold[i][tag])
      tb_fail($sformatf("client %0d tag %0d ctx %0d va %h acc %0d: response (fault %0d) while its request is stalled",
                        i, tag, r.ctxid, r.va, r.acc, fault));
    if (prq_stored[i][tag]) begin
      use_model = 0;
      check_fault = 1;
      exp_fault = prq_stored_fault[i][tag];
    end
    rc = use_model ? alb_model_check(i, r.ctxid, r.va, r.acc, prq_from[i][tag] != 0 ? prq_from[i][tag] :
                                     out_cycle[i][tag], cycle_now, fault, ppn, size, span, perm) : 0;
    if (prq_watch)
      prq_rsp_log.push_back('{i, tag, r.ctxid, r.va, r.acc, fault, out_cycle[i][tag],
                              prq_from[i][tag] != 0 ? prq_from[i][tag] : out_cycle[i][tag], cycle_now,
                              use_model && rc == 0 && fault != 0 && alb_model_check_stalls() != 0,
                              prq_stored[i][tag]});
    prq_hold[i][tag] = 0;
    prq_stored[i][tag] = 0;
    prq_from[i][tag] = 0;
    if (rc != 0)
      tb_fail($sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: %s", i, tag, r.ctxid,
                        r.va, r.acc, out_cycle[i][tag], alb_model_last_error()));
    if (check_fault && fault != exp_fault)
      tb_fail($sformatf("client %0d tag %0d ctx %0d va %h acc %0d: fault %0d, test expects %0d", i,
                        tag, r.ctxid, r.va, r.acc, fault, exp_fault));
    if (check_ppn && fault == 0 && exp_fault == 0 && ppn != 64'(r.exp_ppn))
      tb_fail($sformatf("client %0d tag %0d ctx %0d va %h: ppn %h, test expects %h", i, tag, r.ctxid,
                        r.va, ppn, r.exp_ppn));

    // Hold the result, and log a recorded fault for the fault queue
    hold_result(i, r, fault, span);
    if (log_faults && fault != ALB_FAULT_NONE && fault != ALB_FAULT_DISABLED)
      fault_log.push_back('{i, tag, r.ctxid, r.va, r.acc, fault, out_cycle[i][tag], cycle_now,
                            r.err_check || r.no_model});

    // An A/D update covering the request is in memory before its response
    if (r.amo_check && fault == 0) begin
      if (!amo_done_cycle.exists(r.amo_addr))
        tb_fail($sformatf("client %0d tag %0d: response before any AtomicCompare updated %h", i, tag,
                          r.amo_addr));
      else if (amo_done_cycle[r.amo_addr] >= cycle_now)
        tb_fail($sformatf("client %0d tag %0d: response at %0d, AtomicCompare of %h at %0d", i, tag,
                          cycle_now, r.amo_addr, amo_done_cycle[r.amo_addr]));
    end
  endfunction

  function automatic void hold_result(int unsigned i, req_t r, int unsigned fault, int unsigned span);
    held_t h;
    h.ctxid = r.ctxid;
    h.va = r.va & ~64'hFFF;
    h.span = 3'(span);
    h.fault = 4'(fault);
    h.cycle = cycle_now;
    tlb[i].push_back(h);
    if (tlb[i].size() > tlb_max) void'(tlb[i].pop_front());
  endfunction

  // Drop every held result in the scope of a shootdown, received up to its handshake. The scope is
  // judged by the context entry as it stood when the result came and as it stands now, because an
  // entry that is rewritten for a while (V clear, for one) matches no ASID or VMID.
  function automatic void apply_shootdown(int unsigned i, shootdown_t sd);
    int unsigned kept;
    held_t keep[$];
    foreach (tlb[i][k]) begin
      if (tlb[i][k].cycle <= sd.cycle &&
          (alb_model_in_scope(sd.scope, sd.ctxid, sd.asid, sd.vmid, sd.va, tlb[i][k].ctxid, tlb[i][k].va,
                              tlb[i][k].fault, tlb[i][k].span, cycle_now) != 0 ||
           alb_model_in_scope(sd.scope, sd.ctxid, sd.asid, sd.vmid, sd.va, tlb[i][k].ctxid, tlb[i][k].va,
                              tlb[i][k].fault, tlb[i][k].span, tlb[i][k].cycle) != 0))
        tlb_dropped++;
      else keep.push_back(tlb[i][k]);
    end
    tlb[i] = keep;
  endfunction

  // Take one shootdown at its handshake
  function automatic void take_shootdown(int unsigned i);
    shootdown_t sd;
    sd.scope = sd_scope[i*ALB_SCOPE_W+:ALB_SCOPE_W];
    sd.ctxid = sd_ctxid[i*ALB_CTXID_W+:ALB_CTXID_W];
    sd.asid = sd_asid[i*ALB_ASID_W+:ALB_ASID_W];
    sd.vmid = sd_vmid[i*ALB_VMID_W+:ALB_VMID_W];
    sd.va = sd_va[i*ALB_VA_W+:ALB_VA_W];
    sd.cycle = cycle_now;
    sd.due = cycle_now + 64'(sd_delay_min[i]) +
        64'(draw(sd_delay_max[i] >= sd_delay_min[i] ? sd_delay_max[i] - sd_delay_min[i] + 1 : 1));
    sd_seen[i]++;
    sd_last_handshake_cycle = cycle_now;
    if (sd.scope > ALB_SCOPE_ALL)
      tb_fail($sformatf("client %0d: shootdown with illegal scope %0d", i, sd.scope));
    if (alb_model_shootdown(i, sd.scope, sd.ctxid, sd.asid, sd.vmid, sd.va, cycle_now) != 0)
      tb_fail($sformatf("client %0d: %s", i, alb_model_last_error()));
    if (!quiet)
      $display("[%0d] client %0d: shootdown scope %0d ctx %0d asid %0d vmid %0d va %h", cycle_now, i,
               sd.scope, sd.ctxid, sd.asid, sd.vmid, sd.va);
    sd_q[i].push_back(sd);
  endfunction

  // Record one accepted request
  function automatic void take_request(int unsigned i);
    int unsigned tag;
    req_t r;
    tag = req_tag[i*ALB_TAG_W+:ALB_TAG_W];
    r = out_req[i][tag];
    if (out_count[i] >= limit[i])
      tb_fail($sformatf("client %0d: request accepted with %0d outstanding, limit %0d", i, out_count[i],
                        limit[i]));
    // An entry freed by a response can take a request at the same edge
    if (int'(total_outstanding) - int'($countones(rsp_valid)) >= ALB_PEND_N)
      tb_fail($sformatf("client %0d: request accepted with %0d outstanding in the block", i,
                        total_outstanding));
    out_valid[i][tag] = 1;
    out_late[i][tag] = 0;
    prq_hold[i][tag] = 0;
    prq_stored[i][tag] = 0;
    prq_from[i][tag] = 0;
    out_cycle[i][tag] = cycle_now;
    out_count[i]++;
    total_outstanding++;
    accepted[i]++;
    if (!ctx_accepted.exists(r.ctxid)) ctx_accepted[r.ctxid] = 0;
    ctx_accepted[r.ctxid]++;
    last_accept_cycle[i] = cycle_now;
    if (first_accept_cycle == 0) first_accept_cycle = cycle_now;
    last_progress = cycle_now;
  endfunction

  function automatic int unsigned free_tag(int unsigned i);
    int unsigned t;
    for (int k = 0; k < TAGS; k++) begin
      t = (tag_next[i] + k) % TAGS;
      if (!out_valid[i][t]) begin
        tag_next[i] = (t + 1) % TAGS;
        return t;
      end
    end
    tb_fail($sformatf("client %0d: no free tag", i));
    return 0;
  endfunction

  // Present the next request of a client
  function automatic void load_request(int unsigned i);
    req_t r;
    int unsigned tag;
    r = queue[i].pop_front();
    tag = free_tag(i);
    out_req[i][tag] = r;
    req_valid[i] <= 1;
    req_ctxid[i*ALB_CTXID_W+:ALB_CTXID_W] <= r.ctxid;
    req_va[i*ALB_VA_W+:ALB_VA_W] <= r.va;
    req_acc[i*ALB_ACC_W+:ALB_ACC_W] <= r.acc;
    req_tag[i*ALB_TAG_W+:ALB_TAG_W] <= 8'(tag);
  endfunction

  // Present a request, bypassing the queue
  function automatic void present(int unsigned i, req_t r);
    int unsigned tag;
    tag = free_tag(i);
    out_req[i][tag] = r;
    req_valid[i] <= 1;
    req_ctxid[i*ALB_CTXID_W+:ALB_CTXID_W] <= r.ctxid;
    req_va[i*ALB_VA_W+:ALB_VA_W] <= r.va;
    req_acc[i*ALB_ACC_W+:ALB_ACC_W] <= r.acc;
    req_tag[i*ALB_TAG_W+:ALB_TAG_W] <= 8'(tag);
  endfunction

  // Report each request still unanswered past the settle bound
  always @(posedge clk) begin
    if (settle_from != 0 && settle_bound != 0 && cycle_now % 64 == 0)
      for (int i = 0; i < N; i++)
        for (int t = 0; t < TAGS; t++)
          if (out_valid[i][t] && !out_late[i][t] && settle_wait(i, t) > settle_bound) begin
            out_late[i][t] = 1;
            tb_fail($sformatf("client %0d tag %0d ctx %0d va %h acc %0d accepted %0d: unanswered %0d cycles after the settle point at %0d, bound %0d",
                              i, t, out_req[i][t].ctxid, out_req[i][t].va, out_req[i][t].acc, out_cycle[i][t],
                              settle_wait(i, t), settle_from, settle_bound));
          end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // No port takes a transfer in reset
      if (req_ready !== '0) tb_fail_kind("cl req ready in reset", $sformatf("cl_req_ready %h in reset", req_ready));
      if (rsp_valid !== '0) tb_fail_kind("cl rsp valid in reset", $sformatf("cl_rsp_valid %h in reset", rsp_valid));
      if (sd_valid !== '0) tb_fail_kind("cl sd valid in reset", $sformatf("cl_sd_valid %h in reset", sd_valid));
      rng = xs_seed(seed, 5);
      for (int i = 0; i < N; i++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (out_valid[i][t]) dropped_by_reset++;
          out_valid[i][t] = 0;
          prq_hold[i][t] = 0;
          prq_stored[i][t] = 0;
          prq_from[i][t] = 0;
        end
        out_count[i] = 0;
        credits_held[i] = 0;
        buf_used[i] = 0;
        unreported[i] = slots[i] + extra_pulses[i];
        sd_q[i].delete();
        tlb[i].delete();
        gap_left[i] = 0;
        if (armed[i]) begin
          present(i, armed_req[i]);
          armed[i] = 0;
        end else if (drive_in_reset && !req_valid[i] && queue[i].size() != 0) begin
          load_request(i);
        end
        if (!drive_in_reset) req_valid[i] <= 0;
        // A pulse held across the end of reset counts at the first edge after it
        rsp_credit[i] <= drive_in_reset && unreported[i] != 0;
        if (drive_in_reset && unreported[i] != 0) unreported[i] = slots[i] + extra_pulses[i] - 1;
      end
      total_outstanding = 0;
      sd_ready <= '0;
      sd_ack <= '0;
      sd_ack_stray <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        // Request handshake
        if (req_valid[i] && req_ready[i]) begin
          take_request(i);
          req_valid[i] <= 0;
          gap_left[i] = draw(gap_max[i] + 1);
          if (gap_left[i] == 0 && queue[i].size() != 0) load_request(i);
        end else if (!req_valid[i]) begin
          if (gap_left[i] != 0) gap_left[i]--;
          else if (queue[i].size() != 0) load_request(i);
        end

        // Response, then the credit returned in this cycle
        if (rsp_valid[i]) take_response(i);
        if (rsp_credit[i] && credits_held[i] < ALB_RSP_CRED_MAX) credits_held[i]++;

        // Drain the response buffer and return credits
        if (buf_used[i] != 0 && draw(100) < drain_pct[i]) begin
          buf_used[i]--;
          unreported[i]++;
        end
        if (unreported[i] != 0 && !hold[i] && draw(100) < release_pct[i]) begin
          rsp_credit[i] <= 1;
          unreported[i]--;
        end else begin
          rsp_credit[i] <= 0;
        end

        // Shootdowns, each acked in order once its delay has passed and its scope is dropped
        if (sd_valid[i] && sd_ready[i]) take_shootdown(i);
        sd_ready[i] <= draw(100) < sd_ready_pct && !sd_block[i];
        sd_ack_stray[i] <= 0;
        if (sd_q[i].size() != 0 && sd_q[i][0].due <= cycle_now) begin
          apply_shootdown(i, sd_q[i].pop_front());
          sd_ack[i] <= 1;
          sd_acked[i]++;
          sd_last_ack_cycle = cycle_now + 1;
        end else if (sd_q[i].size() == 0 && !(sd_valid[i] && sd_ready[i]) && draw(100) < sd_stray_pct) begin
          sd_ack[i] <= 1;
          sd_ack_stray[i] <= 1;
        end else begin
          sd_ack[i] <= 0;
        end
      end
    end
  end

endmodule
