// Memory master unit test

module tb_axi_master;

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NW = ALB_WALK_N;
  localparam int WALK_IDS = ALB_RD_IDS - ALB_RD_IDS_KEPT;
  localparam longint READ_BASE = 64'h0000_0080_0000_0000;
  localparam int READ_LINES = 64;
  localparam int AMO_LINES = 8;
  localparam longint WRITE_BASE = 64'h0000_00C0_0000_0000;
  localparam int PORT_LB = 0;
  localparam int PORT_CC = 1;
  localparam int PORT_CQ = 2;
  localparam int DRAIN_LIMIT = 20000;
  localparam int PLAIN_N = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Design ports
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
  logic cq_ax_rd_valid;
  logic ax_cq_rd_ready;
  logic [ALB_PA_W-1:0] cq_ax_rd_addr;
  logic [ALB_RD_TAG_W-1:0] cq_ax_rd_tag;
  logic ax_cq_r_valid;
  logic [ALB_RD_TAG_W-1:0] ax_cq_r_tag;
  logic [ALB_AXI_DATA_W-1:0] ax_cq_r_data;
  logic [ALB_BEAT_IDX_W-1:0] ax_cq_r_beat;
  logic ax_cq_r_last;
  logic ax_cq_r_err;
  logic we_ax_amo_valid;
  logic ax_we_amo_ready;
  logic [ALB_WALK_W-1:0] we_ax_amo_walk;
  logic [ALB_PA_W-1:0] we_ax_amo_addr;
  logic [ALB_PTE_W-1:0] we_ax_amo_cmp;
  logic [ALB_PTE_W-1:0] we_ax_amo_swap;
  logic ax_we_amo_done;
  logic [ALB_WALK_W-1:0] ax_we_amo_done_walk;
  logic ax_we_amo_done_ok;
  logic ax_we_amo_done_err;
  logic ax_lb_inv_valid;
  logic [ALB_LINE_W-1:0] ax_lb_inv_line;
  logic sn_ax_ac_inv = 1'b0;
  logic cq_ax_wr_valid;
  logic ax_cq_wr_ready;
  logic [ALB_PA_W-1:0] cq_ax_wr_addr;
  logic [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] cq_ax_wr_data;
  logic cq_ax_wr_beats;
  logic [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] cq_ax_wr_strb;
  logic ax_cq_wr_done;
  logic ax_cq_wr_err;
  logic fq_ax_wr_valid;
  logic ax_fq_wr_ready;
  logic [ALB_PA_W-1:0] fq_ax_wr_addr;
  logic [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] fq_ax_wr_data;
  logic fq_ax_wr_beats;
  logic [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] fq_ax_wr_strb;
  logic ax_fq_wr_done;
  logic ax_fq_wr_err;
  logic [ALB_SNP_WIN_N-1:0] sn_ax_win_valid;
  logic [ALB_SNP_WIN_N*ALB_LINE_W-1:0] sn_ax_win_line;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ALB_AXI_ID_W-1:0] m_axi_arid;
  logic [ALB_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [ALB_AXI_ID_W-1:0] m_axi_rid;
  logic [ALB_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [ALB_AXI_ID_W-1:0] m_axi_awid;
  logic [ALB_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [5:0] m_axi_awatop;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [ALB_AXI_DATA_W-1:0] m_axi_wdata;
  logic [ALB_AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ALB_AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  alb_axi_master u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .lb_ax_rd_valid(lb_ax_rd_valid),
      .ax_lb_rd_ready(ax_lb_rd_ready),
      .lb_ax_rd_addr(lb_ax_rd_addr),
      .lb_ax_rd_tag(lb_ax_rd_tag),
      .ax_lb_r_valid(ax_lb_r_valid),
      .ax_lb_r_tag(ax_lb_r_tag),
      .ax_lb_r_data(ax_lb_r_data),
      .ax_lb_r_beat(ax_lb_r_beat),
      .ax_lb_r_last(ax_lb_r_last),
      .ax_lb_r_err(ax_lb_r_err),
      .cc_ax_rd_valid(cc_ax_rd_valid),
      .ax_cc_rd_ready(ax_cc_rd_ready),
      .cc_ax_rd_addr(cc_ax_rd_addr),
      .cc_ax_rd_tag(cc_ax_rd_tag),
      .ax_cc_r_valid(ax_cc_r_valid),
      .ax_cc_r_tag(ax_cc_r_tag),
      .ax_cc_r_data(ax_cc_r_data),
      .ax_cc_r_beat(ax_cc_r_beat),
      .ax_cc_r_last(ax_cc_r_last),
      .ax_cc_r_err(ax_cc_r_err),
      .cq_ax_rd_valid(cq_ax_rd_valid),
      .ax_cq_rd_ready(ax_cq_rd_ready),
      .cq_ax_rd_addr(cq_ax_rd_addr),
      .cq_ax_rd_tag(cq_ax_rd_tag),
      .ax_cq_r_valid(ax_cq_r_valid),
      .ax_cq_r_tag(ax_cq_r_tag),
      .ax_cq_r_data(ax_cq_r_data),
      .ax_cq_r_beat(ax_cq_r_beat),
      .ax_cq_r_last(ax_cq_r_last),
      .ax_cq_r_err(ax_cq_r_err),
      .we_ax_amo_valid(we_ax_amo_valid),
      .ax_we_amo_ready(ax_we_amo_ready),
      .we_ax_amo_walk(we_ax_amo_walk),
      .we_ax_amo_addr(we_ax_amo_addr),
      .we_ax_amo_cmp(we_ax_amo_cmp),
      .we_ax_amo_swap(we_ax_amo_swap),
      .ax_we_amo_done(ax_we_amo_done),
      .ax_we_amo_done_walk(ax_we_amo_done_walk),
      .ax_we_amo_done_ok(ax_we_amo_done_ok),
      .ax_we_amo_done_err(ax_we_amo_done_err),
      .ax_lb_inv_valid(ax_lb_inv_valid),
      .ax_lb_inv_line(ax_lb_inv_line),
      .sn_ax_ac_inv(sn_ax_ac_inv),
      .cq_ax_wr_valid(cq_ax_wr_valid),
      .ax_cq_wr_ready(ax_cq_wr_ready),
      .cq_ax_wr_addr(cq_ax_wr_addr),
      .cq_ax_wr_data(cq_ax_wr_data),
      .cq_ax_wr_beats(cq_ax_wr_beats),
      .cq_ax_wr_strb(cq_ax_wr_strb),
      .ax_cq_wr_done(ax_cq_wr_done),
      .ax_cq_wr_err(ax_cq_wr_err),
      .fq_ax_wr_valid(fq_ax_wr_valid),
      .ax_fq_wr_ready(ax_fq_wr_ready),
      .fq_ax_wr_addr(fq_ax_wr_addr),
      .fq_ax_wr_data(fq_ax_wr_data),
      .fq_ax_wr_beats(fq_ax_wr_beats),
      .fq_ax_wr_strb(fq_ax_wr_strb),
      .ax_fq_wr_done(ax_fq_wr_done),
      .ax_fq_wr_err(ax_fq_wr_err),
      .sn_ax_win_valid(sn_ax_win_valid),
      .sn_ax_win_line(sn_ax_win_line),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awatop(m_axi_awatop),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp)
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
      if (fails < 50) $display("[%0d] FAIL: %s", cyc, what);
    end
  endtask

  // Memory of 64-bit words
  logic [63:0] mem[longint];

  function automatic logic [63:0] word_of(input longint addr);
    longint a;
    a = addr >> 3;
    if (mem.exists(a)) return mem[a];
    return {a[31:0] * 32'h9E37_79B1, a[31:0] ^ 32'h5A5A_0000};
  endfunction

  function automatic logic [127:0] beat_data(input longint line, input int beat);
    longint a;
    a = (line << ALB_LINE_SHIFT) + beat * 16;
    return {word_of(a + 8), word_of(a)};
  endfunction

  // Read requests on the ports
  typedef struct {
    int port;
    int tag;
    longint addr;
  } preq_t;
  preq_t ar_expect[$];
  bit out_tag[3][32];
  longint out_addr[3][32];
  int out_beats[3][32];

  // Reads in the memory
  typedef struct {
    int id;
    int port;
    int tag;
    longint line;
    int start;
    int ready_at;
    int sent;
    bit amo;
    int walk;
    bit err;
  } mrd_t;
  mrd_t mrds[$];

  // R beats on the port in this cycle and in the cycle before
  typedef struct {
    bit valid;
    int port;
    int tag;
    logic [127:0] data;
    int beat;
    bit last;
    bit err;
  } rexp_t;
  rexp_t r_now = '{default: 0};
  rexp_t r_last = '{default: 0};

  // AtomicCompares
  bit amo_out[NW];
  longint amo_addr[NW];
  logic [63:0] amo_cmp[NW];
  logic [63:0] amo_swap[NW];
  int amo_id[NW];
  bit amo_r_seen[NW];
  bit amo_b_seen[NW];
  bit amo_equal[NW];
  bit amo_err[NW];
  int amo_last_cyc[NW];
  logic [63:0] amo_old[NW];
  int amo_order[$];
  int amo_done_count = 0;
  int amo_ok_count = 0;
  bit inv_due;
  longint inv_due_line;
  int ac_inv_pct = 10;
  int ac_inv_blocks = 0;

  // Write address and data seen by the memory
  typedef struct {
    int id;
    longint addr;
    int len;
    bit amo;
    int walk;
  } aw_t;
  aw_t aws[$];
  logic [127:0] wbeats_data[$];
  logic [15:0] wbeats_strb[$];
  bit wbeats_last[$];

  // Write responses waiting in the memory
  typedef struct {
    int id;
    int ready_at;
    bit err;
    int walk;
    bit amo;
  } b_t;
  b_t bq[$];

  // Plain writes in order
  typedef struct {
    int port;
    longint addr;
    int beats;
    logic [255:0] data;
    logic [31:0] strb;
  } pw_t;
  pw_t pw_expect[$];
  int pw_done_expect[$];
  bit pw_err_expect[$];
  int pw_count = 0;

  // Traffic controls
  int lat_min = 2;
  int lat_max = 30;
  int ar_ready_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int r_pct = 80;
  int err_pct = 3;
  int lb_pct = 50;
  int cc_pct = 10;
  int cq_pct = 5;
  int amo_pct = 5;
  int wr_pct = 3;
  int win_pct = 0;
  int b_pct = 50;
  bit gen_en = 0;
  bit port_ar_next = 0;
  longint port_ar_addr;
  int walk_ids_max = 0;
  int cc_at_full = 0;
  bit cc_taken = 0;
  int reads_done = 0;
  int hazard_holds = 0;
  int lb_max_out = 0;

  // Directed plain writes: bursts per port, held B responses, one forced error
  int cq_burst = 0;
  int fq_burst = 0;
  bit plain_b_hold = 0;
  int plain_err_at = -1;
  int plain_seq = 0;
  int plain_out = 0;
  int plain_out_max = 0;
  int plain_aw_n = 0;
  int plain_aw_cyc = 0;
  int plain_b_first = -1;
  int plain_done_n = 0;
  int plain_done_cyc = 0;
  int plain_err_n = 0;
  int plain_err_idx = -1;

  function automatic int walk_ids_now();
    int n;
    n = 0;
    for (int t = 0; t < 32; t++) if (out_tag[PORT_LB][t]) n++;
    for (int w = 0; w < NW; w++) if (amo_out[w]) n++;
    return n;
  endfunction

  function automatic bit line_held(input longint line);
    for (int w = 0; w < NW; w++)
    if (amo_out[w] && (amo_addr[w] >> ALB_LINE_SHIFT) == line) return 1;
    for (int i = 0; i < ALB_SNP_WIN_N; i++) begin
      if (sn_ax_win_valid[i] && sn_ax_win_line[i*ALB_LINE_W+:ALB_LINE_W] == line[ALB_LINE_W-1:0])
        return 1;
    end
    return 0;
  endfunction

  function automatic longint read_line(input int i);
    return (READ_BASE >> ALB_LINE_SHIFT) + i;
  endfunction

  // Sample the design and drive the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      // No AtomicCompare leaves in the cycle of an invalidating snoop's AC handshake
      if (sn_ax_ac_inv) begin
        check(!ax_we_amo_ready, "AtomicCompare issued in the cycle of an invalidating AC");
        if (we_ax_amo_valid) ac_inv_blocks++;
      end

      // AtomicCompare completion
      if (ax_we_amo_done) begin
        int w;
        w = ax_we_amo_done_walk;
        check(amo_out[w] && amo_r_seen[w] && amo_b_seen[w],
              "AtomicCompare done after both R and B");
        check(
            ax_we_amo_done_ok == (amo_equal[w] && !amo_err[w]) && ax_we_amo_done_err == amo_err[w],
            "AtomicCompare result");
        check(amo_last_cyc[w] < cyc, "AtomicCompare done after its last response");
        amo_out[w] = 0;
        amo_done_count++;
        if (ax_we_amo_done_ok) amo_ok_count++;
      end

      // Line invalidation in the cycle after each AtomicCompare is issued, and never at its response
      if (inv_due) begin
        check(ax_lb_inv_valid && ax_lb_inv_line == inv_due_line, "AtomicCompare invalidates its line at issue");
      end else begin
        check(!ax_lb_inv_valid, "line invalidation without an AtomicCompare issued");
      end
      inv_due = we_ax_amo_valid && ax_we_amo_ready;
      inv_due_line = we_ax_amo_addr >> ALB_LINE_SHIFT;

      // Port read handshakes
      for (int p = 0; p < 3; p++) begin
        bit v;
        bit r;
        longint a;
        int t;
        case (p)
          PORT_LB: begin
            v = lb_ax_rd_valid;
            r = ax_lb_rd_ready;
            a = lb_ax_rd_addr;
            t = lb_ax_rd_tag;
          end
          PORT_CC: begin
            v = cc_ax_rd_valid;
            r = ax_cc_rd_ready;
            a = cc_ax_rd_addr;
            t = cc_ax_rd_tag;
          end
          default: begin
            v = cq_ax_rd_valid;
            r = ax_cq_rd_ready;
            a = cq_ax_rd_addr;
            t = cq_ax_rd_tag;
          end
        endcase
        if (v && !r && line_held(a >> ALB_LINE_SHIFT)) hazard_holds++;
        if (v && r) begin
          preq_t q;
          check(!line_held(a >> ALB_LINE_SHIFT), $sformatf("port %0d read to a held line", p));
          q.port = p;
          q.tag  = t;
          q.addr = a;
          ar_expect.push_back(q);
          out_tag[p][t]   = 1;
          out_addr[p][t]  = a;
          out_beats[p][t] = 0;
          if (p == PORT_CC) cc_taken = 1;
        end
      end

      // Read request to AR valid in one cycle
      if (port_ar_next) begin
        check(m_axi_arvalid, "AR valid the cycle after the port handshake");
      end
      port_ar_next = 0;
      if ((lb_ax_rd_valid && ax_lb_rd_ready) || (cc_ax_rd_valid && ax_cc_rd_ready) ||
          (cq_ax_rd_valid && ax_cq_rd_ready))
        port_ar_next = 1;

      // AR handshakes
      if (m_axi_arvalid && m_axi_arready) begin
        preq_t q;
        mrd_t  m;
        check(ar_expect.size() > 0, "AR without a port request");
        if (ar_expect.size() > 0) begin
          q = ar_expect.pop_front();
          if (q.port == PORT_LB) begin
            check(m_axi_araddr == (q.addr & ~64'hF), "line-buffer AR address is its beat");
            check(m_axi_arburst == ALB_AXI_BURST_WRAP, "line-buffer AR is WRAP");
          end else begin
            check(m_axi_araddr == (q.addr & ~64'h3F), "fetch AR address is its line");
            check(m_axi_arburst == ALB_AXI_BURST_INCR, "fetch AR is INCR");
          end
          check(m_axi_arlen == 3 && m_axi_arsize == ALB_AXI_SIZE_16B, "AR is four 16-byte beats");
          check(m_axi_arcache == ALB_AXI_CACHE && m_axi_arprot == ALB_AXI_PROT,
                "AR cache and protection attributes");
          m.id = m_axi_arid;
          m.port = q.port;
          m.tag = q.tag;
          m.line = m_axi_araddr >> ALB_LINE_SHIFT;
          m.start = m_axi_araddr[5:4];
          m.ready_at = cyc + rnd_range(lat_max, lat_min);
          m.sent = 0;
          m.amo = 0;
          m.walk = 0;
          m.err = (rnd_range(99) < err_pct);
          mrds.push_back(m);
        end
      end

      // Beat routed to its requester one cycle after it was on R
      begin
        bit vv[3];
        vv[0] = ax_lb_r_valid;
        vv[1] = ax_cc_r_valid;
        vv[2] = ax_cq_r_valid;
        for (int p = 0; p < 3; p++) begin
          if (r_last.valid && r_last.port == p) begin
            logic [ALB_RD_TAG_W-1:0] tg;
            logic [127:0] dt;
            logic [1:0] bt;
            bit ls;
            bit er;
            case (p)
              PORT_LB: begin
                tg = ax_lb_r_tag;
                dt = ax_lb_r_data;
                bt = ax_lb_r_beat;
                ls = ax_lb_r_last;
                er = ax_lb_r_err;
              end
              PORT_CC: begin
                tg = ax_cc_r_tag;
                dt = ax_cc_r_data;
                bt = ax_cc_r_beat;
                ls = ax_cc_r_last;
                er = ax_cc_r_err;
              end
              default: begin
                tg = ax_cq_r_tag;
                dt = ax_cq_r_data;
                bt = ax_cq_r_beat;
                ls = ax_cq_r_last;
                er = ax_cq_r_err;
              end
            endcase
            check(vv[p], $sformatf("beat for port %0d arrives one cycle after R", p));
            check(
                tg == r_last.tag && dt == r_last.data && bt == r_last.beat && ls == r_last.last &&
                  er == r_last.err,
                $sformatf("port %0d beat tag %0d beat %0d routed", p, r_last.tag, r_last.beat));
            if (ls) begin
              out_tag[p][r_last.tag] = 0;
              reads_done++;
            end
          end else begin
            check(!vv[p], $sformatf("stray beat on port %0d", p));
          end
        end
        r_last = r_now;
      end

      // AtomicCompare acceptance
      if (we_ax_amo_valid && ax_we_amo_ready) begin
        int w;
        w = we_ax_amo_walk;
        check(!amo_out[w], "AtomicCompare accepted for a busy walk");
        amo_out[w] = 1;
        amo_addr[w] = we_ax_amo_addr;
        amo_cmp[w] = we_ax_amo_cmp;
        amo_swap[w] = we_ax_amo_swap;
        amo_r_seen[w] = 0;
        amo_b_seen[w] = 0;
        amo_err[w] = 0;
        amo_id[w] = -1;
        amo_order.push_back(w);
      end

      // AW handshakes
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t x;
        x.id   = m_axi_awid;
        x.addr = m_axi_awaddr;
        x.len  = m_axi_awlen;
        x.amo  = (m_axi_awatop == ALB_AXI_ATOP_COMPARE);
        x.walk = -1;
        check(m_axi_awsize == ALB_AXI_SIZE_16B, "AW beats are 16 bytes");
        check(m_axi_awcache == ALB_AXI_CACHE && m_axi_awprot == ALB_AXI_PROT,
              "AW cache and protection attributes");
        if (m_axi_awatop == ALB_AXI_ATOP_COMPARE)
          check(m_axi_awburst == (m_axi_awaddr[3] ? ALB_AXI_BURST_WRAP : ALB_AXI_BURST_INCR),
                "AtomicCompare burst is INCR for the low half and WRAP for the high half");
        else check(m_axi_awburst == ALB_AXI_BURST_INCR, "plain write burst is INCR");
        if (x.amo) begin
          if (amo_order.size() > 0) x.walk = amo_order.pop_front();
          check(x.walk >= 0 && amo_addr[x.walk] == m_axi_awaddr,
                "AtomicCompare AW matches the next accepted request");
          check(m_axi_awlen == 0, "AtomicCompare AWLEN 0");
          check(m_axi_awid < ALB_RD_IDS, "AtomicCompare ID from the read pool");
          if (x.walk >= 0) amo_id[x.walk] = m_axi_awid;
        end else begin
          pw_t e;
          check(m_axi_awatop == ALB_AXI_ATOP_NONE, "plain write has no ATOP");
          check(m_axi_awid == ALB_WR_ID, "plain write uses the write ID");
          check(pw_expect.size() > 0, "plain write AW without a request");
          if (pw_expect.size() > 0) begin
            e = pw_expect[0];
            check(m_axi_awaddr == (e.addr & ~64'hF) && m_axi_awlen == e.beats - 1,
                  "plain write address and length");
          end
        end
        aws.push_back(x);
      end

      // Plain writes between AW and B
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == ALB_WR_ID) begin
        plain_out++;
        plain_aw_n++;
        plain_aw_cyc = cyc;
        if (plain_out > plain_out_max) plain_out_max = plain_out;
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == ALB_WR_ID) begin
        plain_out--;
        if (plain_b_first < 0) plain_b_first = cyc;
      end

      // W beats
      if (m_axi_wvalid && m_axi_wready) begin
        wbeats_data.push_back(m_axi_wdata);
        wbeats_strb.push_back(m_axi_wstrb);
        wbeats_last.push_back(m_axi_wlast);
      end

      // Match whole writes in order
      while (aws.size() > 0 && wbeats_data.size() >= aws[0].len + 1) begin
        aw_t x;
        b_t  b;
        x = aws.pop_front();
        b.id = x.id;
        b.ready_at = cyc + rnd_range(lat_max, lat_min);
        b.err = (rnd_range(99) < err_pct);
        if (!x.amo) begin
          if (plain_seq == plain_err_at) b.err = 1;
          plain_seq++;
        end
        b.walk = x.walk;
        b.amo  = x.amo;
        if (x.amo && x.walk >= 0) begin
          logic [127:0] d;
          logic [63:0] cmp;
          logic [63:0] swp;
          logic [63:0] old;
          mrd_t m;
          int w;
          w = x.walk;
          d = wbeats_data.pop_front();
          check(wbeats_strb.pop_front() == 16'hFFFF, "AtomicCompare strobes all ones");
          check(wbeats_last.pop_front(), "AtomicCompare W is last");
          cmp = x.addr[3] ? d[127:64] : d[63:0];
          swp = x.addr[3] ? d[63:0] : d[127:64];
          check(cmp == amo_cmp[w] && swp == amo_swap[w],
                "AtomicCompare compare value in the PTE lanes, swap in the other half");
          // Perform the atomic now and return the old value on R
          old = word_of(x.addr);
          m.id = x.id;
          m.port = -1;
          m.tag = 0;
          m.line = x.addr;
          m.start = 0;
          m.ready_at = cyc + rnd_range(lat_max, lat_min);
          m.sent = 0;
          m.amo = 1;
          m.walk = w;
          m.err = (rnd_range(99) < err_pct);
          amo_equal[w] = (old == cmp);
          amo_old[w] = old;
          if (old == cmp && !m.err && !b.err) mem[x.addr>>3] = swp;
          amo_err[w] = m.err || b.err;
          mrds.push_back(m);
        end else begin
          pw_t e;
          if (pw_expect.size() > 0) begin
            e = pw_expect.pop_front();
            for (int k = 0; k <= x.len; k++) begin
              logic [127:0] d;
              logic [15:0] s;
              bit l;
              d = wbeats_data.pop_front();
              s = wbeats_strb.pop_front();
              l = wbeats_last.pop_front();
              check(d == e.data[k*128+:128] && s == e.strb[k*16+:16], $sformatf(
                    "plain write beat %0d data and strobes", k));
              check(l == (k == x.len), "plain write last on its final beat");
            end
            pw_done_expect.push_back(e.port);
            pw_err_expect.push_back(b.err);
          end
        end
        bq.push_back(b);
      end

      // Plain write completion
      if (ax_cq_wr_done || ax_fq_wr_done) begin
        check(!(ax_cq_wr_done && ax_fq_wr_done), "one write done a cycle");
        check(pw_done_expect.size() > 0, "write done without a write");
        if (pw_done_expect.size() > 0) begin
          int p;
          bit e;
          p = pw_done_expect.pop_front();
          e = pw_err_expect.pop_front();
          check(p == (ax_fq_wr_done ? 1 : 0), "write done on its own port");
          check((ax_fq_wr_done ? ax_fq_wr_err : ax_cq_wr_err) == e, "write error reported");
          pw_count++;
          if (ax_fq_wr_done ? ax_fq_wr_err : ax_cq_wr_err) begin
            plain_err_n++;
            plain_err_idx = plain_done_n;
          end
          plain_done_n++;
          plain_done_cyc = cyc;
        end
      end

      // Count IDs held once this cycle is settled
      if (walk_ids_now() > walk_ids_max) walk_ids_max = walk_ids_now();
      if (cc_taken && walk_ids_now() >= WALK_IDS) cc_at_full++;
      cc_taken = 0;

      // Drive the next cycle
      drive();
    end
    cyc++;
  end

  // Pending port requests, held until taken
  bit lb_hold = 0;
  bit cc_hold = 0;
  bit cq_hold = 0;
  bit amo_hold = 0;
  bit cqw_hold = 0;
  bit fqw_hold = 0;
  bit amo_only_line = 0;

  task automatic pick_read(input int p, output bit ok, output int tag, output longint addr);
    int ntag;
    ntag = (p == PORT_LB) ? 32 : (p == PORT_CC) ? 4 : 2;
    ok   = 0;
    for (int k = 0; k < 8 && !ok; k++) begin
      tag = rnd_range(ntag - 1);
      if (!out_tag[p][tag]) ok = 1;
    end
    addr = (read_line(rnd_range(READ_LINES - 1)) << ALB_LINE_SHIFT);
    if (p == PORT_LB) addr += rnd_range(7) * 8;
  endtask

  task automatic drive();
    // Invalidating snoop handshakes
    sn_ax_ac_inv <= (rnd_range(99) < ac_inv_pct);

    // Memory ready signals
    m_axi_arready <= (rnd_range(99) < ar_ready_pct);
    m_axi_awready <= (rnd_range(99) < aw_ready_pct);
    m_axi_wready  <= (rnd_range(99) < w_ready_pct);

    // Line-buffer port; a refused read may be swapped for another, as the line buffer does
    if (lb_ax_rd_valid && ax_lb_rd_ready) lb_hold = 0;
    if (!lb_hold || (rnd_range(99) < 10)) begin
      bit ok;
      int t;
      longint a;
      lb_hold = 0;
      lb_ax_rd_valid <= 1'b0;
      if (gen_en && rnd_range(99) < lb_pct) begin
        pick_read(PORT_LB, ok, t, a);
        if (ok) begin
          lb_hold = 1;
          lb_ax_rd_valid <= 1'b1;
          lb_ax_rd_tag   <= t[ALB_RD_TAG_W-1:0];
          lb_ax_rd_addr  <= a[ALB_PA_W-1:0];
        end
      end
    end

    // Context and command ports
    if (cc_ax_rd_valid && ax_cc_rd_ready) cc_hold = 0;
    if (!cc_hold) begin
      bit ok;
      int t;
      longint a;
      cc_ax_rd_valid <= 1'b0;
      if (gen_en && rnd_range(99) < cc_pct) begin
        pick_read(PORT_CC, ok, t, a);
        if (ok) begin
          cc_hold = 1;
          cc_ax_rd_valid <= 1'b1;
          cc_ax_rd_tag   <= t[ALB_RD_TAG_W-1:0];
          cc_ax_rd_addr  <= a[ALB_PA_W-1:0];
        end
      end
    end
    if (cq_ax_rd_valid && ax_cq_rd_ready) cq_hold = 0;
    if (!cq_hold) begin
      bit ok;
      int t;
      longint a;
      cq_ax_rd_valid <= 1'b0;
      if (gen_en && rnd_range(99) < cq_pct) begin
        pick_read(PORT_CQ, ok, t, a);
        if (ok) begin
          cq_hold = 1;
          cq_ax_rd_valid <= 1'b1;
          cq_ax_rd_tag   <= t[ALB_RD_TAG_W-1:0];
          cq_ax_rd_addr  <= a[ALB_PA_W-1:0];
        end
      end
    end

    // AtomicCompare port
    if (we_ax_amo_valid && ax_we_amo_ready) amo_hold = 0;
    if (!amo_hold) begin
      we_ax_amo_valid <= 1'b0;
      if (gen_en && rnd_range(99) < amo_pct) begin
        int w;
        longint a;
        w = rnd_range(NW - 1);
        if (!amo_out[w]) begin
          a = (read_line(rnd_range(AMO_LINES - 1)) << ALB_LINE_SHIFT) + rnd_range(7) * 8;
          amo_hold = 1;
          we_ax_amo_valid <= 1'b1;
          we_ax_amo_walk  <= w[ALB_WALK_W-1:0];
          we_ax_amo_addr  <= a[ALB_PA_W-1:0];
          we_ax_amo_cmp   <= (rnd_range(99) < 70) ? word_of(a) : {rnd32(), rnd32()};
          we_ax_amo_swap  <= {rnd32(), rnd32()};
        end
      end
    end

    // Plain write ports
    if (cq_ax_wr_valid && ax_cq_wr_ready) cqw_hold = 0;
    if (!cqw_hold) begin
      cq_ax_wr_valid <= 1'b0;
      if ((gen_en && rnd_range(99) < wr_pct) || cq_burst > 0) begin
        pw_t e;
        if (cq_burst > 0) cq_burst--;
        e.port   = 0;
        e.addr   = WRITE_BASE + rnd_range(255) * 16;
        e.beats  = rnd_range(2, 1);
        e.data   = {rnd32(), rnd32(), rnd32(), rnd32(), rnd32(), rnd32(), rnd32(), rnd32()};
        e.strb   = {rnd32()};
        cqw_hold = 1;
        cq_ax_wr_valid <= 1'b1;
        cq_ax_wr_addr  <= e.addr[ALB_PA_W-1:0];
        cq_ax_wr_beats <= (e.beats == 2);
        cq_ax_wr_data  <= e.data;
        cq_ax_wr_strb  <= e.strb;
      end
    end
    if (fq_ax_wr_valid && ax_fq_wr_ready) fqw_hold = 0;
    if (!fqw_hold) begin
      fq_ax_wr_valid <= 1'b0;
      if ((gen_en && rnd_range(99) < wr_pct) || fq_burst > 0) begin
        pw_t e;
        if (fq_burst > 0) fq_burst--;
        e.port   = 1;
        e.addr   = WRITE_BASE + 64'h10000 + rnd_range(255) * 32;
        e.beats  = rnd_range(2, 1);
        e.data   = {rnd32(), rnd32(), rnd32(), rnd32(), rnd32(), rnd32(), rnd32(), rnd32()};
        e.strb   = {rnd32()};
        fqw_hold = 1;
        fq_ax_wr_valid <= 1'b1;
        fq_ax_wr_addr  <= e.addr[ALB_PA_W-1:0];
        fq_ax_wr_beats <= (e.beats == 2);
        fq_ax_wr_data  <= e.data;
        fq_ax_wr_strb  <= e.strb;
      end
    end

    // Snoop windows over the first lines
    if (win_pct > 0) begin
      for (int i = 0; i < ALB_SNP_WIN_N; i++) begin
        if (rnd_range(999) < win_pct) begin
          longint l;
          l = read_line(rnd_range(AMO_LINES - 1));
          sn_ax_win_valid[i] <= ~sn_ax_win_valid[i];
          sn_ax_win_line[i*ALB_LINE_W+:ALB_LINE_W] <= l[ALB_LINE_W-1:0];
        end
      end
    end else begin
      sn_ax_win_valid <= '0;
    end

    // R channel: any ready read, so IDs reorder and beats interleave
    m_axi_rvalid <= 1'b0;
    r_now.valid = 0;
    if (mrds.size() > 0 && rnd_range(99) < r_pct) begin
      int cand[$];
      cand.delete();
      foreach (mrds[k]) if (mrds[k].ready_at <= cyc) cand.push_back(k);
      if (cand.size() > 0) begin
        int   k;
        mrd_t m;
        k = cand[rnd_range(cand.size()-1)];
        m = mrds[k];
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= m.id[ALB_AXI_ID_W-1:0];
        m_axi_rresp <= m.err ? ALB_AXI_RESP_SLVERR : ALB_AXI_RESP_OKAY;
        if (m.amo) begin
          logic [63:0] junk;
          junk = {rnd32(), rnd32()};
          // Old value in the lanes of the address
          m_axi_rdata <= m.line[3] ? {amo_old[m.walk], junk} : {junk, amo_old[m.walk]};
          m_axi_rlast <= 1'b1;
          amo_r_seen[m.walk]   = 1;
          amo_last_cyc[m.walk] = cyc + 1;
          mrds.delete(k);
        end else begin
          int b;
          b = (m.start + m.sent) % 4;
          m_axi_rdata <= beat_data(m.line, b);
          m_axi_rlast <= (m.sent == 3);
          r_now.valid = 1;
          r_now.port  = m.port;
          r_now.tag   = m.tag;
          r_now.data  = beat_data(m.line, b);
          r_now.beat  = b;
          r_now.last  = (m.sent == 3);
          r_now.err   = m.err;
          m.sent++;
          if (m.sent == 4) mrds.delete(k);
          else mrds[k] = m;
        end
      end
    end

    // B channel
    m_axi_bvalid <= 1'b0;
    if (bq.size() > 0 && rnd_range(99) < b_pct) begin
      int k;
      k = -1;
      // Plain writes keep their order; AtomicCompares may pass them
      foreach (bq[j]) begin
        if (k < 0 && bq[j].ready_at <= cyc) begin
          if (bq[j].amo) k = j;
          else if (!plain_b_hold) begin
            bit first;
            first = 1;
            for (int i = 0; i < j; i++) if (!bq[i].amo) first = 0;
            if (first) k = j;
          end
        end
      end
      if (k >= 0) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= bq[k].id[ALB_AXI_ID_W-1:0];
        m_axi_bresp <= bq[k].err ? ALB_AXI_RESP_SLVERR : ALB_AXI_RESP_OKAY;
        if (bq[k].amo && bq[k].walk >= 0) begin
          amo_b_seen[bq[k].walk]   = 1;
          amo_last_cyc[bq[k].walk] = cyc + 1;
        end
        bq.delete(k);
      end
    end
  endtask

  task automatic tick(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(input string what);
    int n;
    n = 0;
    gen_en = 0;
    while (n < DRAIN_LIMIT) begin
      bit busy;
      busy = (mrds.size() > 0) || (bq.size() > 0) || (ar_expect.size() > 0) ||
          (pw_done_expect.size() > 0) || (pw_expect.size() > 0) || lb_ax_rd_valid ||
          cc_ax_rd_valid || cq_ax_rd_valid || we_ax_amo_valid || cq_ax_wr_valid ||
          fq_ax_wr_valid || (cq_burst > 0) || (fq_burst > 0);
      for (int w = 0; w < NW; w++) if (amo_out[w]) busy = 1;
      for (int p = 0; p < 3; p++) for (int t = 0; t < 32; t++) if (out_tag[p][t]) busy = 1;
      if (!busy) break;
      @(posedge clk);
      n++;
    end
    check(n < DRAIN_LIMIT, $sformatf("%s: traffic drained", what));
  endtask

  // Record plain write requests as they are offered
  always @(posedge clk) begin
    if (rst_n) begin
      if (cq_ax_wr_valid && ax_cq_wr_ready) begin
        pw_t e;
        e.port  = 0;
        e.addr  = cq_ax_wr_addr;
        e.beats = cq_ax_wr_beats ? 2 : 1;
        e.data  = cq_ax_wr_data;
        e.strb  = cq_ax_wr_strb;
        pw_expect.push_back(e);
      end
      if (fq_ax_wr_valid && ax_fq_wr_ready) begin
        pw_t e;
        e.port  = 1;
        e.addr  = fq_ax_wr_addr;
        e.beats = fq_ax_wr_beats ? 2 : 1;
        e.data  = fq_ax_wr_data;
        e.strb  = fq_ax_wr_strb;
        pw_expect.push_back(e);
      end
    end
  end

  task automatic clear_inputs();
    lb_ax_rd_valid = 0;
    lb_ax_rd_addr = 0;
    lb_ax_rd_tag = 0;
    cc_ax_rd_valid = 0;
    cc_ax_rd_addr = 0;
    cc_ax_rd_tag = 0;
    cq_ax_rd_valid = 0;
    cq_ax_rd_addr = 0;
    cq_ax_rd_tag = 0;
    we_ax_amo_valid = 0;
    we_ax_amo_walk = 0;
    we_ax_amo_addr = 0;
    we_ax_amo_cmp = 0;
    we_ax_amo_swap = 0;
    cq_ax_wr_valid = 0;
    cq_ax_wr_addr = 0;
    cq_ax_wr_data = 0;
    cq_ax_wr_beats = 0;
    cq_ax_wr_strb = 0;
    fq_ax_wr_valid = 0;
    fq_ax_wr_addr = 0;
    fq_ax_wr_data = 0;
    fq_ax_wr_beats = 0;
    fq_ax_wr_strb = 0;
    sn_ax_win_valid = 0;
    sn_ax_win_line = 0;
    m_axi_arready = 0;
    m_axi_rvalid = 0;
    m_axi_rid = 0;
    m_axi_rdata = 0;
    m_axi_rresp = 0;
    m_axi_rlast = 0;
    m_axi_awready = 0;
    m_axi_wready = 0;
    m_axi_bvalid = 0;
    m_axi_bid = 0;
    m_axi_bresp = 0;
  endtask

  // Reset in mid-traffic; the memory side is reset with the block and drops its transfers
  task automatic t_reset();
    bit taken;
    $display("[%0d] test: reset under traffic", cyc);
    lat_min = 2;
    lat_max = 40;
    lb_pct = 60;
    cc_pct = 10;
    cq_pct = 10;
    amo_pct = 10;
    wr_pct = 10;
    aw_ready_pct = 80;
    w_ready_pct = 80;
    gen_en = 1;
    tick(rnd_range(3000, 1000));
    @(negedge clk);
    rst_n  = 1'b0;
    gen_en = 0;
    clear_inputs();
    mrds.delete();
    bq.delete();
    aws.delete();
    wbeats_data.delete();
    wbeats_strb.delete();
    wbeats_last.delete();
    ar_expect.delete();
    pw_expect.delete();
    pw_done_expect.delete();
    pw_err_expect.delete();
    amo_order.delete();
    for (int p = 0; p < 3; p++) for (int t = 0; t < 32; t++) out_tag[p][t] = 0;
    for (int w = 0; w < NW; w++) amo_out[w] = 0;
    r_now.valid = 0;
    r_last.valid = 0;
    lb_hold = 0;
    cc_hold = 0;
    cq_hold = 0;
    amo_hold = 0;
    cqw_hold = 0;
    fqw_hold = 0;
    port_ar_next = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    lb_hold = 1;
    lb_ax_rd_valid = 1'b1;
    lb_ax_rd_tag = 5'd7;
    lb_ax_rd_addr = read_line(3) << ALB_LINE_SHIFT;
    m_axi_arready = 1'b1;
    #1;
    taken = ax_lb_rd_ready;
    @(posedge clk);
    check(taken, "read taken in the first cycle after reset");
    tick(200);
    gen_en = 1;
    tick(3000);
    drain("after reset");
  endtask

  // Quiet every port but the plain writes, with a fixed B latency
  task automatic plain_only(input int latency);
    lb_pct = 0;
    cc_pct = 0;
    cq_pct = 0;
    amo_pct = 0;
    wr_pct = 0;
    err_pct = 0;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_pct = 100;
    lat_min = latency;
    lat_max = latency;
  endtask

  // Start a count of plain writes from the current cycle
  task automatic plain_mark();
    plain_out_max = 0;
    plain_aw_n = 0;
    plain_b_first = -1;
    plain_done_n = 0;
    plain_err_n = 0;
    plain_err_idx = -1;
  endtask

  // Sixteen plain writes outstanding, and no more, while every B is held
  task automatic t_plain_depth();
    $display("[%0d] test: plain writes outstanding with B held", cyc);
    plain_only(2);
    plain_mark();
    plain_b_hold = 1;
    cq_burst = 4;
    fq_burst = 20;
    tick(400);
    $display("[%0d] depth: %0d plain writes outstanding, %0d writes still offered", cyc, plain_out,
             cq_burst + fq_burst + int'(cq_ax_wr_valid) + int'(fq_ax_wr_valid));
    check(plain_out == PLAIN_N + 1, $sformatf(
          "%0d plain writes outstanding with B held, expected 16 records and one SYNC write", plain_out));
    check(cq_ax_wr_valid && fq_ax_wr_valid && !ax_cq_wr_ready && !ax_fq_wr_ready,
          "both ports wait while 16 records and one SYNC write are outstanding");
    plain_b_hold = 0;
    drain("depth");
    check(plain_done_n == 24 && plain_out_max == PLAIN_N + 1, $sformatf(
          "depth: %0d of 24 writes answered, at most %0d outstanding", plain_done_n, plain_out_max
          ));
  endtask

  // A SYNC write taken at once while 16 fault records hold every record slot
  task automatic t_sync_slot();
    int start;
    int taken;
    int wlast;
    $display("[%0d] test: SYNC write behind 16 fault records", cyc);
    plain_only(2);
    plain_mark();
    plain_b_hold = 1;
    fq_burst = PLAIN_N + 4;
    tick(200);
    check(plain_out == PLAIN_N && fq_ax_wr_valid && !ax_fq_wr_ready, "sync slot: 16 records outstanding, more waiting");
    cq_burst = 1;
    start = cyc;
    taken = -1;
    wlast = -1;
    while (cyc - start < 100 && wlast < 0) begin
      @(posedge clk);
      if (taken < 0 && cq_ax_wr_valid && ax_cq_wr_ready) taken = cyc;
      if (taken >= 0 && m_axi_wvalid && m_axi_wready && m_axi_wlast) wlast = cyc;
    end
    $display("[%0d] sync slot: SYNC write taken at +%0d, last W beat at +%0d", cyc, taken - start, wlast - start);
    check(taken >= 0 && taken - start <= 3, "sync slot: SYNC write taken with 16 records outstanding");
    check(wlast >= 0 && wlast - start <= 8, "sync slot: SYNC write's last W beat within 8 cycles");
    plain_b_hold = 0;
    drain("sync slot");
    check(plain_done_n == PLAIN_N + 5 && plain_out_max == PLAIN_N + 1, "sync slot: every write answered");
  endtask

  // A burst of 16 fault-record writes against a 100-cycle write latency
  task automatic t_plain_burst();
    int start;
    $display("[%0d] test: 16 plain writes against a 100-cycle write latency", cyc);
    plain_only(100);
    plain_mark();
    start = cyc;
    fq_burst = PLAIN_N;
    drain("burst");
    $display("[%0d] burst: 16th AW at +%0d, first B at +%0d, last answer at +%0d", cyc,
             plain_aw_cyc - start, plain_b_first - start, plain_done_cyc - start);
    check(plain_aw_n == PLAIN_N && plain_done_n == PLAIN_N, "burst: 16 writes issued and answered");
    check(plain_aw_cyc < plain_b_first, "burst: every AW issued before the first B");
    check(plain_done_cyc - start < 200, "burst: the 16 writes take one write latency, not four");
  endtask

  // An error response in the middle of a burst reaches its own port only
  task automatic t_plain_error();
    $display("[%0d] test: write error in the middle of a burst", cyc);
    plain_only(100);
    plain_mark();
    plain_err_at = plain_seq + 7;
    cq_burst = 6;
    fq_burst = 10;
    drain("burst error");
    plain_err_at = -1;
    $display("[%0d] burst error: %0d answered, %0d errors, error on answer %0d", cyc, plain_done_n,
             plain_err_n, plain_err_idx);
    check(plain_done_n == 16 && plain_err_n == 1 && plain_err_idx == 7,
          "burst error: one error, on the eighth write");
    check(plain_out_max == 11, "burst error: ten records and one SYNC write outstanding");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) rng_state = seed;
    for (int p = 0; p < 3; p++) for (int t = 0; t < 32; t++) out_tag[p][t] = 0;
    for (int w = 0; w < NW; w++) begin
      amo_out[w] = 0;
      amo_old[w] = 0;
      amo_last_cyc[w] = 0;
    end
    clear_inputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("[%0d] test: mixed traffic with backpressure, reordering and errors", cyc);
    gen_en = 1;
    tick(20000);
    drain("mixed");
    $display("[%0d] mixed: reads %0d, AtomicCompares %0d (%0d ok), writes %0d", cyc, reads_done,
             amo_done_count, amo_ok_count, pw_count);
    $display("[%0d] mixed: %0d AtomicCompares kept back by an invalidating AC handshake", cyc, ac_inv_blocks);
    check(ac_inv_blocks > 0, "an AtomicCompare met an invalidating AC handshake");

    $display("[%0d] test: ID pool limit under slow memory", cyc);
    lat_min = 300;
    lat_max = 400;
    lb_pct  = 100;
    cc_pct  = 20;
    cq_pct  = 20;
    amo_pct = 10;
    gen_en  = 1;
    tick(3000);
    drain("pool");
    $display(
        "[%0d] pool: most line-buffer and AtomicCompare IDs %0d, fetches taken at the limit %0d",
        cyc, walk_ids_max, cc_at_full);
    check(walk_ids_max == WALK_IDS, "line buffer and AtomicCompares reach their 28 IDs");
    check(cc_at_full > 0, "context fetches still issue with 28 IDs held");

    $display("[%0d] test: hazard hold on AtomicCompare lines and snoop windows", cyc);
    lat_min = 2;
    lat_max = 60;
    lb_pct  = 60;
    cc_pct  = 10;
    cq_pct  = 10;
    amo_pct = 30;
    win_pct = 50;
    gen_en  = 1;
    tick(20000);
    drain("hazard");
    $display("[%0d] hazard: reads held %0d cycles, reads %0d, AtomicCompares %0d", cyc,
             hazard_holds, reads_done, amo_done_count);
    check(hazard_holds > 0, "reads were held on busy lines");
    win_pct = 0;

    $display("[%0d] test: writes only, heavy backpressure", cyc);
    lb_pct = 0;
    cc_pct = 0;
    cq_pct = 0;
    amo_pct = 20;
    wr_pct = 50;
    aw_ready_pct = 30;
    w_ready_pct = 30;
    gen_en = 1;
    tick(5000);
    drain("writes");
    $display("[%0d] writes: plain writes %0d, AtomicCompares %0d", cyc, pw_count, amo_done_count);

    t_plain_depth();
    t_sync_slot();
    t_plain_burst();
    t_plain_error();

    t_reset();

    // Count the failed assertions of the bound checkers
    fails += alb_chk_pkg::failures();
    $display("axi_master: %0d checks passed, %0d failed", passes, fails);
    if (fails != 0) $fatal(1, "axi_master failed");
    $finish;
  end

endmodule
