// Fault queue unit test

module tb_faultq;

  // The shared include files define more than the testbench uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Depth of the unit's queue of record writes
  localparam int Q_N = 16;

  // Rings: the fault ring and the page-request ring
  localparam int FQ = 0;
  localparam int PRQ = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic pb_fq_rec_valid;
  logic [ALB_CLI_W-1:0] pb_fq_rec_client;
  logic [ALB_TAG_W-1:0] pb_fq_rec_tag;
  logic [ALB_CTXID_W-1:0] pb_fq_rec_ctxid;
  logic [ALB_VA_W-1:0] pb_fq_rec_va;
  logic [ALB_ACC_W-1:0] pb_fq_rec_acc;
  logic [ALB_FAULT_W-1:0] pb_fq_rec_cause;
  logic [ALB_LEVEL_W-1:0] pb_fq_rec_level;
  logic pb_fq_rec_s2;
  logic [ALB_GPA_W-1:0] pb_fq_rec_gpa;
  logic [ALB_PA_W-1:0] pb_fq_rec_addr;
  logic pb_fq_rec_prq;
  logic [ALB_STAG_W-1:0] pb_fq_rec_stag;
  logic pb_fq_prq_ovf;
  logic fq_pb_prq_room;
  logic fq_pb_prq_err_valid;
  logic [ALB_STAG_W-1:0] fq_pb_prq_err_stag;
  logic [ALB_PA_W-1:0] rg_fq_base;
  logic [ALB_RING_LOG2_W-1:0] rg_fq_log2;
  logic [ALB_RING_IDX_W-1:0] rg_fq_head;
  logic rg_fq_en;
  logic rg_fq_ring_clr;
  logic [ALB_RING_IDX_W-1:0] fq_rg_tail;
  logic fq_rg_ovf;
  logic fq_rg_err;
  logic [ALB_PA_W-1:0] rg_prq_base;
  logic [ALB_RING_LOG2_W-1:0] rg_prq_log2;
  logic [ALB_RING_IDX_W-1:0] rg_prq_head;
  logic rg_prq_en;
  logic rg_prq_ring_clr;
  logic [ALB_RING_IDX_W-1:0] fq_rg_prq_tail;
  logic fq_rg_prq_ovf;
  logic fq_rg_prq_err;
  logic fq_rg_prq_busy;
  logic fq_ax_wr_valid;
  logic ax_fq_wr_ready;
  logic [ALB_PA_W-1:0] fq_ax_wr_addr;
  logic [2*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  logic fq_ax_wr_beats;
  logic [2*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  logic ax_fq_wr_done;
  logic ax_fq_wr_err;

  alb_faultq u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .pb_fq_rec_prq      (pb_fq_rec_prq),
      .pb_fq_rec_stag     (pb_fq_rec_stag),
      .pb_fq_prq_ovf      (pb_fq_prq_ovf),
      .fq_pb_prq_room     (fq_pb_prq_room),
      .fq_pb_prq_err_valid(fq_pb_prq_err_valid),
      .fq_pb_prq_err_stag (fq_pb_prq_err_stag),
      .rg_fq_base         (rg_fq_base),
      .rg_fq_log2         (rg_fq_log2),
      .rg_fq_head         (rg_fq_head),
      .rg_fq_en           (rg_fq_en),
      .rg_fq_ring_clr     (rg_fq_ring_clr),
      .fq_rg_tail         (fq_rg_tail),
      .fq_rg_ovf          (fq_rg_ovf),
      .fq_rg_err          (fq_rg_err),
      .rg_prq_base        (rg_prq_base),
      .rg_prq_log2        (rg_prq_log2),
      .rg_prq_head        (rg_prq_head),
      .rg_prq_en          (rg_prq_en),
      .rg_prq_ring_clr    (rg_prq_ring_clr),
      .fq_rg_prq_tail     (fq_rg_prq_tail),
      .fq_rg_prq_ovf      (fq_rg_prq_ovf),
      .fq_rg_prq_err      (fq_rg_prq_err),
      .fq_rg_prq_busy     (fq_rg_prq_busy),
      .fq_ax_wr_valid     (fq_ax_wr_valid),
      .ax_fq_wr_ready     (ax_fq_wr_ready),
      .fq_ax_wr_addr      (fq_ax_wr_addr),
      .fq_ax_wr_data      (fq_ax_wr_data),
      .fq_ax_wr_beats     (fq_ax_wr_beats),
      .fq_ax_wr_strb      (fq_ax_wr_strb),
      .ax_fq_wr_done      (ax_fq_wr_done),
      .ax_fq_wr_err       (ax_fq_wr_err)
  );

  // Check counters
  int n_pass = 0;
  int n_fail = 0;
  longint cycle = 0;

  function automatic void check(bit cond, string msg);
    if (cond) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 40) $display("FAIL [cycle %0d] %s", cycle, msg);
    end
  endfunction

  // Records, each named by a sequence number carried in VA bits 31:12
  typedef struct {
    logic [3:0] client;
    logic [7:0] tag;
    logic [15:0] ctxid;
    logic [63:0] va;
    logic [1:0] acc;
    logic [3:0] cause;
    logic [2:0] level;
    bit s2;
    logic [58:0] gpa;
    logic [55:0] addr;
    bit prq;
    logic [13:0] stag;
  } rec_t;

  // Fate of a record
  typedef enum int {
    F_SENT,
    F_OFF,
    F_WRITTEN,
    F_DONE,
    F_LOST
  } fate_t;

  rec_t recs[int];
  fate_t fate[int];
  bit had_error[int];
  int writes_of[int];
  int seq_of_stag[int];
  int seq_next = 1;

  // Spec layout of a record in memory
  function automatic logic [255:0] layout(rec_t r);
    logic [255:0] d = '0;
    d[3:0] = r.cause;
    d[5:4] = r.acc;
    d[6] = r.s2;
    d[7] = r.prq;
    d[11:8] = r.client;
    d[14:12] = r.level;
    d[23:16] = r.tag;
    d[47:32] = r.ctxid;
    d[61:48] = r.prq ? r.stag : 14'h0;
    d[127:64] = {r.va[63:12], 12'h000};
    // A GPA equal to the VA in bits 58:12 is the VA of a bare first stage, whole
    if (r.s2 && (r.gpa[58:12] == r.va[58:12])) d[191:128] = {r.va[63:12], 12'h000};
    else d[191:128] = r.s2 ? 64'(r.gpa) : 64'h0;
    d[255:192] = 64'(r.addr);
    return d;
  endfunction

  function automatic int seq_of(logic [255:0] d);
    return int'(d[95:76]);
  endfunction

  // Stimulus knobs
  int send_rate = 30;
  int prq_rate = 0;
  int ready_rate = 70;
  int b_min = 1;
  int b_max = 20;
  int err_rate = 0;
  bit b_hold = 1'b0;
  int consume_rate = 20;
  bit consume = 1'b1;
  bit sending = 1'b0;
  int err_seq = 0;
  int err_seq_redone = 0;
  bit slot_check = 1'b1;
  bit room_model = 1'b0;
  bit room_ignored = 1'b0;
  int prq_refused = 0;

  // Record driver, deciding each page request on the room of the same cycle as the pending
  // buffer does, after the ring settings of that cycle have settled
  always begin
    @(negedge clk);
    #1;
    pb_fq_prq_ovf = 1'b0;
    if (!rst_n) begin
      pb_fq_rec_valid = 1'b0;
      pb_fq_rec_prq = 1'b0;
    end else if (sending && $urandom_range(1, 100) <= send_rate) begin
      rec_t r;
      int   s;
      s = seq_next++;
      r.client = 4'($urandom);
      r.tag = 8'($urandom);
      r.ctxid = 16'($urandom);
      r.va = {32'($urandom), 20'(s), 12'($urandom)};
      r.acc = 2'($urandom);
      r.cause = 4'($urandom_range(1, 5));
      r.level = 3'($urandom);
      r.s2 = 1'($urandom);
      r.gpa = {27'($urandom), 32'($urandom)};
      // Give every eighth record the GPA of a bare first stage, its VA
      if (s % 8 == 0) r.gpa = {r.va[58:12], 12'h000};
      r.addr = {24'($urandom), 32'($urandom)};
      r.prq = $urandom_range(1, 100) <= prq_rate;
      r.stag = 14'(s);
      // Answer a page request refused for room as a fault, with the page-request overflow
      if (r.prq && !fq_pb_prq_room && !room_ignored) begin
        r.prq = 1'b0;
        pb_fq_prq_ovf = 1'b1;
        prq_refused++;
      end
      recs[s] = r;
      fate[s] = F_SENT;
      if (r.prq) seq_of_stag[int'(r.stag)] = s;
      pb_fq_rec_valid = 1'b1;
      pb_fq_rec_prq = r.prq;
      // A fault record's stall tag is random and must not reach the record
      pb_fq_rec_stag = r.prq ? r.stag : 14'($urandom);
      pb_fq_rec_client = r.client;
      pb_fq_rec_tag = r.tag;
      pb_fq_rec_ctxid = r.ctxid;
      pb_fq_rec_va = r.va;
      pb_fq_rec_acc = r.acc;
      pb_fq_rec_cause = r.cause;
      pb_fq_rec_level = r.level;
      pb_fq_rec_s2 = r.s2;
      pb_fq_rec_gpa = r.gpa;
      pb_fq_rec_addr = r.addr;
    end else begin
      pb_fq_rec_valid = 1'b0;
      pb_fq_rec_prq = 1'bx;
    end
  end

  // Note the fault records that arrive while the fault ring has been off for two cycles
  // The unit registers a record and checks it in the next cycle.
  int arriving_seq = 0;
  logic valid_q;
  logic en_q;
  logic load_prq_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      arriving_seq = 0;
      en_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      if (arriving_seq != 0 && !recs[arriving_seq].prq && !rg_fq_en && !en_q &&
          fate[arriving_seq] == F_SENT) begin
        fate[arriving_seq] = F_OFF;
      end
      arriving_seq = pb_fq_rec_valid ? int'(pb_fq_rec_va[31:12]) : 0;

      // Load no fault-ring write while that ring is off
      if (fq_ax_wr_valid && !valid_q && !fq_ax_wr_data[7]) check(en_q, "write loaded while the queue is off");
      en_q <= rg_fq_en;
      valid_q <= fq_ax_wr_valid;
    end
  end

  // Rings as software set them up
  logic [15:0] head[2];
  logic [55:0] base[2];
  logic [4:0] log2[2];

  function automatic logic [15:0] mask_of(logic [4:0] l2);
    return 16'((32'd1 << l2) - 1);
  endfunction

  function automatic logic [15:0] tail_of(int r);
    return (r == PRQ) ? fq_rg_prq_tail : fq_rg_tail;
  endfunction

  // Write port and B channel model, answering in order after a random delay
  typedef struct {
    logic [55:0] addr;
    logic [255:0] data;
    longint due;
    bit err;
  } wr_t;

  wr_t wq[$];
  logic [255:0] mem[longint];
  int writes = 0;
  int b_errors = 0;
  int ovf_seen = 0;
  int err_seen = 0;
  int prq_ovf_seen = 0;
  int prq_err_seen = 0;
  int commits[2];
  logic done_prq;

  always @(posedge clk) begin
    if (!rst_n) begin
      ax_fq_wr_ready <= 1'b0;
      ax_fq_wr_done <= 1'b0;
      ax_fq_wr_err <= 1'b0;
      done_prq <= 1'b0;
      wq.delete();
    end else begin
      if (fq_ax_wr_valid && ax_fq_wr_ready) begin
        wr_t w;
        longint last_due;
        int s;
        int r;
        w.addr = fq_ax_wr_addr;
        w.data = fq_ax_wr_data;
        r = w.data[7] ? PRQ : FQ;
        last_due = (wq.size() != 0) ? wq[$].due : 0;
        w.due = cycle + longint'($urandom_range(b_min, b_max));
        if (w.due <= last_due) w.due = last_due + 1;
        w.err = $urandom_range(1, 100) <= err_rate;
        s = seq_of(w.data);
        if ((s == err_seq || s == err_seq_redone) && !writes_of.exists(s)) w.err = 1'b1;
        writes_of[s] = writes_of.exists(s) ? writes_of[s] + 1 : 1;
        wq.push_back(w);
        writes++;

        // Write only into the record's own ring, never over a committed record not yet read
        if (slot_check) begin
          automatic longint off = longint'(w.addr) - longint'(base[r]);
          automatic logic [15:0] slot = 16'(off / 32);
          check(off >= 0 && off < 32 * (longint'(1) << log2[r]), $sformatf(
                "ring %0d record write at %h outside the ring", r, w.addr));
          check(((slot - head[r]) & mask_of(log2[r])) >= ((tail_of(r) - head[r]) & mask_of(log2[r])),
                $sformatf("ring %0d record write into slot %0d, between the head %0d and the tail %0d",
                          r, slot, head[r], tail_of(r)));
        end
        check(recs.exists(s), $sformatf("write of an unknown record %0d", s));
        if (recs.exists(s)) begin
          check(w.data == layout(recs[s]), $sformatf(
                "record %0d layout: %h, expected %h", s, w.data, layout(recs[s])));
          check(recs[s].prq || fate[s] != F_OFF, $sformatf("record %0d written although the queue was off", s));
          check(fate[s] != F_DONE, $sformatf("record %0d written after it was committed", s));
          check(fate[s] != F_LOST, $sformatf("record %0d written after its error was reported", s));
          if (fate[s] != F_OFF) fate[s] = F_WRITTEN;
        end
        check(fq_ax_wr_beats && (&fq_ax_wr_strb), "two beats, every strobe");
      end
      ax_fq_wr_ready <= $urandom_range(1, 100) <= ready_rate;

      // Answer the oldest write when due
      ax_fq_wr_done <= 1'b0;
      ax_fq_wr_err  <= 1'bx;
      if (!b_hold && wq.size() != 0 && wq[0].due <= cycle) begin
        wr_t w;
        w = wq.pop_front();
        ax_fq_wr_done <= 1'b1;
        ax_fq_wr_err  <= w.err;
        done_prq <= w.data[7];
        if (w.err) begin
          b_errors++;
          had_error[seq_of(w.data)] = 1'b1;
        end else begin
          mem[longint'(w.addr)] = w.data;
        end
      end
    end
  end

  // Software side of both rings: commits seen at the tail, records read at the head
  int committed_q0[$];
  int committed_q1[$];
  int last_commit[2];
  logic [15:0] tail_seen[2];
  logic [55:0] base_q[2];
  logic [4:0] log2_q[2];
  logic clr_q[2];

  task automatic commit_step(int r);
    logic [15:0] t = tail_of(r);
    if (t != tail_seen[r]) begin
      automatic longint a = longint'(base_q[r]) + 32 * longint'(tail_seen[r]);
      check(t == ((tail_seen[r] + 1) & mask_of(log2_q[r])), $sformatf(
            "ring %0d tail steps by one: %0d after %0d", r, t, tail_seen[r]));
      check(mem.exists(a), $sformatf("ring %0d slot %0d committed without an OKAY write at %h", r,
                                     tail_seen[r], a));
      if (mem.exists(a)) begin
        automatic int s = seq_of(mem[a]);
        check(s > last_commit[r], $sformatf(
              "ring %0d record %0d committed after record %0d, out of order", r, s, last_commit[r]));
        check(fate.exists(s) && fate[s] == F_WRITTEN, $sformatf(
              "record %0d committed from fate %0d", s, fate.exists(s) ? int'(fate[s]) : -1));
        if (recs.exists(s)) begin
          check(recs[s].prq == (r == PRQ), $sformatf("record %0d committed in ring %0d", s, r));
          check(mem[a] == layout(recs[s]), $sformatf("slot %0d holds record %0d intact", tail_seen[r], s));
        end
        check(t != head[r], $sformatf("ring %0d commit into a full ring at slot %0d", r, tail_seen[r]));
        fate[s] = F_DONE;
        last_commit[r] = s;
        if (r == PRQ) committed_q1.push_back(s);
        else committed_q0.push_back(s);
        commits[r]++;
      end
      tail_seen[r] = t;
    end
  endtask

  bit prq_setup = 1'b0;

  task automatic read_step(int r);
    if (consume && !(r == PRQ && prq_setup) && head[r] != tail_seen[r] && $urandom_range(1, 100) <= consume_rate) begin
      automatic longint a = longint'(base[r]) + 32 * longint'(head[r]);
      automatic int n = (r == PRQ) ? committed_q1.size() : committed_q0.size();
      check(mem.exists(a) && n != 0, $sformatf("ring %0d slot %0d readable", r, head[r]));
      if (mem.exists(a) && n != 0) begin
        automatic int s = (r == PRQ) ? committed_q1.pop_front() : committed_q0.pop_front();
        check(mem[a] == layout(recs[s]), $sformatf(
              "ring %0d slot %0d holds record %0d when read, found record %0d", r, head[r], s,
              seq_of(mem[a])));
      end
      head[r] = (head[r] + 1) & mask_of(log2[r]);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) begin
        tail_seen[r] = 0;
        head[r] = 0;
        last_commit[r] = 0;
        clr_q[r] = 1'b0;
      end
      committed_q0.delete();
      committed_q1.delete();
    end else begin
      for (int r = 0; r < 2; r++) begin
        if (clr_q[r]) begin
          // Ring cleared at the last edge
          check(tail_of(r) == 0, $sformatf("ring %0d tail zero after a ring clear", r));
          tail_seen[r] = 0;
          if (r == PRQ) committed_q1.delete();
          else committed_q0.delete();
        end else begin
          commit_step(r);
          if (!(r == FQ ? rg_fq_ring_clr : rg_prq_ring_clr)) read_step(r);
        end
      end

      // A failed page-request write names its record once
      if (fq_pb_prq_err_valid) begin
        automatic int s = seq_of_stag.exists(int'(fq_pb_prq_err_stag)) ?
            seq_of_stag[int'(fq_pb_prq_err_stag)] : -1;
        check(fq_rg_prq_err, "page-request error report without PRQ_STATUS.ERR");
        check(s > 0 && fate[s] == F_WRITTEN && had_error.exists(s), $sformatf(
              "page-request error report for stall tag %h, record %0d fate %0d", fq_pb_prq_err_stag,
              s, (s > 0) ? int'(fate[s]) : -1));
        if (s > 0) fate[s] = F_LOST;
      end

      // A ring turned off loses every page-request record not yet committed
      if (!rg_prq_en) begin
        foreach (fate[s]) begin
          if (recs[s].prq && (fate[s] == F_SENT || fate[s] == F_WRITTEN)) fate[s] = F_OFF;
        end
      end
    end
    if (rst_n && fq_rg_ovf) ovf_seen++;
    if (rst_n && fq_rg_err) err_seen++;
    if (rst_n && fq_rg_prq_ovf) prq_ovf_seen++;
    if (rst_n && fq_rg_prq_err) prq_err_seen++;
    clr_q[FQ] = rst_n && rg_fq_ring_clr;
    clr_q[PRQ] = rst_n && rg_prq_ring_clr;
    base_q = base;
    log2_q = log2;
    rg_fq_head <= head[FQ];
    rg_prq_head <= head[PRQ];
  end

  // Model of the queue for the page-request room, in phases without errors or clears
  int m_live;
  int m_cnt[2];
  logic m_in_valid;
  logic m_in_prq;
  int room_checks = 0;

  always @(posedge clk) begin
    if (!rst_n || !room_model) begin
      m_live = 0;
      m_cnt[FQ] = 0;
      m_cnt[PRQ] = 0;
      m_in_valid = 1'b0;
      m_in_prq = 1'b0;
    end else begin
      automatic int used_fq = int'((fq_rg_tail - rg_fq_head) & mask_of(rg_fq_log2));
      automatic int used_prq = int'((fq_rg_prq_tail - rg_prq_head) & mask_of(rg_prq_log2));
      automatic bit take;
      automatic bit room;
      take = m_in_valid && rg_fq_en && rg_prq_en && (m_live < Q_N) && (m_in_prq ?
          (used_prq + m_cnt[PRQ] < int'(mask_of(rg_prq_log2))) :
          (used_fq + m_cnt[FQ] < int'(mask_of(rg_fq_log2))));
      room = rg_prq_en && (m_live + int'(take) < Q_N) &&
          (used_prq + m_cnt[PRQ] + int'(take && m_in_prq) < int'(mask_of(rg_prq_log2)));
      check(fq_pb_prq_room === room, $sformatf(
            "room %b against the model's %b: %0d queued, %0d page requests, %0d used, in %b/%b",
            fq_pb_prq_room, room, m_live, m_cnt[PRQ], used_prq, m_in_valid, m_in_prq));
      room_checks++;
      if (take) begin
        m_live++;
        m_cnt[m_in_prq ? PRQ : FQ]++;
      end
      if (ax_fq_wr_done) begin
        m_live--;
        m_cnt[done_prq ? PRQ : FQ]--;
      end
      m_in_valid = pb_fq_rec_valid;
      m_in_prq = pb_fq_rec_valid && pb_fq_rec_prq;
    end
  end

  // Fault ring setup, as software does through the registers
  // The size, head and tail change together at the end of the FQ_LOG2 write.
  task automatic ring(logic [55:0] b, int l2);
    @(negedge clk);
    base[FQ] = b;
    rg_fq_base = b;
    rg_fq_ring_clr = 1'b1;
    @(negedge clk);
    rg_fq_ring_clr = 1'b0;
    log2[FQ] = 5'(l2);
    rg_fq_log2 = 5'(l2);
    head[FQ] = 0;
    committed_q0.delete();
  endtask

  // Page-request ring setup, as the registers allow it: off and idle, the base first, then the
  // size, head and tail together a cycle later
  task automatic prq_ring(logic [55:0] b, int l2, bit en_after);
    @(negedge clk);
    prq_setup = 1'b1;
    rg_prq_en = 1'b0;
    @(negedge clk);
    for (int k = 0; k < 50000 && fq_rg_prq_busy; k++) @(negedge clk);
    if (fq_rg_prq_busy) begin
      n_fail += alb_chk_pkg::failures() + 1;
      $fatal(1, "faultq: page-request ring busy for 50000 cycles, %0d checks passed, %0d failed", n_pass,
             n_fail);
    end
    base[PRQ] = b;
    rg_prq_base = b;
    @(negedge clk);
    rg_prq_ring_clr = 1'b1;
    @(negedge clk);
    rg_prq_ring_clr = 1'b0;
    log2[PRQ] = 5'(l2);
    rg_prq_log2 = 5'(l2);
    head[PRQ] = 0;
    committed_q1.delete();
    rg_prq_en = en_after;
    prq_setup = 1'b0;
  endtask

  // Wait until every accepted record has been written and answered
  task automatic drain();
    int idle = 0;
    int waited = 0;
    while (idle < 60 && waited < 50000) begin
      @(posedge clk);
      waited++;
      if (fq_ax_wr_valid || wq.size() != 0 || pb_fq_rec_valid) idle = 0;
      else idle++;
    end
    check(idle >= 60, "queue drains within 50000 cycles");
    if (idle < 60) begin
      n_fail += alb_chk_pkg::failures();
      $fatal(1, "faultq: queue stuck, %0d checks passed, %0d failed", n_pass, n_fail);
    end
  endtask

  task automatic clear_counts();
    fate.delete();
    had_error.delete();
    writes_of.delete();
    seq_of_stag.delete();
    ovf_seen = 0;
    err_seen = 0;
    prq_ovf_seen = 0;
    prq_err_seen = 0;
    prq_refused = 0;
    b_errors = 0;
    writes = 0;
  endtask

  // Every record sent was committed, lost to an error, dropped with OVF, or lost to a ring
  // turned off
  task automatic account(string phase, bit exact_ovf);
    int n_done[2] = '{0, 0};
    int n_lost[2] = '{0, 0};
    int n_never[2] = '{0, 0};
    int n_off[2] = '{0, 0};
    foreach (fate[s]) begin
      automatic int r = recs[s].prq ? PRQ : FQ;
      case (fate[s])
        F_DONE: n_done[r]++;
        F_OFF: n_off[r]++;
        F_SENT: n_never[r]++;
        F_LOST: n_lost[r]++;
        default: begin
          n_lost[r]++;
          check(r == FQ, $sformatf("%s: page-request record %0d written, never committed nor reported",
                                   phase, s));
          check(exact_ovf == 0 || had_error.exists(s), $sformatf(
                "%s: record %0d written, never committed and never answered with an error", phase, s));
        end
      endcase
    end
    $display("%s: %0d sent, fault ring %0d committed %0d lost %0d not written %0d off, %0d OVF %0d ERR",
             phase, fate.size(), n_done[FQ], n_lost[FQ], n_never[FQ], n_off[FQ], ovf_seen, err_seen);
    $display("%s: page-request ring %0d committed %0d lost %0d not written %0d off, %0d refused, %0d OVF %0d ERR, %0d writes",
             phase, n_done[PRQ], n_lost[PRQ], n_never[PRQ], n_off[PRQ], prq_refused, prq_ovf_seen,
             prq_err_seen, writes);
    check(room_ignored || n_never[PRQ] == 0, $sformatf("%s: %0d page-request records taken with room and never written",
                                       phase, n_never[PRQ]));
    check(prq_ovf_seen == prq_refused, $sformatf("%s: %0d PRQ OVF events for %0d refused page requests",
                                                 phase, prq_ovf_seen, prq_refused));
    check(prq_err_seen == n_lost[PRQ], $sformatf("%s: %0d PRQ ERR events for %0d page requests lost",
                                                 phase, prq_err_seen, n_lost[PRQ]));
    if (exact_ovf) begin
      check(n_never[FQ] == ovf_seen, $sformatf(
            "%s: %0d records not written against %0d OVF events", phase, n_never[FQ], ovf_seen));
      check(err_seen == n_lost[FQ], $sformatf("%s: %0d ERR events for %0d records lost", phase,
                                              err_seen, n_lost[FQ]));
    end else begin
      check(ovf_seen <= n_never[FQ], $sformatf(
            "%s: %0d OVF events for %0d records not written", phase, ovf_seen, n_never[FQ]));
      check(err_seen + prq_err_seen <= b_errors, $sformatf(
            "%s: %0d ERR events for %0d error responses", phase, err_seen + prq_err_seen, b_errors));
    end
    clear_counts();
  endtask

  // Compare a ring from slot 0 with the records expected there
  task automatic check_slots(string phase, int r, int seqs[$]);
    foreach (seqs[i]) begin
      automatic longint a = longint'(base[r]) + 32 * longint'(i);
      check(mem.exists(a) && mem[a] == layout(recs[seqs[i]]), $sformatf(
            "%s: ring %0d slot %0d holds record %0d, found record %0d", phase, r, i, seqs[i],
            mem.exists(a) ? seq_of(mem[a]) : -1));
    end
  endtask

  // Back-to-back faults against a write latency of 100 cycles, the reader stopped
  task automatic burst(string phase, int n, int fail_at, int n_ovf, int n_written, int redone_err_at = 0);
    int first;
    int seqs[2][$];
    int fail_ring;
    ring(56'h00_0A00_0001_0000, 5);
    prq_ring(56'h00_0A80_0002_0000, 5, 1'b1);
    consume = 1'b0;
    ready_rate = 100;
    b_min = 100;
    b_max = 100;
    send_rate = 100;
    commits = '{0, 0};
    first = seq_next;
    err_seq = (fail_at > 0) ? first + fail_at - 1 : 0;
    err_seq_redone = (redone_err_at > 0) ? first + redone_err_at - 1 : 0;
    run(n);
    drain();

    // Expect the first 16 records of each ring in order from slot 0, without the failed one
    for (int k = 0; k < n && k < Q_N; k++) begin
      if (k + 1 != fail_at) seqs[recs[first+k].prq ? PRQ : FQ].push_back(first + k);
    end
    fail_ring = (fail_at > 0 && recs[err_seq].prq) ? PRQ : FQ;
    $display("%s: tails %0d and %0d, %0d OVF, %0d and %0d ERR, %0d writes", phase, fq_rg_tail,
             fq_rg_prq_tail, ovf_seen, err_seen, prq_err_seen, writes);
    check(fq_rg_tail == 16'(seqs[FQ].size()), $sformatf("%s: tail %0d, expected %0d", phase, fq_rg_tail,
                                                        seqs[FQ].size()));
    check(fq_rg_prq_tail == 16'(seqs[PRQ].size()), $sformatf("%s: page-request tail %0d, expected %0d",
                                                             phase, fq_rg_prq_tail, seqs[PRQ].size()));
    check(ovf_seen == n_ovf, $sformatf("%s: %0d OVF events, expected %0d", phase, ovf_seen, n_ovf));
    check(err_seen == int'(fail_at > 0 && fail_ring == FQ), $sformatf("%s: %0d ERR events", phase, err_seen));
    check(prq_err_seen == int'(fail_at > 0 && fail_ring == PRQ), $sformatf(
          "%s: %0d PRQ ERR events", phase, prq_err_seen));
    check(writes == n_written, $sformatf("%s: %0d writes, expected %0d", phase, writes, n_written));
    check_slots(phase, FQ, seqs[FQ]);
    check_slots(phase, PRQ, seqs[PRQ]);
    foreach (writes_of[s]) begin
      automatic int times = (fail_at > 0 && s > err_seq) ? 2 : 1;
      check(writes_of[s] == times, $sformatf("%s: record %0d written %0d times, expected %0d", phase, s,
                                             writes_of[s], times));
    end
    err_seq = 0;
    err_seq_redone = 0;
    consume = 1'b1;
    repeat (400) @(posedge clk);
    check(head[FQ] == fq_rg_tail && head[PRQ] == fq_rg_prq_tail, $sformatf("%s: reader empties the rings",
                                                                           phase));
    account(phase, 1);
    b_min = 1;
    b_max = 20;
    ready_rate = 70;
  endtask

  // Hold four fault-ring writes without their B, then queue twelve records of one ring behind
  // them with the write port stopped, so that every place is in use
  task automatic hold_and_queue(int n_flight, bit queued_prq);
    b_hold = 1'b1;
    ready_rate = 100;
    send_rate = 100;
    prq_rate = 0;
    run(n_flight);
    repeat (20) @(negedge clk);
    check(writes == n_flight && wq.size() == n_flight, $sformatf("%0d writes in flight, %0d expected",
                                                                  wq.size(), n_flight));
    ready_rate = 0;
    repeat (2) @(negedge clk);
    prq_rate = queued_prq ? 100 : 0;
    run(Q_N - n_flight);
    prq_rate = 0;
    repeat (10) @(negedge clk);
    check(writes == n_flight && fq_ax_wr_valid, "one record in the write stage, the others queued");
    check(!fq_pb_prq_room && prq_refused == 0 && ovf_seen == 0, "every place in use, none refused");
  endtask

  // Let the held writes go and answer them
  task automatic release_writes();
    b_hold = 1'b0;
    ready_rate = 100;
  endtask

  task automatic run(int cycles);
    @(negedge clk);
    sending = 1'b1;
    repeat (cycles) @(negedge clk);
    sending = 1'b0;
  endtask

  // Directed and random phases
  initial begin
    automatic int seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("faultq: seed %0d", seed);
    rg_fq_base = '0;
    rg_fq_log2 = 5'd1;
    rg_fq_en = 1'b0;
    rg_fq_ring_clr = 1'b0;
    rg_prq_base = '0;
    rg_prq_log2 = 5'd1;
    rg_prq_en = 1'b0;
    rg_prq_ring_clr = 1'b0;
    pb_fq_rec_valid = 1'b0;
    pb_fq_prq_ovf = 1'b0;
    for (int r = 0; r < 2; r++) begin
      base[r] = '0;
      log2[r] = 5'd1;
      head[r] = '0;
      base_q[r] = '0;
      log2_q[r] = 5'd1;
    end
    commits = '{0, 0};

    // Check the room in the first cycle after reset
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(!fq_pb_prq_room && !fq_rg_prq_busy, "no room and not busy in the first cycle, ring off");
    rg_prq_en = 1'b1;
    #1;
    check(fq_pb_prq_room, "room in the first cycle after reset once the ring is on");
    rg_prq_en = 1'b0;
    repeat (2) @(negedge clk);

    // Records while disabled are neither written nor dropped
    $display("test: disabled queue");
    ring(56'h12_3456_7800_0040, 4);
    prq_ring(56'h12_3456_7900_0000, 4, 1'b0);
    prq_rate = 50;
    run(300);
    drain();
    check(commits[FQ] == 0 && commits[PRQ] == 0, "no commit while disabled");
    check(prq_refused > 0, "page requests refused while the ring is off");
    account("disabled", 1);

    // Spaced records with every response OKAY, fault ring only
    $display("test: spaced records");
    rg_fq_en = 1'b1;
    prq_rate = 0;
    send_rate = 3;
    run(3000);
    drain();
    account("spaced", 1);

    // Both rings interleaved, the room checked against a model of the queue
    $display("test: both rings interleaved");
    rg_prq_en = 1'b1;
    prq_rate = 50;
    send_rate = 40;
    consume_rate = 30;
    room_model = 1'b1;
    run(6000);
    drain();
    room_model = 1'b0;
    check(commits[PRQ] > 100 && commits[FQ] > 100, $sformatf("both rings commit: %0d and %0d",
                                                            commits[FQ], commits[PRQ]));
    account("interleaved", 1);

    // Small page-request ring with a slow reader: room goes low and page requests are refused
    $display("test: page-request ring full");
    prq_ring(56'h00_00A8_0000_0000, 2, 1'b1);
    send_rate = 50;
    prq_rate = 70;
    consume_rate = 2;
    room_model = 1'b1;
    run(3000);
    drain();
    room_model = 1'b0;
    check(prq_refused > 0, "page requests refused for a full ring");
    account("page-request ring full", 1);
    consume_rate = 20;

    // Full fault ring with the reader stopped: exactly the free slots are filled
    $display("test: full ring");
    prq_rate = 0;
    consume = 1'b0;
    ring(56'h00_00A0_0000_0000, 3);
    send_rate = 2;
    commits = '{0, 0};
    run(3000);
    drain();
    check(commits[FQ] == 7, $sformatf("full ring of 8 slots takes 7 records, took %0d", commits[FQ]));
    check(fq_rg_tail == 7, $sformatf("tail %0d at the full ring", fq_rg_tail));
    consume = 1'b1;
    repeat (400) @(posedge clk);
    check(head[FQ] == fq_rg_tail, "reader empties the ring");
    account("full ring", 1);

    // Queue of writes full with B held, page requests refused once it is
    $display("test: queue full");
    ring(56'h00_00B0_0000_1000, 10);
    prq_ring(56'h00_00B8_0000_1000, 10, 1'b1);
    b_hold = 1'b1;
    send_rate = 100;
    prq_rate = 50;
    room_model = 1'b1;
    run(Q_N + 4);
    repeat (40) @(posedge clk);
    check(ovf_seen + prq_ovf_seen >= 4, $sformatf("%0d records beyond a queue of %0d give at least 4 OVF events, saw %0d and %0d",
                                   Q_N + 4, Q_N, ovf_seen, prq_ovf_seen));
    check(writes == Q_N, $sformatf("%0d writes in flight with B held", writes));
    check(!fq_pb_prq_room, "no room with the queue full");
    b_hold = 1'b0;
    drain();
    room_model = 1'b0;
    account("queue full", 1);
    prq_rate = 0;

    // A burst of 16 fits the queue, and a longer one drops what the queue cannot hold.
    // No B returns within a burst of up to 24 cycles, so the queue holds every record taken.
    $display("test: bursts against a write latency of 100 cycles");
    burst("burst of 16", Q_N, 0, 0, Q_N);
    burst("burst of 24", Q_N + 8, 0, 8, Q_N);

    // An error on the sixth record of 16. Every record is written before that B returns, so the
    // ten records after it are written again one slot lower. An error on the first of those two
    // writes of the ninth record is ignored.
    $display("test: write error in the middle of a burst");
    burst("burst with an error", Q_N, 6, 0, Q_N + 10);
    burst("burst with an ignored error", Q_N, 6, 0, Q_N + 10, 9);

    // The same with both rings interleaved, so that the failed record is of either ring
    $display("test: write errors in bursts of both rings");
    prq_rate = 50;
    burst("mixed burst of 16", Q_N, 0, 0, Q_N);
    for (int k = 0; k < 6; k++) begin
      automatic int at = $urandom_range(1, Q_N - 2);
      burst($sformatf("mixed burst with an error on record %0d", at), Q_N, at, 0, 2 * Q_N - at);
    end
    burst("mixed burst with an ignored error", Q_N, 3, 0, 2 * Q_N - 3, 7);
    prq_rate = 0;

    // Wrap small rings many times
    $display("test: wrap");
    ring(56'h00_0C00_0000_0000, 1);
    prq_ring(56'h00_0C80_0000_0000, 1, 1'b1);
    prq_rate = 40;
    send_rate = 20;
    consume_rate = 60;
    run(3000);
    drain();
    account("wrap rings of 2", 1);
    ring(56'h00_0C00_0000_0040, 2);
    prq_ring(56'h00_0C80_0000_0040, 2, 1'b1);
    send_rate = 40;
    consume_rate = 50;
    b_max = 40;
    run(5000);
    drain();
    account("wrap rings of 4", 1);

    // Write errors on the B channel, on both rings
    $display("test: write errors");
    ring(56'h00_0D00_0000_0000, 5);
    prq_ring(56'h00_0D80_0000_0000, 5, 1'b1);
    send_rate = 15;
    consume_rate = 40;
    b_max = 30;
    err_rate = 10;
    run(8000);
    err_rate = 0;
    drain();
    account("errors", 1);
    prq_rate = 0;

    // Records still queued when the fault ring is turned off are discarded
    $display("test: queued records discarded by a clear FQ_CTRL.EN");
    ring(56'h00_0E00_0000_4000, 6);
    ready_rate = 0;
    send_rate = 100;
    run(4);
    repeat (10) @(negedge clk);
    rg_fq_en = 1'b0;
    repeat (10) @(negedge clk);
    rg_fq_en = 1'b1;
    ready_rate = 70;
    drain();
    check(writes == 1, $sformatf("only the write already loaded is sent, %0d sent", writes));
    account("discard", 0);

    // Page requests queued behind a loaded write, and fault records among them, when the
    // page-request ring is turned off: the fault records are kept
    $display("test: page-request ring turned off with records queued");
    ring(56'h00_0E00_0001_0000, 6);
    prq_ring(56'h00_0E80_0001_0000, 6, 1'b1);
    ready_rate = 0;
    send_rate = 100;
    prq_rate = 60;
    commits = '{0, 0};
    run(10);
    repeat (10) @(negedge clk);
    check(fq_rg_prq_busy, "page-request ring busy with records queued");
    rg_prq_en = 1'b0;
    repeat (10) @(negedge clk);
    check(!fq_rg_prq_busy || wq.size() != 0 || fq_ax_wr_valid, "busy only for the write already loaded");
    rg_prq_en = 1'b1;
    ready_rate = 70;
    drain();
    check(fq_rg_prq_tail == 0, $sformatf("no page request committed, tail %0d", fq_rg_prq_tail));
    check(commits[FQ] == int'(fq_rg_tail) && fq_rg_tail != 0, $sformatf(
          "fault records kept: tail %0d", fq_rg_tail));
    account("page-request ring off, queued", 1);

    // Page requests written and waiting for B when the ring is turned off: the responses are
    // ignored and the next records start at the old tail
    $display("test: page-request ring turned off with writes in flight");
    ready_rate = 100;
    b_min = 60;
    b_max = 60;
    prq_rate = 100;
    send_rate = 100;
    commits = '{0, 0};
    run(8);
    repeat (30) @(negedge clk);
    rg_prq_en = 1'b0;
    repeat (3) @(negedge clk);
    rg_prq_en = 1'b1;
    drain();
    check(writes == 8, $sformatf("8 writes issued before the ring was turned off, %0d", writes));
    check(commits[PRQ] == 0, $sformatf("%0d page requests committed after the ring was turned off",
                                       commits[PRQ]));
    account("page-request ring off, in flight", 1);

    // Fault-ring writes issued before the page-request ring is turned off keep it busy until
    // their responses are in
    $display("test: page-request ring busy until earlier writes are answered");
    prq_rate = 0;
    run(6);
    repeat (20) @(negedge clk);
    check(!fq_rg_prq_busy && wq.size() != 0, "fault-ring writes alone leave the ring idle");
    rg_prq_en = 1'b0;
    repeat (2) @(negedge clk);
    check(fq_rg_prq_busy, "busy after the ring is turned off with writes in flight");
    while (wq.size() != 0 || ax_fq_wr_done) begin
      check(fq_rg_prq_busy, "busy until every earlier write is answered");
      @(negedge clk);
    end
    @(negedge clk);
    check(!fq_rg_prq_busy, "idle once every earlier write is answered");
    rg_prq_en = 1'b1;
    drain();
    account("page-request ring busy after the disable", 1);
    prq_rate = 100;
    b_min = 1;
    b_max = 20;
    send_rate = 30;
    commits = '{0, 0};
    run(600);
    drain();
    check(commits[PRQ] > 0, "page requests committed again after the ring is back on");
    account("page-request ring back on", 1);

    // Dropped page requests still in flight take no room once the ring is back on
    $display("test: room after a disable with dropped writes in flight");
    prq_ring(56'h00_0E80_0002_0000, 3, 1'b1);
    b_min = 60;
    b_max = 60;
    prq_rate = 100;
    send_rate = 100;
    run(7);
    repeat (20) @(negedge clk);
    check(!fq_pb_prq_room, "no room with the ring of 8 slots holding 7 records");
    rg_prq_en = 1'b0;
    repeat (3) @(negedge clk);
    rg_prq_en = 1'b1;
    #1;
    check(fq_pb_prq_room && wq.size() != 0, "room at once, with the dropped writes still in flight");
    drain();
    account("room after a disable", 1);

    // Page requests presented without room: a full ring takes no more than its free slots
    $display("test: page requests presented without room");
    consume = 1'b0;
    b_min = 1;
    b_max = 20;
    room_ignored = 1'b1;
    prq_ring(56'h00_0E80_0003_0000, 2, 1'b1);
    send_rate = 30;
    commits = '{0, 0};
    run(200);
    drain();
    check(commits[PRQ] == 3 && fq_rg_prq_tail == 3, $sformatf(
          "ring of 4 slots takes 3 page requests, took %0d", commits[PRQ]));
    consume = 1'b1;
    repeat (200) @(posedge clk);
    account("page requests without room", 0);
    room_ignored = 1'b0;

    // A dropped record gives up its place at once, even with writes owed ahead of it. Four
    // fault-ring writes wait for their B and twelve records are queued behind them, the first of
    // them in the write stage. The drop is seen in the cycle after the register write's access
    // phase (for a ring clear, in its access phase).
    $display("test: page-request ring turned off behind writes in flight");
    ring(56'h00_0E00_0004_0000, 5);
    prq_ring(56'h00_0E80_0004_0000, 5, 1'b1);
    commits = '{0, 0};
    hold_and_queue(4, 1'b1);
    // Send fault records from the cycle in which the ring is off: twelve places are free
    @(negedge clk);
    rg_prq_en = 1'b0;
    prq_rate = 0;
    sending = 1'b1;
    repeat (Q_N - 4 + 1) @(negedge clk);
    sending = 1'b0;
    repeat (10) @(negedge clk);
    check(ovf_seen == 1, $sformatf("twelve fault records take the places of the dropped page requests, %0d OVF events for 13 records, 1 expected",
                                   ovf_seen));
    release_writes();
    rg_prq_en = 1'b1;
    drain();
    check(fq_rg_tail == 16 && fq_rg_prq_tail == 0, $sformatf("tails %0d and %0d after the disable, 16 and 0 expected",
                                                             fq_rg_tail, fq_rg_prq_tail));
    check(writes == 4 + 1 + 12, $sformatf("%0d writes, 17 expected", writes));
    account("page-request ring off behind writes", 1);

    $display("test: FQ_CTRL.EN cleared behind writes in flight");
    ring(56'h00_0E00_0005_0000, 5);
    commits = '{0, 0};
    hold_and_queue(4, 1'b0);
    // Clear the enable, then stall page requests from the next cycle: the record in the write
    // stage keeps its place, so eleven are free
    @(negedge clk);
    rg_fq_en = 1'b0;
    @(negedge clk);
    prq_rate = 100;
    sending = 1'b1;
    #2;
    check(fq_pb_prq_room, "room for a page request in the cycle after FQ_CTRL.EN is cleared");
    repeat (Q_N - 5 + 1) @(negedge clk);
    sending = 1'b0;
    prq_rate = 0;
    repeat (10) @(negedge clk);
    check(prq_refused == 1, $sformatf("eleven page requests take the places of the dropped fault records, %0d of 12 refused, 1 expected",
                                      prq_refused));
    check(ovf_seen == 0, $sformatf("%0d OVF events with FQ_CTRL.EN clear", ovf_seen));
    release_writes();
    rg_fq_en = 1'b1;
    drain();
    check(fq_rg_tail == 5 && fq_rg_prq_tail == 11, $sformatf("tails %0d and %0d after the clear, 5 and 11 expected",
                                                             fq_rg_tail, fq_rg_prq_tail));
    check(writes == 4 + 1 + 11, $sformatf("%0d writes, 16 expected", writes));
    account("FQ_CTRL.EN cleared behind writes", 0);

    $display("test: FQ_LOG2 written behind writes in flight");
    ring(56'h00_0E00_0006_0000, 5);
    prq_ring(56'h00_0E80_0006_0000, 5, 1'b1);
    commits = '{0, 0};
    hold_and_queue(4, 1'b0);
    // Clear the ring as an FQ_LOG2 write does, at the same base, and send fault records from the
    // cycle of the clear: every place is free
    @(negedge clk);
    rg_fq_ring_clr = 1'b1;
    sending = 1'b1;
    @(negedge clk);
    rg_fq_ring_clr = 1'b0;
    head[FQ] = 0;
    committed_q0.delete();
    repeat (Q_N) @(negedge clk);
    sending = 1'b0;
    repeat (10) @(negedge clk);
    check(ovf_seen == 1, $sformatf("sixteen fault records take the places of the cleared ones, %0d OVF events for 17 records, 1 expected",
                                   ovf_seen));
    release_writes();
    drain();
    check(fq_rg_tail == 16, $sformatf("tail %0d after the clear, 16 expected", fq_rg_tail));
    check(writes == 4 + 1 + 16, $sformatf("%0d writes, 21 expected", writes));
    account("FQ_LOG2 written behind writes", 0);
    ready_rate = 70;
    send_rate = 30;

    // Enable toggling of both rings under traffic
    $display("test: enable toggling");
    ring(56'h00_0E00_0000_0000, 6);
    prq_ring(56'h00_0E80_0000_0000, 6, 1'b1);
    prq_rate = 50;
    send_rate = 25;
    err_rate = 5;
    ready_rate = 70;
    fork
      run(8000);
      repeat (60) begin
        repeat ($urandom_range(20, 200)) @(negedge clk);
        rg_fq_en = !rg_fq_en;
      end
      repeat (60) begin
        repeat ($urandom_range(20, 200)) @(negedge clk);
        rg_prq_en = !rg_prq_en;
      end
    join
    rg_fq_en = 1'b1;
    rg_prq_en = 1'b1;
    err_rate = 0;
    drain();
    account("enable toggling", 0);

    // Ring clears under traffic
    // Writes already issued at a ring clear still land at their old addresses
    $display("test: ring clear under traffic");
    slot_check = 1'b0;
    send_rate = 30;
    err_rate = 5;
    fork
      run(6000);
      repeat (20) begin
        repeat ($urandom_range(50, 400)) @(negedge clk);
        ring(56'h00_0F00_0000_0000 + 56'($urandom_range(0, 3) * 64), $urandom_range(1, 6));
      end
      repeat (10) begin
        repeat ($urandom_range(100, 600)) @(negedge clk);
        prq_ring(56'h00_0F80_0000_0000 + 56'($urandom_range(0, 3) * 64), $urandom_range(1, 6), 1'b1);
      end
    join
    err_rate = 0;
    drain();
    account("ring clears", 0);
    slot_check = 1'b1;

    // Reset in mid-traffic, then traffic again
    $display("test: reset in mid-traffic");
    ring(56'h00_1000_0000_0000, 4);
    prq_ring(56'h00_1080_0000_0000, 4, 1'b1);
    send_rate = 60;
    b_max = 10;
    fork
      run(400);
      begin
        repeat (250) @(negedge clk);
        rst_n = 1'b0;
        rg_fq_en = 1'b0;
        rg_prq_en = 1'b0;
        repeat (3) @(negedge clk);
        check(!fq_ax_wr_valid && fq_rg_tail == 0 && fq_rg_prq_tail == 0, "no write and tails zero in reset");
        check(!fq_pb_prq_room && !fq_rg_prq_busy && !fq_pb_prq_err_valid, "no room, busy or error in reset");
        check(fq_pb_prq_err_stag == '0, $sformatf("error stall tag %h in reset, zero expected",
                                                  fq_pb_prq_err_stag));
        rst_n = 1'b1;
      end
    join
    drain();
    clear_counts();
    rg_fq_en = 1'b1;
    ring(56'h00_1000_0000_0800, 5);
    prq_ring(56'h00_1080_0000_0800, 5, 1'b1);
    send_rate = 20;
    room_model = 1'b1;
    run(3000);
    drain();
    room_model = 1'b0;
    account("after reset", 1);
    $display("faultq: %0d room checks against the model", room_checks);

    // Count the failed assertions of the bound checkers
    n_fail += alb_chk_pkg::failures();
    $display("faultq: %0d checks passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "faultq: %0d checks passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
