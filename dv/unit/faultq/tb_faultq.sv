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
  logic [ALB_PA_W-1:0] rg_fq_base;
  logic [ALB_RING_LOG2_W-1:0] rg_fq_log2;
  logic [ALB_RING_IDX_W-1:0] rg_fq_head;
  logic rg_fq_en;
  logic rg_fq_ring_clr;
  logic [ALB_RING_IDX_W-1:0] fq_rg_tail;
  logic fq_rg_ovf;
  logic fq_rg_err;
  logic fq_ax_wr_valid;
  logic ax_fq_wr_ready;
  logic [ALB_PA_W-1:0] fq_ax_wr_addr;
  logic [2*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  logic fq_ax_wr_beats;
  logic [2*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  logic ax_fq_wr_done;
  logic ax_fq_wr_err;

  alb_faultq u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .pb_fq_rec_valid (pb_fq_rec_valid),
      .pb_fq_rec_client(pb_fq_rec_client),
      .pb_fq_rec_tag   (pb_fq_rec_tag),
      .pb_fq_rec_ctxid (pb_fq_rec_ctxid),
      .pb_fq_rec_va    (pb_fq_rec_va),
      .pb_fq_rec_acc   (pb_fq_rec_acc),
      .pb_fq_rec_cause (pb_fq_rec_cause),
      .pb_fq_rec_level (pb_fq_rec_level),
      .pb_fq_rec_s2    (pb_fq_rec_s2),
      .pb_fq_rec_gpa   (pb_fq_rec_gpa),
      .pb_fq_rec_addr  (pb_fq_rec_addr),
      .rg_fq_base      (rg_fq_base),
      .rg_fq_log2      (rg_fq_log2),
      .rg_fq_head      (rg_fq_head),
      .rg_fq_en        (rg_fq_en),
      .rg_fq_ring_clr  (rg_fq_ring_clr),
      .fq_rg_tail      (fq_rg_tail),
      .fq_rg_ovf       (fq_rg_ovf),
      .fq_rg_err       (fq_rg_err),
      .fq_ax_wr_valid  (fq_ax_wr_valid),
      .ax_fq_wr_ready  (ax_fq_wr_ready),
      .fq_ax_wr_addr   (fq_ax_wr_addr),
      .fq_ax_wr_data   (fq_ax_wr_data),
      .fq_ax_wr_beats  (fq_ax_wr_beats),
      .fq_ax_wr_strb   (fq_ax_wr_strb),
      .ax_fq_wr_done   (ax_fq_wr_done),
      .ax_fq_wr_err    (ax_fq_wr_err)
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
  } rec_t;

  // Fate of a record
  typedef enum int {
    F_SENT,
    F_OFF,
    F_WRITTEN,
    F_DONE
  } fate_t;

  rec_t recs[int];
  fate_t fate[int];
  bit had_error[int];
  int writes_of[int];
  int seq_next = 1;

  // Spec layout of a record in memory
  function automatic logic [255:0] layout(rec_t r);
    logic [255:0] d = '0;
    d[3:0] = r.cause;
    d[5:4] = r.acc;
    d[6] = r.s2;
    d[11:8] = r.client;
    d[14:12] = r.level;
    d[23:16] = r.tag;
    d[47:32] = r.ctxid;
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

  // Record driver
  logic en_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pb_fq_rec_valid <= 1'b0;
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
      recs[s] = r;
      fate[s] = F_SENT;
      pb_fq_rec_valid <= 1'b1;
      pb_fq_rec_client <= r.client;
      pb_fq_rec_tag <= r.tag;
      pb_fq_rec_ctxid <= r.ctxid;
      pb_fq_rec_va <= r.va;
      pb_fq_rec_acc <= r.acc;
      pb_fq_rec_cause <= r.cause;
      pb_fq_rec_level <= r.level;
      pb_fq_rec_s2 <= r.s2;
      pb_fq_rec_gpa <= r.gpa;
      pb_fq_rec_addr <= r.addr;
    end else begin
      pb_fq_rec_valid <= 1'b0;
    end
  end

  // Note the records that arrive while the queue has been off for two cycles
  // The unit registers a record and checks it in the next cycle.
  int arriving_seq = 0;
  logic valid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      arriving_seq = 0;
      en_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      if (arriving_seq != 0 && !rg_fq_en && !en_q && fate[arriving_seq] == F_SENT) begin
        fate[arriving_seq] = F_OFF;
      end
      arriving_seq = pb_fq_rec_valid ? int'(pb_fq_rec_va[31:12]) : 0;

      // Load no write while the queue is off
      if (fq_ax_wr_valid && !valid_q) check(en_q, "write loaded while the queue is off");
      en_q <= rg_fq_en;
      valid_q <= fq_ax_wr_valid;
    end
  end

  // Ring as software set it up
  logic [15:0] head;
  logic [55:0] base;
  logic [4:0] log2;

  function automatic logic [15:0] mask_of(logic [4:0] l2);
    return 16'((32'd1 << l2) - 1);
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
  int commits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ax_fq_wr_ready <= 1'b0;
      ax_fq_wr_done <= 1'b0;
      ax_fq_wr_err <= 1'b0;
      wq.delete();
    end else begin
      if (fq_ax_wr_valid && ax_fq_wr_ready) begin
        wr_t w;
        longint last_due;
        int s;
        w.addr = fq_ax_wr_addr;
        w.data = fq_ax_wr_data;
        last_due = (wq.size() != 0) ? wq[$].due : 0;
        w.due = cycle + longint'($urandom_range(b_min, b_max));
        if (w.due <= last_due) w.due = last_due + 1;
        w.err = $urandom_range(1, 100) <= err_rate;
        s = seq_of(w.data);
        if ((s == err_seq || s == err_seq_redone) && !writes_of.exists(s)) w.err = 1'b1;
        writes_of[s] = writes_of.exists(s) ? writes_of[s] + 1 : 1;
        wq.push_back(w);
        writes++;

        // Write only into the ring, never over a committed record that software has not read
        if (slot_check) begin
          automatic longint off = longint'(w.addr) - longint'(base);
          automatic logic [15:0] slot = 16'(off / 32);
          check(off >= 0 && off < 32 * (longint'(1) << log2), $sformatf(
                "record write at %h outside the ring", w.addr));
          check(((slot - head) & mask_of(log2)) >= ((fq_rg_tail - head) & mask_of(log2)), $sformatf(
                "record write into slot %0d, between the head %0d and the tail %0d", slot, head,
                fq_rg_tail));
        end
        check(recs.exists(s), $sformatf("write of an unknown record %0d", s));
        if (recs.exists(s)) begin
          check(w.data == layout(recs[s]), $sformatf(
                "record %0d layout: %h, expected %h", s, w.data, layout(recs[s])));
          check(fate[s] != F_OFF, $sformatf("record %0d written although the queue was off", s));
          check(fate[s] != F_DONE, $sformatf("record %0d written after it was committed", s));
          fate[s] = F_WRITTEN;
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
        if (w.err) begin
          b_errors++;
          had_error[seq_of(w.data)] = 1'b1;
        end else begin
          mem[longint'(w.addr)] = w.data;
        end
      end
    end
  end

  // Software side: commits seen at the tail, records read at the head
  int committed_q[$];
  int last_commit = 0;
  logic [15:0] tail_seen;
  logic [55:0] base_q;
  logic [4:0] log2_q;
  logic clr_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_seen = 0;
      head = 0;
      committed_q.delete();
      last_commit = 0;
      clr_q = 1'b0;
    end else if (clr_q) begin
      // Ring cleared at the last edge
      check(fq_rg_tail == 0, "tail zero after a ring clear");
      tail_seen = 0;
      committed_q.delete();
    end else begin

      // A tail step commits the record in the slot it passes
      if (fq_rg_tail != tail_seen) begin
        automatic longint a = longint'(base_q) + 32 * longint'(tail_seen);
        check(fq_rg_tail == ((tail_seen + 1) & mask_of(log2_q)), $sformatf(
              "tail steps by one: %0d after %0d", fq_rg_tail, tail_seen));
        check(mem.exists(a), $sformatf("slot %0d committed without an OKAY write at %h", tail_seen, a));
        if (mem.exists(a)) begin
          automatic int s = seq_of(mem[a]);
          check(s > last_commit, $sformatf(
                "record %0d committed after record %0d, out of order", s, last_commit));
          check(fate.exists(s) && fate[s] == F_WRITTEN, $sformatf(
                "record %0d committed from fate %0d", s, fate.exists(s) ? int'(fate[s]) : -1));
          if (recs.exists(s)) begin
            check(mem[a] == layout(recs[s]), $sformatf("slot %0d holds record %0d intact", tail_seen, s));
          end
          check(fq_rg_tail != head, $sformatf("commit into a full ring at slot %0d", tail_seen));
          fate[s] = F_DONE;
          last_commit = s;
          committed_q.push_back(s);
          commits++;
        end
        tail_seen = fq_rg_tail;
      end

      // Read committed records in order and move the head past them
      if (consume && !rg_fq_ring_clr && head != tail_seen && $urandom_range(1, 100) <= consume_rate) begin
        automatic longint a = longint'(base) + 32 * longint'(head);
        check(mem.exists(a) && committed_q.size() != 0, $sformatf("slot %0d readable", head));
        if (mem.exists(a) && committed_q.size() != 0) begin
          automatic int s = committed_q.pop_front();
          check(mem[a] == layout(recs[s]), $sformatf(
                "slot %0d holds record %0d when read, found record %0d", head, s, seq_of(mem[a])));
        end
        head = (head + 1) & mask_of(log2);
      end
    end
    if (rst_n && fq_rg_ovf) ovf_seen++;
    if (rst_n && fq_rg_err) err_seen++;
    clr_q = rst_n && rg_fq_ring_clr;
    base_q = base;
    log2_q = log2;
    rg_fq_head <= head;
  end

  // Ring setup, as software does through the registers
  // The size, head and tail change together at the end of the FQ_LOG2 write.
  task automatic ring(logic [55:0] b, int l2);
    @(negedge clk);
    base = b;
    rg_fq_base = b;
    rg_fq_ring_clr = 1'b1;
    @(negedge clk);
    rg_fq_ring_clr = 1'b0;
    log2 = 5'(l2);
    rg_fq_log2 = 5'(l2);
    head = 0;
    committed_q.delete();
  endtask

  // Wait until every accepted record has been written and answered
  task automatic drain();
    int idle = 0;
    while (idle < 60) begin
      @(posedge clk);
      if (fq_ax_wr_valid || wq.size() != 0 || pb_fq_rec_valid) idle = 0;
      else idle++;
    end
  endtask

  // Every record sent while enabled was committed, lost to an error or dropped with OVF
  task automatic account(string phase, bit exact_ovf);
    int n_done = 0, n_lost = 0, n_never = 0, n_off = 0;
    foreach (fate[s]) begin
      case (fate[s])
        F_DONE: n_done++;
        F_OFF: n_off++;
        F_SENT: n_never++;
        default: begin
          n_lost++;
          check(exact_ovf == 0 || had_error.exists(s), $sformatf(
                "%s: record %0d written, never committed and never answered with an error", phase, s));
        end
      endcase
    end
    $display("%s: %0d sent, %0d committed, %0d lost, %0d not written, %0d off, %0d OVF, %0d ERR, %0d writes",
             phase, fate.size(), n_done, n_lost, n_never, n_off, ovf_seen, err_seen, writes);
    if (exact_ovf) begin
      check(n_never == ovf_seen, $sformatf(
            "%s: %0d records not written against %0d OVF events", phase, n_never, ovf_seen));
    end else begin
      check(ovf_seen <= n_never, $sformatf(
            "%s: %0d OVF events for %0d records not written", phase, ovf_seen, n_never));
    end
    if (exact_ovf) begin
      check(err_seen == n_lost, $sformatf("%s: %0d ERR events for %0d records lost", phase, err_seen, n_lost));
    end else begin
      check(err_seen <= b_errors, $sformatf(
            "%s: %0d ERR events for %0d error responses", phase, err_seen, b_errors));
    end
    fate.delete();
    had_error.delete();
    writes_of.delete();
    ovf_seen = 0;
    err_seen = 0;
    b_errors = 0;
    writes = 0;
  endtask

  // Compare the ring from slot 0 with the records expected there
  task automatic check_slots(string phase, int seqs[$]);
    foreach (seqs[i]) begin
      automatic longint a = longint'(base) + 32 * longint'(i);
      check(mem.exists(a) && mem[a] == layout(recs[seqs[i]]), $sformatf(
            "%s: slot %0d holds record %0d, found record %0d", phase, i, seqs[i],
            mem.exists(a) ? seq_of(mem[a]) : -1));
    end
  endtask

  // Back-to-back faults against a write latency of 100 cycles, the reader stopped
  task automatic burst(string phase, int n, int fail_at, int n_ovf, int n_written, int redone_err_at = 0);
    int first;
    int seqs[$];
    ring(56'h00_0A00_0001_0000, 5);
    consume = 1'b0;
    ready_rate = 100;
    b_min = 100;
    b_max = 100;
    send_rate = 100;
    commits = 0;
    first = seq_next;
    err_seq = (fail_at > 0) ? first + fail_at - 1 : 0;
    err_seq_redone = (redone_err_at > 0) ? first + redone_err_at - 1 : 0;
    run(n);
    drain();

    // Expect the first 16 records in order from slot 0, without the failed one
    for (int k = 0; k < n && k < Q_N; k++) if (k + 1 != fail_at) seqs.push_back(first + k);
    $display("%s: tail %0d, %0d OVF, %0d ERR, %0d writes", phase, fq_rg_tail, ovf_seen, err_seen, writes);
    check(fq_rg_tail == 16'(seqs.size()), $sformatf("%s: tail %0d, expected %0d", phase, fq_rg_tail,
                                                    seqs.size()));
    check(ovf_seen == n_ovf, $sformatf("%s: %0d OVF events, expected %0d", phase, ovf_seen, n_ovf));
    check(err_seen == int'(fail_at > 0), $sformatf("%s: %0d ERR events", phase, err_seen));
    check(writes == n_written, $sformatf("%s: %0d writes, expected %0d", phase, writes, n_written));
    check_slots(phase, seqs);
    foreach (writes_of[s]) begin
      automatic int times = (fail_at > 0 && s > err_seq) ? 2 : 1;
      check(writes_of[s] == times, $sformatf("%s: record %0d written %0d times, expected %0d", phase, s,
                                             writes_of[s], times));
    end
    err_seq = 0;
    err_seq_redone = 0;
    consume = 1'b1;
    repeat (400) @(posedge clk);
    check(head == fq_rg_tail, $sformatf("%s: reader empties the ring", phase));
    account(phase, 1);
    b_min = 1;
    b_max = 20;
    ready_rate = 70;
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
    base = '0;
    log2 = 5'd1;
    head = '0;
    base_q = '0;
    log2_q = 5'd1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Records while disabled are neither written nor dropped
    $display("test: disabled queue");
    ring(56'h12_3456_7800_0040, 4);
    run(300);
    drain();
    check(commits == 0, "no commit while disabled");
    account("disabled", 1);

    // Spaced records with every response OKAY
    $display("test: spaced records");
    rg_fq_en = 1'b1;
    send_rate = 3;
    run(3000);
    drain();
    account("spaced", 1);

    // Full ring with the reader stopped: exactly the free slots are filled
    $display("test: full ring");
    consume = 1'b0;
    ring(56'h00_00A0_0000_0000, 3);
    send_rate = 2;
    commits = 0;
    run(3000);
    drain();
    check(commits == 7, $sformatf("full ring of 8 slots takes 7 records, took %0d", commits));
    check(fq_rg_tail == 7, $sformatf("tail %0d at the full ring", fq_rg_tail));
    consume = 1'b1;
    repeat (400) @(posedge clk);
    check(head == fq_rg_tail, "reader empties the ring");
    account("full ring", 1);

    // Queue of writes full with B held
    $display("test: queue full");
    ring(56'h00_00B0_0000_1000, 10);
    b_hold = 1'b1;
    send_rate = 100;
    run(Q_N + 4);
    repeat (40) @(posedge clk);
    check(ovf_seen == 4, $sformatf("%0d records beyond a queue of %0d give 4 OVF events, saw %0d",
                                   Q_N + 4, Q_N, ovf_seen));
    check(writes == Q_N, $sformatf("%0d writes in flight with B held", writes));
    b_hold = 1'b0;
    drain();
    account("queue full", 1);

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

    // Wrap a small ring many times under bursts
    $display("test: wrap");
    ring(56'h00_0C00_0000_0000, 1);
    send_rate = 20;
    consume_rate = 60;
    run(3000);
    drain();
    account("wrap ring of 2", 1);
    ring(56'h00_0C00_0000_0040, 2);
    send_rate = 40;
    consume_rate = 50;
    b_max = 40;
    run(5000);
    drain();
    account("wrap ring of 4", 1);

    // Write errors on the B channel
    $display("test: write errors");
    ring(56'h00_0D00_0000_0000, 5);
    send_rate = 15;
    consume_rate = 40;
    b_max = 30;
    err_rate = 10;
    run(8000);
    err_rate = 0;
    drain();
    account("errors", 1);

    // Records still queued when the queue is turned off are discarded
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

    // Enable toggling under traffic
    $display("test: enable toggling");
    ring(56'h00_0E00_0000_0000, 6);
    send_rate = 25;
    err_rate = 5;
    fork
      run(8000);
      repeat (60) begin
        repeat ($urandom_range(20, 200)) @(negedge clk);
        rg_fq_en = !rg_fq_en;
      end
    join
    rg_fq_en = 1'b1;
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
    join
    err_rate = 0;
    drain();
    account("ring clears", 0);
    slot_check = 1'b1;

    // Reset in mid-traffic, then traffic again
    $display("test: reset in mid-traffic");
    ring(56'h00_1000_0000_0000, 4);
    send_rate = 60;
    b_max = 10;
    fork
      run(400);
      begin
        repeat (250) @(negedge clk);
        rst_n = 1'b0;
        rg_fq_en = 1'b0;
        repeat (3) @(negedge clk);
        check(!fq_ax_wr_valid && fq_rg_tail == 0, "no write and tail zero in reset");
        rst_n = 1'b1;
      end
    join
    drain();
    fate.delete();
    had_error.delete();
    writes_of.delete();
    ovf_seen = 0;
    err_seen = 0;
    b_errors = 0;
    writes = 0;
    rg_fq_en = 1'b1;
    ring(56'h00_1000_0000_0800, 5);
    send_rate = 20;
    run(3000);
    drain();
    account("after reset", 1);

    // Count the failed assertions of the bound checkers
    n_fail += alb_chk_pkg::failures();
    $display("faultq: %0d checks passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "faultq: %0d checks passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
