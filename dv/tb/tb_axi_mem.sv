// AXI memory model

module tb_axi_mem
  import alb_params_pkg::*;
  import alb_fields_pkg::*;
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                      arvalid,
    output logic                      arready,
    input  logic [  ALB_AXI_ID_W-1:0] arid,
    input  logic [ALB_AXI_ADDR_W-1:0] araddr,
    input  logic [               7:0] arlen,
    input  logic [               2:0] arsize,
    input  logic [               1:0] arburst,
    input  logic [               3:0] arcache,
    input  logic [               2:0] arprot,

    output logic                      rvalid,
    input  logic                      rready,
    output logic [  ALB_AXI_ID_W-1:0] rid,
    output logic [ALB_AXI_DATA_W-1:0] rdata,
    output logic [               1:0] rresp,
    output logic                      rlast,

    input  logic                      awvalid,
    output logic                      awready,
    input  logic [  ALB_AXI_ID_W-1:0] awid,
    input  logic [ALB_AXI_ADDR_W-1:0] awaddr,
    input  logic [               7:0] awlen,
    input  logic [               2:0] awsize,
    input  logic [               1:0] awburst,
    input  logic [               3:0] awcache,
    input  logic [               2:0] awprot,
    input  logic [               5:0] awatop,

    input  logic                      wvalid,
    output logic                      wready,
    input  logic [ALB_AXI_DATA_W-1:0] wdata,
    input  logic [ALB_AXI_STRB_W-1:0] wstrb,
    input  logic                      wlast,

    output logic                    bvalid,
    input  logic                    bready,
    output logic [ALB_AXI_ID_W-1:0] bid,
    output logic [             1:0] bresp
);

  localparam int IDS = 1 << ALB_AXI_ID_W;

  // Knobs, set by the test
  int unsigned latency = 100;
  int unsigned write_latency = 100;
  bit reorder;
  bit interleave;
  int unsigned ar_stall_pct;
  int unsigned aw_stall_pct;
  int unsigned w_stall_pct;
  int unsigned r_gap_pct;
  longint unsigned seed = 1;

  // Error injection by 64-byte line
  bit read_error[longint unsigned];
  bit write_error[longint unsigned];
  // Channels of an AtomicCompare to an erring line that carry SLVERR (bit 0 R, bit 1 B)
  bit [1:0] amo_error_resp = 2'b11;
  bit error_every_beat;
  int forced_error_beat = -1;
  bit verbose;
  bit amo_trace;

  // Random errors: table-line and context reads, AtomicCompares, DECERR share, and junk data
  // from the error beat on. Command fetches are left alone, because an error there stops the ring.
  int unsigned read_err_pct;
  int unsigned amo_err_pct;
  int unsigned decerr_pct;
  bit err_junk;
  bit amo_err_word = 1'b1;
  int unsigned random_read_errors;
  int unsigned random_amo_errors;

  // Extra B latency of AtomicCompares
  int unsigned amo_b_extra;
  // Snoop window: a read sampled at its AR keeps the line as it stood then, whenever it returns
  int unsigned sample_at_ar_pct;
  int unsigned tail_delay;
  bit tail_delay_line[longint unsigned];
  int amo_latency = -1;
  // Upper ends of a drawn read and AtomicCompare latency, each used while above its lower end
  int unsigned latency_max;
  int amo_latency_max = -1;
  // Extra latency of the reads of chosen 64-byte lines
  int unsigned line_latency[longint unsigned];

  // Reads of chosen lines held at their AR until the test gives each beat its cycle
  bit hold_line[longint unsigned];
  longint unsigned held_ar_cycle[longint unsigned];
  // AW refused while set
  bit aw_hold;

  // Command ring window, empty while the tests leave the ring unused
  longint unsigned cmdq_lo;
  longint unsigned cmdq_hi;

  // Rewrite of one word at the first read beat that carries it
  bit flip_armed;
  longint unsigned flip_addr;
  longint unsigned flip_data;
  int unsigned flips_done;

  // Statistics
  int unsigned reads_seen;
  int unsigned amos_seen;
  int unsigned amo_mismatches;
  int unsigned writes_seen;
  int unsigned read_errors_sent;
  int unsigned amo_errors_sent;
  int unsigned max_reads_outstanding;
  int unsigned incr_reads;
  int unsigned wrap_reads;
  longint unsigned ar_rise_cycles[$];
  longint unsigned ar_rise_addrs[$];
  longint unsigned r_busy_beats;

  typedef struct {
    logic [ALB_AXI_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned burst;
    int unsigned beat;
    longint unsigned due;
    bit amo;
    logic [ALB_AXI_DATA_W-1:0] amo_data;
    bit amo_error;
    int unsigned error_beat;
    bit error;
    logic [1:0] error_resp;
    bit sampled;
    logic [4*ALB_AXI_DATA_W-1:0] sample;
    bit held;
    bit timed;
    longint unsigned beat_at[4];
  } rd_t;

  typedef struct {
    logic [ALB_AXI_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned len;
    int unsigned burst;
    logic [5:0] atop;
  } aw_t;

  typedef struct {
    logic [ALB_AXI_DATA_W-1:0] data;
    logic [ALB_AXI_STRB_W-1:0] strb;
    logic last;
  } w_t;

  typedef struct {
    logic [ALB_AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
    bit amo;
  } b_t;

  function automatic logic [1:0] error_code();
    return draw(100) < decerr_pct ? ALB_AXI_RESP_DECERR : ALB_AXI_RESP_SLVERR;
  endfunction

  rd_t rd_q[$];
  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];

  int unsigned rd_busy[IDS];
  int unsigned wr_busy[IDS];
  bit amo_busy[IDS];
  longint unsigned amo_line[IDS];
  // Cycle in which each AtomicCompare was issued (its AWVALID first presented)
  longint unsigned amo_issue_cycle[IDS];
  // Cycles in which the AR and AW now shown were first presented
  longint unsigned ar_shown_cycle;
  longint unsigned aw_shown_cycle;
  logic ar_taken_q;
  logic aw_taken_q;
  logic awvalid_q;

  longint unsigned rng;
  bit r_shown_amo;
  logic [ALB_AXI_ID_W-1:0] r_shown_id;
  logic [ALB_AXI_ID_W-1:0] r_open_id;
  bit r_open;
  bit b_shown_amo;

  // Previous-cycle copies for the stability checks
  logic ar_wait_q;
  logic [ALB_AXI_ID_W+ALB_AXI_ADDR_W+8+3+2+4+3-1:0] ar_payload_q;
  logic aw_wait_q;
  logic [ALB_AXI_ID_W+ALB_AXI_ADDR_W+8+3+2+4+3+6-1:0] aw_payload_q;
  logic w_wait_q;
  logic [ALB_AXI_DATA_W+ALB_AXI_STRB_W:0] w_payload_q;
  logic arvalid_q;
  bit first_edge;

  wire [ALB_AXI_ID_W+ALB_AXI_ADDR_W+8+3+2+4+3-1:0] ar_payload = {
    arid, araddr, arlen, arsize, arburst, arcache, arprot
  };
  wire [ALB_AXI_ID_W+ALB_AXI_ADDR_W+8+3+2+4+3+6-1:0] aw_payload = {
    awid, awaddr, awlen, awsize, awburst, awcache, awprot, awatop
  };
  wire [ALB_AXI_DATA_W+ALB_AXI_STRB_W:0] w_payload = {wdata, wstrb, wlast};

  function automatic int unsigned draw(int unsigned n);
    if (n == 0) return 0;
    rng = xs_step(rng);
    return int'(rng % n);
  endfunction

  function automatic longint unsigned line_of(longint unsigned addr);
    return addr >> 6;
  endfunction

  // Address of beat k of a burst of 16-byte beats
  function automatic longint unsigned beat_addr(longint unsigned start, int unsigned len,
                                                int unsigned burst, int unsigned k);
    longint unsigned span;
    longint unsigned base;
    longint unsigned aligned;
    aligned = start & ~64'hF;
    if (burst == ALB_AXI_BURST_WRAP) begin
      span = 64'(len + 1) * 16;
      base = aligned & ~(span - 1);
      return base + ((aligned - base + 64'(k) * 16) % span);
    end
    return aligned + 64'(k) * 16;
  endfunction

  function automatic logic [127:0] read_beat(longint unsigned addr);
    longint unsigned a;
    a = addr & ~64'hF;
    return {alb_mem_read64(a + 8), alb_mem_read64(a)};
  endfunction

  function automatic void clear_all();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    for (int i = 0; i < IDS; i++) begin
      rd_busy[i] = 0;
      wr_busy[i] = 0;
      amo_busy[i] = 0;
    end
    r_open = 0;
  endfunction

  function automatic int unsigned reads_outstanding();
    int unsigned n;
    n = 0;
    for (int i = 0; i < IDS; i++) n += rd_busy[i];
    return n;
  endfunction

  // Context and command fetches are the only INCR reads, each from the first beat of its line
  function automatic void check_burst_kind();
    longint unsigned a;
    bit fetch;
    a = 64'(araddr);
    fetch = (a >= CTX_TABLE_BASE && a < CTX_TABLE_END) || (a >= cmdq_lo && a < cmdq_hi);
    if (arburst == ALB_AXI_BURST_INCR) begin
      incr_reads++;
      if (a[5:0] != 0)
        tb_fail_kind("AXI INCR read not at a line boundary",
                     $sformatf("AXI: INCR read at %h does not start at a line boundary", a));
      if (!fetch)
        tb_fail_kind("AXI INCR read of a table line",
                     $sformatf("AXI: INCR read at %h is no context or command fetch, expected WRAP", a));
    end else if (arburst == ALB_AXI_BURST_WRAP) begin
      wrap_reads++;
      if (fetch)
        tb_fail_kind("AXI WRAP read of a fetch",
                     $sformatf("AXI: WRAP read at %h of a context entry or command line, expected INCR", a));
    end else begin
      tb_fail_kind("AXI ARBURST", $sformatf("AXI: ARBURST %0d is neither INCR nor WRAP", arburst));
    end
  endfunction

  // Check and queue a read burst
  function automatic void take_ar();
    rd_t r;
    longint unsigned line;
    if (arlen != ALB_AXI_LEN_LINE) tb_fail_kind("AXI ARLEN", $sformatf("AXI: ARLEN %0d, expected 3", arlen));
    if (arsize != ALB_AXI_SIZE_16B) tb_fail_kind("AXI ARSIZE", $sformatf("AXI: ARSIZE %0d, expected 4", arsize));
    check_burst_kind();
    if (arcache != ALB_AXI_CACHE) tb_fail_kind("AXI ARCACHE", $sformatf("AXI: ARCACHE %b, expected %b", arcache, ALB_AXI_CACHE));
    if (arprot != ALB_AXI_PROT) tb_fail_kind("AXI ARPROT", $sformatf("AXI: ARPROT %b, expected %b", arprot, ALB_AXI_PROT));
    if (araddr[3:0] != 0) tb_fail_kind("AXI ARADDR", $sformatf("AXI: ARADDR %h not aligned to 16 bytes", araddr));
    if (arid >= 32) tb_fail_kind("AXI ARID", $sformatf("AXI: ARID %0d outside 0 to 31", arid));
    if (rd_busy[arid] != 0 || amo_busy[arid])
      tb_fail_kind("AXI ARID", $sformatf("AXI: ARID %0d reused while outstanding", arid));
    // A read shown in the issue cycle of an AtomicCompare or earlier may still be taken after it
    for (int i = 0; i < 32; i++)
      if (amo_busy[i] && amo_line[i] == line_of(64'(araddr)) && ar_shown_cycle > amo_issue_cycle[i])
        tb_fail_kind("AXI read during AtomicCompare",
                     $sformatf("AXI: read of line %h issued while AtomicCompare ID %0d to it is outstanding",
                               64'(araddr) & ~64'h3F, i));
    r = '{default: 0};
    r.id = arid;
    r.addr = 64'(araddr);
    r.len = arlen;
    r.burst = arburst;
    r.due = cycle_now + 64'(latency);
    if (latency_max > latency) r.due += 64'(draw(latency_max - latency + 1));
    if (line_latency.exists(line_of(r.addr))) r.due += 64'(line_latency[line_of(r.addr)]);
    for (int k = 0; k <= int'(r.len); k++) begin
      line = line_of(beat_addr(r.addr, r.len, r.burst, k));
      if (read_error.exists(line) && !r.error) begin
        r.error = 1;
        r.error_beat = forced_error_beat >= 0 ? forced_error_beat : draw(r.len + 1);
        if (error_every_beat) r.error_beat = 0;
        mem_err_beat[line] = r.error_beat;
        if (!mem_err_reads.exists(line)) mem_err_reads[line] = 0;
        mem_err_reads[line]++;
        if (verbose)
          $display("[%0d] memory: read ID %0d at %h gets SLVERR from beat %0d%s", cycle_now, arid, r.addr,
                   r.error_beat, error_every_beat ? " on every beat" : " only");
      end
    end
    // Draw a random error on a table line or context entry
    if (!r.error && read_err_pct != 0 && !(r.addr >= cmdq_lo && r.addr < cmdq_hi) && draw(100) < read_err_pct) begin
      r.error = 1;
      r.error_beat = draw(r.len + 1);
      r.error_resp = error_code();
      mem_err_beat[line_of(r.addr)] = r.error_beat;
      random_read_errors++;
      if (verbose)
        $display("[%0d] memory: read ID %0d at %h gets resp %0d from beat %0d", cycle_now, arid, r.addr,
                 r.error_resp, r.error_beat);
    end
    if (r.error && r.error_resp == 0) r.error_resp = ALB_AXI_RESP_SLVERR;
    if (hold_line.exists(line_of(r.addr))) begin
      r.held = 1;
      held_ar_cycle[line_of(r.addr)] = cycle_now;
    end
    if (sample_at_ar_pct != 0 && draw(100) < sample_at_ar_pct) begin
      r.sampled = 1;
      for (int k = 0; k <= int'(r.len) && k < 4; k++)
        r.sample[k*ALB_AXI_DATA_W+:ALB_AXI_DATA_W] = read_beat(beat_addr(r.addr, r.len, r.burst, k));
    end
    rd_busy[arid]++;
    reads_seen++;
    rd_q.push_back(r);
    if (reads_outstanding() > max_reads_outstanding) max_reads_outstanding = reads_outstanding();
  endfunction

  function automatic void take_aw();
    aw_t a;
    if (awsize != ALB_AXI_SIZE_16B) tb_fail_kind("AXI AWSIZE", $sformatf("AXI: AWSIZE %0d, expected 4", awsize));
    if (awcache != ALB_AXI_CACHE) tb_fail_kind("AXI AWCACHE", $sformatf("AXI: AWCACHE %b, expected %b", awcache, ALB_AXI_CACHE));
    if (awprot != ALB_AXI_PROT) tb_fail_kind("AXI AWPROT", $sformatf("AXI: AWPROT %b, expected %b", awprot, ALB_AXI_PROT));
    if (awatop == ALB_AXI_ATOP_COMPARE) begin
      if (awid >= 32) tb_fail_kind("AXI AtomicCompare AWID", $sformatf("AXI: AtomicCompare AWID %0d outside 0 to 31", awid));
      if (rd_busy[awid] != 0 || wr_busy[awid] != 0 || amo_busy[awid])
        tb_fail_kind("AXI AtomicCompare ID", $sformatf("AXI: AtomicCompare ID %0d reused while outstanding", awid));
      if (awlen != 0) tb_fail_kind("AXI AtomicCompare AWLEN", $sformatf("AXI: AtomicCompare AWLEN %0d, expected 0", awlen));
      if (awaddr[2:0] != 0) tb_fail_kind("AXI AtomicCompare AWADDR", $sformatf("AXI: AtomicCompare AWADDR %h not 8-byte aligned", awaddr));
      if (awburst != (awaddr[3] ? ALB_AXI_BURST_WRAP : ALB_AXI_BURST_INCR))
        tb_fail_kind("AXI AtomicCompare AWBURST", $sformatf("AXI: AtomicCompare AWBURST %0d at address %h", awburst, awaddr));
      amo_busy[awid] = 1;
      amo_line[awid] = line_of(64'(awaddr));
      amo_issue_cycle[awid] = aw_shown_cycle;
    end else if (awatop == ALB_AXI_ATOP_NONE) begin
      if (awid != ALB_WR_ID) tb_fail_kind("AXI plain write AWID", $sformatf("AXI: plain write AWID %0d, expected %0d", awid, ALB_WR_ID));
      if (awlen > 1) tb_fail_kind("AXI plain write AWLEN", $sformatf("AXI: plain write AWLEN %0d", awlen));
      if (awburst != ALB_AXI_BURST_INCR) tb_fail_kind("AXI plain write AWBURST", $sformatf("AXI: plain write AWBURST %0d", awburst));
    end else begin
      tb_fail_kind("AXI AWATOP", $sformatf("AXI: AWATOP %b is not issued by the block", awatop));
    end
    wr_busy[awid]++;
    a.id = awid;
    a.addr = 64'(awaddr);
    a.len = awlen;
    a.burst = awburst;
    a.atop = awatop;
    aw_q.push_back(a);
  endfunction

  // Perform a write once its data is complete
  function automatic void perform_writes();
    aw_t a;
    w_t w;
    rd_t r;
    b_t b;
    longint unsigned p;
    longint unsigned cmp;
    longint unsigned swap;
    longint unsigned old;
    longint unsigned word;
    longint unsigned ba;
    bit err;
    bit r_err;
    bit b_err;
    int unsigned channels;
    while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
      a = aw_q.pop_front();
      err = write_error.exists(line_of(a.addr));
      r_err = err;
      b_err = err;
      // Pick the channels of an AtomicCompare error to a line marked in error
      if (a.atop == ALB_AXI_ATOP_COMPARE && err) begin
        r_err = amo_error_resp[0];
        b_err = amo_error_resp[1];
        err = amo_error_resp != 0;
      end
      // A random AtomicCompare error on R, on B or on both, and the swap is not made
      if (!err && a.atop == ALB_AXI_ATOP_COMPARE && amo_err_pct != 0 && draw(100) < amo_err_pct) begin
        err = 1;
        channels = draw(3);
        r_err = channels != 2;
        b_err = channels != 1;
        random_amo_errors++;
      end
      b = '{default: 0};
      b.id = a.id;
      b.resp = b_err ? (write_error.exists(line_of(a.addr)) ? ALB_AXI_RESP_SLVERR : error_code()) : ALB_AXI_RESP_OKAY;
      b.due = cycle_now + 64'(write_latency);
      if (a.atop == ALB_AXI_ATOP_COMPARE && amo_latency >= 0) b.due = cycle_now + 64'(amo_latency);
      if (a.atop == ALB_AXI_ATOP_COMPARE && amo_latency >= 0 && amo_latency_max > amo_latency)
        b.due += 64'(draw(amo_latency_max - amo_latency + 1));
      if (a.atop == ALB_AXI_ATOP_COMPARE) begin
        w = w_q.pop_front();
        if (!w.last) tb_fail_kind("AXI AtomicCompare beat without WLAST", "AXI: AtomicCompare beat without WLAST");
        if (w.strb != 16'hFFFF) tb_fail_kind("AXI AtomicCompare WSTRB", $sformatf("AXI: AtomicCompare WSTRB %h", w.strb));
        p = a.addr & ~64'h7;
        cmp = a.addr[3] ? w.data[127:64] : w.data[63:0];
        swap = a.addr[3] ? w.data[63:0] : w.data[127:64];
        amos_seen++;
        if (err) begin
          // Perform nothing, and let the model excuse only the walks that needed this update
          old = alb_mem_read64(p);
          if (amo_err_word) alb_mem_amo_error(p, cycle_now);
          else alb_mem_error(p, cycle_now);
          amo_errors_sent++;
          if (verbose || amo_trace)
            $display("[%0d] memory: AtomicCompare ID %0d at %h fails with an error on%s%s", cycle_now, a.id, p,
                     r_err ? " R" : "", b_err ? " B" : "");
        end else begin
          old = alb_mem_amo_compare64(p, cmp, swap, cycle_now);
          if (old != cmp) amo_mismatches++;
          else amo_done_cycle[p] = cycle_now;
          if (amo_trace)
            $display("[%0d] memory: AtomicCompare ID %0d at %h compare %h swap %h old %h", cycle_now, a.id, p,
                     cmp, swap, old);
          if ((cmp ^ swap) & ~64'hC0) tb_fail_kind("AXI AtomicCompare swap", $sformatf("AXI: AtomicCompare at %h changes more than A and D: %h to %h", p, cmp, swap));
        end
        r = '{default: 0};
        r.id = a.id;
        r.addr = a.addr;
        r.len = 0;
        r.burst = ALB_AXI_BURST_INCR;
        r.due = cycle_now + 64'(amo_latency >= 0 ? amo_latency : latency);
        if (amo_latency >= 0 && amo_latency_max > amo_latency) r.due = cycle_now + 64'(amo_latency) +
            64'(draw(amo_latency_max - amo_latency + 1));
        r.amo = 1;
        r.amo_data = a.addr[3] ? {old, 64'h0} : {64'h0, old};
        r.error = r_err;
        r.error_resp = !r_err || write_error.exists(line_of(a.addr)) ? ALB_AXI_RESP_SLVERR : error_code();
        r.error_beat = 0;
        rd_q.push_back(r);
        b.amo = 1;
        b.due += 64'(amo_b_extra);
      end else begin
        for (int k = 0; k <= int'(a.len); k++) begin
          w = w_q.pop_front();
          if (w.last != (k == int'(a.len))) tb_fail_kind("AXI WLAST does not mark the last beat", "AXI: WLAST does not mark the last beat");
          ba = beat_addr(a.addr, a.len, a.burst, k);
          if (!err) begin
            for (int h = 0; h < 2; h++) begin
              if (w.strb[8*h+:8] == 8'hFF) begin
                alb_mem_write64(ba + 8 * h, w.data[64*h+:64], cycle_now);
              end else if (w.strb[8*h+:8] != 0) begin
                word = alb_mem_read64(ba + 8 * h);
                for (int y = 0; y < 8; y++)
                  if (w.strb[8*h+y]) word[8*y+:8] = w.data[64*h+8*y+:8];
                alb_mem_write64(ba + 8 * h, word, cycle_now);
              end
            end
          end
        end
        writes_seen++;
      end
      b_q.push_back(b);
    end
  endfunction

  // Give the oldest held read of a line its beat cycles, with an optional SLVERR beat
  function automatic bit release_line(longint unsigned line, longint unsigned at[4], int error_beat = -1);
    foreach (rd_q[i])
      if (rd_q[i].held && line_of(rd_q[i].addr) == line) begin
        rd_q[i].held = 0;
        rd_q[i].timed = 1;
        rd_q[i].beat_at = at;
        if (error_beat >= 0) begin
          rd_q[i].error = 1;
          rd_q[i].error_beat = error_beat;
          rd_q[i].error_resp = ALB_AXI_RESP_SLVERR;
        end
        return 1;
      end
    return 0;
  endfunction

  // Move the beats still to come of the timed read of a line
  function automatic void retime_line(longint unsigned line, longint unsigned at[4]);
    foreach (rd_q[i])
      if (rd_q[i].timed && line_of(rd_q[i].addr) == line) begin
        for (int k = rd_q[i].beat; k < 4; k++) rd_q[i].beat_at[k] = at[k];
        return;
      end
  endfunction

  // Held reads of a line
  function automatic int unsigned held_reads(longint unsigned line);
    int unsigned n;
    n = 0;
    foreach (rd_q[i]) if (rd_q[i].held && line_of(rd_q[i].addr) == line) n++;
    return n;
  endfunction

  // Choose the read burst whose beat is shown next, or -1
  function automatic int pick_read();
    int cand[$];
    int timed;
    // Timed beats go first in their cycle, the earliest first
    timed = -1;
    foreach (rd_q[i])
      if (rd_q[i].timed && rd_q[i].beat_at[rd_q[i].beat] <= cycle_now + 1 &&
          (timed < 0 || rd_q[i].beat_at[rd_q[i].beat] < rd_q[timed].beat_at[rd_q[timed].beat]))
        timed = i;
    if (timed >= 0) return timed;
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_q[i].held || rd_q[i].timed) continue;
      if (rd_q[i].due <= cycle_now + 1) begin
        if (!interleave && r_open && rd_q[i].id != r_open_id) continue;
        cand.push_back(i);
        if (!reorder) break;
      end else if (!reorder) begin
        break;
      end
    end
    if (!interleave && r_open) begin
      foreach (rd_q[i]) if (rd_q[i].id == r_open_id && !rd_q[i].amo && !rd_q[i].timed) return i;
      return -1;
    end
    if (cand.size() == 0) return -1;
    return cand[draw(cand.size())];
  endfunction

  function automatic int find_read(logic [ALB_AXI_ID_W-1:0] id, bit amo);
    foreach (rd_q[i]) if (rd_q[i].id == id && rd_q[i].amo == amo) return i;
    return -1;
  endfunction

  function automatic int pick_write_resp();
    int cand[$];
    for (int i = 0; i < b_q.size(); i++) begin
      if (b_q[i].due <= cycle_now + 1) begin
        // Plain writes complete in order
        if (!b_q[i].amo) begin
          bit older;
          older = 0;
          for (int j = 0; j < i; j++) if (!b_q[j].amo) older = 1;
          if (older) continue;
        end
        cand.push_back(i);
        if (!reorder) break;
      end
    end
    if (cand.size() == 0) return -1;
    return cand[draw(cand.size())];
  endfunction

  // Channel behavior
  always @(posedge clk) begin
    rd_t r;
    int k;
    longint unsigned a;
    if (!rst_n) begin
      clear_all();
      rng = xs_seed(seed, 11);
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      rid <= 0;
      rdata <= 0;
      rresp <= 0;
      rlast <= 0;
      bid <= 0;
      bresp <= 0;
      ar_wait_q <= 0;
      aw_wait_q <= 0;
      w_wait_q <= 0;
      arvalid_q <= 0;
      awvalid_q <= 0;
      ar_taken_q <= 0;
      aw_taken_q <= 0;
      first_edge = 1;
    end else begin
      // Stability of valid and payload until ready
      if (ar_wait_q && (!arvalid || ar_payload != ar_payload_q))
        tb_fail_kind("AXI AR stability", "AXI: AR valid or payload changed before ready");
      if (aw_wait_q && (!awvalid || aw_payload != aw_payload_q))
        tb_fail_kind("AXI AW stability", "AXI: AW valid or payload changed before ready");
      if (w_wait_q && (!wvalid || w_payload != w_payload_q))
        tb_fail_kind("AXI W stability", "AXI: W valid or payload changed before ready");
      ar_wait_q <= arvalid && !arready;
      aw_wait_q <= awvalid && !awready;
      w_wait_q <= wvalid && !wready;
      ar_payload_q <= ar_payload;
      aw_payload_q <= aw_payload;
      w_payload_q <= w_payload;
      arvalid_q <= arvalid;
      awvalid_q <= awvalid;
      ar_taken_q <= arvalid && arready;
      aw_taken_q <= awvalid && awready;
      // Note when the AR and AW now shown were first presented
      if (arvalid && (!arvalid_q || ar_taken_q)) ar_shown_cycle = cycle_now;
      if (awvalid && (!awvalid_q || aw_taken_q)) aw_shown_cycle = cycle_now;
      if (arvalid && !arvalid_q) begin
        ar_rise_cycles.push_back(cycle_now);
        ar_rise_addrs.push_back(64'(araddr));
      end

      // The readies leave reset at the first edge after rst_n rises, so they are high from the second
      if (first_edge) begin
        if (rready !== 1'b0 || bready !== 1'b0)
          tb_fail_kind("AXI ready high at the first edge after reset",
                       $sformatf("AXI: RREADY %b BREADY %b at the first edge after reset, expected low", rready, bready));
        first_edge = 0;
      end else begin
        if (rready !== 1'b1) tb_fail_kind("AXI RREADY low out of reset", "AXI: RREADY low out of reset");
        if (bready !== 1'b1) tb_fail_kind("AXI BREADY low out of reset", "AXI: BREADY low out of reset");
      end

      // Address and data intake
      if (arvalid && arready) take_ar();
      if (awvalid && awready) take_aw();
      if (wvalid && wready) w_q.push_back('{wdata, wstrb, wlast});
      perform_writes();

      // Read beat accepted
      if (rvalid && rready) begin
        k = find_read(r_shown_id, r_shown_amo);
        if (k < 0) begin
          tb_fail("AXI memory: shown read beat lost");
        end else begin
          r = rd_q[k];
          r.beat++;
          if (r.beat > r.len) begin
            rd_q.delete(k);
            if (r.amo) begin
              if (wr_busy[r.id] != 0 && !b_pending(r.id)) begin
                amo_busy[r.id] = 0;
                wr_busy[r.id]--;
              end
            end else begin
              rd_busy[r.id]--;
            end
            r_open = 0;
          end else begin
            // Hold the beats after the first of a chosen line
            if (r.beat == 1 && !r.amo && tail_delay != 0 && tail_delay_line.exists(line_of(r.addr)))
              r.due = cycle_now + 64'(tail_delay);
            rd_q[k] = r;
          end
        end
      end

      // Next read beat
      if (!rvalid || rready) begin
        k = (draw(100) < r_gap_pct) ? -1 : pick_read();
        if (k >= 0) begin
          r = rd_q[k];
          a = beat_addr(r.addr, r.len, r.burst, r.beat);
          rvalid <= 1;
          rid <= r.id;
          rlast <= r.beat == r.len;
          r_shown_id = r.id;
          r_shown_amo = r.amo;
          if (r.amo) begin
            rdata <= r.amo_data;
            rresp <= r.error ? r.error_resp : ALB_AXI_RESP_OKAY;
          end else begin
            rdata <= r.sampled ? r.sample[r.beat*ALB_AXI_DATA_W+:ALB_AXI_DATA_W] : read_beat(a);
            // The beats from the error on may carry junk, which no walk may take
            if (err_junk && r.error && r.beat >= r.error_beat)
              rdata <= read_beat(a) ^ {xs_step(rng ^ 64'h5A5A), xs_step(rng ^ 64'hA5A5)};
            if (r.error && (error_every_beat || r.error_beat == r.beat)) begin
              rresp <= r.error_resp;
              alb_mem_error(a, cycle_now + 1);
              read_errors_sent++;
              if (verbose) $display("[%0d] memory: resp %0d on beat %0d of read ID %0d at %h", cycle_now, r.error_resp, r.beat, r.id, a);
            end else begin
              rresp <= ALB_AXI_RESP_OKAY;
            end
            if (flip_armed && (flip_addr & ~64'hF) == a) begin
              alb_mem_write64(flip_addr, flip_data, cycle_now);
              flip_armed = 0;
              flips_done++;
            end
          end
          r_busy_beats++;
          r_open = !interleave && !r.timed && r.beat != r.len;
          r_open_id = r.id;
        end else begin
          rvalid <= 0;
        end
      end

      // Write response
      if (bvalid && bready) begin
        k = -1;
        foreach (b_q[i]) if (k < 0 && b_q[i].id == bid && b_q[i].amo == b_shown_amo) k = i;
        if (k >= 0) begin
          if (b_q[k].amo) begin
            if (find_read(b_q[k].id, 1) < 0) begin
              amo_busy[b_q[k].id] = 0;
              wr_busy[b_q[k].id]--;
            end
          end else begin
            wr_busy[b_q[k].id]--;
          end
          b_q.delete(k);
        end
      end
      if (!bvalid || bready) begin
        k = pick_write_resp();
        if (k >= 0) begin
          bvalid <= 1;
          bid <= b_q[k].id;
          bresp <= b_q[k].resp;
          b_shown_amo = b_q[k].amo;
          b_q[k].due = 64'hFFFF_FFFF_FFFF_FFFF;
        end else begin
          bvalid <= 0;
        end
      end

      // Ready backpressure
      arready <= draw(100) >= ar_stall_pct;
      awready <= draw(100) >= aw_stall_pct && !aw_hold;
      wready <= draw(100) >= w_stall_pct;
    end
  end

  function automatic bit b_pending(logic [ALB_AXI_ID_W-1:0] id);
    foreach (b_q[i]) if (b_q[i].id == id && b_q[i].amo) return 1;
    return 0;
  endfunction

endmodule
