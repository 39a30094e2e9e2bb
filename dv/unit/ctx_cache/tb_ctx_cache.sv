// Context cache unit test

module tb_ctx_cache;

  // The shared include files define more than the testbench uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] ST_HIT = 2'd0;
  localparam logic [1:0] ST_MISS = 2'd1;
  localparam logic [1:0] ST_FAULT = 2'd2;
  localparam logic [1:0] ST_RETRY = 2'd3;
  localparam int FETCH_N = ALB_CC_FETCH_N;
  localparam int TIMEOUT = 20000;
  localparam int STARVE_BOUND = 1000;

  // Entry kinds written to the table
  typedef enum int {
    K_RADIX,
    K_HASHED,
    K_BAD_V,
    K_BAD_S1MODE,
    K_BAD_RSVD,
    K_BAD_HLOG2,
    K_BAD_HBOUND0,
    K_BAD_HBOUND9,
    K_BAD_HNPROBE0,
    K_BAD_HNPROBE6,
    K_BAD_HORDER,
    K_RADIX_JUNK_HASH,
    K_KINDS
  } kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Design ports
  logic pb_cc_lk_valid;
  logic cc_pb_lk_ready;
  logic [ALB_CTXID_W-1:0] pb_cc_lk_ctxid;
  logic [ALB_PEND_W-1:0] pb_cc_lk_entry;
  logic cc_pb_lk_rsp_valid;
  logic [ALB_PEND_W-1:0] cc_pb_lk_rsp_entry;
  logic [1:0] cc_pb_lk_rsp_status;
  logic [ALB_CTXB_W-1:0] cc_pb_lk_rsp_ctx;
  logic cc_pb_fill_valid;
  logic [ALB_CTXID_W-1:0] cc_pb_fill_ctxid;
  logic cc_pb_fill_fault;
  logic cc_pb_fill_retry;
  logic [ALB_CTXB_W-1:0] cc_pb_fill_ctx;
  logic [ALB_PA_W-1:0] rg_cc_base;
  logic [ALB_CTX_NUM_W-1:0] rg_cc_num;
  logic cc_ax_rd_valid;
  logic ax_cc_rd_ready;
  logic [ALB_PA_W-1:0] cc_ax_rd_addr;
  logic [ALB_RD_TAG_W-1:0] cc_ax_rd_tag;
  logic ax_cc_r_valid;
  logic [ALB_RD_TAG_W-1:0] ax_cc_r_tag;
  logic [ALB_AXI_DATA_W-1:0] ax_cc_r_data;
  logic [ALB_BEAT_IDX_W-1:0] ax_cc_r_beat;
  logic ax_cc_r_last;
  logic ax_cc_r_err;
  logic cq_inv_valid;
  logic [ALB_SCOPE_W-1:0] cq_inv_scope;
  logic [ALB_CTXID_W-1:0] cq_inv_ctxid;
  logic sn_cc_inv_valid;
  logic [ALB_LINE_W-1:0] sn_cc_inv_line;

  always #5 clk = ~clk;

  alb_ctx_cache u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .rg_cc_base         (rg_cc_base),
      .rg_cc_num          (rg_cc_num),
      .cc_ax_rd_valid     (cc_ax_rd_valid),
      .ax_cc_rd_ready     (ax_cc_rd_ready),
      .cc_ax_rd_addr      (cc_ax_rd_addr),
      .cc_ax_rd_tag       (cc_ax_rd_tag),
      .ax_cc_r_valid      (ax_cc_r_valid),
      .ax_cc_r_tag        (ax_cc_r_tag),
      .ax_cc_r_data       (ax_cc_r_data),
      .ax_cc_r_beat       (ax_cc_r_beat),
      .ax_cc_r_last       (ax_cc_r_last),
      .ax_cc_r_err        (ax_cc_r_err),
      .cq_inv_valid       (cq_inv_valid),
      .cq_inv_scope       (cq_inv_scope),
      .cq_inv_ctxid       (cq_inv_ctxid),
      .sn_cc_inv_valid    (sn_cc_inv_valid),
      .sn_cc_inv_line     (sn_cc_inv_line)
  );


  // Check counters
  int n_pass = 0;
  int n_fail = 0;

  function automatic void check(bit cond, string msg);
    if (cond) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 40) $display("FAIL [%0t] %s", $time, msg);
    end
  endfunction

  // Context table in memory, one entry per context ID
  logic [127:0] mem_b0[int];
  logic [127:0] mem_b1[int];

  function automatic logic [ALB_CTXB_W-1:0] bundle(logic [127:0] b0, logic [127:0] b1);
    return {b1[ALB_CTX_B1_USED_W-1:0], b0};
  endfunction

  // Apply the context-fault rules of the specification
  function automatic bit entry_bad(logic [127:0] b0, logic [127:0] b1);
    int s1mode = int'(b0[3:1]);
    int hlog2 = int'(b1[48:44]);
    int hbound = int'(b1[52:49]);
    int hnprobe = int'(b1[55:53]);
    if (!b0[0] || (s1mode > 4) || b0[127]) return 1'b1;
    if (s1mode != 4) return 1'b0;
    if ((hlog2 > 24) || (hbound == 0) || (hbound > 8) || (hnprobe == 0) || (hnprobe > 5))
      return 1'b1;
    for (int k = 0; k < hnprobe; k++) begin
      if (int'(b1[56+3*k+:3]) > 4) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Build an entry of one kind with random contents
  task automatic gen_entry(kind_e kind, output logic [127:0] b0, output logic [127:0] b1);
    int hnprobe;
    b0 = {$urandom, $urandom, $urandom, $urandom};
    b1 = {$urandom, $urandom, $urandom, $urandom};
    b0[ALB_CTX_V] = 1'b1;
    b0[ALB_CTX_RSVD0] = 1'b0;
    b0[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO] = 3'($urandom_range(0, 3));
    if (kind inside {K_HASHED, K_BAD_HLOG2, K_BAD_HBOUND0, K_BAD_HBOUND9, K_BAD_HNPROBE0,
                     K_BAD_HNPROBE6, K_BAD_HORDER}) begin
      b0[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO] = ALB_S1_HASHED;
      hnprobe = $urandom_range(1, 5);
      b1[ALB_CTX_HLOG2_HI:ALB_CTX_HLOG2_LO] = 5'($urandom_range(0, 24));
      b1[ALB_CTX_HBOUND_HI:ALB_CTX_HBOUND_LO] = 4'($urandom_range(1, 8));
      b1[ALB_CTX_HNPROBE_HI:ALB_CTX_HNPROBE_LO] = 3'(hnprobe);
      for (int k = 0; k < 5; k++) begin
        b1[ALB_CTX_HORDER_LO+3*k+:3] = (k < hnprobe) ? 3'($urandom_range(0, 4)) :
            3'($urandom_range(0, 7));
      end
    end
    case (kind)
      K_BAD_V: b0[ALB_CTX_V] = 1'b0;
      K_BAD_S1MODE: b0[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO] = 3'($urandom_range(5, 7));
      K_BAD_RSVD: b0[ALB_CTX_RSVD0] = 1'b1;
      K_BAD_HLOG2: b1[ALB_CTX_HLOG2_HI:ALB_CTX_HLOG2_LO] = 5'($urandom_range(25, 31));
      K_BAD_HBOUND0: b1[ALB_CTX_HBOUND_HI:ALB_CTX_HBOUND_LO] = 4'd0;
      K_BAD_HBOUND9: b1[ALB_CTX_HBOUND_HI:ALB_CTX_HBOUND_LO] = 4'($urandom_range(9, 15));
      K_BAD_HNPROBE0: b1[ALB_CTX_HNPROBE_HI:ALB_CTX_HNPROBE_LO] = 3'd0;
      K_BAD_HNPROBE6: b1[ALB_CTX_HNPROBE_HI:ALB_CTX_HNPROBE_LO] = 3'($urandom_range(6, 7));
      K_BAD_HORDER: begin
        hnprobe = int'(b1[ALB_CTX_HNPROBE_HI:ALB_CTX_HNPROBE_LO]);
        b1[ALB_CTX_HORDER_LO+3*$urandom_range(0, hnprobe-1)+:3] = 3'($urandom_range(5, 7));
      end
      K_RADIX_JUNK_HASH: begin
        b1[ALB_CTX_HBOUND_HI:ALB_CTX_HBOUND_LO]   = 4'd0;
        b1[ALB_CTX_HNPROBE_HI:ALB_CTX_HNPROBE_LO] = 3'd7;
      end
      default: ;
    endcase
  endtask

  task automatic set_entry(int c, kind_e kind);
    logic [127:0] b0, b1;
    gen_entry(kind, b0, b1);
    mem_b0[c] = b0;
    mem_b1[c] = b1;
  endtask

  function automatic logic [ALB_CTXB_W-1:0] mem_bundle(int c);
    return bundle(mem_b0[c], mem_b1[c]);
  endfunction

  // Memory knobs
  int lat_min = 2;
  int lat_max = 10;
  int p_ready = 100;
  int p_rvalid = 100;
  int p_err = 0;
  bit force_err = 1'b0;
  int snoop_on_last = -1;
  int inval_on_last = -1;

  // Reads in flight in the memory, by tag
  typedef struct {
    int ctxid;
    logic [127:0] b0;
    logic [127:0] b1;
    bit err;
    bit poisoned;
    int err_beat;
    longint ready_at;
    int beat;
  } rd_t;
  rd_t rd_q[int];

  // Model state
  longint cycle = 0;
  bit present[int];
  logic [ALB_CTXB_W-1:0] exp_ctx[int];
  bit fetching[int];
  int fetch_count = 0;
  int parked[int];
  bit done_fault[int];
  logic [ALB_CTXB_W-1:0] done_ctx[int];
  longint done_cycle[int];
  int ar_count[int];
  int notice_count[int];
  bit strict = 1'b1;
  bit inv_prev = 1'b0;

  // Slot reservation as the model expects it
  bit resv_valid = 1'b0;
  bit resv_unknown = 1'b0;
  int resv_c = -1;
  longint resv_since = 0;
  longint resv_longest = 0;
  bit done_poison[int];
  bit done_resv[int];
  int n_resv = 0;
  int n_give_up = 0;

  // Requests sent back to lookup, as the pending buffer does on RETRY and on a retry notice
  int requeue[$];
  bit requeue_on = 1'b0;

  // Print the events of one context with +TRACE=id
  int trace_c = -1;
  bit reset_seen = 1'b0;
  logic [ALB_CTXB_W-1:0] prev_bundle[int];
  longint rewrite_cycle[int];
  int n_hit = 0;
  int n_miss = 0;
  int n_fault = 0;
  int n_retry = 0;
  int n_notice_fault = 0;
  int n_collide = 0;

  typedef struct {
    longint seq;
    int ctxid;
    int num;
  } lk_t;
  lk_t lk_pipe[$];
  int ans_status[longint];
  longint seq_next = 0;
  longint seq_drv = 0;

  function automatic int addr_ctxid(logic [ALB_PA_W-1:0] addr);
    return int'((addr - rg_cc_base) >> ALB_LINE_SHIFT);
  endfunction

  function automatic logic [ALB_LINE_W-1:0] ctx_line(int c);
    logic [ALB_PA_W-1:0] a = rg_cc_base + (ALB_PA_W'(c) << ALB_LINE_SHIFT);
    return a[ALB_PA_W-1:ALB_LINE_SHIFT];
  endfunction

  function automatic void model_reset();
    present.delete();
    exp_ctx.delete();
    fetching.delete();
    fetch_count = 0;
    parked.delete();
    rd_q.delete();
    lk_pipe.delete();
    strict   = 1'b1;
    inv_prev = 1'b0;
    resv_valid = 1'b0;
    resv_unknown = 1'b0;
    resv_c = -1;
    requeue.delete();
  endfunction

  // Tell whether this cycle's invalidation inputs hit a fetch of context c
  function automatic bit inv_hits_fetch(int c);
    return (cq_inv_valid && ((cq_inv_scope == ALB_SCOPE_ALL) ||
                             ((cq_inv_scope == ALB_SCOPE_CTX) && (int'(cq_inv_ctxid) == c)))) ||
        (sn_cc_inv_valid && (ctx_line(c) == sn_cc_inv_line));
  endfunction

  // Take or drop the reservation as answers arrive
  function automatic void resv_take(int c);
    resv_valid = 1'b1;
    resv_c = c;
    resv_since = cycle;
    n_resv++;
  endfunction

  function automatic void resv_drop();
    if (resv_valid && (cycle - resv_since > resv_longest)) resv_longest = cycle - resv_since;
    resv_valid = 1'b0;
    resv_c = -1;
  endfunction

  // Check every output against the model
  always @(posedge clk) begin
    if (!rst_n) begin
      // The first edge in reset may still see the state from before it
      if (reset_seen) begin
        check(!cc_pb_lk_ready && !cc_pb_lk_rsp_valid && !cc_pb_fill_valid && !cc_ax_rd_valid,
              "outputs low in reset");
      end
      reset_seen = 1'b1;
      model_reset();
    end else begin
      reset_seen = 1'b0;
      cycle++;

      // Lookup answer
      if (cc_pb_lk_rsp_valid) begin
        automatic lk_t lk;
        automatic int  c;
        automatic bit  beyond;
        check(lk_pipe.size() != 0, "answer without lookup");
        if (lk_pipe.size() != 0) begin
          lk = lk_pipe.pop_front();
          c = lk.ctxid;
          beyond = (c >= lk.num);
          ans_status[lk.seq] = int'(cc_pb_lk_rsp_status);
          if (c == trace_c) $display("[%0t] trace answer %0d", $time, cc_pb_lk_rsp_status);
          check(cc_pb_lk_rsp_entry == ALB_PEND_W'(lk.seq), "answer entry");
          check((cc_pb_lk_rsp_status == ST_FAULT) == beyond, $sformatf(
                "FAULT exactly beyond the table, ctxid %0d status %0d", c, cc_pb_lk_rsp_status));
          case (cc_pb_lk_rsp_status)
            ST_HIT: begin
              n_hit++;
              check(present.exists(c), $sformatf("HIT on an absent context %0d", c));
              if (present.exists(c)) begin
                check(cc_pb_lk_rsp_ctx == exp_ctx[c], $sformatf("HIT data of context %0d", c));
                // A rewrite snooped in this cycle may still hit the old contents
                check((exp_ctx[c] == mem_bundle(c)) || (rewrite_cycle.exists(c
                      ) && (rewrite_cycle[c] == cycle) && (exp_ctx[c] == prev_bundle[c])),
                      $sformatf("HIT data current, context %0d", c));
              end
            end
            ST_MISS: begin
              n_miss++;
              check(!(strict && present.exists(c) && !inv_prev), $sformatf(
                    "MISS on a resident context %0d", c));
              check(fetching.exists(c) || (fetch_count < FETCH_N), $sformatf(
                    "MISS with every slot busy, context %0d", c));
              if (!fetching.exists(c)) begin
                fetching[c] = 1'b1;
                fetch_count++;
                check(cc_ax_rd_valid, "read valid with the MISS that starts it");
                if (resv_unknown) begin
                  resv_unknown = 1'b0;
                  resv_drop();
                end
                check(!resv_valid || (resv_c == c), $sformatf(
                      "context %0d takes a slot reserved for context %0d", c, resv_c));
              end
              parked[c] = parked.exists(c) ? parked[c] + 1 : 1;
              check(!(cc_pb_fill_valid && (int'(cc_pb_fill_ctxid) == c)), $sformatf(
                    "MISS in the cycle of its notice, context %0d", c));
            end
            ST_RETRY: begin
              automatic bit no_slot = !fetching.exists(c) && (fetch_count >= FETCH_N);
              automatic bit held_off = resv_valid && (resv_c != c) && !fetching.exists(c);
              n_retry++;
              if (cc_pb_fill_valid && (int'(cc_pb_fill_ctxid) == c)) n_collide++;
              check(no_slot || inv_prev || held_off || resv_unknown ||
                        (cc_pb_fill_valid && (int'(cc_pb_fill_ctxid) == c)),
                    $sformatf("RETRY without cause, context %0d", c));
              check(!(resv_valid && (resv_c == c) && !no_slot && !inv_prev &&
                      !present.exists(c) && !fetching.exists(c)), $sformatf(
                    "reserved context %0d refused with a free slot", c));

              // A refusal for lack of a slot reserves, unless a hit killed in its compare
              // cycle may have caused it
              if (no_slot && !resv_valid && !resv_unknown) begin
                if (present.exists(c) || inv_prev) resv_unknown = 1'b1;
                else resv_take(c);
              end
              if (requeue_on) requeue.push_back(c);
            end
            default: n_fault++;
          endcase
          if ((cc_pb_lk_rsp_status != ST_RETRY) && resv_valid && (resv_c == c)) resv_drop();
          if (strict && present.exists(c) && !inv_prev && !beyond) begin
            check(cc_pb_lk_rsp_status == ST_HIT, $sformatf("resident context %0d hits", c));
          end
        end
      end

      // Fill notice
      if (cc_pb_fill_valid) begin
        automatic int c = int'(cc_pb_fill_ctxid);
        check(fetching.exists(c), $sformatf("notice without a fetch, context %0d", c));
        check(done_cycle.exists(c) && (done_cycle[c] == cycle - 1), $sformatf(
              "notice follows the last beat, context %0d", c));
        if (cc_pb_fill_retry) begin
          n_give_up++;
          check(!cc_pb_fill_fault, $sformatf("retry notice without fault, context %0d", c));
          check(done_poison.exists(c) && done_poison[c], $sformatf(
                "only a poisoned fetch gives its slot up, context %0d", c));
          check(done_resv.exists(c) && done_resv[c], $sformatf(
                "fetch of context %0d given up with no reservation", c));
          if (requeue_on && parked.exists(c)) begin
            repeat (parked[c]) requeue.push_back(c);
          end
        end else begin
          check(!(done_poison.exists(c) && done_poison[c]), $sformatf(
                "notice of a poisoned fetch, context %0d", c));
          if (done_fault.exists(c)) begin
            check(cc_pb_fill_fault == done_fault[c], $sformatf("notice fault of context %0d", c));
          end
        end
        if (c == trace_c) $display("[%0t] trace notice %0d", $time, cc_pb_fill_fault);
        notice_count[c] = notice_count.exists(c) ? notice_count[c] + 1 : 1;
        if (fetching.exists(c)) begin
          fetching.delete(c);
          fetch_count--;
        end
        parked.delete(c);
        if (cc_pb_fill_fault) n_notice_fault++;
        if (!cc_pb_fill_fault && !cc_pb_fill_retry && done_ctx.exists(c)) begin
          check(cc_pb_fill_ctx == done_ctx[c], $sformatf("notice bundle of context %0d", c));
          present[c] = 1'b1;
          exp_ctx[c] = done_ctx[c];
          if (present.num() > ALB_CC_N) strict = 1'b0;
        end
      end

      // Read request
      if (cc_ax_rd_valid && ax_cc_rd_ready) begin
        automatic int  c = addr_ctxid(cc_ax_rd_addr);
        automatic rd_t rd;
        check(cc_ax_rd_addr[ALB_LINE_SHIFT-1:0] == '0, "read address on a line");
        check(fetching.exists(c), $sformatf(
              "read of context %0d without a MISS, addr %h base %h", c, cc_ax_rd_addr, rg_cc_base));
        check(!rd_q.exists(int'(cc_ax_rd_tag)), "read tag free");
        rd.ctxid = c;
        rd.b0 = mem_b0.exists(c) ? mem_b0[c] : '0;
        rd.b1 = mem_b1.exists(c) ? mem_b1[c] : '0;
        rd.err = force_err || ($urandom_range(0, 99) < p_err);
        rd.poisoned = 1'b0;
        rd.err_beat = $urandom_range(0, 3);
        rd.ready_at = cycle + $urandom_range(lat_min, lat_max);
        rd.beat = 0;
        rd_q[int'(cc_ax_rd_tag)] = rd;
        if (c == trace_c)
          $display("[%0t] trace read tag %0d data %h", $time, cc_ax_rd_tag, rd.b0[31:0]);
        ar_count[c] = ar_count.exists(c) ? ar_count[c] + 1 : 1;
      end

      // Last beat of a read
      if (ax_cc_r_valid && ax_cc_r_last) begin
        automatic int t = int'(ax_cc_r_tag);
        if (rd_q.exists(t)) begin
          automatic int c = rd_q[t].ctxid;
          done_ctx[c]   = bundle(rd_q[t].b0, rd_q[t].b1);
          done_fault[c] = rd_q[t].err || entry_bad(rd_q[t].b0, rd_q[t].b1);
          done_poison[c] = rd_q[t].poisoned || inv_hits_fetch(c);
          done_resv[c] = (resv_valid && (resv_c != c)) || resv_unknown;
          done_cycle[c] = cycle;
          if (c == trace_c) $display("[%0t] trace last beat %h", $time, rd_q[t].b0[31:0]);
          rd_q.delete(t);
        end
      end

      // Poison the reads in flight that an invalidation hits
      foreach (rd_q[t]) begin
        if (inv_hits_fetch(rd_q[t].ctxid)) rd_q[t].poisoned = 1'b1;
      end

      // Hold the reservation only while its context comes back
      if (resv_valid) begin
        check(cycle - resv_since < TIMEOUT, $sformatf(
              "reservation of context %0d held since cycle %0d", resv_c, resv_since));
      end

      // Invalidations
      inv_prev = 1'b0;
      if (cq_inv_valid && (cq_inv_scope == ALB_SCOPE_ALL)) begin
        present.delete();
        strict   = 1'b1;
        inv_prev = 1'b1;
      end
      if (cq_inv_valid && (cq_inv_scope == ALB_SCOPE_CTX)) begin
        present.delete(int'(cq_inv_ctxid));
        strict   = 1'b0;
        inv_prev = 1'b1;
      end
      if (sn_cc_inv_valid) begin
        foreach (present[c]) begin
          if (ctx_line(c) == sn_cc_inv_line) present.delete(c);
        end
        strict   = 1'b0;
        inv_prev = 1'b1;
      end

      // Accepted lookup
      if (pb_cc_lk_valid && cc_pb_lk_ready) begin
        automatic lk_t lk;
        lk.seq   = seq_drv;
        lk.ctxid = int'(pb_cc_lk_ctxid);
        lk.num   = int'(rg_cc_num);
        lk_pipe.push_back(lk);
      end
    end
  end

  // Return read beats, interleaved across reads
  always @(negedge clk) begin
    automatic int ready_tags[$];
    ax_cc_rd_ready <= ($urandom_range(0, 99) < p_ready);
    ax_cc_r_valid <= 1'b0;
    ax_cc_r_data <= {$urandom, $urandom, $urandom, $urandom};
    ax_cc_r_err <= 1'b0;
    ax_cc_r_last <= 1'b0;
    if (rst_n) begin
      foreach (rd_q[t]) begin
        if ((rd_q[t].ready_at <= cycle) && (rd_q[t].beat < 4)) ready_tags.push_back(t);
      end
      if ((ready_tags.size() != 0) && ($urandom_range(0, 99) < p_rvalid)) begin
        automatic int t = ready_tags[$urandom_range(0, ready_tags.size()-1)];
        automatic int b = rd_q[t].beat;
        ax_cc_r_valid <= 1'b1;
        ax_cc_r_tag   <= ALB_RD_TAG_W'(t);
        ax_cc_r_beat  <= ALB_BEAT_IDX_W'(b);
        ax_cc_r_last  <= (b == 3);
        ax_cc_r_err   <= rd_q[t].err && (rd_q[t].err_beat == b);
        if (b == 0) ax_cc_r_data <= rd_q[t].b0;
        if (b == 1) ax_cc_r_data <= rd_q[t].b1;

        // Rewrite or invalidate a context in the cycle of its last beat
        if ((b == 3) && (rd_q[t].ctxid == snoop_on_last)) begin
          prev_bundle[snoop_on_last]   = mem_bundle(snoop_on_last);
          rewrite_cycle[snoop_on_last] = cycle + 1;
          set_entry(snoop_on_last, K_HASHED);
          sn_cc_inv_valid <= 1'b1;
          sn_cc_inv_line  <= ctx_line(snoop_on_last);
          snoop_on_last = -1;
        end
        if ((b == 3) && (rd_q[t].ctxid == inval_on_last)) begin
          cq_inv_valid <= 1'b1;
          cq_inv_scope <= ALB_SCOPE_CTX;
          cq_inv_ctxid <= ALB_CTXID_W'(inval_on_last);
          inval_on_last = -1;
        end
        rd_q[t].beat = b + 1;
      end
    end
  end

  // Drive one cycle of lookup and invalidation inputs
  task automatic drive(bit lk, int c, bit inv, logic [ALB_SCOPE_W-1:0] scope, int inv_c, bit snp,
                       logic [ALB_LINE_W-1:0] line);
    @(negedge clk);
    pb_cc_lk_valid = lk;
    pb_cc_lk_ctxid = ALB_CTXID_W'(c);
    if (lk) begin
      seq_drv = seq_next;
      seq_next++;
    end
    pb_cc_lk_entry = ALB_PEND_W'(seq_drv);
    cq_inv_valid = inv;
    cq_inv_scope = scope;
    cq_inv_ctxid = ALB_CTXID_W'(inv_c);
    sn_cc_inv_valid = snp;
    sn_cc_inv_line = line;
  endtask

  task automatic idle(int n = 1);
    repeat (n) drive(0, 0, 0, ALB_SCOPE_ALL, 0, 0, '0);
  endtask

  task automatic lookup(int c, output longint seq);
    drive(1, c, 0, ALB_SCOPE_ALL, 0, 0, '0);
    seq = seq_drv;
  endtask

  task automatic inval(logic [ALB_SCOPE_W-1:0] scope, int c);
    drive(0, 0, 1, scope, c, 0, '0);
  endtask

  task automatic snoop(logic [ALB_LINE_W-1:0] line);
    drive(0, 0, 0, ALB_SCOPE_ALL, 0, 1, line);
  endtask

  // Rewrite an entry and snoop its line in the same cycle
  task automatic rewrite(int c, kind_e kind);
    @(negedge clk);
    prev_bundle[c]   = mem_b0.exists(c) ? mem_bundle(c) : '0;
    rewrite_cycle[c] = cycle + 1;
    set_entry(c, kind);
    if (c == trace_c) $display("[%0t] trace rewrite %h", $time, mem_b0[c][31:0]);
    pb_cc_lk_valid = 1'b0;
    cq_inv_valid = 1'b0;
    sn_cc_inv_valid = 1'b1;
    sn_cc_inv_line = ctx_line(c);
  endtask

  task automatic wait_answer(longint seq, output int st);
    int n = 0;
    while (!ans_status.exists(
        seq
    ) && (n < TIMEOUT)) begin
      idle();
      n++;
    end
    check(ans_status.exists(seq), $sformatf("answer to lookup %0d", seq));
    st = ans_status.exists(seq) ? ans_status[seq] : -1;
  endtask

  task automatic lookup_wait(int c, output int st);
    longint seq;
    lookup(c, seq);
    wait_answer(seq, st);
  endtask

  task automatic expect_status(int c, logic [1:0] want, string what);
    int st;
    lookup_wait(c, st);
    check(st == int'(want), $sformatf(
          "%s: context %0d answered %0d, expected %0d", what, c, st, want));
  endtask

  task automatic wait_quiet();
    int n = 0;
    idle(3);
    while (((fetch_count != 0) || (rd_q.num() != 0) || (lk_pipe.size() != 0)) &&
           (n < TIMEOUT)) begin
      idle();
      n++;
    end
    check(n < TIMEOUT, "fetches drain");
    idle(3);
  endtask

  task automatic wait_read_of(int c);
    int n = 0;
    bit found = 1'b0;
    while (!found && (n < TIMEOUT)) begin
      foreach (rd_q[t]) if (rd_q[t].ctxid == c) found = 1'b1;
      if (!found) idle();
      n++;
    end
    check(found, $sformatf("read of context %0d issued", c));
  endtask

  task automatic do_reset(int n = 4);
    @(negedge clk);
    rst_n = 1'b0;
    idle(n);
    rst_n = 1'b1;
  endtask

  function automatic int count_of(int arr[int], int c);
    return arr.exists(c) ? arr[c] : 0;
  endfunction

  // Fill a set of contexts one after another
  task automatic warm(int first, int count);
    int st;
    for (int c = first; c < first + count; c++) begin
      lookup_wait(c, st);
      while (st == int'(ST_RETRY)) begin
        idle(4);
        lookup_wait(c, st);
      end
    end
    wait_quiet();
  endtask

  // Directed tests
  task automatic test_hit_miss();
    $display("test: hit and miss");
    set_entry(5, K_RADIX);
    set_entry(6, K_HASHED);
    expect_status(5, ST_MISS, "cold lookup");
    wait_quiet();
    expect_status(5, ST_HIT, "after fill");
    expect_status(6, ST_MISS, "cold hashed lookup");
    wait_quiet();
    expect_status(6, ST_HIT, "hashed after fill");
    expect_status(5, ST_HIT, "first still resident");
  endtask

  task automatic test_parked();
    longint seq[3];
    int st;
    $display("test: parked requests released by one fill");
    lat_min = 40;
    lat_max = 40;
    set_entry(7, K_RADIX);
    for (int k = 0; k < 3; k++) lookup(7, seq[k]);
    for (int k = 0; k < 3; k++) begin
      wait_answer(seq[k], st);
      check(st == int'(ST_MISS), "parked lookup answered MISS");
    end
    wait_quiet();
    check(count_of(ar_count, 7) == 1, "one fetch for three lookups");
    check(count_of(notice_count, 7) == 1, "one notice for three lookups");
    expect_status(7, ST_HIT, "after the shared fill");
    lat_min = 2;
    lat_max = 10;
  endtask

  task automatic test_retry();
    longint seq[6];
    int st;
    $display("test: four fetches in flight and RETRY");
    lat_min = 200;
    lat_max = 200;
    for (int c = 10; c < 15; c++) set_entry(c, K_RADIX);
    for (int c = 10; c < 15; c++) lookup(c, seq[c-10]);
    lookup(12, seq[5]);
    for (int k = 0; k < 4; k++) begin
      wait_answer(seq[k], st);
      check(st == int'(ST_MISS), "four fetches start");
    end
    wait_answer(seq[4], st);
    check(st == int'(ST_RETRY), "fifth context answered RETRY");
    wait_answer(seq[5], st);
    check(st == int'(ST_MISS), "lookup of a fetching context parks");
    check(count_of(ar_count, 14) == 0, "no read for the refused context");
    lat_min = 2;
    lat_max = 10;
    wait_quiet();
    expect_status(14, ST_MISS, "refused context after the slots free");
    wait_quiet();
    for (int c = 10; c < 15; c++) expect_status(c, ST_HIT, "all five resident");
  endtask

  task automatic test_beyond();
    int reads_before;
    $display("test: context ID beyond the table");
    rg_cc_num = 20;
    set_entry(19, K_RADIX);
    reads_before = ar_count.num();
    expect_status(20, ST_FAULT, "ID equal to CTX_NUM");
    expect_status(21, ST_FAULT, "ID above CTX_NUM");
    expect_status(65535, ST_FAULT, "largest ID");
    idle(5);
    check(ar_count.num() == reads_before, "no fetch for an ID beyond the table");
    expect_status(19, ST_MISS, "last ID inside the table");
    wait_quiet();
    rg_cc_num = 0;
    idle(2);
    expect_status(0, ST_FAULT, "empty table");
    expect_status(19, ST_FAULT, "empty table, cached entry");
    rg_cc_num = 17'h10000;
    idle(2);
    set_entry(65535, K_RADIX);
    expect_status(65535, ST_MISS, "every ID allowed at 65536");
    wait_quiet();
    expect_status(65535, ST_HIT, "largest ID resident");
    rg_cc_num = 17'h1FFFF;
    idle(2);
    expect_status(65535, ST_HIT, "every ID allowed above 65536");
    rg_cc_num = 1000;
    idle(2);
  endtask

  task automatic test_bad_entries();
    int c;
    $display("test: invalid and misconfigured entries");
    for (int k = int'(K_BAD_V); k <= int'(K_BAD_HORDER); k++) begin
      c = 100 + k;
      set_entry(c, kind_e'(k));
      check(entry_bad(mem_b0[c], mem_b1[c]), "generated entry is bad");
      expect_status(c, ST_MISS, "bad entry first lookup");
      wait_quiet();
      check(count_of(notice_count, c) == 1, "bad entry gets a notice");
      expect_status(c, ST_MISS, $sformatf("bad entry kind %0d is not kept", k));
      wait_quiet();
      check(count_of(ar_count, c) == 2, "bad entry fetched again");
    end
    c = 130;
    set_entry(c, K_RADIX_JUNK_HASH);
    expect_status(c, ST_MISS, "radix entry with junk hashed fields");
    wait_quiet();
    expect_status(c, ST_HIT, "hashed fields unchecked outside hashed mode");
    for (int k = 0; k < 40; k++) begin
      c = 140 + k;
      set_entry(c, (k % 2) ? K_HASHED : K_BAD_HORDER);
    end
    warm(140, 40);
    for (int k = 0; k < 40; k++) begin
      c = 140 + k;
      expect_status(c, (k % 2) ? ST_HIT : ST_MISS, "random hashed entry after its fetch");
    end
    wait_quiet();
  endtask

  task automatic test_axi_error();
    $display("test: AXI error on a fetch");
    set_entry(200, K_RADIX);
    force_err = 1'b1;
    expect_status(200, ST_MISS, "fetch with error");
    wait_quiet();
    force_err = 1'b0;
    check(n_notice_fault > 0, "error notice has fault set");
    expect_status(200, ST_MISS, "errored entry not kept");
    wait_quiet();
    expect_status(200, ST_HIT, "entry after a clean fetch");
  endtask

  task automatic test_invalidate();
    longint seq;
    int st;
    $display("test: invalidate by context, all and snoop line");
    for (int c = 300; c < 304; c++) set_entry(c, K_RADIX);
    warm(300, 4);
    inval(ALB_SCOPE_CTX, 300);
    expect_status(300, ST_MISS, "INVAL CTX removes the context");
    expect_status(301, ST_HIT, "INVAL CTX keeps others");
    wait_quiet();
    inval(ALB_SCOPE_ALL, 0);
    for (int c = 300; c < 304; c++) expect_status(c, ST_MISS, "INVAL ALL removes every entry");
    wait_quiet();
    snoop(ctx_line(302));
    expect_status(302, ST_MISS, "snoop removes the entry in its line");
    expect_status(303, ST_HIT, "snoop keeps other lines");
    snoop(ctx_line(303) + 50'd1000);
    expect_status(303, ST_HIT, "snoop of an unrelated line");
    wait_quiet();

    // Invalidate in the cycle that compares a hit
    lookup(301, seq);
    snoop(ctx_line(301));
    wait_answer(seq, st);
    check(st == int'(ST_RETRY), "hit invalidated during its compare answers RETRY");
    expect_status(301, ST_MISS, "entry gone after the snoop");
    wait_quiet();
    lookup(301, seq);
    inval(ALB_SCOPE_CTX, 301);
    wait_answer(seq, st);
    check(st == int'(ST_RETRY), "hit removed by INVAL during its compare answers RETRY");
    wait_quiet();
  endtask

  task automatic test_poison();
    longint seq;
    $display("test: poisoned fetches");
    lat_min = 60;
    lat_max = 60;

    // Snoop with a rewrite while the fetch is in flight
    set_entry(400, K_RADIX);
    lookup(400, seq);
    wait_read_of(400);
    rewrite(400, K_HASHED);
    wait_quiet();
    check(count_of(ar_count, 400) == 2, "poisoned fetch issued again");
    check(count_of(notice_count, 400) == 1, "one notice after the poisoned fetch");
    expect_status(400, ST_HIT, "new contents after the poisoned fetch");

    // Rewrite to a bad entry
    inval(ALB_SCOPE_CTX, 400);
    lookup(400, seq);
    wait_read_of(400);
    rewrite(400, K_BAD_V);
    wait_quiet();
    check(count_of(ar_count, 400) == 4, "second poisoned fetch issued again");
    expect_status(400, ST_MISS, "rewritten bad entry not kept");
    wait_quiet();

    // INVAL CTX and INVAL ALL during fetches
    set_entry(401, K_RADIX);
    lookup(401, seq);
    wait_read_of(401);
    inval(ALB_SCOPE_CTX, 401);
    wait_quiet();
    check(count_of(ar_count, 401) == 2, "fetch of an invalidated context issued again");
    for (int c = 410; c < 414; c++) begin
      set_entry(c, K_RADIX);
      lookup(c, seq);
    end
    idle(6);
    inval(ALB_SCOPE_ALL, 0);
    wait_quiet();
    for (int c = 410; c < 414; c++) begin
      check(count_of(ar_count, c) == 2, "INVAL ALL poisons every fetch");
      expect_status(c, ST_HIT, "context resident after its fetch was issued again");
    end

    // Snoop and INVAL in the cycle of the last beat
    set_entry(420, K_RADIX);
    snoop_on_last = 420;
    lookup(420, seq);
    wait_quiet();
    check(snoop_on_last == -1, "snoop sent with the last beat");
    check(count_of(ar_count, 420) == 2, "fetch snooped on its last beat issued again");
    expect_status(420, ST_HIT, "new contents after a snoop on the last beat");
    set_entry(421, K_RADIX);
    inval_on_last = 421;
    lookup(421, seq);
    wait_quiet();
    check(count_of(ar_count, 421) == 2, "fetch invalidated on its last beat issued again");
    expect_status(421, ST_HIT, "context after INVAL on the last beat");
    lat_min = 2;
    lat_max = 10;
  endtask

  task automatic test_capacity();
    int st;
    $display("test: 64 resident contexts");
    inval(ALB_SCOPE_ALL, 0);
    idle(2);
    for (int c = 500; c < 564; c++) set_entry(c, K_RADIX);
    warm(500, 64);
    check(strict, "model tracks every entry");
    for (int k = 0; k < 300; k++) begin
      expect_status($urandom_range(500, 563), ST_HIT, "all 64 contexts hit");
    end
    set_entry(564, K_RADIX);
    expect_status(564, ST_MISS, "65th context");
    wait_quiet();
    expect_status(564, ST_HIT, "65th context resident");
  endtask

  // Look every refused request up again until none is left
  task automatic drain_requeue();
    int n = 0;
    while (((requeue.size() != 0) || resv_valid || (lk_pipe.size() != 0)) && (n < TIMEOUT)) begin
      if (requeue.size() != 0) drive(1, requeue.pop_front(), 0, ALB_SCOPE_ALL, 0, 0, '0);
      else idle();
      n++;
    end
    check(n < TIMEOUT, "refused requests drain");
    requeue_on = 1'b0;
    wait_quiet();
  endtask

  // Rewrite an entry in memory, and snoop its line in the cycle of a lookup of another context
  task automatic rewrite_lookup(int w, kind_e kind, int c);
    @(negedge clk);
    prev_bundle[w]   = mem_b0.exists(w) ? mem_bundle(w) : '0;
    rewrite_cycle[w] = cycle + 1;
    set_entry(w, kind);
    pb_cc_lk_valid = 1'b1;
    pb_cc_lk_ctxid = ALB_CTXID_W'(c);
    seq_drv = seq_next;
    seq_next++;
    pb_cc_lk_entry = ALB_PEND_W'(seq_drv);
    cq_inv_valid = 1'b0;
    sn_cc_inv_valid = 1'b1;
    sn_cc_inv_line = ctx_line(w);
  endtask

  task automatic test_reservation();
    longint seq[8];
    int st;
    int reads_before;
    $display("test: slot reservation and fetches given up");
    inval(ALB_SCOPE_ALL, 0);
    idle(2);
    lat_min = 60;
    lat_max = 60;
    for (int c = 700; c < 704; c++) set_entry(c, K_RADIX);
    set_entry(710, K_RADIX);
    set_entry(720, K_RADIX);

    // Fill every slot, then refuse a fifth context, which reserves
    for (int c = 700; c < 704; c++) lookup(c, seq[c-700]);
    lookup(700, seq[4]);
    for (int k = 0; k < 5; k++) begin
      wait_answer(seq[k], st);
      check(st == int'(ST_MISS), "four fetches start and a second lookup parks");
    end
    expect_status(710, ST_RETRY, "fifth context refused for lack of a slot");
    check(resv_valid && (resv_c == 710), "refusal reserves for its context");
    expect_status(720, ST_RETRY, "sixth context refused too");
    check(resv_valid && (resv_c == 710), "a second refusal keeps the first reservation");

    // Rewrite the first context while its fetch is in flight, so the fetch gives its slot up
    wait_read_of(700);
    rewrite(700, K_RADIX);
    reads_before = count_of(ar_count, 700);
    wait_fetch_end(700);
    check(n_give_up == 1, $sformatf("poisoned fetch gives its slot up under a reservation (%0d)",
                                    n_give_up));
    idle(2);
    check(count_of(ar_count, 700) == reads_before, "no read again for the fetch given up");
    check(!present.exists(700), "fetch given up installs nothing");
    expect_status(720, ST_RETRY, "free slot held for the reserved context");
    check(count_of(ar_count, 720) == 0, "no read for a context refused by the reservation");
    expect_status(700, ST_RETRY, "context given up is refused while reserved");

    // The reserved context takes the slot and clears the reservation
    expect_status(710, ST_MISS, "reserved context takes the free slot");
    check(!resv_valid, "reservation cleared by the allocation");
    wait_quiet();
    expect_status(710, ST_HIT, "reserved context resident");
    expect_status(700, ST_MISS, "context given up fetches again");
    wait_quiet();
    expect_status(700, ST_HIT, "context given up resident after its fetch");

    // Reset and INVAL ALL with a reservation held
    for (int c = 730; c < 736; c++) set_entry(c, K_RADIX);
    for (int c = 730; c < 734; c++) lookup(c, seq[c-730]);
    expect_status(734, ST_RETRY, "refused before an INVAL ALL");
    check(resv_valid && (resv_c == 734), "reserved before an INVAL ALL");
    inval(ALB_SCOPE_ALL, 0);
    wait_quiet();
    expect_status(735, ST_RETRY, "INVAL ALL keeps the reservation");
    expect_status(734, ST_MISS, "reserved context after INVAL ALL");
    wait_quiet();
    for (int c = 730; c < 734; c++) lookup(c, seq[c-730]);
    expect_status(735, ST_RETRY, "refused before a reset");
    check(resv_valid && (resv_c == 735), "reserved before a reset");
    do_reset(3);
    idle(2);
    expect_status(733, ST_MISS, "reset clears the reservation");
    wait_quiet();
    lat_min = 2;
    lat_max = 10;
  endtask

  // Eight contexts rewritten round robin keep their fetches poisoned, while the requests of a
  // quiet context come back to lookup as dispatch sends them, and must get their entry
  task automatic test_starvation(int cycles);
    int quiet_c = 777;
    int quiet_served = 0;
    int quiet_asked = 0;
    int rewrite_next = 0;
    int c;
    longint first_quiet_hit = -1;
    longint begin_cycle = cycle;
    longint asked_cycle = cycle;
    longint longest_wait = 0;
    bit was_present[8];
    $display("test: fetches of rewritten contexts against a quiet context, %0d cycles", cycles);
    inval(ALB_SCOPE_ALL, 0);
    idle(2);
    lat_min = 40;
    lat_max = 60;
    for (int k = 0; k < 8; k++) set_entry(800 + k, K_RADIX);
    set_entry(quiet_c, K_RADIX);
    n_give_up = 0;
    requeue_on = 1'b1;
    for (int k = 0; k < 8; k++) requeue.push_back(800 + k);
    requeue.push_back(quiet_c);
    for (int n = 0; n < cycles; n++) begin
      c = -1;
      if (requeue.size() != 0) c = requeue.pop_front();
      if (c == quiet_c) quiet_asked++;

      // Rewrite one of the eight every sixth cycle
      if ((n % 6) == 0) begin
        rewrite_lookup(800 + rewrite_next, K_RADIX, (c < 0) ? 0 : c);
        if (c < 0) pb_cc_lk_valid = 1'b0;
        rewrite_next = (rewrite_next + 1) % 8;
      end else if (c >= 0) begin
        drive(1, c, 0, ALB_SCOPE_ALL, 0, 0, '0);
      end else begin
        idle();
      end
      // Ask again for a context once it is filled
      if (present.exists(quiet_c)) begin
        if (first_quiet_hit < 0) first_quiet_hit = cycle - begin_cycle;
        if (cycle - asked_cycle > longest_wait) longest_wait = cycle - asked_cycle;
        asked_cycle = cycle;
        quiet_served++;
        inval(ALB_SCOPE_CTX, quiet_c);
        requeue.push_back(quiet_c);
      end
      for (int k = 0; k < 8; k++) begin
        if (present.exists(800 + k) && !was_present[k]) requeue.push_back(800 + k);
        was_present[k] = present.exists(800 + k);
      end
    end
    if (cycles - (asked_cycle - begin_cycle) > longest_wait) begin
      longest_wait = cycles - (asked_cycle - begin_cycle);
    end
    $display("  quiet context: %0d lookups, %0d fills, first at cycle %0d, longest wait %0d;",
             quiet_asked, quiet_served, first_quiet_hit, longest_wait);
    $display("  %0d fetches given up", n_give_up);
    check(longest_wait < STARVE_BOUND, $sformatf(
          "quiet context gets its entry within %0d cycles while others are rewritten",
          STARVE_BOUND));
    check(n_give_up > 0, "rewritten fetches give their slots up");
    drain_requeue();
    inval(ALB_SCOPE_ALL, 0);
    wait_quiet();
    lat_min = 2;
    lat_max = 10;
  endtask

  // Wait for the notice that ends the fetch of a context
  task automatic wait_fetch_end(int c);
    int n = 0;
    while (fetching.exists(c) && (n < TIMEOUT)) begin
      idle();
      n++;
    end
    check(n < TIMEOUT, $sformatf("fetch of context %0d ends", c));
  endtask

  // Random traffic against the model
  task automatic test_random(int cycles, int pool, bit with_reset);
    int c;
    bit from_queue;
    $display("test: random traffic, %0d cycles, %0d contexts", cycles, pool);
    rg_cc_num = ALB_CTX_NUM_W'(pool - pool / 8);
    for (int k = 0; k < pool; k++) begin
      set_entry(k, ($urandom_range(0, 9) == 0) ? kind_e'($urandom_range(2, 10
                )) : kind_e'($urandom_range(0, 1)));
    end
    inval(ALB_SCOPE_ALL, 0);
    lat_min = 1;
    lat_max = 40;
    p_ready = 70;
    p_rvalid = 80;
    p_err = 3;
    requeue_on = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      int r = $urandom_range(0, 999);
      c = $urandom_range(0, pool - 1);

      // Look a refused request up again, as dispatch does
      from_queue = 1'b0;
      if ((requeue.size() > 16) || ((requeue.size() != 0) && ($urandom_range(0, 1) == 0))) begin
        c = requeue.pop_front();
        from_queue = 1'b1;
      end
      if (with_reset && (n == cycles / 2)) begin
        $display("  reset in mid-traffic");
        do_reset(3);
        drive(1, c, 0, ALB_SCOPE_ALL, 0, 0, '0);
      end else if ((r < 20) && !from_queue) begin
        rewrite(c, ($urandom_range(0, 4) == 0) ? kind_e'($urandom_range(2, 10
                )) : kind_e'($urandom_range(0, 1)));
      end else if (r < 30) begin
        drive(from_queue || $urandom_range(0, 1), c, 1, ALB_SCOPE_CTX, $urandom_range(0, pool - 1),
              0, '0);
      end else if (r < 32) begin
        drive(from_queue || $urandom_range(0, 1), c, 1, ALB_SCOPE_ALL, 0, 0, '0);
      end else if (r < 40) begin
        drive(1, c, 0, ALB_SCOPE_ALL, 0, 1, ctx_line($urandom_range(0, pool - 1)));
      end else if ((r < 650) || from_queue) begin
        drive(1, c, 0, ALB_SCOPE_ALL, 0, 0, '0);
      end else begin
        idle();
      end
    end
    drain_requeue();
    p_ready = 100;
    p_rvalid = 100;
    p_err = 0;
    lat_min = 2;
    lat_max = 10;
    $display("  answers: %0d HIT, %0d MISS, %0d FAULT, %0d RETRY, %0d fault notices", n_hit,
             n_miss, n_fault, n_retry, n_notice_fault);
    $display("  lookups in the cycle of their fill: %0d", n_collide);
    $display("  reservations: %0d, longest held %0d cycles, fetches given up: %0d", n_resv,
             resv_longest, n_give_up);
    check(n_hit > 100 && n_miss > 100 && n_retry > 0, "random traffic reaches every answer");
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TRACE=%d", trace_c));
    void'($urandom(seed));
    $display("ctx_cache: seed %0d", seed);
    rg_cc_base = {$urandom, $urandom};
    rg_cc_base[ALB_PA_W-1:ALB_PA_W-8] = '0;
    rg_cc_base[ALB_LINE_SHIFT-1:0] = '0;
    rg_cc_num = 1000;
    pb_cc_lk_valid = 1'b0;
    pb_cc_lk_ctxid = '0;
    pb_cc_lk_entry = '0;
    cq_inv_valid = 1'b0;
    cq_inv_scope = '0;
    cq_inv_ctxid = '0;
    sn_cc_inv_valid = 1'b0;
    sn_cc_inv_line = '0;

    // Reset, then a lookup in the first cycle after it
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    set_entry(1, K_RADIX);
    expect_status(1, ST_MISS, "lookup right after reset");
    wait_quiet();

    test_hit_miss();
    test_parked();
    test_retry();
    test_beyond();
    test_bad_entries();
    test_axi_error();
    test_invalidate();
    test_poison();
    test_capacity();
    test_reservation();
    test_starvation(8000);

    // Carry through the base add
    $display("test: table base with carries");
    rg_cc_base = 56'h00_0000_FFFF_FFC0;
    inval(ALB_SCOPE_ALL, 0);
    wait_quiet();
    for (int c = 0; c < 8; c++) set_entry(c, K_RADIX);
    warm(0, 8);
    for (int c = 0; c < 8; c++) expect_status(c, ST_HIT, "entries across the carry");

    test_random(20000, 120, 1'b0);
    test_random(20000, 600, 1'b1);

    // Count the failed assertions of the bound checkers
    n_fail += alb_chk_pkg::failures();
    $display("ctx_cache: %0d checks passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "ctx_cache: %0d checks passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
