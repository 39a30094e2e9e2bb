// Table-line buffer unit test


module tb_line_buf;

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NW = ALB_WALK_N;
  localparam int NL = ALB_LB_N;
  localparam int POOL_N = 48;
  localparam longint POOL_BASE = 64'h0000_0040_0000_0000 >> ALB_LINE_SHIFT;
  localparam int RANDOM_CYCLES = 60000;
  localparam int DRAIN_LIMIT = 30000;

  // Walk states
  localparam int W_IDLE = 0;
  localparam int W_REQ = 1;
  localparam int W_WAIT = 2;
  localparam int W_RETRY = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Design ports
  logic we_lb_req_valid;
  logic [ALB_WALK_W-1:0] we_lb_req_walk;
  logic [ALB_PA_W-1:0] we_lb_req_addr;
  logic we_lb_req_bucket;
  logic we_lb_req_keep;
  logic lb_we_rsp_valid;
  logic [ALB_WALK_W-1:0] lb_we_rsp_walk;
  logic [ALB_LB_ST_W-1:0] lb_we_rsp_status;
  logic [ALB_PTE_W-1:0] lb_we_rsp_data;
  logic lb_we_beat_valid;
  logic [ALB_WALK_N-1:0] lb_we_beat_walks;
  logic [ALB_AXI_DATA_W-1:0] lb_we_beat_data;
  logic lb_we_beat_err;
  logic lb_we_retry_wake;
  logic lb_ax_rd_valid;
  logic ax_lb_rd_ready;
  logic [ALB_PA_W-1:0] lb_ax_rd_addr;
  logic [ALB_RD_TAG_W-1:0] lb_ax_rd_tag;
  logic ax_lb_r_valid;
  logic [ALB_RD_TAG_W-1:0] ax_lb_r_tag;
  logic [ALB_AXI_DATA_W-1:0] ax_lb_r_data;
  logic [ALB_BEAT_IDX_W-1:0] ax_lb_r_beat;
  logic ax_lb_r_last;
  logic ax_lb_r_err;

  // The beat is driven as at the port, with the line's tag as its read ID, and its data a cycle
  // later as from the memory master's register
  logic [ALB_AXI_DATA_W-1:0] r_data_q;

  always @(posedge clk) r_data_q <= ax_lb_r_data;
  logic ax_lb_inv_valid;
  logic [ALB_LINE_W-1:0] ax_lb_inv_line;
  logic sn_lb_inv_valid;
  logic [ALB_LINE_W-1:0] sn_lb_inv_line;
  logic cq_inv_all;
  logic lb_we_line_valid;
  logic [ALB_WALK_W-1:0] lb_we_line_walk;
  logic [ALB_LINE_BITS-1:0] lb_we_rsp_line;
  logic [ALB_WALK_N-1:0] we_lb_leave;
  logic [ALB_WALK_N-1:0] lb_we_wait_poison;

  alb_line_buf u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .we_lb_req_valid(we_lb_req_valid),
      .we_lb_req_walk(we_lb_req_walk),
      .we_lb_req_addr(we_lb_req_addr),
      .we_lb_req_bucket(we_lb_req_bucket),
      .we_lb_req_keep(we_lb_req_keep),
      .we_lb_leave(we_lb_leave),
      .lb_we_rsp_valid(lb_we_rsp_valid),
      .lb_we_rsp_walk(lb_we_rsp_walk),
      .lb_we_rsp_status(lb_we_rsp_status),
      .lb_we_rsp_data(lb_we_rsp_data),
      .lb_we_beat_valid(lb_we_beat_valid),
      .lb_we_beat_walks(lb_we_beat_walks),
      .lb_we_beat_data(lb_we_beat_data),
      .lb_we_beat_err(lb_we_beat_err),
      .lb_we_retry_wake(lb_we_retry_wake),
      .lb_we_line_valid(lb_we_line_valid),
      .lb_we_line_walk(lb_we_line_walk),
      .lb_we_rsp_line(lb_we_rsp_line),
      .lb_we_wait_poison(lb_we_wait_poison),
      .lb_ax_rd_valid(lb_ax_rd_valid),
      .ax_lb_rd_ready(ax_lb_rd_ready),
      .lb_ax_rd_addr(lb_ax_rd_addr),
      .lb_ax_rd_tag(lb_ax_rd_tag),
      .ax_lb_rd_id(lb_ax_rd_tag),
      .ax_lb_r_data(r_data_q),
      .m_axi_rvalid(ax_lb_r_valid),
      .m_axi_rid(ax_lb_r_tag),
      .m_axi_rresp({ax_lb_r_err, 1'b0}),
      .m_axi_rlast(ax_lb_r_last),
      .ax_lb_inv_valid(ax_lb_inv_valid),
      .ax_lb_inv_line(ax_lb_inv_line),
      .sn_lb_inv_valid(sn_lb_inv_valid),
      .sn_lb_inv_line(sn_lb_inv_line),
      .cq_inv_all(cq_inv_all)
  );


  // Random numbers from one seeded generator shared by every process
  int unsigned rng_state = 32'd1;

  function automatic int unsigned rnd32();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return {rng_state[31:16], rng_state[15:0] ^ (rng_state >> 17)};
  endfunction

  function automatic int rnd_range(input int a, input int b = 0);
    int lo;
    int hi;
    lo = (a < b) ? a : b;
    hi = (a < b) ? b : a;
    return lo + int'(rnd32() % (hi - lo + 1));
  endfunction

  // Scoreboard
  int passes = 0;
  int fails = 0;
  int cyc = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passes++;
    else begin
      fails++;
      $display("[%0d] FAIL: %s", cyc, what);
    end
  endtask

  // Memory contents: the low 48 bits name the address, the top 16 the line version
  int ver[longint];
  longint ver_end[longint];

  function automatic longint hash48(input longint addr);
    longint h;
    h = (addr >> 3) * 64'h9E37_79B9_7F4A_7C15;
    return (h ^ (h >> 29)) & 64'h0000_FFFF_FFFF_FFFF;
  endfunction

  function automatic int ver_of(input longint line);
    return ver.exists(line) ? ver[line] : 0;
  endfunction

  function automatic logic [63:0] pte_of(input longint addr, input int v);
    return {v[15:0], hash48(addr) [47:0]};
  endfunction

  function automatic logic [127:0] beat_of(input longint line, input int beat, input int v);
    longint a;
    a = (line << ALB_LINE_SHIFT) + beat * 16;
    return {pte_of(a + 8, v), pte_of(a, v)};
  endfunction

  // Check a PTE against the memory. Its version may have ended in this cycle, because an
  // invalidation reaches the line state in the cycle after it arrives, so a beat or an answer
  // that leaves in the arrival cycle can still carry the old line.
  task automatic check_pte(input longint addr, input logic [63:0] data, input string what,
                           input int slack = 0);
    longint line;
    int v;
    longint key;
    bit ok;
    line = addr >> ALB_LINE_SHIFT;
    v = data[63:48];
    ok = (data[47:0] == hash48(addr) [47:0]) && (v <= ver_of(line));
    if (ok && (v != ver_of(line))) begin
      key = (line << 16) | v;
      ok  = ver_end.exists(key) && (ver_end[key] >= cyc - slack);
    end
    check(ok, $sformatf("%s: PTE %h at %h (version %0d, now %0d)", what, data, addr, v, ver_of(line)
          ));
  endtask

  // Check a whole bucket line, which must come from one version of the line. A delivery trails
  // the end of its fill by up to one cycle per waiting delivery, so the line may have been
  // written since, which the walk's record of consumed lines answers with a replay.
  task automatic check_line(input longint addr, input logic [ALB_LINE_BITS-1:0] data,
                            input int slack, input string what);
    longint base;
    longint line;
    longint key;
    int v;
    bit ok;
    base = (addr >> ALB_LINE_SHIFT) << ALB_LINE_SHIFT;
    line = addr >> ALB_LINE_SHIFT;
    v = data[63:48];
    for (int k = 0; k < 8; k++) begin
      ok = (data[64*k+:48] == hash48(base + 8 * k) [47:0]) && (data[64*k+48+:16] == 16'(v));
      check(ok, $sformatf("%s word %0d: %h", what, k, data[64*k+:64]));
    end
    ok = v <= ver_of(line);
    if (ok && (v != ver_of(line))) begin
      key = (line << 16) | v;
      ok  = ver_end.exists(key) && (ver_end[key] >= cyc - slack);
    end
    check(ok, $sformatf("%s: version %0d, now %0d", what, v, ver_of(line)));
  endtask

  task automatic bump(input longint line, input int at);
    longint key;
    key = (line << 16) | ver_of(line);
    ver_end[key] = at;
    ver[line] = ver_of(line) + 1;
  endtask

  // Memory reads in flight
  typedef struct {
    int tag;
    longint line;
    int crit;
    int v;
    int ready_at;
    int sent;
    bit [3:0] err;
  } rd_t;
  rd_t rds[$];

  int lat_min = 4;
  int lat_max = 40;
  int rd_ready_pct = 80;
  int beat_pct = 80;
  int err_pct = 0;
  bit mem_hold = 0;
  int reads_seen = 0;
  int rd_tag_cyc[32];
  int rd_tag_count[32];
  int first_beat_cyc[32];
  int first_beat_idx[32];

  // Beat driven in the current cycle
  bit drv_valid = 0;
  int drv_tag;
  longint drv_line;
  int drv_beat;
  bit drv_err;

  // Beat of the previous cycle, whose walks are delivered in this one
  bit drv1_valid = 0;
  longint drv1_line;
  int drv1_beat;
  bit drv1_err;
  bit prev_beat_valid = 0;
  longint prev_beat_line;
  int prev_beat_idx;

  // Walk models
  int wstate[NW];
  longint waddr[NW];
  int wreq_cyc[NW];
  int wretry_cyc[NW];
  int ign_until[NW];
  int last_status[NW];
  int last_status_cyc[NW];
  int deliveries[NW];
  int errors[NW];
  int last_deliv_cyc[NW];
  int wdone[NW];
  bit wrepeat[NW];
  bit wbucket[NW];
  int lines_seen[NW];
  int bucket_pct = 0;

  // Requests in flight, by cycle, and whether the walk may withdraw them in the next cycle
  bit hist_valid[8];
  int hist_walk[8];
  bit hist_drop_ok[8];
  int drop_pct = 0;
  bit drop_next = 0;
  int drops = 0;

  // Traffic controls
  bit gen_en = 0;
  int gen_pct = 60;
  int abandon_pct = 0;
  int inv_pct = 0;
  int inv_all_pct = 0;
  int rsp_count[4];
  int wake_count = 0;
  int inv_count = 0;

  // Walks that leave their wait, as on a restart from the beat wait: at random, on request, or
  // in the cycle that a beat of the walk's line is at the port (any beat, or only the last)
  int leave_pct = 0;
  bit leave_req[NW];
  int leave_hook = -1;
  bit leave_hook_last = 0;
  int leaves = 0;
  int leave_beat_cyc = -1;

  typedef struct {
    int walk;
    longint addr;
    bit force_req;
  } dreq_t;
  dreq_t dq[$];

  // Invalidation driven in the current cycle
  bit drv_inv = 0;
  longint drv_inv_line;

  function automatic longint pool_line(input int i);
    return POOL_BASE + i * 5;
  endfunction

  // Pick a pool line, often with one low bit flipped, so that tags differing in one bit meet
  function automatic longint rand_line();
    longint line;
    int r;
    line = pool_line(rnd_range(POOL_N - 1));
    r = rnd_range(99);
    if (r < 20) line = line ^ 64'd1;
    else if (r < 30) line = line ^ (64'd1 << rnd_range(3, 1));
    return line;
  endfunction

  // Read-port model: the reads offered and not yet taken, with the address and first offer of each
  bit q_on[32];
  logic [ALB_PA_W-1:0] q_addr[32];
  int q_first[32];
  int rot_tag = -1;
  int line_reads[longint];
  int line_crit[longint];

  function automatic int reads_of(input longint line);
    return line_reads.exists(line) ? line_reads[line] : 0;
  endfunction

  task automatic clear_read_model();
    for (int t = 0; t < 32; t++) q_on[t] = 0;
    rot_tag = -1;
  endtask

  // Sample the design and drive the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      // Check the read port against its model. A read once offered stays offered with its
      // address until taken, and a refused read is rotated behind the reads queued before it.
      begin
        bit queued;
        bit others;
        int t;
        queued = 0;
        for (int u = 0; u < 32; u++) queued |= q_on[u];
        check(lb_ax_rd_valid || !queued, "refused read withdrawn from the read port");
        if (rot_tag >= 0) begin
          check(lb_ax_rd_valid && (lb_ax_rd_tag != rot_tag), $sformatf(
                "read tag %0d refused with older reads queued is offered again at once", rot_tag));
        end
        rot_tag = -1;
        if (lb_ax_rd_valid) begin
          t = lb_ax_rd_tag;
          if (q_on[t]) begin
            check(lb_ax_rd_addr == q_addr[t], $sformatf(
                  "queued read tag %0d changed its address from %h to %h", t, q_addr[t],
                  lb_ax_rd_addr));
          end else begin
            q_on[t] = 1;
            q_addr[t] = lb_ax_rd_addr;
            q_first[t] = cyc;
          end
          if (ax_lb_rd_ready) begin
            q_on[t] = 0;
          end else begin
            others = 0;
            for (int u = 0; u < 32; u++) if (u != t && q_on[u] && q_first[u] < cyc) others = 1;
            if (others) rot_tag = t;
          end
        end
      end

      // Apply the memory write behind an invalidation of this cycle after the reads taken
      // this cycle, so that they see the old line
      if (lb_ax_rd_valid && ax_lb_rd_ready) begin
        rd_t r;
        bit  dup;
        r.tag = lb_ax_rd_tag;
        r.line = lb_ax_rd_addr >> ALB_LINE_SHIFT;
        r.crit = lb_ax_rd_addr[5:4];
        r.v = ver_of(r.line);
        r.ready_at = cyc + rnd_range(lat_max, lat_min);
        r.sent = 0;
        for (int b = 0; b < 4; b++) r.err[b] = (rnd_range(99) < err_pct);
        dup = 0;
        foreach (rds[k]) if (rds[k].tag == r.tag) dup = 1;
        check(!dup, $sformatf("read tag %0d issued twice", r.tag));
        check(lb_ax_rd_addr[3:0] == 0, "read address not beat aligned");
        rds.push_back(r);
        if ($test$plusargs("trace"))
          $display("[%0d] read tag %0d line %h crit %0d dup %0d", cyc, r.tag, r.line, r.crit, dup);
        reads_seen++;
        line_reads[r.line] = reads_of(r.line) + 1;
        line_crit[r.line] = r.crit;
        rd_tag_cyc[r.tag] = cyc;
        rd_tag_count[r.tag]++;
        first_beat_cyc[r.tag] = -1;
      end
      if (drv_inv) begin
        bump(drv_inv_line, cyc);
        if ($test$plusargs("trace")) $display("[%0d] invalidate line %h", cyc, drv_inv_line);
      end

      // Answers
      if (lb_we_rsp_valid) begin
        int w;
        w = lb_we_rsp_walk;
        check(hist_valid[(cyc-2)%8] && (hist_walk[(cyc-2)%8] == w), $sformatf(
              "answer for walk %0d without a request two cycles earlier", w));
        check(wstate[w] == W_REQ, $sformatf("answer for walk %0d not asking", w));
        rsp_count[lb_we_rsp_status]++;
        if ($test$plusargs("trace"))
          $display("[%0d] answer walk %0d status %0d addr %h bucket %0d", cyc, w, lb_we_rsp_status,
                   waddr[w], wbucket[w]);
        last_status[w] = lb_we_rsp_status;
        last_status_cyc[w] = cyc;
        case (lb_we_rsp_status)
          ALB_LB_HIT: begin
            if (wbucket[w]) begin
              check_line(waddr[w], lb_we_rsp_line, 0, $sformatf("bucket hit walk %0d", w));
              lines_seen[w]++;
            end else begin
              // A beat for a walk that attached in the previous cycle is answered as a HIT one
              // cycle after it arrives, so it may carry a line invalidated in its own cycle
              check_pte(waddr[w], lb_we_rsp_data, $sformatf("hit walk %0d", w),
                        (prev_beat_valid && prev_beat_line == (waddr[w] >> ALB_LINE_SHIFT) &&
                         prev_beat_idx == waddr[w][5:4]) ? 2 : 0);
            end
            wstate[w] = W_IDLE;
            wdone[w]++;
          end
          ALB_LB_WAIT: wstate[w] = W_WAIT;
          ALB_LB_RETRY: begin
            wstate[w] = W_RETRY;
            wretry_cyc[w] = cyc;
          end
          default: check(0, "bad answer status");
        endcase
      end

      // Whole lines delivered to bucket waiters at the end of their fill
      if (lb_we_line_valid) begin
        int w;
        w = lb_we_line_walk;
        if ($test$plusargs("trace")) $display("[%0d] line for walk %0d", cyc, w);
        if (cyc <= ign_until[w] && wstate[w] != W_WAIT) begin
          // line decided before the walk left its wait
        end else begin
        check(!(lb_we_rsp_valid && lb_we_rsp_status == ALB_LB_HIT && wbucket[lb_we_rsp_walk]),
              "line delivery in the cycle of a bucket hit");
        check(wstate[w] == W_WAIT && wbucket[w], $sformatf(
              "line for walk %0d not waiting on a bucket (state %0d)", w, wstate[w]));
        check_line(waddr[w], lb_we_rsp_line, 3 + NW, $sformatf("line walk %0d", w));
        lines_seen[w]++;
        deliveries[w]++;
        last_deliv_cyc[w] = cyc;
        wstate[w] = W_IDLE;
        wdone[w]++;
        end
      end

      // Beat deliveries
      check(!lb_we_beat_valid || drv1_valid, "beat delivered with no beat from memory");
      if (lb_we_beat_valid) begin
        check(lb_we_beat_err == drv1_err, "beat error flag differs from memory");
        for (int w = 0; w < NW; w++) begin
          if (lb_we_beat_walks[w]) begin
            if (cyc <= ign_until[w] && wstate[w] != W_WAIT) begin
              // old wait of a walk that moved on
            end else begin
              check(wstate[w] == W_WAIT, $sformatf(
                    "beat for walk %0d not waiting (state %0d)", w, wstate[w]));
              check((waddr[w] >> ALB_LINE_SHIFT) == drv1_line, $sformatf(
                    "beat for walk %0d from another line", w));
              check(!wbucket[w] || drv1_err, $sformatf("good beat for bucket walk %0d", w));
              if (!drv1_err) begin
                check(waddr[w][5:4] == drv1_beat, $sformatf(
                      "beat %0d for walk %0d of beat %0d", drv1_beat, w, waddr[w][5:4]));
                check_pte(waddr[w], waddr[w][3] ? lb_we_beat_data[127:64] : lb_we_beat_data[63:0],
                          $sformatf("beat walk %0d", w), 1);
              end else begin
                errors[w]++;
              end
              deliveries[w]++;
              last_deliv_cyc[w] = cyc;
              wstate[w] = W_IDLE;
              wdone[w]++;
            end
          end
        end
      end
      prev_beat_valid = drv1_valid && !drv1_err;
      prev_beat_line = drv1_line;
      prev_beat_idx = drv1_beat;
      drv1_valid = drv_valid;
      drv1_line = drv_line;
      drv1_beat = drv_beat;
      drv1_err = drv_err;
      if (drv_valid && first_beat_cyc[drv_tag] < 0) begin
        first_beat_cyc[drv_tag] = cyc;
        first_beat_idx[drv_tag] = drv_beat;
      end

      // Wake retried walks
      if (lb_we_retry_wake) begin
        wake_count++;
        for (int w = 0; w < NW; w++) begin
          if (wstate[w] == W_RETRY && wretry_cyc[w] < cyc) begin
            wstate[w]  = W_IDLE;
            wrepeat[w] = 1;
          end
        end
      end

      // Walks that restart leave their fill behind
      if (abandon_pct > 0 && rnd_range(99) < abandon_pct) begin
        int w;
        w = rnd_range(NW - 1);
        if (wstate[w] == W_WAIT && !wbucket[w]) begin
          wstate[w] = W_IDLE;
          ign_until[w] = 32'h7fff_ffff;
          wrepeat[w] = 0;
        end
      end

      // Keep or withdraw the request of the previous cycle, as a walk whose PTE failed its check
      we_lb_req_keep <= 1'b1;
      if (hist_valid[cyc%8] && hist_drop_ok[cyc%8] &&
          (drop_next || (drop_pct > 0 && rnd_range(99) < drop_pct))) begin
        int w;
        w = hist_walk[cyc%8];
        we_lb_req_keep <= 1'b0;
        hist_valid[cyc%8] = 0;
        wstate[w] = W_IDLE;
        wrepeat[w] = !drop_next;
        drop_next = 0;
        drops++;
        if ($test$plusargs("trace")) $display("[%0d] drop request of walk %0d", cyc + 1, w);
      end

      // Next request
      we_lb_req_valid <= 1'b0;
      hist_valid[(cyc+1)%8] = 0;
      if (dq.size() > 0) begin
        dreq_t d;
        d = dq[0];
        if (wstate[d.walk] == W_IDLE || (d.force_req && wstate[d.walk] == W_WAIT)) begin
          void'(dq.pop_front());
          if (wstate[d.walk] == W_WAIT) ign_until[d.walk] = cyc + 2;
          waddr[d.walk] = d.addr;
          issue(d.walk);
        end
      end else if (repeat_walk() >= 0) begin
        int w;
        w = repeat_walk();
        wrepeat[w] = 0;
        issue(w);
      end else if (gen_en && rnd_range(99) < gen_pct) begin
        int w;
        w = rnd_range(NW - 1);
        if (wstate[w] == W_IDLE) begin
          if (!wrepeat[w]) begin
            wbucket[w] = rnd_range(99) < bucket_pct;
            waddr[w] = (rand_line() << ALB_LINE_SHIFT) +
                (wbucket[w] ? 0 : rnd_range(7) * 8);
          end
          wrepeat[w] = 0;
          issue(w);
        end
      end

      // Next read ready
      ax_lb_rd_ready <= (rnd_range(99) < rd_ready_pct);

      // Next beat: any ready read, so reads reorder and beats interleave
      drv_valid = 0;
      ax_lb_r_valid <= 1'b0;
      if (!mem_hold && rds.size() > 0 && rnd_range(99) < beat_pct) begin
        int cand[$];
        cand.delete();
        foreach (rds[k]) if (rds[k].ready_at <= cyc) cand.push_back(k);
        if (cand.size() > 0) begin
          int  k;
          int  b;
          rd_t x;
          k = cand[rnd_range(cand.size()-1)];
          x = rds[k];
          b = (x.crit + x.sent) % 4;
          drv_valid = 1;
          drv_tag = x.tag;
          drv_line = x.line;
          drv_beat = b;
          drv_err = x.err[x.sent];
          ax_lb_r_valid <= 1'b1;
          ax_lb_r_tag   <= x.tag[4:0];
          ax_lb_r_beat  <= b[1:0];
          ax_lb_r_data  <= beat_of(x.line, b, x.v);
          ax_lb_r_err   <= drv_err;
          ax_lb_r_last  <= (x.sent == 3);
          if ($test$plusargs("trace"))
            $display("[%0d] beat tag %0d beat %0d sent %0d", cyc + 1, x.tag, b, x.sent);
          if (leave_hook >= 0 && wstate[leave_hook] == W_WAIT &&
              (waddr[leave_hook] >> ALB_LINE_SHIFT) == x.line &&
              (leave_hook_last ? (x.sent == 3) : (waddr[leave_hook][5:4] == b))) begin
            leave_req[leave_hook] = 1;
            leave_hook = -1;
            leave_beat_cyc = cyc + 1;
          end
          x.sent++;
          if (x.sent == 4) rds.delete(k);
          else rds[k] = x;
        end
      end

      // Next walks to leave their wait
      begin
        logic [NW-1:0] lv;
        lv = '0;
        if (leave_pct > 0 && rnd_range(99) < leave_pct) leave_req[rnd_range(NW - 1)] = 1;
        for (int w = 0; w < NW; w++) begin
          if (leave_req[w] && wstate[w] == W_WAIT) begin
            lv[w] = 1'b1;
            wstate[w] = W_IDLE;
            wrepeat[w] = 0;
            ign_until[w] = cyc + 1;
            leaves++;
            if ($test$plusargs("trace")) $display("[%0d] walk %0d leaves its wait", cyc + 1, w);
          end
          leave_req[w] = 0;
        end
        we_lb_leave <= lv;
      end

      // Next invalidation
      drv_inv = 0;
      ax_lb_inv_valid <= 1'b0;
      sn_lb_inv_valid <= 1'b0;
      cq_inv_all <= 1'b0;
      if (inv_pct > 0 && rnd_range(999) < inv_pct) begin
        longint line;
        line = rand_line();
        drv_inv = 1;
        drv_inv_line = line;
        inv_count++;
        if (rnd_range(1)) begin
          ax_lb_inv_valid <= 1'b1;
          ax_lb_inv_line  <= line[ALB_LINE_W-1:0];
        end else begin
          sn_lb_inv_valid <= 1'b1;
          sn_lb_inv_line  <= line[ALB_LINE_W-1:0];
        end
      end else if (inv_all_pct > 0 && rnd_range(9999) < inv_all_pct) begin
        cq_inv_all <= 1'b1;
      end
    end
    cyc++;
  end

  function automatic int repeat_walk();
    for (int w = 0; w < NW; w++) if (wrepeat[w] && wstate[w] == W_IDLE) return w;
    return -1;
  endfunction

  task automatic issue(input int w);
    we_lb_req_valid <= 1'b1;
    we_lb_req_walk  <= w[ALB_WALK_W-1:0];
    we_lb_req_addr  <= waddr[w][ALB_PA_W-1:0];
    we_lb_req_bucket <= wbucket[w];
    if (ign_until[w] == 32'h7fff_ffff) ign_until[w] = cyc + 2;
    hist_drop_ok[(cyc+1)%8] = (wstate[w] == W_IDLE) && !wbucket[w];
    wstate[w] = W_REQ;
    wreq_cyc[w] = cyc + 1;
    hist_valid[(cyc+1)%8] = 1;
    hist_walk[(cyc+1)%8] = w;
  endtask

  // Directed helpers
  task automatic tick(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic req(input int w, input longint addr, input bit force_req = 0);
    dreq_t d;
    wbucket[w] = 0;
    d.walk = w;
    d.addr = addr;
    d.force_req = force_req;
    dq.push_back(d);
  endtask

  task automatic wait_idle(input int limit, input string what);
    int n;
    n = 0;
    while (n < limit) begin
      bit busy;
      busy = (dq.size() > 0);
      for (int w = 0; w < NW; w++) if (wstate[w] != W_IDLE) busy = 1;
      if (!busy) break;
      @(posedge clk);
      n++;
    end
    check(n < limit, $sformatf("%s: walks still busy after %0d cycles", what, limit));
  endtask

  task automatic inv_now(input longint line, input bit snoop);
    @(negedge clk);
    drv_inv = 1;
    drv_inv_line = line;
    if (snoop) begin
      sn_lb_inv_valid = 1'b1;
      sn_lb_inv_line  = line[ALB_LINE_W-1:0];
    end else begin
      ax_lb_inv_valid = 1'b1;
      ax_lb_inv_line  = line[ALB_LINE_W-1:0];
    end
    @(posedge clk);
  endtask

  function automatic longint addr_of(input longint line, input int pte);
    return (line << ALB_LINE_SHIFT) + pte * 8;
  endfunction

  // Ask for a whole bucket line
  task automatic req_bucket(input int w, input longint line);
    dreq_t d;
    wbucket[w] = 1;
    d.walk = w;
    d.addr = line << ALB_LINE_SHIFT;
    d.force_req = 0;
    dq.push_back(d);
  endtask

  // Directed tests
  task automatic t_hit_miss();
    longint line;
    int tag;
    $display("[%0d] test: miss with critical beat, then hits", cyc);
    line = pool_line(0);
    lat_min = 20;
    lat_max = 20;
    beat_pct = 100;
    req(0, addr_of(line, 5));
    wait_idle(200, "miss");
    check(last_status[0] == ALB_LB_WAIT, "first access to a line answers WAIT");
    tag = -1;
    for (int t = 0; t < 32; t++) if (rd_tag_cyc[t] == wreq_cyc[0] + 1) tag = t;
    check(tag >= 0, "read raised the cycle after the request and taken at once");
    if (tag >= 0) begin
      check(first_beat_idx[tag] == 2, "first beat of the fill is the critical beat");
      check(first_beat_cyc[tag] + 1 == last_deliv_cyc[0],
            "critical beat reaches the walk in the cycle after it arrives at the port");
    end
    tick(5);
    req(1, addr_of(line, 0));
    req(2, addr_of(line, 7));
    req(3, addr_of(line, 5));
    wait_idle(50, "hits");
    check(
        last_status[1] == ALB_LB_HIT && last_status[2] == ALB_LB_HIT &&
          last_status[3] == ALB_LB_HIT,
        "later accesses to a full line hit");
  endtask

  // Withdraw a request for a missing line: no line is allocated and no read leaves
  task automatic t_drop();
    longint line;
    int reads_before;
    $display("[%0d] test: request withdrawn in the cycle after it", cyc);
    line = POOL_BASE + 1000;
    reads_before = reads_seen;
    drop_next = 1;
    req(0, addr_of(line, 2));
    tick(3);
    check(!drop_next && drops == 1, "request withdrawn");
    tick(20);
    check(wstate[0] == W_IDLE, "withdrawn request gets no answer");
    check(reads_seen == reads_before, "withdrawn request reads nothing");
    req(0, addr_of(line, 2));
    wait_idle(200, "request after a withdrawn one");
    check(last_status[0] == ALB_LB_WAIT && reads_seen == reads_before + 1,
          "request kept after a withdrawn one reads its line");
  endtask

  task automatic t_many_waiters();
    longint line;
    int reads_before;
    $display("[%0d] test: several walks on one line and beat", cyc);
    line = pool_line(1);
    mem_hold = 1;
    reads_before = reads_seen;
    req(0, addr_of(line, 0));
    req(1, addr_of(line, 2));
    req(2, addr_of(line, 4));
    req(3, addr_of(line, 7));
    req(4, addr_of(line, 1));
    req(5, addr_of(line, 6));
    tick(30);
    for (int w = 0; w < 6; w++) begin
      check(wstate[w] == W_WAIT, $sformatf("walk %0d waits on the filling line", w));
    end
    check(reads_seen - reads_before == 1, "one fill for the line");
    mem_hold = 0;
    wait_idle(200, "waiters");
    for (int w = 0; w < 6; w++) begin
      check(last_deliv_cyc[w] > last_status_cyc[w], $sformatf("walk %0d got its beat", w));
    end
  endtask

  task automatic t_retry();
    int before_wake;
    $display("[%0d] test: RETRY with every line filling, then wake", cyc);
    mem_hold = 1;
    rd_ready_pct = 100;
    // Each walk leaves fills behind as it restarts
    for (int i = 0; i < NL; i++) begin
      req(i % NW, addr_of(pool_line(8 + i), 0), 1'b1);
    end
    tick(NL + 10);
    req(NW - 1, addr_of(pool_line(8 + NL), 0), 1'b1);
    tick(10);
    check(last_status[NW-1] == ALB_LB_RETRY, "miss with every line filling answers RETRY");
    before_wake = wake_count;
    tick(20);
    check(wstate[NW-1] == W_RETRY, "retried walk waits for a wake");
    mem_hold = 0;
    wait_idle(2000, "retry");
    check(wake_count > before_wake, "wake pulsed when a line left filling");
    check(last_status[NW-1] != ALB_LB_RETRY, "retried request accepted after the wake");
  endtask

  task automatic t_error();
    longint line;
    $display("[%0d] test: error beats", cyc);
    line = pool_line(2);
    mem_hold = 1;
    err_pct = 100;
    req(6, addr_of(line, 0));
    req(7, addr_of(line, 7));
    tick(10);
    err_pct = 0;
    tick(20);
    mem_hold = 0;
    wait_idle(200, "error");
    check(errors[6] > 0 && errors[7] > 0, "every waiter of a failed line gets the error");
    req(8, addr_of(line, 3));
    wait_idle(200, "after error");
    check(last_status[8] == ALB_LB_WAIT, "failed line is dropped and read again");
  endtask

  task automatic t_inv_valid(input bit snoop);
    longint line;
    $display("[%0d] test: %s invalidates a valid line", cyc,
             snoop ? string'("snoop") : string'("AtomicCompare"));
    line = pool_line(snoop ? 3 : 4);
    req(9, addr_of(line, 1));
    wait_idle(200, "fill");
    tick(100);
    req(9, addr_of(line, 2));
    wait_idle(50, "hit");
    check(last_status[9] == ALB_LB_HIT, "line valid before the invalidation");
    inv_now(line, snoop);
    req(10, addr_of(line, 2));
    wait_idle(200, "refill");
    check(last_status[10] == ALB_LB_WAIT, "invalidated line misses");
  endtask

  task automatic t_inv_fill(input bit snoop);
    longint line;
    int tag;
    int count;
    $display("[%0d] test: %s poisons a filling line", cyc,
             snoop ? string'("snoop") : string'("AtomicCompare"));
    line = pool_line(snoop ? 5 : 6);
    mem_hold = 1;
    req(11, addr_of(line, 3));
    tick(10);
    tag = -1;
    for (int t = 0; t < 32; t++) if (rd_tag_cyc[t] > wreq_cyc[11]) tag = t;
    check(tag >= 0, "fill issued");
    count = (tag >= 0) ? rd_tag_count[tag] : 0;
    inv_now(line, snoop);
    tick(2);
    mem_hold = 0;
    wait_idle(300, "poisoned fill");
    check(tag >= 0 && rd_tag_count[tag] == count + 1, "poisoned fill issued again on its tag");
    check(errors[11] == 0, "poisoned fill gives no error");
  endtask

  // Poison every fill in flight: each line keeps its slot and tag and reads once more
  task automatic t_poison_all();
    int count[32];
    int reads_before;
    int retry_before;
    $display("[%0d] test: every fill in flight poisoned", cyc);
    mem_hold = 1;
    rd_ready_pct = 100;
    for (int w = 0; w < NW; w++) req(w, addr_of(pool_line(26 + w), w % 8));
    tick(40);
    for (int t = 0; t < 32; t++) count[t] = rd_tag_count[t];
    reads_before = reads_seen;
    retry_before = rsp_count[ALB_LB_RETRY];
    for (int w = 0; w < NW; w++) inv_now(pool_line(26 + w), w % 2);
    tick(2);
    mem_hold = 0;
    wait_idle(2000, "poisoned fills");
    check(reads_seen - reads_before == NW, "each poisoned fill is read exactly once more");
    for (int t = 0; t < 32; t++) begin
      check(rd_tag_count[t] - count[t] <= 1, $sformatf("tag %0d read at most once more", t));
    end
    check(rsp_count[ALB_LB_RETRY] == retry_before, "no RETRY while fills are poisoned");
    rd_ready_pct = 80;
  endtask

  task automatic t_inv_all();
    $display("[%0d] test: INVAL ALL", cyc);
    for (int i = 0; i < 4; i++) req(i, addr_of(pool_line(20 + i), 0));
    wait_idle(300, "fills");
    @(negedge clk);
    cq_inv_all = 1'b1;
    @(posedge clk);
    for (int i = 0; i < 4; i++) req(4 + i, addr_of(pool_line(20 + i), 1));
    wait_idle(300, "after INVAL ALL");
    for (int i = 0; i < 4; i++) begin
      check(last_status[4+i] == ALB_LB_WAIT, "every line missing after INVAL ALL");
    end
  endtask

  task automatic t_bucket();
    longint line;
    int lines_before[NW];
    $display("[%0d] test: bucket requests answered with the whole line", cyc);
    for (int w = 0; w < NW; w++) lines_before[w] = lines_seen[w];
    line = pool_line(43);
    lat_min = 20;
    lat_max = 20;
    beat_pct = 100;
    rd_ready_pct = 100;
    // A miss waits for the end of the fill, then gets the line in one answer
    mem_hold = 1;
    req_bucket(0, line);
    req(1, addr_of(line, 5));
    req_bucket(2, line);
    req(3, addr_of(line, 0));
    tick(30);
    check(wstate[0] == W_WAIT && wstate[2] == W_WAIT, "bucket requests on a filling line wait");
    mem_hold = 0;
    wait_idle(200, "bucket fill");
    check(lines_seen[0] == lines_before[0] + 1 && lines_seen[2] == lines_before[2] + 1,
          "each bucket waiter gets the line once");
    check(last_deliv_cyc[0] > last_deliv_cyc[1] && last_deliv_cyc[0] > last_deliv_cyc[3],
          "bucket waiters are answered after the PTE waiters");
    // A valid line answers a bucket request at once
    req_bucket(4, line);
    wait_idle(50, "bucket hit");
    check(last_status[4] == ALB_LB_HIT && lines_seen[4] == lines_before[4] + 1,
          "bucket request on a valid line hits");
    // A filling line with the beat written is no hit for a bucket
    line = pool_line(44);
    lat_min = 4;
    lat_max = 4;
    beat_pct = 30;
    req(5, addr_of(line, 0));
    tick(10);
    req_bucket(6, line);
    wait_idle(300, "bucket on a partial line");
    check(last_status[6] == ALB_LB_WAIT, "bucket on a partial line waits");
    check(lines_seen[6] == lines_before[6] + 1, "bucket on a partial line gets the full line");
    // An error beat reaches the bucket waiter
    line = pool_line(45);
    beat_pct = 100;
    mem_hold = 1;
    err_pct = 100;
    req_bucket(7, line);
    tick(10);
    err_pct = 0;
    mem_hold = 0;
    wait_idle(300, "bucket error");
    check(errors[7] > 0, "bucket waiter of a failed line gets the error");
    rd_ready_pct = 80;
    beat_pct = 80;
    lat_min = 4;
    lat_max = 40;
  endtask

  // Drive a request and an invalidation in the next cycle: inv_kind 1 AtomicCompare, 2 snoop,
  // 3 INVAL ALL, 0 none
  task automatic drive_at(input int w, input longint addr, input bit do_req, input int inv_kind,
                          input longint inv_line);
    @(negedge clk);
    if (do_req) begin
      wbucket[w] = 0;
      waddr[w] = addr;
      we_lb_req_valid = 1'b1;
      we_lb_req_walk = w[ALB_WALK_W-1:0];
      we_lb_req_addr = addr[ALB_PA_W-1:0];
      we_lb_req_bucket = 1'b0;
      wstate[w] = W_REQ;
      wreq_cyc[w] = cyc;
      hist_valid[cyc%8] = 1;
      hist_walk[cyc%8] = w;
      hist_drop_ok[cyc%8] = 0;
    end
    if (inv_kind == 1 || inv_kind == 2) begin
      drv_inv = 1;
      drv_inv_line = inv_line;
    end
    if (inv_kind == 1) begin
      ax_lb_inv_valid = 1'b1;
      ax_lb_inv_line  = inv_line[ALB_LINE_W-1:0];
    end else if (inv_kind == 2) begin
      sn_lb_inv_valid = 1'b1;
      sn_lb_inv_line  = inv_line[ALB_LINE_W-1:0];
    end else if (inv_kind == 3) begin
      cq_inv_all = 1'b1;
    end
  endtask

  // Empty the buffer, so that the lines of a directed test are never chosen as victims
  task automatic flush();
    wait_idle(DRAIN_LIMIT, "flush");
    tick(80);
    drive_at(0, 0, 0, 3, 0);
    tick(4);
  endtask

  function automatic string inv_name(input int kind);
    return (kind == 1) ? "AtomicCompare" : (kind == 2) ? "snoop" : "INVAL ALL";
  endfunction

  // Ask for one PTE and wait for the walk to finish, then for the rest of the fill
  task automatic ask(input int w, input longint line, input int pte, input int expect_status,
                     input string what);
    req(w, addr_of(line, pte));
    wait_idle(400, what);
    check(last_status[w] == expect_status, $sformatf("%s: line %h answered %0d, expected %0d", what,
                                                     line, last_status[w], expect_status));
    tick(30);
  endtask

  task automatic quiet_memory();
    lat_min = 4;
    lat_max = 4;
    beat_pct = 100;
    rd_ready_pct = 100;
    err_pct = 0;
  endtask

  // Lines whose addresses differ in one bit have tags of their own
  task automatic t_neighbour_lines();
    longint line;
    longint other;
    int count_before;
    int bits[6] = '{0, 1, 2, 5, 17, ALB_LINE_W - 1};
    $display("[%0d] test: lines that differ in one address bit", cyc);
    quiet_memory();
    flush();
    line = POOL_BASE + 4000;
    ask(0, line, 3, ALB_LB_WAIT, "first line");
    foreach (bits[k]) begin
      other = line ^ (64'd1 << bits[k]);
      count_before = reads_of(other);
      ask(1, other, 3, ALB_LB_WAIT, $sformatf("line with bit %0d flipped", bits[k]));
      check(reads_of(other) == count_before + 1, $sformatf(
            "line with bit %0d flipped is read", bits[k]));
      ask(2, other, 6, ALB_LB_HIT, $sformatf("line with bit %0d flipped, once filled", bits[k]));
      ask(3, line, 6, ALB_LB_HIT, $sformatf("first line beside bit %0d", bits[k]));
    end
    count_before = reads_of(line);
    req_bucket(4, line ^ 64'd1);
    wait_idle(400, "bucket beside a valid line");
    check(last_status[4] == ALB_LB_HIT, "bucket on a filled neighbour line hits");
    req_bucket(5, line ^ 64'd8);
    wait_idle(400, "bucket on a missing neighbour line");
    check(last_status[5] == ALB_LB_WAIT && deliveries[5] > 0,
          "bucket on a missing neighbour line waits for its own fill");
    check(reads_of(line) == count_before, "first line not read again");
  endtask

  // An invalidation of a line leaves the lines beside it alone
  task automatic t_neighbour_inv();
    longint line;
    longint other;
    longint fresh;
    int count_before;
    $display("[%0d] test: invalidation of a line beside valid and filling lines", cyc);
    quiet_memory();
    for (int kind = 1; kind <= 2; kind++) begin
      flush();
      line = POOL_BASE + 4100 + 16 * kind;
      other = line ^ 64'd1;
      ask(0, line, 1, ALB_LB_WAIT, "fill the line");
      ask(1, other, 2, ALB_LB_WAIT, "fill its neighbour");
      count_before = reads_of(line);
      inv_now(other, kind == 2);
      tick(3);
      ask(2, line, 1, ALB_LB_HIT, $sformatf("line beside one invalidated by %s", inv_name(kind)));
      check(reads_of(line) == count_before, "line beside an invalidation is not read again");
      ask(3, other, 2, ALB_LB_WAIT, $sformatf("line invalidated by %s", inv_name(kind)));
      for (int b = 1; b < 4; b++) inv_now(line ^ (64'd1 << b), kind == 2);
      tick(3);
      ask(4, line, 5, ALB_LB_HIT, $sformatf(
          "line beside three lines invalidated by %s", inv_name(kind)));
      // A fill whose read has left is not poisoned by its neighbour's invalidation
      fresh = line + 64;
      mem_hold = 1;
      count_before = reads_of(fresh);
      req(5, addr_of(fresh, 4));
      tick(8);
      check(reads_of(fresh) == count_before + 1, "fill of the fresh line has left");
      inv_now(fresh ^ 64'd1, kind == 2);
      tick(3);
      mem_hold = 0;
      wait_idle(400, "fill beside an invalidation");
      tick(30);
      check(reads_of(fresh) == count_before + 1, $sformatf(
            "fill beside a line invalidated by %s is read once", inv_name(kind)));
      ask(6, fresh, 0, ALB_LB_HIT, "fill beside an invalidation completes");
    end
  endtask

  // An invalidation arriving with a request or in its decision cycle withholds a hit on its
  // own line only
  task automatic t_inv_same_cycle();
    longint line;
    longint other;
    int req_at;
    $display("[%0d] test: invalidation in the request and decision cycles", cyc);
    quiet_memory();
    for (int kind = 1; kind <= 3; kind++) begin
      for (int at = 0; at < 2; at++) begin
        flush();
        line = POOL_BASE + 4200 + 16 * kind + 4 * at;
        other = line ^ 64'd1;
        ask(0, line, 2, ALB_LB_WAIT, "fill the line");
        ask(1, other, 3, ALB_LB_WAIT, "fill its neighbour");
        ask(2, line, 2, ALB_LB_HIT, "line valid");
        if (kind != 3) begin
          // Neighbour invalidated with the request, or one cycle after it
          drive_at(3, addr_of(line, 5), 1, (at == 0) ? kind : 0, other);
          req_at = wreq_cyc[3];
          if (at == 1) drive_at(0, 0, 0, kind, other);
          while (cyc <= req_at + 2) @(negedge clk);
          check(last_status_cyc[3] == req_at + 2 && last_status[3] == ALB_LB_HIT, $sformatf(
                "%s of the neighbour line %s withholds no hit (answer %0d)", inv_name(kind),
                (at == 0) ? "with the request" : "in the decision cycle", last_status[3]));
          wait_idle(400, "request beside an invalidation");
          tick(30);
        end
        // Own line invalidated with the request, or one cycle after it
        drive_at(4, addr_of(line, 6), 1, (at == 0) ? kind : 0, line);
        req_at = wreq_cyc[4];
        if (at == 1) drive_at(0, 0, 0, kind, line);
        while (cyc <= req_at + 2) @(negedge clk);
        check(last_status_cyc[4] == req_at + 2 && last_status[4] != ALB_LB_HIT, $sformatf(
              "%s of the line %s withholds the hit (answer %0d)", inv_name(kind),
              (at == 0) ? "with the request" : "in the decision cycle", last_status[4]));
        wait_idle(2000, "request with its own line invalidated");
        tick(30);
      end
    end
  endtask

  // A filling line invalidated in the previous cycle is no hit for a beat it already holds
  task automatic t_inv_partial();
    longint line;
    int count_before;
    int req_at;
    $display("[%0d] test: request for a written beat of a line just invalidated", cyc);
    quiet_memory();
    for (int kind = 1; kind <= 2; kind++) begin
      flush();
      line = POOL_BASE + 4600 + 16 * kind;
      count_before = reads_of(line);
      req(0, addr_of(line, 2));
      while (wstate[0] != W_IDLE || dq.size() > 0) @(negedge clk);
      mem_hold = 1;
      tick(4);
      drive_at(0, 0, 0, kind, line);
      drive_at(1, addr_of(line, 3), 1, 0, 0);
      req_at = wreq_cyc[1];
      while (cyc <= req_at + 2) @(negedge clk);
      check(last_status_cyc[1] == req_at + 2 && last_status[1] == ALB_LB_WAIT, $sformatf(
            "written beat of a line invalidated by %s one cycle earlier waits (answer %0d)",
            inv_name(kind), last_status[1]));
      mem_hold = 0;
      wait_idle(400, "refill after the invalidation");
      tick(30);
      check(reads_of(line) == count_before + 2, "invalidated fill is read again once");
    end
  endtask

  // Reads refused by the memory master wait in the queue, rotate, keep their address, and are
  // not poisoned by an invalidation before they leave
  task automatic t_read_queue();
    localparam int NQ = 6;
    longint lines[NQ + 2];
    int count_before[NQ + 2];
    int reads_before;
    int pte;
    int offered[longint];
    longint at_head;
    $display("[%0d] test: invalidation of reads queued behind refused reads", cyc);
    quiet_memory();
    flush();
    rd_ready_pct = 0;
    tick(2);
    reads_before = reads_seen;
    for (int i = 0; i < NQ + 2; i++) begin
      lines[i] = POOL_BASE + 4400 + ((i % 2) ? (i - 1) * 8 + 1 : i * 8);
      count_before[i] = reads_of(lines[i]);
    end
    for (int i = 0; i < NQ; i++) req(i, addr_of(lines[i], (3 * i + 1) % 8));
    for (int n = 0; n < 3 * NQ + 10; n++) begin
      @(negedge clk);
      if (lb_ax_rd_valid) offered[lb_ax_rd_addr >> ALB_LINE_SHIFT] = 1;
    end
    for (int i = 0; i < NQ; i++) begin
      check(wstate[i] == W_WAIT, $sformatf("walk %0d waits behind refused reads", i));
      check(offered.exists(lines[i]), $sformatf("refused read of line %0d offered in turn", i));
    end
    check(reads_seen == reads_before, "no read taken while the memory refuses");
    // Invalidate the read at the head of the queue, then one behind it
    @(negedge clk);
    at_head = lb_ax_rd_addr >> ALB_LINE_SHIFT;
    check(lb_ax_rd_valid, "queued read offered");
    inv_now(at_head, 0);
    tick(2);
    @(negedge clk);
    for (int i = 0; i < NQ; i++) begin
      if (lines[i] != at_head && lines[i] != (lb_ax_rd_addr >> ALB_LINE_SHIFT)) begin
        inv_now(lines[i], 1);
        break;
      end
    end
    tick(2);
    for (int i = 0; i < NQ; i++) begin
      if (lines[i] != at_head) inv_now(lines[i], i % 2);
    end
    // Invalidate a new allocation with its request, and one in its decision cycle
    pte = 7;
    drive_at(NQ, addr_of(lines[NQ], pte), 1, 1, lines[NQ]);
    drive_at(NQ + 1, addr_of(lines[NQ+1], pte), 1, 0, 0);
    drive_at(0, 0, 0, 2, lines[NQ+1]);
    tick(20);
    check(reads_seen == reads_before, "no read taken while the memory refuses");
    rd_ready_pct = 40;
    wait_idle(2000, "queued reads");
    tick(40);
    for (int i = 0; i < NQ + 2; i++) begin
      check(reads_of(lines[i]) == count_before[i] + 1, $sformatf(
            "line %0d invalidated before its read left is read once (read %0d times)", i,
            reads_of(lines[i]) - count_before[i]));
      check(line_crit[lines[i]] == ((i < NQ) ? ((3 * i + 1) % 8) / 2 : pte / 2), $sformatf(
            "read of line %0d starts at the beat of its PTE", i));
      check(deliveries[i] > 0, $sformatf("walk %0d got its beat", i));
    end
    quiet_memory();
  endtask

  task automatic t_random();
    $display("[%0d] test: random traffic, %0d cycles", cyc, RANDOM_CYCLES);
    lat_min = 2;
    lat_max = 60;
    beat_pct = 70;
    rd_ready_pct = 70;
    err_pct = 1;
    abandon_pct = 2;
    leave_pct = 2;
    inv_pct = 20;
    inv_all_pct = 5;
    drop_pct = 10;
    gen_en = 1;
    for (int k = 0; k < RANDOM_CYCLES / 10000; k++) begin
      tick(10000);
      $display("[%0d] random: answers hit %0d wait %0d retry %0d, reads %0d, invalidations %0d",
               cyc, rsp_count[0], rsp_count[1], rsp_count[2], reads_seen, inv_count);
    end
    gen_en = 0;
    abandon_pct = 0;
    leave_pct = 0;
    inv_pct = 0;
    inv_all_pct = 0;
    drop_pct = 0;
    $display("[%0d] random: %0d requests withdrawn, %0d waits left", cyc, drops, leaves);
    wait_idle(DRAIN_LIMIT, "random drain");
  endtask

  task automatic t_retry_random();
    $display("[%0d] test: random traffic over more lines than the buffer with slow memory", cyc);
    lat_min = 100;
    lat_max = 300;
    abandon_pct = 10;
    gen_en = 1;
    gen_pct = 90;
    tick(20000);
    $display("[%0d] random: answers hit %0d wait %0d retry %0d, wakes %0d", cyc, rsp_count[0],
             rsp_count[1], rsp_count[2], wake_count);
    check(rsp_count[2] > 0, "RETRY seen under random traffic");
    gen_en = 0;
    abandon_pct = 0;
    wait_idle(DRAIN_LIMIT, "slow drain");
    lat_min = 4;
    lat_max = 40;
    gen_pct = 60;
  endtask

  // Reset in mid-traffic, then ask in the first cycle out of reset
  task automatic t_reset();
    longint line;
    int w0;
    $display("[%0d] test: reset under traffic", cyc);
    lat_min = 2;
    lat_max = 60;
    gen_en = 1;
    inv_pct = 20;
    abandon_pct = 2;
    tick(rnd_range(3000, 1000));
    @(negedge clk);
    rst_n = 1'b0;
    gen_en = 0;
    inv_pct = 0;
    abandon_pct = 0;
    err_pct = 0;
    clear_inputs();
    rds.delete();
    dq.delete();
    drv_valid = 0;
    drv1_valid = 0;
    drv_inv   = 0;
    for (int w = 0; w < NW; w++) begin
      wstate[w] = W_IDLE;
      wrepeat[w] = 0;
      wbucket[w] = 0;
      ign_until[w] = -1;
    end
    for (int i = 0; i < 8; i++) hist_valid[i] = 0;
    clear_read_model();
    repeat (3) @(negedge clk);
    line = pool_line(0);
    w0 = 3;
    rst_n = 1'b1;
    waddr[w0] = addr_of(line, 4);
    we_lb_req_valid = 1'b1;
    we_lb_req_walk = w0[ALB_WALK_W-1:0];
    we_lb_req_addr = waddr[w0][ALB_PA_W-1:0];
    wstate[w0] = W_REQ;
    wreq_cyc[w0] = cyc;
    hist_valid[cyc%8] = 1;
    hist_walk[cyc%8] = w0;
    hist_drop_ok[cyc%8] = 0;
    @(posedge clk);
    wait_idle(300, "first request after reset");
    check(last_status[w0] == ALB_LB_WAIT, "first request after reset misses");
    tick(100);
    req(4, addr_of(line, 5));
    wait_idle(100, "hit after reset");
    check(last_status[4] == ALB_LB_HIT, "line filled after reset hits");
    gen_en = 1;
    tick(3000);
    gen_en = 0;
    wait_idle(DRAIN_LIMIT, "traffic after reset");
  endtask

  task automatic clear_inputs();
    we_lb_req_valid = 0;
    we_lb_req_walk = 0;
    we_lb_req_addr = 0;
    we_lb_req_bucket = 0;
    we_lb_req_keep = 1;
    ax_lb_rd_ready = 0;
    ax_lb_r_valid = 0;
    ax_lb_r_tag = 0;
    ax_lb_r_data = 0;
    ax_lb_r_beat = 0;
    ax_lb_r_last = 0;
    ax_lb_r_err = 0;
    ax_lb_inv_valid = 0;
    ax_lb_inv_line = 0;
    sn_lb_inv_valid = 0;
    sn_lb_inv_line = 0;
    cq_inv_all = 0;
    we_lb_leave = '0;
  endtask

  // A walk leaves the wait of a poisoned fill, and the line is released at its last beat instead
  // of read again; a walk leaves in the cycle of its beat; bucket waiters leave
  task automatic t_leave();
    longint line;
    int tag;
    int count;
    int reads_before;
    int deliv_before;
    int lines_before;
    $display("[%0d] test: walks leave their waits", cyc);
    quiet_memory();
    line = pool_line(30);
    mem_hold = 1;
    req(9, addr_of(line, 2));
    tick(10);
    tag = -1;
    for (int t = 0; t < 32; t++) if (rd_tag_cyc[t] > wreq_cyc[9]) tag = t;
    check(tag >= 0, "leave: fill issued");
    count = (tag >= 0) ? rd_tag_count[tag] : 0;
    reads_before = reads_of(line);
    deliv_before = deliveries[9];
    inv_now(line, 1);
    tick(3);
    check(lb_we_wait_poison[9], "leave: a walk on a poisoned fill is flagged");
    leave_req[9] = 1;
    tick(3);
    check(!lb_we_wait_poison[9] && wstate[9] == W_IDLE, "leave: the flag falls after the leave");
    mem_hold = 0;
    tick(60);
    check(reads_of(line) == reads_before && rd_tag_count[tag] == count,
          "leave: a poisoned fill with no waiter left is not read again");
    check(deliveries[9] == deliv_before, "leave: nothing reaches the walk that left");
    check(u_dut.lb_id_own == '0, "leave: the poisoned fill frees its read ID");
    ask(10, line, 2, ALB_LB_WAIT, "leave: released line");

    // Leave in the cycle that the walk's beat is at the port; another walk on the beat takes it
    line = pool_line(31);
    mem_hold = 1;
    req(11, addr_of(line, 5));
    req(12, addr_of(line, 4));
    tick(10);
    deliv_before = deliveries[11];
    leave_hook = 11;
    leave_hook_last = 0;
    mem_hold = 0;
    wait_idle(200, "leave on the beat");
    check(leave_hook < 0 && deliveries[11] == deliv_before, "leave: a beat at the port in the "
                                                             + "cycle of the leave is not delivered");
    check(last_deliv_cyc[12] == leave_beat_cyc + 1, "leave: the other walk on the beat takes it");
    tick(20);

    // Bucket waiters leave before the line completes and in the cycle of its last beat
    line = pool_line(32);
    mem_hold = 1;
    req_bucket(13, line);
    req_bucket(14, line);
    req_bucket(15, line);
    tick(10);
    lines_before = lines_seen[13] + lines_seen[14];
    leave_req[13] = 1;
    tick(2);
    leave_hook = 14;
    leave_hook_last = 1;
    mem_hold = 0;
    wait_idle(200, "bucket leave");
    check(leave_hook < 0 && lines_seen[13] + lines_seen[14] == lines_before,
          "leave: bucket waiters that left get no line");
    check(wstate[15] == W_IDLE && last_deliv_cyc[15] > leave_beat_cyc,
          "leave: the bucket waiter that stayed gets the line");
    tick(20);
    lat_min = 4;
    lat_max = 40;
    beat_pct = 80;
    rd_ready_pct = 80;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) rng_state = seed;
    for (int w = 0; w < NW; w++) begin
      wstate[w] = W_IDLE;
      ign_until[w] = -1;
      deliveries[w] = 0;
      errors[w] = 0;
      wdone[w] = 0;
      wrepeat[w] = 0;
      wbucket[w] = 0;
      lines_seen[w] = 0;
      last_deliv_cyc[w] = -1;
    end
    for (int t = 0; t < 32; t++) begin
      rd_tag_cyc[t] = -1;
      rd_tag_count[t] = 0;
      first_beat_cyc[t] = -1;
    end
    for (int i = 0; i < 8; i++) begin
      hist_valid[i] = 0;
      hist_drop_ok[i] = 0;
    end
    for (int i = 0; i < 4; i++) rsp_count[i] = 0;
    clear_inputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    rd_ready_pct = 100;
    t_hit_miss();
    rd_ready_pct = 80;
    beat_pct = 80;
    lat_min = 4;
    lat_max = 40;
    t_drop();
    t_many_waiters();
    t_retry();
    rd_ready_pct = 80;
    t_error();
    t_inv_valid(0);
    t_inv_valid(1);
    t_inv_fill(0);
    t_inv_fill(1);
    t_inv_all();
    t_poison_all();
    t_bucket();
    t_neighbour_lines();
    t_neighbour_inv();
    t_inv_same_cycle();
    t_inv_partial();
    t_read_queue();
    t_leave();
    rd_ready_pct = 80;
    lat_min = 4;
    lat_max = 40;
    beat_pct = 80;
    bucket_pct = 25;
    t_retry_random();
    t_random();
    t_reset();
    // Count the failed assertions of the bound checkers
    fails += alb_chk_pkg::failures();
    $display("line_buf: %0d checks passed, %0d failed", passes, fails);
    if (fails != 0) $fatal(1, "line_buf failed");
    $finish;
  end

endmodule
