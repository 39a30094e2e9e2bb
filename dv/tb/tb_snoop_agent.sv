// Second agent: table rewrites, snoop filter and snoop port

module tb_snoop_agent
  import alb_params_pkg::*;
  import alb_fields_pkg::*;
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                ac_valid,
    input  logic                ac_ready,
    output logic [ALB_PA_W-1:0] ac_addr,
    output logic                ac_kind,
    input  logic                cr_valid,
    output logic                cr_ready,

    input logic                      arvalid,
    input logic                      arready,
    input logic [  ALB_AXI_ID_W-1:0] arid,
    input logic [ALB_AXI_ADDR_W-1:0] araddr,
    input logic [               1:0] arburst,
    input logic                      rvalid,
    input logic                      rready,
    input logic [  ALB_AXI_ID_W-1:0] rid,
    input logic                      rlast
);

  localparam int IDS = 1 << ALB_AXI_ID_W;

  typedef struct {
    longint unsigned line;
    bit invalidate;
    bit has_write;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned ac_cycle;
    longint unsigned cr_seen;
    bit alone;
  } op_t;

  // Knobs, set by the test
  int unsigned cr_ready_pct = 100;
  int unsigned cr_stall_max;
  int unsigned observe_pct;
  int unsigned stream_pct;
  longint unsigned stream_base = 64'h0000_0070_0000_0000;
  int unsigned stream_lines = 4096;
  int unsigned poison_max;
  bit snoop_always;
  bit quiet = 1;
  longint unsigned seed = 1;

  // Ops waiting for the AC channel, the ops between AC and CR, and writes due at a CR
  op_t pending[$];
  op_t held[$];
  op_t current;
  bit driving;
  longint unsigned due_addr[$];
  longint unsigned due_data[$];
  longint unsigned due_cycle[$];

  // Lines that the block may hold: read since the line's last invalidating snoop
  bit filter[longint unsigned];

  // Reads in flight by ID, for the beat triggers
  longint unsigned read_line[IDS];
  int unsigned read_beat[IDS];
  int unsigned poisoned[longint unsigned];

  // One op raised a set number of cycles after a chosen beat or AR of a line
  bit beat_armed;
  longint unsigned beat_line;
  int unsigned beat_index;
  int unsigned beat_delay;
  op_t beat_op;
  longint unsigned beat_fire_cycle;
  bit ar_armed;
  longint unsigned ar_line;
  int unsigned ar_delay;
  op_t ar_op;
  op_t timed_op[$];
  longint unsigned timed_at[$];

  // Op raised in the cycle that ends at the first edge after reset
  bit first_armed;
  op_t first_op;

  // Context and command fetches: the cycle each AR was raised and its address
  longint unsigned fetch_raised[$];
  longint unsigned fetch_addr[$];

  // Statistics
  int unsigned ac_count;
  int unsigned cr_count;
  int unsigned invalidates_sent;
  int unsigned observes_sent;
  int unsigned writes_snooped;
  int unsigned writes_direct;
  int unsigned stream_sent;
  int unsigned dropped_by_reset;
  int unsigned latency[$];
  int unsigned alone_invalidate[$];
  int unsigned alone_observe[$];
  longint unsigned last_ac_cycle;
  longint unsigned last_cr_cycle;
  longint unsigned first_ac_after_reset;
  longint unsigned reset_release;

  longint unsigned rng;
  bit cr_wait_q;
  bit rst_q;
  bit ar_wait_q;
  longint unsigned ar_start;
  int unsigned cr_stall_left;

  function automatic int unsigned draw(int unsigned n);
    if (n == 0) return 0;
    rng = xs_step(rng);
    return int'(rng % n);
  endfunction

  function automatic op_t make_op(longint unsigned line, bit invalidate);
    op_t o;
    o = '{default: 0};
    o.line = line;
    o.invalidate = invalidate;
    return o;
  endfunction

  // Rewrite one word: snooped when the block may hold its line, and done at the CR handshake
  function automatic void rewrite(longint unsigned addr, longint unsigned data);
    op_t o;
    o = make_op(addr >> 6, 1);
    o.has_write = 1;
    o.addr = addr & ~64'h7;
    o.data = data;
    pending.push_back(o);
  endfunction

  function automatic void snoop(longint unsigned addr, bit invalidate);
    pending.push_back(make_op(addr >> 6, invalidate));
  endfunction

  function automatic int unsigned busy();
    return pending.size() + held.size() + (driving ? 1 : 0) + due_addr.size() + timed_op.size() +
        (beat_armed ? 1 : 0) + (ar_armed ? 1 : 0);
  endfunction

  // Rewrites not yet made in memory
  function automatic int unsigned writes_waiting();
    int unsigned n;
    n = due_addr.size() + ((driving && current.has_write) ? 1 : 0);
    foreach (pending[i]) if (pending[i].has_write) n++;
    foreach (held[i]) if (held[i].has_write) n++;
    foreach (timed_op[i]) if (timed_op[i].has_write) n++;
    return n;
  endfunction

  // Invalidating snoops whose line is held
  function automatic int unsigned held_invalidates();
    int unsigned n;
    n = 0;
    foreach (held[i]) if (held[i].invalidate) n++;
    return n;
  endfunction

  // A write of the line waits on a snoop, so later writes of the line keep their order behind it
  function automatic bit line_in_flight(longint unsigned line);
    foreach (held[i]) if (held[i].line == line && held[i].has_write) return 1;
    if (driving && current.line == line && current.has_write) return 1;
    return 0;
  endfunction

  function automatic void apply_write(longint unsigned addr, longint unsigned data, longint unsigned at);
    alb_mem_write64(addr, data, at);
    if (!quiet) $display("[%0d] agent: %h written with %h at %0d", cycle_now, addr, data, at);
  endfunction

  // Latency figures, AC handshake to the first cycle of CR valid
  function automatic void latency_figures(output int unsigned typical, output int unsigned worst,
                                          output real mean);
    figures_of(latency, typical, worst, mean);
  endfunction

  function automatic void figures_of(input int unsigned list[$], output int unsigned typical,
                                     output int unsigned worst, output real mean);
    int unsigned sorted[$];
    longint unsigned sum;
    sorted = list;
    sorted.sort();
    sum = 0;
    foreach (sorted[i]) sum += sorted[i];
    typical = sorted.size() != 0 ? sorted[sorted.size() / 2] : 0;
    worst = sorted.size() != 0 ? sorted[sorted.size() - 1] : 0;
    mean = sorted.size() != 0 ? real'(sum) / real'(sorted.size()) : 0.0;
  endfunction

  initial begin
    ac_valid = 1'b0;
    ac_addr = '0;
    ac_kind = 1'b0;
    cr_ready = 1'b1;
  end

  // Apply the writes of the CR handshakes of this edge, after every block has sampled it
  always @(negedge clk) begin
    while (due_addr.size() != 0) begin
      apply_write(due_addr[0], due_data[0], due_cycle[0]);
      void'(due_addr.pop_front());
      void'(due_data.pop_front());
      void'(due_cycle.pop_front());
    end
  end

  always @(posedge clk) begin
    op_t o;
    bit issued;
    longint unsigned line;
    if (!rst_n) begin
      // Drop what is in flight with the block, completing the writes that waited on a CR
      foreach (held[i])
        if (held[i].has_write) begin
          due_addr.push_back(held[i].addr);
          due_data.push_back(held[i].data);
          due_cycle.push_back(cycle_now);
        end
      dropped_by_reset += held.size();
      held.delete();
      if (driving) pending.push_front(current);
      driving = 0;
      filter.delete();
      poisoned.delete();
      rng = xs_seed(seed, 23);
      cr_wait_q = 0;
      ar_wait_q = 0;
      rst_q = 0;
      cr_stall_left = 0;
      if (first_armed) begin
        current = first_op;
        ac_valid <= 1'b1;
        driving = 1;
        ac_addr <= ALB_PA_W'(first_op.line << 6);
        ac_kind <= first_op.invalidate;
        first_armed = 0;
      end else begin
        ac_valid <= 1'b0;
      end
      cr_ready <= 1'b0;
    end else begin
      if (!rst_q) begin
        reset_release = cycle_now;
        first_ac_after_reset = 0;
      end
      rst_q = 1;

      // CR handshake rules
      if (cr_wait_q && !cr_valid) tb_fail_kind("snoop CR dropped", "snoop: CR valid dropped before its handshake");
      if (cr_valid && held.size() == 0)
        tb_fail_kind("snoop CR without AC", "snoop: CR valid with no snoop outstanding");
      if (cr_valid && held.size() != 0 && held[0].cr_seen == 0) begin
        held[0].cr_seen = cycle_now;
        latency.push_back(int'(cycle_now - held[0].ac_cycle));
        if (held[0].alone) begin
          if (held[0].invalidate) alone_invalidate.push_back(int'(cycle_now - held[0].ac_cycle));
          else alone_observe.push_back(int'(cycle_now - held[0].ac_cycle));
        end
      end

      // Reads: no read of a held line raised after its AC, then the filter
      if (arvalid && !ar_wait_q) ar_start = cycle_now;
      if (arvalid && arready) begin
        line = 64'(araddr) >> 6;
        // The hold covers a read whose valid rises from the second cycle after the AC handshake
        foreach (held[i])
          if (held[i].invalidate && held[i].line == line && ar_start > held[i].ac_cycle + 1)
            tb_fail_kind("read of a held line",
                         $sformatf("snoop: read of line %h raised at %0d, after the AC of a snoop to it at %0d and before its CR",
                                   line << 6, ar_start, held[i].ac_cycle));
        filter[line] = 1;
        if (arburst == ALB_AXI_BURST_INCR) begin
          fetch_raised.push_back(ar_start);
          fetch_addr.push_back(64'(araddr));
        end
        read_line[arid] = line;
        read_beat[arid] = 0;
        if (ar_armed && ar_line == line) begin
          ar_armed = 0;
          timed_op.push_back(ar_op);
          timed_at.push_back(cycle_now + 64'(ar_delay));
        end
        if (poison_max != 0 && arburst == ALB_AXI_BURST_WRAP) begin
          if (!poisoned.exists(line)) poisoned[line] = 0;
          if (poisoned[line] < poison_max) begin
            poisoned[line]++;
            pending.push_back(make_op(line, 1));
          end
        end
      end
      ar_wait_q = arvalid && !arready;

      // Read beats, for the beat trigger
      if (rvalid && rready) begin
        if (beat_armed && read_line[rid] == beat_line && read_beat[rid] == beat_index) begin
          beat_armed = 0;
          beat_fire_cycle = cycle_now;
          timed_op.push_back(beat_op);
          timed_at.push_back(cycle_now + 64'(beat_delay));
        end
        read_beat[rid]++;
      end

      // AC handshake
      // Snoops of either kind take one of the places until their CR
      if (ac_valid && ac_ready) begin
        if (held.size() >= ALB_SNP_WIN_N)
          tb_fail_kind("snoop over the window",
                       $sformatf("snoop: AC accepted with %0d snoops awaiting their CR", held.size()));
        current.ac_cycle = cycle_now;
        current.cr_seen = 0;
        current.alone = held.size() == 0 || (cr_valid && cr_ready && held.size() == 1);
        if (current.invalidate) begin
          filter.delete(current.line);
          invalidates_sent++;
        end else begin
          observes_sent++;
        end
        if (current.has_write) writes_snooped++;
        if (first_ac_after_reset == 0) first_ac_after_reset = cycle_now;
        last_ac_cycle = cycle_now;
        held.push_back(current);
        ac_count++;
        driving = 0;
      end

      // CR handshake, with the write done at this edge
      if (cr_valid && cr_ready && held.size() != 0) begin
        o = held.pop_front();
        if (o.has_write) begin
          due_addr.push_back(o.addr);
          due_data.push_back(o.data);
          due_cycle.push_back(cycle_now);
        end
        last_cr_cycle = cycle_now;
        cr_count++;
      end
      cr_wait_q = cr_valid && !cr_ready;

      // Timed ops and background snoops
      for (int i = 0; i < timed_op.size(); i++)
        if (timed_at[i] <= cycle_now) begin
          pending.push_front(timed_op[i]);
          timed_op.delete(i);
          timed_at.delete(i);
          i--;
        end
      if (stream_pct != 0 && pending.size() < 4 && draw(100) < stream_pct) begin
        pending.push_back(make_op((stream_base >> 6) + 64'(draw(stream_lines)), draw(100) < 80));
        stream_sent++;
      end
      if (observe_pct != 0 && pending.size() < 4 && draw(100) < observe_pct && filter.num() != 0) begin
        longint unsigned pick;
        int unsigned k;
        k = draw(filter.num());
        void'(filter.first(pick));
        repeat (k) void'(filter.next(pick));
        pending.push_back(make_op(pick, 0));
      end

      // Next op: a write to a line that the block cannot hold is done at once, without a snoop
      if (!driving) begin
        issued = 0;
        while (!issued && pending.size() != 0) begin
          o = pending.pop_front();
          if (o.has_write && !snoop_always && !filter.exists(o.line) && !line_in_flight(o.line)) begin
            apply_write(o.addr, o.data, cycle_now);
            writes_direct++;
          end else begin
            current = o;
            driving = 1;
            ac_valid <= 1'b1;
            ac_addr <= ALB_PA_W'(o.line << 6);
            ac_kind <= o.invalidate;
            issued = 1;
          end
        end
        if (!issued) ac_valid <= 1'b0;
      end

      // CR backpressure, in runs
      if (cr_stall_left != 0) begin
        cr_stall_left--;
        cr_ready <= 1'b0;
      end else if (draw(100) >= cr_ready_pct) begin
        cr_stall_left = draw(cr_stall_max + 1);
        cr_ready <= 1'b0;
      end else begin
        cr_ready <= 1'b1;
      end
    end
  end

endmodule
