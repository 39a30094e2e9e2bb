// Command queue unit test

module tb_cmdq;

  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"

  localparam int NCLI = ALB_NCLI;
  localparam logic [7:0] OP_POISON = 8'hFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // APB
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [ALB_APB_ADDR_W-1:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = 4'hF;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq_cmd;
  logic irq_fault;
  logic irq_error;

  // Register links
  logic rg_pb_en;
  logic [ALB_PA_W-1:0] rg_cc_base;
  logic [ALB_CTX_NUM_W-1:0] rg_cc_num;
  logic [ALB_PA_W-1:0] rg_cq_base;
  logic [ALB_RING_LOG2_W-1:0] rg_cq_log2;
  logic [ALB_RING_IDX_W-1:0] rg_cq_tail;
  logic rg_cq_en;
  logic rg_cq_err;
  logic [NCLI-1:0] rg_cq_client_en;
  logic rg_cq_ring_clr;
  logic [ALB_PA_W-1:0] rg_fq_base;
  logic [ALB_RING_LOG2_W-1:0] rg_fq_log2;
  logic [ALB_RING_IDX_W-1:0] rg_fq_head;
  logic rg_fq_en;
  logic rg_fq_ring_clr;
  logic [NCLI*ALB_CRED_W-1:0] rg_in_limit;
  logic [NCLI*ALB_WEIGHT_W-1:0] rg_in_weight;
  logic cq_rg_busy;
  logic [ALB_RING_IDX_W-1:0] cq_rg_head;
  logic cq_rg_err;
  logic [ALB_CMDQ_CODE_W-1:0] cq_rg_err_code;
  logic cq_rg_cmd_irq;

  // Memory master ports
  logic cq_ax_rd_valid;
  logic ax_cq_rd_ready = 1'b0;
  logic [ALB_PA_W-1:0] cq_ax_rd_addr;
  logic [ALB_RD_TAG_W-1:0] cq_ax_rd_tag;
  logic ax_cq_r_valid = 1'b0;
  logic [ALB_RD_TAG_W-1:0] ax_cq_r_tag = '0;
  logic [ALB_AXI_DATA_W-1:0] ax_cq_r_data = '0;
  logic [ALB_BEAT_IDX_W-1:0] ax_cq_r_beat = '0;
  logic ax_cq_r_last = 1'b0;
  logic ax_cq_r_err = 1'b0;
  logic cq_ax_wr_valid;
  logic cq_pb_rel_valid;
  logic [ALB_REL_W-1:0] cq_pb_rel_kind;
  logic [ALB_STAG_W-1:0] cq_pb_rel_stag;
  logic [ALB_CTXID_W-1:0] cq_pb_rel_ctxid;
  logic ax_cq_wr_ready = 1'b0;
  logic [ALB_PA_W-1:0] cq_ax_wr_addr;
  logic [ALB_WR_BEATS_MAX*ALB_AXI_DATA_W-1:0] cq_ax_wr_data;
  logic cq_ax_wr_beats;
  logic [ALB_WR_BEATS_MAX*ALB_AXI_STRB_W-1:0] cq_ax_wr_strb;
  logic ax_cq_wr_done = 1'b0;
  logic ax_cq_wr_err = 1'b0;
  logic we_cq_amo_new = 1'b0;
  logic [ALB_WALK_W-1:0] we_cq_amo_new_walk = '0;
  logic ax_cq_amo_done = 1'b0;
  logic [ALB_WALK_W-1:0] ax_cq_amo_done_walk = '0;

  // INVAL broadcast and shootdowns
  logic cq_inv_valid;
  logic [ALB_SCOPE_W-1:0] cq_inv_scope;
  logic [ALB_CTXID_W-1:0] cq_inv_ctxid;
  logic [ALB_ASID_W-1:0] cq_inv_asid;
  logic [ALB_VMID_W-1:0] cq_inv_vmid;
  logic [ALB_VA_W-1:0] cq_inv_va;
  logic cq_inv_all;
  logic wc_busy = 1'b0;
  logic [NCLI-1:0] cl_sd_valid;
  logic [NCLI-1:0] cl_sd_ready = '0;
  logic [NCLI*ALB_SCOPE_W-1:0] cl_sd_scope;
  logic [NCLI*ALB_CTXID_W-1:0] cl_sd_ctxid;
  logic [NCLI*ALB_ASID_W-1:0] cl_sd_asid;
  logic [NCLI*ALB_VMID_W-1:0] cl_sd_vmid;
  logic [NCLI*ALB_VA_W-1:0] cl_sd_va;
  logic [NCLI-1:0] cl_sd_ack = '0;

  alb_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(3'b000),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq_cmd(irq_cmd),
      .irq_fault(irq_fault),
      .irq_error(irq_error),
      .irq_prq(),
      .rg_pb_en(rg_pb_en),
      .rg_cc_base(rg_cc_base),
      .rg_cc_num(rg_cc_num),
      .rg_cq_base(rg_cq_base),
      .rg_cq_log2(rg_cq_log2),
      .rg_cq_tail(rg_cq_tail),
      .rg_cq_en(rg_cq_en),
      .rg_cq_err(rg_cq_err),
      .rg_cq_client_en(rg_cq_client_en),
      .rg_cq_ring_clr(rg_cq_ring_clr),
      .rg_fq_base(rg_fq_base),
      .rg_fq_log2(rg_fq_log2),
      .rg_fq_head(rg_fq_head),
      .rg_fq_en(rg_fq_en),
      .rg_fq_ring_clr(rg_fq_ring_clr),
      .rg_prq_base(),
      .rg_prq_log2(),
      .rg_prq_head(),
      .rg_prq_en(),
      .rg_prq_ring_clr(),
      .rg_pb_prq_limit(),
      .rg_in_limit(rg_in_limit),
      .rg_in_weight(rg_in_weight),
      .pb_rg_busy(1'b0),
      .cq_rg_head(cq_rg_head),
      .cq_rg_busy(cq_rg_busy),
      .cq_rg_err(cq_rg_err),
      .cq_rg_err_code(cq_rg_err_code),
      .cq_rg_cmd_irq(cq_rg_cmd_irq),
      .fq_rg_tail({ALB_RING_IDX_W{1'b0}}),
      .fq_rg_ovf(1'b0),
      .fq_rg_err(1'b0),
      .fq_rg_prq_tail({ALB_RING_IDX_W{1'b0}}),
      .fq_rg_prq_ovf(1'b0),
      .fq_rg_prq_err(1'b0),
      .fq_rg_prq_busy(1'b0)
  );

  alb_cmdq u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rg_cq_base(rg_cq_base),
      .rg_cq_log2(rg_cq_log2),
      .rg_cq_tail(rg_cq_tail),
      .rg_cq_en(rg_cq_en),
      .rg_cq_err(rg_cq_err),
      .rg_cq_client_en(rg_cq_client_en),
      .rg_cq_ring_clr(rg_cq_ring_clr),
      .cq_rg_busy(cq_rg_busy),
      .cq_rg_head(cq_rg_head),
      .cq_rg_err(cq_rg_err),
      .cq_rg_err_code(cq_rg_err_code),
      .cq_rg_cmd_irq(cq_rg_cmd_irq),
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
      .cq_ax_wr_valid(cq_ax_wr_valid),
      .ax_cq_wr_ready(ax_cq_wr_ready),
      .cq_ax_wr_addr(cq_ax_wr_addr),
      .cq_ax_wr_data(cq_ax_wr_data),
      .cq_ax_wr_beats(cq_ax_wr_beats),
      .cq_ax_wr_strb(cq_ax_wr_strb),
      .ax_cq_wr_done(ax_cq_wr_done),
      .ax_cq_wr_err(ax_cq_wr_err),
      .we_cq_amo_new(we_cq_amo_new),
      .we_cq_amo_new_walk(we_cq_amo_new_walk),
      .ax_cq_amo_done(ax_cq_amo_done),
      .ax_cq_amo_done_walk(ax_cq_amo_done_walk),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_ctxid(cq_inv_ctxid),
      .cq_inv_asid(cq_inv_asid),
      .cq_inv_vmid(cq_inv_vmid),
      .cq_inv_va(cq_inv_va),
      .cq_inv_all(cq_inv_all),
      .wc_busy(wc_busy),
      .cq_pb_rel_valid(cq_pb_rel_valid),
      .cq_pb_rel_kind(cq_pb_rel_kind),
      .cq_pb_rel_stag(cq_pb_rel_stag),
      .cq_pb_rel_ctxid(cq_pb_rel_ctxid),
      .cl_sd_valid(cl_sd_valid),
      .cl_sd_ready(cl_sd_ready),
      .cl_sd_scope(cl_sd_scope),
      .cl_sd_ctxid(cl_sd_ctxid),
      .cl_sd_asid(cl_sd_asid),
      .cl_sd_vmid(cl_sd_vmid),
      .cl_sd_va(cl_sd_va),
      .cl_sd_ack(cl_sd_ack)
  );

  // ---------------------------------------------------------------------------
  // Checks

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Knobs of the models

  int rd_ready_pct = 70;
  int rd_lat_min = 2;
  int rd_lat_max = 30;
  int rd_err_pct = 0;
  int wr_ready_pct = 70;
  int wr_lat_min = 2;
  int wr_lat_max = 30;
  int wr_err_pct = 0;
  int sd_ready_pct = 60;
  int ack_lat_max = 20;
  int spurious_pct = 2;
  int amo_pct = 0;
  int amo_lat_max = 40;
  int wc_busy_max = 5;
  bit wc_busy_hold = 1'b0;
  int ctrl_flip_pct = 0;

  // ---------------------------------------------------------------------------
  // Memory: 16-byte slots keyed by address bits 55:4, poisoned until written

  logic [127:0] mem[longint];

  function automatic logic [127:0] mem_rd(longint slot_addr);
    if (mem.exists(slot_addr)) return mem[slot_addr];
    return {120'd0, OP_POISON};
  endfunction

  // Read port: up to two reads, served in any order with beats interleaved
  typedef struct {
    longint addr;
    logic [ALB_RD_TAG_W-1:0] tag;
    int due;
    int beat;
    int err_beat;
  } rd_t;

  rd_t rd_q[$];
  longint err_lines[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
      ax_cq_rd_ready <= 1'b0;
      ax_cq_r_valid  <= 1'b0;
    end else begin
      rd_t r;
      int  pick;
      int  ready_list[$];
      if (cq_ax_rd_valid && ax_cq_rd_ready) begin
        r.addr = longint'(cq_ax_rd_addr);
        r.tag = cq_ax_rd_tag;
        r.due = cycle + $urandom_range(rd_lat_min, rd_lat_max);
        r.beat = 0;
        r.err_beat = ($urandom_range(0, 99) < rd_err_pct) ? $urandom_range(0, 3) : -1;
        if (r.err_beat >= 0) err_lines.push_back(r.addr >> 6);
        check(rd_q.size() < 2, "at most two command reads in flight");
        rd_q.push_back(r);
      end
      ax_cq_rd_ready <= ($urandom_range(0, 99) < rd_ready_pct);
      ax_cq_r_valid  <= 1'b0;
      ready_list.delete();
      for (int k = 0; k < rd_q.size(); k++) begin
        if (rd_q[k].due <= cycle) ready_list.push_back(k);
      end
      if (ready_list.size() > 0) begin
        pick = ready_list[$urandom_range(0, ready_list.size()-1)];
        ax_cq_r_valid <= 1'b1;
        ax_cq_r_tag   <= rd_q[pick].tag;
        ax_cq_r_beat  <= 2'(rd_q[pick].beat);
        ax_cq_r_last  <= rd_q[pick].beat == 3;
        ax_cq_r_err   <= rd_q[pick].err_beat >= 0 && rd_q[pick].beat >= rd_q[pick].err_beat;
        ax_cq_r_data  <= mem_rd((rd_q[pick].addr >> 4) + rd_q[pick].beat);
        if (rd_q[pick].beat == 3) rd_q.delete(pick);
        else rd_q[pick].beat++;
      end
    end
  end

  // Write port: completion writes with their B after a delay
  int wr_due[$];
  bit wr_err_q[$];
  bit last_wr_err = 1'b0;
  int wr_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_due.delete();
      wr_err_q.delete();
      ax_cq_wr_ready <= 1'b0;
      ax_cq_wr_done  <= 1'b0;
      ax_cq_wr_err   <= 1'b0;
    end else begin
      if (cq_ax_wr_valid && ax_cq_wr_ready) begin
        wr_due.push_back(cycle + $urandom_range(wr_lat_min, wr_lat_max));
        wr_err_q.push_back($urandom_range(0, 99) < wr_err_pct);
        wr_count++;
      end
      ax_cq_wr_ready <= ($urandom_range(0, 99) < wr_ready_pct);
      ax_cq_wr_done  <= 1'b0;
      ax_cq_wr_err   <= 1'b0;
      if (wr_due.size() > 0 && wr_due[0] <= cycle) begin
        ax_cq_wr_done <= 1'b1;
        ax_cq_wr_err  <= wr_err_q[0];
        last_wr_err = wr_err_q[0];
        void'(wr_due.pop_front());
        void'(wr_err_q.pop_front());
      end
    end
  end

  // AtomicCompares: one per walk from its creation, finishing in any order
  // A directed test creates one on amo_force_walk and keeps its response back while amo_block
  // is set, as for an AtomicCompare that waits for an AXI ID.
  int amo_due[ALB_WALK_N];
  logic [ALB_WALK_N-1:0] amo_out = '0;
  int amo_force_walk = -1;
  bit amo_block = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      amo_out <= '0;
      we_cq_amo_new <= 1'b0;
      ax_cq_amo_done <= 1'b0;
    end else begin
      logic [ALB_WALK_N-1:0] next;
      int w;
      next = amo_out;
      if (ax_cq_amo_done) next[ax_cq_amo_done_walk] = 1'b0;
      if (we_cq_amo_new) begin
        next[we_cq_amo_new_walk] = 1'b1;
        amo_due[we_cq_amo_new_walk] = cycle + $urandom_range(3, amo_lat_max);
      end
      amo_out <= next;
      we_cq_amo_new <= 1'b0;
      ax_cq_amo_done <= 1'b0;
      w = (amo_force_walk >= 0) ? amo_force_walk : $urandom_range(0, ALB_WALK_N - 1);
      if (((amo_force_walk >= 0) || ($urandom_range(0, 99) < amo_pct)) && !next[w] &&
          !(we_cq_amo_new && we_cq_amo_new_walk == w)) begin
        we_cq_amo_new <= 1'b1;
        we_cq_amo_new_walk <= ALB_WALK_W'(w);
        amo_force_walk = -1;
      end
      for (int k = 0; k < ALB_WALK_N; k++) begin
        if (amo_out[k] && next[k] && amo_due[k] <= cycle && !amo_block &&
            !(ax_cq_amo_done && ax_cq_amo_done_walk == k)) begin
          ax_cq_amo_done <= 1'b1;
          ax_cq_amo_done_walk <= ALB_WALK_W'(k);
          break;
        end
      end
    end
  end

  // Walk cache: busy from the cycle after each INVAL, and now and then for a snoop
  int wc_until = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wc_busy <= 1'b0;
      wc_until = 0;
    end else begin
      if (cq_inv_valid) wc_until = cycle + $urandom_range(1, wc_busy_max);
      else if ($urandom_range(0, 99) < 2 && wc_until < cycle)
        wc_until = cycle + $urandom_range(1, 3);
      wc_busy <= wc_busy_hold || (wc_until >= cycle + 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Clients: take shootdowns, check them and ack in order

  typedef struct packed {
    logic [ALB_SCOPE_W-1:0] scope;
    logic [ALB_CTXID_W-1:0] ctxid;
    logic [ALB_ASID_W-1:0] asid;
    logic [ALB_VMID_W-1:0] vmid;
    logic [ALB_VA_W-1:0] va;
  } sd_t;

  sd_t cl_exp[NCLI][$];
  int cl_ack_due[NCLI][$];
  int cl_ack_allow[NCLI];
  int cl_ack_burst[NCLI];
  bit cl_ready_hold[NCLI];
  bit cl_armed[NCLI];
  int cl_sd_count[NCLI];
  int last_ack_cycle = 0;

  function automatic sd_t sd_of_cmd(logic [127:0] cmd);
    sd_t s;
    s.scope = cmd[ALB_CMD_SCOPE_HI:ALB_CMD_SCOPE_LO];
    s.ctxid = cmd[ALB_CMD_CTXID_HI:ALB_CMD_CTXID_LO];
    s.asid = cmd[ALB_CMD_ASID_HI:ALB_CMD_ASID_LO];
    s.vmid = cmd[ALB_CMD_VMID_HI:ALB_CMD_VMID_LO];
    s.va = cmd[ALB_CMD_VA_HI:ALB_CMD_VA_LO];
    return s;
  endfunction

  function automatic bit clients_idle();
    for (int c = 0; c < NCLI; c++) begin
      if (rg_cq_client_en[c] && (cl_exp[c].size() != 0 || cl_ack_due[c].size() != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    for (int c = 0; c < NCLI; c++) cl_ack_allow[c] = -1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NCLI; c++) begin
        cl_exp[c].delete();
        cl_ack_due[c].delete();
      end
      cl_sd_ready <= '0;
      cl_sd_ack   <= '0;
    end else begin
      logic [NCLI-1:0] ack_next;
      ack_next = '0;
      for (int c = 0; c < NCLI; c++) begin
        sd_t got;
        got.scope = cl_sd_scope[c*ALB_SCOPE_W+:ALB_SCOPE_W];
        got.ctxid = cl_sd_ctxid[c*ALB_CTXID_W+:ALB_CTXID_W];
        got.asid = cl_sd_asid[c*ALB_ASID_W+:ALB_ASID_W];
        got.vmid = cl_sd_vmid[c*ALB_VMID_W+:ALB_VMID_W];
        got.va = cl_sd_va[c*ALB_VA_W+:ALB_VA_W];
        if (cl_sd_ack[c]) last_ack_cycle = cycle;

        // A disabled client loses the shootdowns not yet on its port, and still owes its acks
        if (!rg_cq_client_en[c]) begin
          if (cl_sd_valid[c] && cl_exp[c].size() > 0) begin
            while (cl_exp[c].size() > 1) void'(cl_exp[c].pop_back());
          end else begin
            cl_exp[c].delete();
          end
        end

        // Take a shootdown
        if (cl_sd_valid[c] && cl_sd_ready[c]) begin
          check(cl_exp[c].size() > 0, $sformatf("client %0d: shootdown expected", c));
          if (cl_exp[c].size() > 0) begin
            check(got == cl_exp[c][0], $sformatf("client %0d: shootdown fields", c));
            void'(cl_exp[c].pop_front());
          end
          cl_ack_due[c].push_back(cycle + $urandom_range(1, ack_lat_max));
          cl_sd_count[c]++;
        end

        // Ack in order, now and then with none outstanding
        if (cl_ack_burst[c] > 0) begin
          ack_next[c] = 1'b1;
          cl_ack_burst[c]--;
        end else if (cl_ack_due[c].size() > 0 && cl_ack_due[c][0] <= cycle && cl_ack_allow[c] != 0) begin
          ack_next[c] = 1'b1;
          void'(cl_ack_due[c].pop_front());
          if (cl_ack_allow[c] > 0) cl_ack_allow[c]--;
        end else if (cl_ack_due[c].size() == 0 && $urandom_range(0, 999) < 10 * spurious_pct) begin
          ack_next[c] = 1'b1;
        end
      end
      cl_sd_ack <= ack_next;
      for (int c = 0; c < NCLI; c++) begin
        if (cl_sd_valid[c] && cl_sd_ready[c]) cl_sd_ready[c] <= 1'b0;
        else cl_sd_ready[c] <= ($urandom_range(0, 99) < sd_ready_pct) && !cl_ready_hold[c];
      end
    end
  end

  // Scoreboard of the commands in ring order

  localparam int K_INVAL = 0;
  localparam int K_SYNC = 1;
  localparam int K_BAD = 2;
  localparam int K_REL = 3;

  typedef struct {
    int slot;
    logic [127:0] cmd;
    int kind;
  } exp_t;

  exp_t exp_q[$];
  bit inv_seen = 1'b0;
  bit inv_pushed = 1'b0;
  int inv_age = 0;
  bit wr_taken = 1'b0;
  bit wr_ok = 1'b0;
  bit irq_seen = 1'b0;
  bit stopped = 1'b0;
  int stop_code = 0;
  int prev_head = 0;
  int done_inval = 0;
  int done_sync = 0;
  int done_rel = 0;
  int done_rel_kind[3];
  bit rel_seen = 1'b0;
  int errors_seen[4];
  int sw_size = 4;
  longint sw_base = 0;
  int lat_max = 0;
  int lat_last = 0;
  int lat_samples = 0;

  function automatic void poison_slot(int slot);
    mem[(sw_base>>4)+slot] = {120'd0, OP_POISON};
  endfunction

  function automatic void clear_cmd_state();
    inv_seen = 1'b0;
    inv_pushed = 1'b0;
    wr_taken = 1'b0;
    wr_ok = 1'b0;
    irq_seen = 1'b0;
    rel_seen = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_head = 0;
      stopped   = 1'b0;
    end else begin
      exp_t e;
      bit   have;
      // Check each command as the head moves past it; a ring reset zeroes the head
      if (rg_cq_ring_clr) begin
        prev_head = -1;
      end else if (prev_head < 0) begin
        check(cq_rg_head == '0, "ring reset zeroes the head");
      end else if (int'(cq_rg_head) != prev_head) begin
        check(exp_q.size() > 0, "head moves only past a command");
        check(int'(cq_rg_head) == (prev_head + 1) % sw_size, "head moves by one slot");
        if (exp_q.size() > 0) begin
          e = exp_q[0];
          check(e.slot == prev_head, "head at the expected slot");
          if (e.kind == K_INVAL) begin
            check(inv_seen && inv_pushed, "INVAL applied and queued before the head moves");
            done_inval++;
          end else if (e.kind == K_SYNC) begin
            check(clients_idle(), "SYNC completes after every ack");
            check(!e.cmd[ALB_CMD_SYNC_WR] || (wr_taken && wr_ok), "SYNC completes after its write");
            check(!e.cmd[ALB_CMD_SYNC_IRQ] || irq_seen, "SYNC completes with its interrupt");
            if (e.cmd[ALB_CMD_SYNC_WR] || e.cmd[ALB_CMD_SYNC_IRQ]) begin
              lat_samples++;
              if (lat_last > lat_max) lat_max = lat_last;
            end
            done_sync++;
          end else if (e.kind == K_REL) begin
            check(rel_seen, "RESUME or STALL_TERM applied before the head moves");
            done_rel++;
          end else begin
            check(1'b0, "illegal command never completes");
          end
          poison_slot(e.slot);
          void'(exp_q.pop_front());
        end
        clear_cmd_state();
      end

      have = exp_q.size() > 0;
      if (have) e = exp_q[0];

      // The broadcast carries the INVAL at the head
      if (cq_inv_valid) begin
        check(have && e.kind == K_INVAL, "INVAL broadcast for an INVAL at the head");
        if (have) begin
          check(
              sd_t'({cq_inv_scope, cq_inv_ctxid, cq_inv_asid, cq_inv_vmid, cq_inv_va}) == sd_of_cmd(
              e.cmd), "INVAL broadcast fields");
          check(cq_inv_all == (e.cmd[ALB_CMD_SCOPE_HI:ALB_CMD_SCOPE_LO] == ALB_SCOPE_ALL),
                "cq_inv_all");
        end
        check(!inv_seen, "one broadcast per INVAL");
        inv_seen = 1'b1;
        inv_age = 0;
      end else if (inv_seen) begin
        inv_age++;
      end

      // The release pulse carries the RESUME or STALL_TERM at the head
      if (cq_pb_rel_valid) begin
        check(have && e.kind == K_REL, "release for a RESUME or STALL_TERM at the head");
        if (have) begin
          automatic int kind = (e.cmd[7:0] == ALB_OP_STALL_TERM) ? int'(ALB_REL_TERM) :
              e.cmd[ALB_CMD_RESUME_ABORT] ? int'(ALB_REL_ABORT) : int'(ALB_REL_RETRY);
          check(int'(cq_pb_rel_kind) == kind, $sformatf("release kind %0d, expected %0d",
                                                        cq_pb_rel_kind, kind));
          check(cq_pb_rel_stag == e.cmd[ALB_CMD_STAG_HI:ALB_CMD_STAG_LO], "release stall tag");
          check(cq_pb_rel_ctxid == e.cmd[ALB_CMD_CTXID_HI:ALB_CMD_CTXID_LO], "release context ID");
          if (kind < 3) done_rel_kind[kind]++;
        end
        check(!rel_seen, "one release pulse per command");
        rel_seen = 1'b1;
      end

      // Queue the shootdowns for the clients enabled from the room check to the push
      // A client enabled while an INVAL is applied may miss it, so the test follows the
      // room check of the design.
      if (u_dut.cq_sd_push) begin
        check(inv_seen && !cq_inv_valid && (!wc_busy || inv_age >= 11),
              "shootdowns queued after the INVAL is applied");
        check(have && e.kind == K_INVAL, "shootdowns queued only for an INVAL");
        for (int c = 0; c < NCLI; c++) begin
          if (rg_cq_client_en[c] && cl_armed[c] && have) cl_exp[c].push_back(sd_of_cmd(e.cmd));
        end
        inv_pushed = 1'b1;
      end
      for (int c = 0; c < NCLI; c++) begin
        if (!rg_cq_client_en[c]) cl_armed[c] = 1'b0;
        else if (u_dut.cq_sd_arm) cl_armed[c] = 1'b1;
      end

      // The completion write of the SYNC at the head
      if (cq_ax_wr_valid && ax_cq_wr_ready) begin
        logic [ 1:0] lane;
        logic [55:0] addr;
        check(have && e.kind == K_SYNC && e.cmd[ALB_CMD_SYNC_WR], "write for a SYNC with WR");
        check(clients_idle(), "SYNC write after every ack");
        check(!wr_taken, "one write per SYNC");
        if (have) begin
          addr = {e.cmd[119:66], 2'b00};
          lane = addr[3:2];
          check(cq_ax_wr_addr == addr, "completion address");
          check(cq_ax_wr_strb == 32'(16'hF << (4 * lane)), "completion strobes");
          check(cq_ax_wr_data[32*lane+:32] == e.cmd[63:32], "completion data");
          check(!cq_ax_wr_beats, "one beat");
        end
        wr_taken = 1'b1;
        lat_last = cycle - last_ack_cycle;
      end
      if (ax_cq_wr_done && !ax_cq_wr_err) wr_ok = 1'b1;

      // The interrupt of the SYNC at the head
      if (cq_rg_cmd_irq) begin
        check(have && e.kind == K_SYNC && e.cmd[ALB_CMD_SYNC_IRQ], "interrupt for a SYNC with IRQ");
        check(!have || !e.cmd[ALB_CMD_SYNC_WR] || (ax_cq_wr_done && !ax_cq_wr_err),
              "interrupt after the write's B");
        check(clients_idle(), "SYNC interrupt after every ack");
        if (have && !e.cmd[ALB_CMD_SYNC_WR]) lat_last = cycle - last_ack_cycle;
        irq_seen = 1'b1;
      end

      // An error stops the queue at the failing command
      if (cq_rg_err) begin
        int code;
        code = int'(cq_rg_err_code);
        check(!stopped, "one error per stop");
        stopped   = 1'b1;
        stop_code = code;
        if (code >= 1 && code <= 3) errors_seen[code]++;
        check(have, "error with a command at the head");
        if (code == 1) begin
          bit found;
          found = 1'b0;
          foreach (err_lines[k]) if (err_lines[k] == ((sw_base + 16 * e.slot) >> 6)) found = 1'b1;
          check(found, "fetch error only for a line read with an error");
        end else if (code == 2) begin
          check(have && e.kind == K_BAD, $sformatf("illegal command error at slot %0d", e.slot));
        end else if (code == 3) begin
          check(have && e.kind == K_SYNC && ax_cq_wr_done && ax_cq_wr_err,
                "write error on the SYNC write");
        end else begin
          check(1'b0, $sformatf("error code %0d", code));
        end
        check(int'(cq_rg_head) == e.slot, $sformatf(
              "head %0d at the failing command %0d (code %0d, kind %0d)",
              cq_rg_head,
              e.slot,
              code,
              e.kind
              ));
        clear_cmd_state();
      end

      if (!rg_cq_ring_clr) prev_head = int'(cq_rg_head);
    end
  end

  // ---------------------------------------------------------------------------
  // Software

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b1;
    apb_paddr <= addr;
    apb_pwdata <= data;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_paddr <= addr;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    data = apb_prdata;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  int sw_tail = 0;

  function automatic logic [127:0] make_inval(int scope);
    logic [127:0] c;
    c = {$urandom, $urandom, $urandom, $urandom};
    c[7:0] = ALB_OP_INVAL;
    c[10:8] = 3'(scope);
    return c;
  endfunction

  function automatic logic [127:0] make_sync(bit wr, bit irq);
    logic [127:0] c;
    c = {$urandom, $urandom, $urandom, $urandom};
    c[7:0] = ALB_OP_SYNC;
    c[8] = wr;
    c[9] = irq;
    return c;
  endfunction

  // Write one command into the next slot, without moving the tail
  task automatic put_cmd(input logic [127:0] c);
    exp_t e;
    e.slot = sw_tail;
    e.cmd  = c;
    if (c[7:0] == ALB_OP_INVAL && c[10:8] <= 3'd4) e.kind = K_INVAL;
    else if (c[7:0] == ALB_OP_SYNC) e.kind = K_SYNC;
    else if (c[7:0] == ALB_OP_RESUME || c[7:0] == ALB_OP_STALL_TERM) e.kind = K_REL;
    else e.kind = K_BAD;
    mem[(sw_base>>4)+sw_tail] = c;
    exp_q.push_back(e);
    sw_tail = (sw_tail + 1) % sw_size;
  endtask

  // RESUME or STALL_TERM with random reserved bits
  function automatic logic [127:0] make_rel(int kind);
    logic [127:0] c;
    c = {$urandom, $urandom, $urandom, $urandom};
    c[7:0] = (kind == ALB_REL_TERM) ? ALB_OP_STALL_TERM : ALB_OP_RESUME;
    c[ALB_CMD_RESUME_ABORT] = kind == ALB_REL_ABORT;
    return c;
  endfunction

  function automatic logic [127:0] random_cmd(int bad_pct);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < bad_pct) begin
      logic [127:0] c;
      c = {$urandom, $urandom, $urandom, $urandom};
      if ($urandom_range(0, 1)) begin
        c[7:0]  = ALB_OP_INVAL;
        c[10:8] = 3'($urandom_range(5, 7));
      end else begin
        c[7:0] = $urandom_range(0, 3) == 0 ? 8'h05 : 8'($urandom_range(5, 255));
        if ($urandom_range(0, 7) == 0) c[7:0] = 8'h00;
      end
      return c;
    end else if (pick < 45) begin
      return make_inval($urandom_range(0, 4));
    end else if (pick < 65) begin
      return make_rel($urandom_range(0, 2));
    end
    return make_sync($urandom_range(0, 1), $urandom_range(0, 1));
  endfunction

  // Recover from an error as software would, after checking the registers
  task automatic recover();
    logic [31:0] status;
    logic [31:0] head;
    logic [31:0] irqs;
    apb_read(ALB_REG_CMDQ_STATUS, status);
    check(status[ALB_CMDQ_STATUS_ERR], "CMDQ_STATUS.ERR set");
    check(int'(status[11:8]) == stop_code, "CMDQ_STATUS.CODE");
    apb_read(ALB_REG_CMDQ_HEAD, head);
    check(exp_q.size() > 0 && int'(head) == exp_q[0].slot, "CMDQ_HEAD at the failing command");
    apb_read(ALB_REG_IRQ_STATUS, irqs);
    check(irqs[ALB_IRQ_ERROR], "IRQ_STATUS.ERROR set");
    if (stop_code == 2 && exp_q.size() > 0) begin
      exp_q[0].cmd = make_sync(1'b0, 1'b0);
      exp_q[0].kind = K_SYNC;
      mem[(sw_base>>4)+exp_q[0].slot] = exp_q[0].cmd;
    end
    err_lines.delete();
    stopped = 1'b0;
    apb_write(ALB_REG_CMDQ_STATUS, 32'h1);
  endtask

  // Issue commands in batches, one tail write each
  task automatic run_traffic(input int n_cmds, input int bad_pct, input int en_flip_pct);
    int issued;
    int guard;
    issued = 0;
    guard  = 0;
    while ((issued < n_cmds || exp_q.size() > 0) && guard < 200000) begin
      int used;
      int space;
      guard++;
      if (stopped) begin
        wait_cycles($urandom_range(1, 20));
        recover();
        continue;
      end
      used  = (sw_tail - prev_head + sw_size) % sw_size;
      space = sw_size - 1 - used;
      if (issued < n_cmds && space > 0 && $urandom_range(0, 3) == 0) begin
        int batch;
        batch = $urandom_range(1, space < 6 ? space : 6);
        if (batch > n_cmds - issued) batch = n_cmds - issued;
        for (int k = 0; k < batch; k++) put_cmd(random_cmd(bad_pct));
        issued += batch;
        apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
      end else if ($urandom_range(0, 99) < ctrl_flip_pct) begin
        logic [31:0] status;
        int head_at_stop;
        apb_write(ALB_REG_CMDQ_CTRL, 32'h0);
        head_at_stop = int'(cq_rg_head);
        wait_cycles($urandom_range(1, 60));
        check((int'(cq_rg_head) - head_at_stop + sw_size) % sw_size <= 1,
              "CMDQ_CTRL.EN clear lets only the started command complete");
        while (cq_rg_busy) @(posedge clk);
        apb_read(ALB_REG_CMDQ_STATUS, status);
        check(!status[ALB_CMDQ_STATUS_BUSY], "CMDQ_STATUS.BUSY clear once stopped");
        apb_write(ALB_REG_CMDQ_CTRL, 32'h1);
      end else if ($urandom_range(0, 99) < en_flip_pct) begin
        logic [15:0] en;
        en = 16'hFFFF;
        en[$urandom_range(0, 15)] = 1'b0;
        if ($urandom_range(0, 1)) en[$urandom_range(0, 15)] = 1'b0;
        apb_write(ALB_REG_CLIENT_EN, {16'd0, en});
      end else begin
        wait_cycles($urandom_range(1, 10));
      end
    end
    check(guard < 200000, "traffic drains");
  endtask

  // Program a new ring while the queue is stopped and idle
  task automatic setup_ring(input longint base, input int log2);
    apb_write(ALB_REG_CMDQ_CTRL, 32'h0);
    while (cq_rg_busy) @(posedge clk);
    sw_base = base;
    sw_size = 1 << log2;
    sw_tail = 0;
    exp_q.delete();
    apb_write(ALB_REG_CMDQ_BASE_LO, 32'(base));
    apb_write(ALB_REG_CMDQ_BASE_HI, 32'(base >> 32));
    apb_write(ALB_REG_CMDQ_LOG2, 32'(log2));
    for (int k = 0; k < sw_size; k++) poison_slot(k);
    apb_write(ALB_REG_CMDQ_CTRL, 32'h1);
  endtask

  // Measure one INVAL and SYNC pair made visible by one tail write
  task automatic latency_pair(input int first_slot, input bit wr, input bit irq);
    logic [31:0] head;
    while (prev_head != first_slot) begin
      put_cmd(make_sync(1'b0, 1'b0));
      apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
      while (exp_q.size() > 0) @(posedge clk);
    end
    put_cmd(make_inval($urandom_range(0, 4)));
    put_cmd(make_sync(wr, irq));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    while (exp_q.size() > 0) @(posedge clk);
    $display("cmdq: SYNC (wr %0d irq %0d) after INVAL in slot %0d: %0d cycles from the last ack",
             wr, irq, first_slot, lat_last);
    check(lat_last <= 60, "SYNC latency within the budget of the unit");
    apb_read(ALB_REG_CMDQ_HEAD, head);
  endtask

  // An AtomicCompare created before an INVAL holds the SYNC behind it until its response
  // The walk engine reports it at creation, which may be long before it has an AXI ID.
  task automatic sync_waits_for_created_amo();
    int w;
    bit early;
    setup_ring(64'h300_0000, 3);
    amo_pct = 0;
    while (amo_out != '0) @(posedge clk);
    w = $urandom_range(0, ALB_WALK_N - 1);
    amo_block = 1'b1;
    amo_force_walk = w;
    while (!amo_out[w]) @(posedge clk);
    put_cmd(make_inval($urandom_range(0, 4)));
    put_cmd(make_sync(1'b0, 1'b0));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    wait_cycles(400);
    early = (exp_q.size() == 0);
    check(!early, $sformatf("SYNC waits for the AtomicCompare created on walk %0d", w));
    amo_block = 1'b0;
    while (exp_q.size() > 0) @(posedge clk);
    check(amo_out == '0, "SYNC completes after the response");
    $display("cmdq: SYNC held behind an AtomicCompare of walk %0d from its creation", w);
  endtask

  // Disable a client that owes acks, enable it again, and ack the old shootdowns late
  // The client owes an ack for every shootdown it took, so its first three acks after it is
  // enabled again pay for the old ones, and the SYNC waits for the fourth.
  task automatic reenable_late_acks(input int k);
    bit flag;
    int taken;
    setup_ring(64'h200_0000, 4);
    apb_write(ALB_REG_CLIENT_EN, 32'hFFFF);
    spurious_pct = 0;

    // Two shootdowns taken and not acked, after the acks of the earlier traffic
    while (cl_exp[k].size() != 0 || cl_ack_due[k].size() != 0) @(posedge clk);
    flag = 1'b0;
    cl_ack_allow[k] = 0;
    put_cmd(make_inval($urandom_range(0, 4)));
    put_cmd(make_inval($urandom_range(0, 4)));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    fork
      begin
        while (cl_ack_due[k].size() != 2) @(posedge clk);
        flag = 1'b1;
      end
      wait_cycles(2000);
    join_any
    disable fork;
    check(flag, $sformatf("client %0d takes two shootdowns", k));

    // A third held on the port and a fourth queued behind it
    cl_ready_hold[k] = 1'b1;
    put_cmd(make_inval($urandom_range(0, 4)));
    put_cmd(make_inval($urandom_range(0, 4)));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    while (exp_q.size() > 0 || !cl_sd_valid[k]) @(posedge clk);
    $display("cmdq: client %0d holds a shootdown on its port with %0d acks owed", k,
             cl_ack_due[k].size());
    check(cl_exp[k].size() == 2, $sformatf(
          "client %0d has one shootdown on its port and one queued", k));

    // Disabled: the SYNC stops waiting, and only the one on the port stays
    apb_write(ALB_REG_CLIENT_EN, 32'hFFFF & ~(32'h1 << k));
    put_cmd(make_sync(1'b1, 1'b0));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    flag = 1'b0;
    fork
      begin
        while (exp_q.size() > 0) @(posedge clk);
        flag = 1'b1;
      end
      wait_cycles(2000);
    join_any
    disable fork;
    check(flag, $sformatf("SYNC completes without disabled client %0d", k));
    check(cl_sd_valid[k], $sformatf("shootdown stays on the port of disabled client %0d", k));
    taken = cl_sd_count[k];
    cl_ready_hold[k] = 1'b0;
    while (cl_sd_count[k] == taken) @(posedge clk);
    wait_cycles(50);
    check(cl_sd_count[k] == taken + 1 && !cl_sd_valid[k], $sformatf(
          "disabled client %0d takes only the shootdown on its port", k));
    check(cl_ack_due[k].size() == 3, $sformatf("client %0d owes three acks", k));

    // Enabled again: a new INVAL and SYNC, and the three old acks come late
    apb_write(ALB_REG_CLIENT_EN, 32'hFFFF);
    put_cmd(make_inval($urandom_range(0, 4)));
    put_cmd(make_sync(1'b1, 1'b1));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    $display("cmdq: client %0d enabled again with %0d acks owed", k, cl_ack_due[k].size());
    while (cl_ack_due[k].size() != 4) @(posedge clk);
    wait_cycles(20);
    cl_ack_allow[k] = 3;
    while (cl_ack_allow[k] != 0) @(posedge clk);
    wait_cycles(200);
    check(exp_q.size() == 1 && exp_q[0].kind == K_SYNC && !wr_taken && !irq_seen, $sformatf(
          "SYNC waits for the ack of the new shootdown of client %0d", k));
    cl_ack_allow[k] = -1;
    flag = 1'b0;
    fork
      begin
        while (exp_q.size() > 0) @(posedge clk);
        flag = 1'b1;
      end
      wait_cycles(2000);
    join_any
    disable fork;
    check(flag, $sformatf("SYNC completes after the new ack of client %0d", k));
    if (irq_cmd) apb_write(ALB_REG_IRQ_STATUS, 32'h1);
    $display("cmdq: client %0d disabled with three shootdowns owed and enabled again", k);

    // A client that lost count while disabled clears what it owes with four acks
    cl_ack_allow[k] = 0;
    put_cmd(make_inval($urandom_range(0, 4)));
    put_cmd(make_inval($urandom_range(0, 4)));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    while (exp_q.size() > 0 || cl_exp[k].size() > 0) @(posedge clk);
    apb_write(ALB_REG_CLIENT_EN, 32'hFFFF & ~(32'h1 << k));
    cl_ack_due[k].delete();
    cl_ack_allow[k] = -1;
    cl_ack_burst[k] = ALB_SD_Q_N;
    while (cl_ack_burst[k] > 0) @(posedge clk);
    wait_cycles(5);
    apb_write(ALB_REG_CLIENT_EN, 32'hFFFF);
    put_cmd(make_inval($urandom_range(0, 4)));
    put_cmd(make_sync(1'b1, 1'b0));
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    flag = 1'b0;
    fork
      begin
        while (exp_q.size() > 0) @(posedge clk);
        flag = 1'b1;
      end
      wait_cycles(2000);
    join_any
    disable fork;
    check(flag, $sformatf("SYNC completes after client %0d cleared what it owed", k));
    spurious_pct = 2;
    $display("cmdq: client %0d cleared its owed acks with %0d acks while disabled", k, ALB_SD_Q_N);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("cmdq: seed %0d", seed);

    // A command written and made visible in the first cycles after reset
    sw_base = 0;
    sw_size = 4;
    sw_tail = 0;
    for (int k = 0; k < 4; k++) poison_slot(k);
    put_cmd(make_inval(ALB_SCOPE_ALL));
    put_cmd(make_sync(1'b1, 1'b1));
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_penable = 1'b0;
    apb_paddr = ALB_REG_CMDQ_TAIL;
    apb_pwdata = 32'(sw_tail);
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    @(negedge clk);
    check(rg_cq_tail == 16'(sw_tail), "tail written in the first access after reset");
    apb_write(ALB_REG_IRQ_ENABLE, 32'h7);
    apb_write(ALB_REG_CMDQ_CTRL, 32'h1);
    run_traffic(0, 0, 0);
    wait_cycles(3);
    check(irq_cmd, "irq_cmd after a SYNC with IRQ");
    apb_write(ALB_REG_IRQ_STATUS, 32'h1);
    $display("cmdq: reset-edge command done");

    // Random traffic over rings of several sizes, with backpressure
    for (int round = 0; round < 4; round++) begin
      int log2;
      log2 = (round == 0) ? 2 : (round == 1) ? 3 : (round == 2) ? 4 : 6;
      setup_ring(longint'({$urandom_range(0, 255), 26'h0, 6'h0}) + longint'($urandom_range(0, 1023
                 )) * 64, log2);
      amo_pct = (round >= 2) ? 20 : 0;
      ctrl_flip_pct = (round == 1 || round == 3) ? 3 : 0;
      run_traffic(250, 0, 3);
      $display("cmdq: ring of %0d slots, %0d INVALs and %0d SYNCs so far", sw_size, done_inval,
               done_sync);
    end
    apb_write(ALB_REG_CLIENT_EN, 32'hFFFF);
    ctrl_flip_pct = 0;

    // Every command error, with recovery
    setup_ring(64'h12_3456_7000, 3);
    rd_err_pct = 10;
    wr_err_pct = 15;
    run_traffic(300, 6, 0);
    rd_err_pct = 0;
    wr_err_pct = 0;
    check(errors_seen[1] > 0, "fetch errors seen");
    check(errors_seen[2] > 0, "illegal commands seen");
    check(errors_seen[3] > 0, "completion write errors seen");
    $display("cmdq: errors seen: fetch %0d, illegal %0d, write %0d", errors_seen[1],
             errors_seen[2], errors_seen[3]);

    // Reset in the middle of traffic
    setup_ring(64'h40_0000, 4);
    amo_pct = 20;
    fork
      run_traffic(400, 0, 0);
      begin
        wait_cycles($urandom_range(200, 600));
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    wait_cycles(2);
    check(cl_sd_valid == '0 && !cq_ax_rd_valid && !cq_ax_wr_valid && !cq_inv_valid,
          "quiet in reset");
    wait_cycles(2);
    exp_q.delete();
    clear_cmd_state();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    setup_ring(64'h80_0000, 3);
    run_traffic(150, 0, 0);
    amo_pct = 0;
    $display("cmdq: traffic after reset done");

    // INVALs and SYNCs while snoops of other lines keep the walk cache busy without a gap
    begin
      int syncs_then;
      syncs_then = done_sync;
      wc_busy_hold = 1'b1;
      run_traffic(120, 0, 0);
      wc_busy_hold = 1'b0;
      check(done_sync > syncs_then, "SYNCs complete while the walk cache is kept busy");
      $display("cmdq: %0d SYNCs completed while the walk cache was kept busy", done_sync - syncs_then);
    end

    // SYNC behind an AtomicCompare that has no ID yet
    sync_waits_for_created_amo();

    // Late acks across a disable
    reenable_late_acks($urandom_range(0, NCLI - 1));

    // SYNC latency with a 100-cycle memory and every ready high
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    sd_ready_pct = 100;
    rd_lat_min = 100;
    rd_lat_max = 100;
    wr_lat_min = 100;
    wr_lat_max = 100;
    spurious_pct = 0;
    ack_lat_max = 40;
    lat_max = 0;
    lat_samples = 0;
    setup_ring(64'h100_0000, 3);
    latency_pair(3, 1'b1, 1'b0);
    latency_pair(7, 1'b1, 1'b0);
    latency_pair(3, 1'b0, 1'b1);
    latency_pair(7, 1'b1, 1'b1);
    $display(
        "cmdq: worst SYNC latency %0d cycles from the last ack to the write request or interrupt, over %0d SYNCs",
        lat_max, lat_samples);

    // RESUME and STALL_TERM between INVALs and SYNCs, then an opcode just past them
    rd_ready_pct = 70;
    wr_ready_pct = 70;
    sd_ready_pct = 60;
    rd_lat_min = 2;
    rd_lat_max = 30;
    wr_lat_min = 2;
    wr_lat_max = 30;
    setup_ring(64'h200_0000, 4);
    put_cmd(make_inval(ALB_SCOPE_ALL));
    put_cmd(make_rel(ALB_REL_RETRY));
    put_cmd(make_sync(1'b1, 1'b1));
    put_cmd(make_rel(ALB_REL_ABORT));
    put_cmd(make_rel(ALB_REL_TERM));
    put_cmd(make_inval(ALB_SCOPE_CTX));
    put_cmd(make_sync(1'b0, 1'b1));
    put_cmd(make_rel(ALB_REL_TERM));
    put_cmd(make_rel(ALB_REL_RETRY));
    put_cmd(make_sync(1'b1, 1'b0));
    begin
      logic [127:0] c;
      c = {$urandom, $urandom, $urandom, $urandom};
      c[7:0] = 8'h05;
      put_cmd(c);
    end
    apb_write(ALB_REG_CMDQ_TAIL, 32'(sw_tail));
    begin
      int guard = 0;
      while (!stopped && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(stopped && stop_code == 2, "opcode 0x05 stops the queue as an illegal command");
    end
    check(exp_q.size() == 1 && int'(cq_rg_head) == 10, $sformatf(
          "every command before opcode 0x05 completed, head %0d", cq_rg_head));
    recover();
    run_traffic(0, 0, 0);
    $display("cmdq: directed releases done");

    check(done_inval > 100 && done_sync > 100, "enough commands completed");
    check(done_rel > 50 && done_rel_kind[0] > 0 && done_rel_kind[1] > 0 && done_rel_kind[2] > 0,
          $sformatf("releases of every kind: %0d, %0d, %0d", done_rel_kind[0], done_rel_kind[1],
                    done_rel_kind[2]));
    $display("cmdq: %0d INVALs, %0d SYNCs and %0d releases completed", done_inval, done_sync, done_rel);
    // Count the failed assertions of the bound checkers
    failed += alb_chk_pkg::failures();
    $display("cmdq: %0d checks passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "cmdq: failures");
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $fatal(1, "cmdq: timeout");
  end

endmodule
