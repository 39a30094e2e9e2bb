// Register file unit test

module tb_regs;

  // The shared include files define more than the testbench uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NCLI = ALB_NCLI;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // APB and interrupts
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [ALB_APB_ADDR_W-1:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq_cmd;
  logic irq_fault;
  logic irq_error;
  logic irq_prq;

  // Configuration outputs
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
  logic [ALB_PA_W-1:0] rg_prq_base;
  logic [ALB_RING_LOG2_W-1:0] rg_prq_log2;
  logic [ALB_RING_IDX_W-1:0] rg_prq_head;
  logic rg_prq_en;
  logic rg_prq_ring_clr;
  logic [ALB_PRQ_LIMIT_W-1:0] rg_pb_prq_limit;
  logic [NCLI*ALB_CRED_W-1:0] rg_in_limit;
  logic [NCLI*ALB_WEIGHT_W-1:0] rg_in_weight;

  // Unit status and events
  logic pb_rg_busy;
  logic [ALB_RING_IDX_W-1:0] cq_rg_head;
  logic cq_rg_busy;
  logic cq_rg_err;
  logic [3:0] cq_rg_err_code;
  logic cq_rg_cmd_irq;
  logic [ALB_RING_IDX_W-1:0] fq_rg_tail;
  logic fq_rg_ovf;
  logic fq_rg_err;
  logic [ALB_RING_IDX_W-1:0] fq_rg_prq_tail;
  logic fq_rg_prq_ovf;
  logic fq_rg_prq_err;
  logic fq_rg_prq_busy;

  always #5 clk = ~clk;

  alb_regs u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .irq_cmd        (irq_cmd),
      .irq_fault      (irq_fault),
      .irq_error      (irq_error),
      .irq_prq        (irq_prq),
      .rg_pb_en       (rg_pb_en),
      .rg_cc_base     (rg_cc_base),
      .rg_cc_num      (rg_cc_num),
      .rg_cq_base     (rg_cq_base),
      .rg_cq_log2     (rg_cq_log2),
      .rg_cq_tail     (rg_cq_tail),
      .rg_cq_en       (rg_cq_en),
      .rg_cq_err      (rg_cq_err),
      .rg_cq_client_en(rg_cq_client_en),
      .rg_cq_ring_clr (rg_cq_ring_clr),
      .rg_fq_base     (rg_fq_base),
      .rg_fq_log2     (rg_fq_log2),
      .rg_fq_head     (rg_fq_head),
      .rg_fq_en       (rg_fq_en),
      .rg_fq_ring_clr (rg_fq_ring_clr),
      .rg_prq_base    (rg_prq_base),
      .rg_prq_log2    (rg_prq_log2),
      .rg_prq_head    (rg_prq_head),
      .rg_prq_en      (rg_prq_en),
      .rg_prq_ring_clr(rg_prq_ring_clr),
      .rg_pb_prq_limit(rg_pb_prq_limit),
      .rg_in_limit    (rg_in_limit),
      .rg_in_weight   (rg_in_weight),
      .pb_rg_busy     (pb_rg_busy),
      .cq_rg_head     (cq_rg_head),
      .cq_rg_busy     (cq_rg_busy),
      .cq_rg_err      (cq_rg_err),
      .cq_rg_err_code (cq_rg_err_code),
      .cq_rg_cmd_irq  (cq_rg_cmd_irq),
      .fq_rg_tail     (fq_rg_tail),
      .fq_rg_ovf      (fq_rg_ovf),
      .fq_rg_err      (fq_rg_err),
      .fq_rg_prq_tail (fq_rg_prq_tail),
      .fq_rg_prq_ovf  (fq_rg_prq_ovf),
      .fq_rg_prq_err  (fq_rg_prq_err),
      .fq_rg_prq_busy (fq_rg_prq_busy)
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

  // Register model, fields as the specification lists them
  bit m_en;
  logic [25:0] m_ctx_lo;
  logic [23:0] m_ctx_hi;
  logic [16:0] m_ctx_num;
  logic [25:0] m_cq_lo;
  logic [23:0] m_cq_hi;
  logic [4:0] m_cq_log2;
  logic [15:0] m_cq_tail;
  bit m_cq_en;
  bit m_cq_err;
  logic [3:0] m_cq_code;
  logic [25:0] m_fq_lo;
  logic [23:0] m_fq_hi;
  logic [4:0] m_fq_log2;
  logic [15:0] m_fq_head;
  bit m_fq_en;
  bit m_fq_ovf;
  bit m_fq_err;
  logic [25:0] m_prq_lo;
  logic [23:0] m_prq_hi;
  logic [4:0] m_prq_log2;
  logic [4:0] m_prq_log2_wr;
  logic [15:0] m_prq_head;
  bit m_prq_en;
  bit m_prq_ovf;
  bit m_prq_err;
  logic [6:0] m_prq_limit;
  bit m_prq_clr;
  int prq_cfg_taken = 0;
  int prq_cfg_ignored = 0;
  bit m_irq_cmd;
  bit m_irq_err;
  logic [3:0] m_irq_en;
  logic [15:0] m_client_en;
  logic [3:0] m_limit[NCLI];
  logic [3:0] m_weight[NCLI];
  logic [3:0] m_irq_out;

  function automatic void model_reset();
    m_en = 0;
    m_ctx_lo = 0;
    m_ctx_hi = 0;
    m_ctx_num = 0;
    m_cq_lo = 0;
    m_cq_hi = 0;
    m_cq_log2 = 2;
    m_cq_tail = 0;
    m_cq_en = 0;
    m_cq_err = 0;
    m_cq_code = 0;
    m_fq_lo = 0;
    m_fq_hi = 0;
    m_fq_log2 = 1;
    m_fq_head = 0;
    m_fq_en = 0;
    m_fq_ovf = 0;
    m_fq_err = 0;
    m_prq_lo = 0;
    m_prq_hi = 0;
    m_prq_log2 = 1;
    m_prq_log2_wr = 1;
    m_prq_head = 0;
    m_prq_en = 0;
    m_prq_ovf = 0;
    m_prq_err = 0;
    m_prq_limit = 7'd32;
    m_prq_clr = 0;
    m_irq_cmd = 0;
    m_irq_err = 0;
    m_irq_en = 0;
    m_client_en = 16'hFFFF;
    for (int i = 0; i < NCLI; i++) begin
      m_limit[i]  = 4'd4;
      m_weight[i] = 4'd1;
    end
    m_irq_out = 0;
  endfunction

  // Offsets with bits 1:0 set are unmapped
  function automatic bit is_mapped(logic [11:0] a);
    int list[] = '{
        'h000,
        'h004,
        'h008,
        'h010,
        'h014,
        'h018,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h030,
        'h034,
        'h038,
        'h040,
        'h044,
        'h048,
        'h04C,
        'h050,
        'h054,
        'h058,
        'h060,
        'h064,
        'h070,
        'h0C0,
        'h0C4,
        'h0C8,
        'h0CC,
        'h0D0,
        'h0D4,
        'h0D8,
        'h0DC
    };
    if (a[1:0] != 2'b00) return 1'b0;
    foreach (list[i]) if (int'(a) == list[i]) return 1'b1;
    return (a >= 12'h080) && (a <= 12'h0BC);
  endfunction

  function automatic logic [3:0] irq_status();
    return {m_prq_head != fq_rg_prq_tail, m_irq_err, m_fq_head != fq_rg_tail, m_irq_cmd};
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] a);
    if (!is_mapped(a)) return 32'h0;
    case (a)
      12'h000: return 32'h414C4201;
      12'h004: return {31'b0, m_en};
      12'h008: return {26'b0, m_prq_err, m_prq_ovf, m_fq_err, m_fq_ovf, m_cq_err, pb_rg_busy || cq_rg_busy};
      12'h010: return {m_ctx_lo, 6'b0};
      12'h014: return {8'b0, m_ctx_hi};
      12'h018: return {15'b0, m_ctx_num};
      12'h020: return {m_cq_lo, 6'b0};
      12'h024: return {8'b0, m_cq_hi};
      12'h028: return {27'b0, m_cq_log2};
      12'h02C: return {16'b0, cq_rg_head};
      12'h030: return {16'b0, m_cq_tail};
      12'h034: return {31'b0, m_cq_en};
      12'h038: return {20'b0, m_cq_code, 6'b0, cq_rg_busy, m_cq_err};
      12'h040: return {m_fq_lo, 6'b0};
      12'h044: return {8'b0, m_fq_hi};
      12'h048: return {27'b0, m_fq_log2};
      12'h04C: return {16'b0, m_fq_head};
      12'h050: return {16'b0, fq_rg_tail};
      12'h054: return {31'b0, m_fq_en};
      12'h058: return {30'b0, m_fq_err, m_fq_ovf};
      12'h060: return {28'b0, irq_status()};
      12'h064: return {28'b0, m_irq_en};
      12'h070: return {16'b0, m_client_en};
      12'h0C0: return {m_prq_lo, 6'b0};
      12'h0C4: return {8'b0, m_prq_hi};
      12'h0C8: return {27'b0, m_prq_log2};
      12'h0CC: return {16'b0, m_prq_head};
      12'h0D0: return {16'b0, fq_rg_prq_tail};
      12'h0D4: return {31'b0, m_prq_en};
      12'h0D8: return {29'b0, fq_rg_prq_busy, m_prq_err, m_prq_ovf};
      12'h0DC: return {25'b0, m_prq_limit};
      default: begin
        if ((a >= 12'h080) && (a <= 12'h0BC)) begin
          int i = int'((a - 12'h080) >> 2);
          return {20'b0, m_weight[i], 4'b0, m_limit[i]};
        end
        return 32'h0;
      end
    endcase
  endfunction

  function automatic logic [4:0] clamp(logic [4:0] v, int lo, int hi);
    if (int'(v) < lo) return 5'(lo);
    if (int'(v) > hi) return 5'(hi);
    return v;
  endfunction

  // Apply one write with its strobes; events of the same cycle are applied after
  function automatic void model_write(logic [11:0] a, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    logic [31:0] v = (model_read(a) & ~m) | (wdata & m);
    logic [31:0] c = wdata & m;
    case (a)
      12'h004: m_en = v[0];
      12'h010: m_ctx_lo = v[31:6];
      12'h014: m_ctx_hi = v[23:0];
      12'h018: m_ctx_num = (v[16:0] > 17'd65536) ? 17'd65536 : v[16:0];
      12'h020: m_cq_lo = v[31:6];
      12'h024: m_cq_hi = v[23:0];
      12'h028: begin
        m_cq_log2 = clamp(v[4:0], 2, 16);
        m_cq_tail = 0;
      end
      12'h030: m_cq_tail = v[15:0] & 16'((32'd1 << m_cq_log2) - 1);
      12'h034: m_cq_en = v[0];
      12'h038:
      if (c[0]) begin
        m_cq_err  = 0;
        m_cq_code = 0;
      end
      12'h040: m_fq_lo = v[31:6];
      12'h044: m_fq_hi = v[23:0];
      12'h048: begin
        m_fq_log2 = clamp(v[4:0], 1, 16);
        m_fq_head = 0;
      end
      12'h04C: m_fq_head = v[15:0] & 16'((32'd1 << m_fq_log2) - 1);
      12'h054: m_fq_en = v[0];
      12'h058: begin
        if (c[0]) m_fq_ovf = 0;
        if (c[1]) m_fq_err = 0;
      end
      12'h060: begin
        if (c[0]) m_irq_cmd = 0;
        if (c[2]) m_irq_err = 0;
      end
      12'h064: m_irq_en = v[3:0];
      12'h070: m_client_en = v[15:0];

      // The page-request ring's base and size are open only while it is off and idle
      12'h0C0, 12'h0C4, 12'h0C8: begin
        if (!m_prq_en && !fq_rg_prq_busy) begin
          prq_cfg_taken++;
          if (a == 12'h0C0) m_prq_lo = v[31:6];
          else if (a == 12'h0C4) m_prq_hi = v[23:0];
          else begin
            m_prq_log2_wr = clamp(v[4:0], 1, 16);
            m_prq_clr = 1;
          end
        end else begin
          prq_cfg_ignored++;
        end
      end
      12'h0CC: m_prq_head = v[15:0] & 16'((32'd1 << m_prq_log2) - 1);
      12'h0D4: m_prq_en = v[0];
      12'h0D8: begin
        if (c[0]) m_prq_ovf = 0;
        if (c[1]) m_prq_err = 0;
      end
      12'h0DC: m_prq_limit = (v[6:0] > 7'd64) ? 7'd64 : v[6:0];
      default: begin
        if ((a >= 12'h080) && (a <= 12'h0BC)) begin
          int i = int'((a - 12'h080) >> 2);
          m_limit[i]  = v[3:0];
          m_weight[i] = v[11:8];
        end
      end
    endcase
  endfunction

  // Compare the outputs with the model every cycle, then advance the model
  // An access phase whose setup phase lay in reset is not a transfer.
  bit was_reset = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      was_reset = 1'b1;
    end else begin
      automatic bit acc = apb_psel && apb_penable && !was_reset;
      automatic bit wr = acc && apb_pwrite && is_mapped(apb_paddr);
      check(rg_pb_en == m_en, "rg_pb_en");
      check(rg_cc_base == {m_ctx_hi, m_ctx_lo, 6'b0}, "rg_cc_base");
      check(rg_cc_num == m_ctx_num, "rg_cc_num");
      check(rg_cq_base == {m_cq_hi, m_cq_lo, 6'b0}, "rg_cq_base");
      check(rg_cq_log2 == m_cq_log2, "rg_cq_log2");
      check(rg_cq_tail == m_cq_tail, "rg_cq_tail");
      check(rg_cq_en == m_cq_en, "rg_cq_en");
      check(rg_cq_err == m_cq_err, "rg_cq_err");
      check(rg_cq_client_en == m_client_en, "rg_cq_client_en");
      check(rg_fq_base == {m_fq_hi, m_fq_lo, 6'b0}, "rg_fq_base");
      check(rg_fq_log2 == m_fq_log2, "rg_fq_log2");
      check(rg_fq_head == m_fq_head, "rg_fq_head");
      check(rg_fq_en == m_fq_en, "rg_fq_en");
      for (int i = 0; i < NCLI; i++) begin
        check(rg_in_limit[i*4+:4] == m_limit[i], $sformatf("rg_in_limit %0d", i));
        check(rg_in_weight[i*4+:4] == m_weight[i], $sformatf("rg_in_weight %0d", i));
      end
      check(rg_prq_base == {m_prq_hi, m_prq_lo, 6'b0}, "rg_prq_base");
      check(rg_prq_log2 == m_prq_log2, "rg_prq_log2");
      check(rg_prq_head == m_prq_head, "rg_prq_head");
      check(rg_prq_en == m_prq_en, "rg_prq_en");
      check(rg_pb_prq_limit == m_prq_limit, $sformatf("rg_pb_prq_limit %0d, expected %0d",
                                                      rg_pb_prq_limit, m_prq_limit));
      check(rg_prq_ring_clr == m_prq_clr, "rg_prq_ring_clr a cycle after an accepted PRQ_LOG2 write");
      check({irq_prq, irq_error, irq_fault, irq_cmd} == m_irq_out, $sformatf(
            "interrupts %b, expected %b", {irq_prq, irq_error, irq_fault, irq_cmd}, m_irq_out));
      check(rg_cq_ring_clr == (wr && (apb_paddr == 12'h028)), "rg_cq_ring_clr");
      check(rg_fq_ring_clr == (wr && (apb_paddr == 12'h048)), "rg_fq_ring_clr");

      // Access phase
      if (acc) begin
        check(apb_pready, "pready in the access phase");
        check(apb_pslverr == !is_mapped(apb_paddr), $sformatf("pslverr at offset %h", apb_paddr));
        if (!apb_pwrite) begin
          check(apb_prdata == model_read(apb_paddr), $sformatf(
                "read %h = %h, expected %h", apb_paddr, apb_prdata, model_read(apb_paddr)));
        end
      end

      // Interrupt outputs follow status and enable one cycle later
      m_irq_out = irq_status() & m_irq_en;

      // Resize and empty the page-request ring a cycle after its size write
      if (m_prq_clr) begin
        m_prq_log2 = m_prq_log2_wr;
        m_prq_head = 0;
        m_prq_clr = 0;
      end

      // Write, then events, which win over a clear in the same cycle
      if (wr) model_write(apb_paddr, apb_pwdata, apb_pstrb);
      if (cq_rg_err) begin
        m_cq_err  = 1;
        m_cq_code = cq_rg_err_code;
      end
      if (fq_rg_ovf) m_fq_ovf = 1;
      if (fq_rg_err) m_fq_err = 1;
      if (fq_rg_prq_ovf) m_prq_ovf = 1;
      if (fq_rg_prq_err) m_prq_err = 1;
      if (cq_rg_cmd_irq) m_irq_cmd = 1;
      if (cq_rg_err || fq_rg_err || fq_rg_prq_err) m_irq_err = 1;
      was_reset = 1'b0;
    end
  end

  // Bus tasks
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                     output logic [31:0] rdata, output bit err);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? strb : 4'b0;
    apb_pprot = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    rdata = apb_prdata;
    err   = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    logic [31:0] rd;
    bit err;
    apb(1'b1, addr, wdata, strb, rd, err);
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  // Drive one-cycle events from the units
  task automatic pulse(bit cmd_irq, bit cq_err, logic [3:0] code, bit ovf, bit fq_err);
    @(negedge clk);
    cq_rg_cmd_irq = cmd_irq;
    cq_rg_err = cq_err;
    cq_rg_err_code = code;
    fq_rg_ovf = ovf;
    fq_rg_err = fq_err;
    @(negedge clk);
    cq_rg_cmd_irq = 1'b0;
    cq_rg_err = 1'b0;
    fq_rg_ovf = 1'b0;
    fq_rg_err = 1'b0;
  endtask

  // Expected reset values, from the specification
  task automatic test_reset_values();
    logic [31:0] v;
    logic [31:0] want;
    $display("test: reset values");
    for (int a = 0; a < 12'h0E0; a += 4) begin
      rd(12'(a), v);
      want = 32'h0;
      case (a)
        'h000:   want = 32'h414C4201;
        'h028:   want = 32'd2;
        'h048:   want = 32'd1;
        'h070:   want = 32'hFFFF;
        'h0C8:   want = 32'd1;
        'h0DC:   want = 32'd32;
        default: if (a >= 'h080 && a < 'h0C0) want = 32'h0000_0104;
      endcase
      check(v == want, $sformatf("reset value at %h: %h, expected %h", a, v, want));
    end
  endtask

  // Every offset, including unaligned ones, for the error response
  task automatic test_decode();
    logic [31:0] v;
    $display("test: decode of every offset");
    for (int a = 0; a < 4096; a += 4) begin
      rd(12'(a + $urandom_range(0, 3)), v);
      if (!is_mapped(12'(a))) begin
        wr(12'(a), 32'hFFFF_FFFF);
      end
    end
  endtask

  // Ones and zeros through random strobes to every mapped register
  task automatic test_access();
    logic [31:0] v;
    int sizes[] = '{0, 1, 2, 9, 16, 17, 31, 32, 255};
    $display("test: access types");
    for (int pass = 0; pass < 6; pass++) begin
      for (int a = 0; a < 12'h0E0; a += 4) begin
        if (is_mapped(12'(a))) begin
          wr(12'(a), (pass % 2) ? 32'h0 : 32'hFFFF_FFFF, (pass < 2) ? 4'hF : 4'($urandom));
          rd(12'(a), v);
          wr(12'(a), $urandom, 4'($urandom));
          rd(12'(a), v);
        end
      end
    end

    // Ring sizes clamp and empty their rings
    foreach (sizes[k]) begin
      wr(ALB_REG_CMDQ_TAIL, 32'hFFFF);
      wr(ALB_REG_CMDQ_LOG2, sizes[k]);
      rd(ALB_REG_CMDQ_LOG2, v);
      rd(ALB_REG_CMDQ_TAIL, v);
      wr(ALB_REG_CMDQ_TAIL, 32'hFFFF);
      rd(ALB_REG_CMDQ_TAIL, v);
      wr(ALB_REG_FQ_HEAD, 32'hFFFF);
      wr(ALB_REG_FQ_LOG2, sizes[k]);
      rd(ALB_REG_FQ_LOG2, v);
      rd(ALB_REG_FQ_HEAD, v);
      wr(ALB_REG_FQ_HEAD, 32'hFFFF);
      rd(ALB_REG_FQ_HEAD, v);
    end
  endtask

  // Offsets with bits 1:0 set beside every register: each read returns 0 and each write
  // changes nothing, and both signal an error
  task automatic test_unaligned();
    logic [31:0] v;
    logic [31:0] held;
    logic [31:0] after;
    bit err;
    logic [31:0] patterns[] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h5A5A_A5A5};
    int failed = n_fail;
    $display("test: unaligned offsets");

    // Give every register a value that a write of ones, zeros or a pattern would change
    wr(ALB_REG_CTRL, 32'h1);
    wr(ALB_REG_CTX_BASE_LO, 32'h1357_9BC0);
    wr(ALB_REG_CTX_BASE_HI, 32'h0024_6801);
    wr(ALB_REG_CTX_NUM, 32'h0000_1234);
    wr(ALB_REG_CMDQ_LOG2, 32'd5);
    wr(ALB_REG_CMDQ_TAIL, 32'd7);
    wr(ALB_REG_FQ_LOG2, 32'd6);
    wr(ALB_REG_FQ_HEAD, 32'd9);
    wr(ALB_REG_IRQ_ENABLE, 32'h5);
    wr(ALB_REG_CLIENT_EN, 32'h0000_A5C3);
    wr(ALB_REG_PRQ_LOG2, 32'd3);
    wr(ALB_REG_PRQ_HEAD, 32'd2);
    wr(ALB_REG_PRQ_LIMIT, 32'd17);
    for (int i = 0; i < NCLI; i++) wr(12'(ALB_REG_CLIENT_CFG0 + 4 * i), 32'h0000_0300 | i);
    pulse(1, 1, ALB_CMDQ_ERR_FETCH, 1, 1);
    @(negedge clk);
    fq_rg_prq_ovf = 1'b1;
    fq_rg_prq_err = 1'b1;
    @(negedge clk);
    fq_rg_prq_ovf = 1'b0;
    fq_rg_prq_err = 1'b0;

    for (int a = 0; a < 12'h0E0; a += 4) begin
      if (!is_mapped(12'(a))) continue;
      for (int b = 1; b < 4; b++) begin
        rd(12'(a), held);
        apb(1'b0, 12'(a + b), 32'h0, 4'h0, v, err);
        check(err, $sformatf("read of unaligned offset %h signals pslverr", a + b));
        check(v == 32'h0, $sformatf("read of unaligned offset %h returns %h", a + b, v));
        foreach (patterns[k]) begin
          apb(1'b1, 12'(a + b), patterns[k], 4'hF, v, err);
          check(err, $sformatf("write of unaligned offset %h signals pslverr", a + b));
          rd(12'(a), after);
          check(after == held, $sformatf(
                "write of %h to unaligned offset %h changed register %h from %h to %h",
                patterns[k], a + b, a, held, after));
        end
      end
    end

    // The offset beside IRQ_ENABLE, with every strobe set
    wr(ALB_REG_IRQ_ENABLE, 32'h0);
    apb(1'b1, 12'h065, 32'hF, 4'hF, v, err);
    check(err, "write of 0xF to offset 065 signals pslverr");
    rd(ALB_REG_IRQ_ENABLE, v);
    check(v == 32'h0, $sformatf("IRQ_ENABLE %h after a write of 0xF to offset 065, expected 0", v));

    // Clear the flags again
    wr(ALB_REG_CMDQ_STATUS, 32'h1);
    wr(ALB_REG_FQ_STATUS, 32'h3);
    wr(ALB_REG_PRQ_STATUS, 32'h3);
    wr(ALB_REG_IRQ_STATUS, 32'h5);
    $display("regs: unaligned offsets, %0d checks failed", n_fail - failed);
  endtask

  // CTX_NUM holds 0 to 65536, and a write of a larger value stores 65536
  task automatic test_ctx_num();
    logic [31:0] v;
    logic [31:0] values[] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_FFFF,
        32'h0001_0000,
        32'h0001_0001,
        32'h0001_8000,
        32'h0001_FFFF,
        32'h0002_0000,
        32'h0003_0001,
        32'hFFFF_FFFF
    };
    logic [31:0] want;
    int failed = n_fail;
    $display("test: CTX_NUM limit");
    foreach (values[k]) begin
      wr(ALB_REG_CTX_NUM, values[k]);
      rd(ALB_REG_CTX_NUM, v);
      want = (values[k][16:0] > 17'd65536) ? 32'd65536 : {15'b0, values[k][16:0]};
      check(v == want, $sformatf("CTX_NUM %h after writing %h, expected %h", v, values[k], want));
      check(rg_cc_num == want[16:0], $sformatf("rg_cc_num %h after writing %h, expected %h",
                                              rg_cc_num, values[k], want));
    end

    // A write of byte 2 alone that makes the count larger than 65536
    wr(ALB_REG_CTX_NUM, 32'h0000_0005);
    wr(ALB_REG_CTX_NUM, 32'h0001_0000, 4'b0100);
    rd(ALB_REG_CTX_NUM, v);
    check(v == 32'h0001_0000, $sformatf("CTX_NUM %h after setting bit 16 over 5", v));
    wr(ALB_REG_CTX_NUM, 32'h0000_0000, 4'b0100);
    rd(ALB_REG_CTX_NUM, v);
    check(v == 32'h0000_0000, $sformatf("CTX_NUM %h after clearing bit 16 of 65536", v));
    $display("regs: CTX_NUM limit, %0d checks failed", n_fail - failed);
  endtask

  // Status bits and interrupts
  task automatic test_interrupts();
    logic [31:0] v;
    $display("test: interrupt logic");
    wr(ALB_REG_IRQ_ENABLE, 32'h7);
    pulse(1, 0, 0, 0, 0);
    rd(ALB_REG_IRQ_STATUS, v);
    check(v[ALB_IRQ_CMD] && irq_cmd, "command interrupt raised");
    wr(ALB_REG_IRQ_STATUS, 32'h6);
    rd(ALB_REG_IRQ_STATUS, v);
    check(v[ALB_IRQ_CMD], "writing 0 keeps the command interrupt");
    wr(ALB_REG_IRQ_STATUS, 32'h1);
    rd(ALB_REG_IRQ_STATUS, v);
    check(!v[ALB_IRQ_CMD] && !irq_cmd, "command interrupt cleared");

    // Command-queue error with its code
    pulse(0, 1, ALB_CMDQ_ERR_OPCODE, 0, 0);
    rd(ALB_REG_CMDQ_STATUS, v);
    check(v[0] && (v[11:8] == ALB_CMDQ_ERR_OPCODE), "command error and code");
    check(irq_error && rg_cq_err, "error interrupt from the command queue");
    wr(ALB_REG_CMDQ_STATUS, 32'h1);
    rd(ALB_REG_CMDQ_STATUS, v);
    check(v == 32'h0, "command error and code cleared");
    @(negedge clk);
    check(irq_error, "error interrupt stays after CMDQ_STATUS.ERR is cleared");
    wr(ALB_REG_IRQ_STATUS, 32'h3);
    rd(ALB_REG_IRQ_STATUS, v);
    check(v[ALB_IRQ_ERROR], "writing 0 keeps the error interrupt");
    wr(ALB_REG_IRQ_STATUS, 32'h4);
    rd(ALB_REG_IRQ_STATUS, v);
    check(!v[ALB_IRQ_ERROR] && !irq_error, "error interrupt cleared through IRQ_STATUS");

    // Fault-queue overflow and error
    pulse(0, 0, 0, 1, 0);
    rd(ALB_REG_IRQ_STATUS, v);
    check(!v[ALB_IRQ_ERROR], "overflow alone raises no error interrupt");
    pulse(0, 0, 0, 0, 1);
    rd(ALB_REG_FQ_STATUS, v);
    check(v[1:0] == 2'b11, "overflow and error set");
    rd(ALB_REG_STATUS, v);
    check(v[3:2] == 2'b11, "STATUS copies of overflow and error");
    wr(ALB_REG_FQ_STATUS, 32'h1);
    rd(ALB_REG_FQ_STATUS, v);
    check(v[1:0] == 2'b10, "overflow cleared alone");
    check(irq_error, "error interrupt from the fault queue");
    wr(ALB_REG_FQ_STATUS, 32'h2, 4'h0);
    rd(ALB_REG_FQ_STATUS, v);
    check(v[1] == 1'b1, "clear without its strobe is ignored");
    wr(ALB_REG_FQ_STATUS, 32'h2);
    @(negedge clk);
    check(irq_error, "error interrupt stays after FQ_STATUS.ERR is cleared");
    wr(ALB_REG_IRQ_STATUS, 32'h4);
    @(negedge clk);
    check(!irq_error, "error interrupt cleared");

    // A second error while the flag is set raises the interrupt again
    pulse(0, 0, 0, 0, 1);
    wr(ALB_REG_IRQ_STATUS, 32'h4);
    pulse(0, 0, 0, 0, 1);
    @(negedge clk);
    check(irq_error, "error with FQ_STATUS.ERR already set raises the interrupt");
    wr(ALB_REG_FQ_STATUS, 32'h2);
    wr(ALB_REG_IRQ_STATUS, 32'h4);

    // Fault interrupt from head and tail
    wr(ALB_REG_FQ_LOG2, 32'd4);
    @(negedge clk);
    fq_rg_tail = 16'd3;
    repeat (2) @(negedge clk);
    check(irq_fault, "fault interrupt while head differs from tail");
    wr(ALB_REG_FQ_HEAD, 32'd3);
    @(negedge clk);
    check(!irq_fault, "fault interrupt drops when head reaches tail");
    wr(ALB_REG_IRQ_ENABLE, 32'h0);
    fq_rg_tail = 16'd5;
    pulse(1, 1, 1, 0, 0);
    @(negedge clk);
    check(!irq_fault && !irq_cmd && !irq_error, "disabled interrupts stay low");
    wr(ALB_REG_CMDQ_STATUS, 32'h1);
    wr(ALB_REG_IRQ_STATUS, 32'h5);
    wr(ALB_REG_FQ_HEAD, 32'd5);

    // An event wins over a clear in the same cycle
    fork
      wr(ALB_REG_IRQ_STATUS, 32'h1);
      begin
        repeat (2) @(negedge clk);
        cq_rg_cmd_irq = 1'b1;
        @(negedge clk);
        cq_rg_cmd_irq = 1'b0;
      end
    join
    rd(ALB_REG_IRQ_STATUS, v);
    check(v[ALB_IRQ_CMD], "event in the clearing cycle keeps the bit set");
    wr(ALB_REG_IRQ_STATUS, 32'h1);
    fork
      wr(ALB_REG_IRQ_STATUS, 32'h4);
      begin
        repeat (2) @(negedge clk);
        fq_rg_err = 1'b1;
        @(negedge clk);
        fq_rg_err = 1'b0;
      end
    join
    rd(ALB_REG_IRQ_STATUS, v);
    check(v[ALB_IRQ_ERROR], "error in the clearing cycle keeps the error interrupt set");
    wr(ALB_REG_FQ_STATUS, 32'h2);
    wr(ALB_REG_IRQ_STATUS, 32'h4);
  endtask

  // Random accesses and events against the model
  task automatic test_random(int n);
    logic [31:0] v;
    bit err;
    $display("test: random accesses and events, %0d", n);
    fork
      begin
        for (int k = 0; k < n; k++) begin
          logic [11:0] a = ($urandom_range(
              0, 9
          ) == 0) ? 12'($urandom) : 12'($urandom_range(
              0, 'h0DF
          ));
          apb($urandom_range(0, 1), a, $urandom, 4'($urandom), v, err);
          if ($urandom_range(0, 3) == 0) @(negedge clk);
        end
      end
      begin
        for (int k = 0; k < n * 4; k++) begin
          @(negedge clk);
          pb_rg_busy = 1'($urandom);
          cq_rg_busy = 1'($urandom);
          cq_rg_head = 16'($urandom);
          if ($urandom_range(0, 7) == 0) fq_rg_tail = 16'($urandom_range(0, 3));
          if ($urandom_range(0, 7) == 0) fq_rg_prq_tail = 16'($urandom_range(0, 3));
          if ($urandom_range(0, 15) == 0) fq_rg_prq_busy = !fq_rg_prq_busy;
          fq_rg_prq_ovf = ($urandom_range(0, 15) == 0);
          fq_rg_prq_err = ($urandom_range(0, 15) == 0);
          cq_rg_cmd_irq = ($urandom_range(0, 15) == 0);
          cq_rg_err = ($urandom_range(0, 15) == 0);
          cq_rg_err_code = 4'($urandom_range(1, 3));
          fq_rg_ovf = ($urandom_range(0, 15) == 0);
          fq_rg_err = ($urandom_range(0, 15) == 0);
        end
        cq_rg_cmd_irq = 1'b0;
        cq_rg_err = 1'b0;
        fq_rg_ovf = 1'b0;
        fq_rg_err = 1'b0;
        fq_rg_prq_ovf = 1'b0;
        fq_rg_prq_err = 1'b0;
        fq_rg_prq_busy = 1'b0;
      end
    join
  endtask

  // Page-request ring registers: the write rule, the stall limit, flags and the interrupt
  task automatic test_prq();
    logic [31:0] v;
    int limits[] = '{0, 1, 31, 32, 63, 64, 65, 100, 127, 128, 200};
    int sizes[] = '{0, 1, 2, 9, 16, 17, 31, 32, 255};
    $display("test: page-request ring registers");

    // Base and size written while idle and off
    wr(ALB_REG_PRQ_CTRL, 32'h0);
    wr(ALB_REG_PRQ_BASE_LO, 32'h1234_5678);
    wr(ALB_REG_PRQ_BASE_HI, 32'hAB_CDEF);
    rd(ALB_REG_PRQ_BASE_LO, v);
    check(v == 32'h1234_5640, $sformatf("PRQ_BASE_LO %h", v));
    rd(ALB_REG_PRQ_BASE_HI, v);
    check(v == 32'hAB_CDEF, $sformatf("PRQ_BASE_HI %h", v));
    foreach (sizes[k]) begin
      wr(ALB_REG_PRQ_HEAD, 32'hFFFF);
      wr(ALB_REG_PRQ_LOG2, sizes[k]);
      rd(ALB_REG_PRQ_LOG2, v);
      check(v == 32'(clamp(5'(sizes[k]), 1, 16)), $sformatf("PRQ_LOG2 %0d after writing %0d", v, sizes[k]));
      rd(ALB_REG_PRQ_HEAD, v);
      check(v == 0, "PRQ_LOG2 write empties the ring");
    end

    // Base and size ignored while the ring is on
    wr(ALB_REG_PRQ_LOG2, 32'd4);
    wr(ALB_REG_PRQ_CTRL, 32'h1);
    wr(ALB_REG_PRQ_HEAD, 32'd5);
    wr(ALB_REG_PRQ_BASE_LO, 32'hFFFF_FFC0);
    wr(ALB_REG_PRQ_BASE_HI, 32'h0);
    wr(ALB_REG_PRQ_LOG2, 32'd9);
    rd(ALB_REG_PRQ_BASE_LO, v);
    check(v == 32'h1234_5640, "PRQ_BASE_LO write ignored while PRQ_CTRL.EN is set");
    rd(ALB_REG_PRQ_BASE_HI, v);
    check(v == 32'hAB_CDEF, "PRQ_BASE_HI write ignored while PRQ_CTRL.EN is set");
    rd(ALB_REG_PRQ_LOG2, v);
    check(v == 32'd4, "PRQ_LOG2 write ignored while PRQ_CTRL.EN is set");
    rd(ALB_REG_PRQ_HEAD, v);
    check(v == 32'd5, "head kept by an ignored PRQ_LOG2 write");

    // Base and size ignored while the ring is off but busy
    wr(ALB_REG_PRQ_CTRL, 32'h0);
    fq_rg_prq_busy = 1'b1;
    wr(ALB_REG_PRQ_BASE_LO, 32'hFFFF_FFC0);
    wr(ALB_REG_PRQ_LOG2, 32'd9);
    rd(ALB_REG_PRQ_STATUS, v);
    check(v[ALB_PRQ_STATUS_BUSY], "PRQ_STATUS.BUSY");
    rd(ALB_REG_PRQ_BASE_LO, v);
    check(v == 32'h1234_5640, "PRQ_BASE_LO write ignored while PRQ_STATUS.BUSY is set");
    rd(ALB_REG_PRQ_LOG2, v);
    check(v == 32'd4, "PRQ_LOG2 write ignored while PRQ_STATUS.BUSY is set");
    fq_rg_prq_busy = 1'b0;
    wr(ALB_REG_PRQ_LOG2, 32'd9);
    rd(ALB_REG_PRQ_LOG2, v);
    check(v == 32'd9, "PRQ_LOG2 taken once idle");
    rd(ALB_REG_PRQ_HEAD, v);
    check(v == 32'd0, "head cleared by the PRQ_LOG2 write");

    // Stall limit saturates at 64
    foreach (limits[k]) begin
      wr(ALB_REG_PRQ_LIMIT, limits[k]);
      rd(ALB_REG_PRQ_LIMIT, v);
    end

    // Overflow and error flags, their STATUS copies and the error interrupt
    wr(ALB_REG_IRQ_ENABLE, 32'hF);
    wr(ALB_REG_IRQ_STATUS, 32'h4);
    @(negedge clk);
    fq_rg_prq_ovf = 1'b1;
    @(negedge clk);
    fq_rg_prq_ovf = 1'b0;
    rd(ALB_REG_IRQ_STATUS, v);
    check(!v[ALB_IRQ_ERROR], "page-request overflow raises no error interrupt");
    @(negedge clk);
    fq_rg_prq_err = 1'b1;
    @(negedge clk);
    fq_rg_prq_err = 1'b0;
    rd(ALB_REG_PRQ_STATUS, v);
    check(v[1:0] == 2'b11, "page-request overflow and error set");
    rd(ALB_REG_STATUS, v);
    check(v[5:4] == 2'b11, "STATUS copies of the page-request overflow and error");
    @(negedge clk);
    check(irq_error, "error interrupt from a page-request write error");
    wr(ALB_REG_PRQ_STATUS, 32'h3);
    rd(ALB_REG_PRQ_STATUS, v);
    check(v[1:0] == 2'b00, "page-request flags cleared");
    wr(ALB_REG_IRQ_STATUS, 32'h4);

    // Page-request interrupt while head differs from tail
    fq_rg_prq_tail = 16'd2;
    repeat (2) @(negedge clk);
    check(irq_prq, "irq_prq while PRQ_HEAD differs from PRQ_TAIL");
    rd(ALB_REG_IRQ_STATUS, v);
    check(v[ALB_IRQ_PRQ], "IRQ_STATUS.PRQ");
    wr(ALB_REG_IRQ_STATUS, 32'h8);
    rd(ALB_REG_IRQ_STATUS, v);
    check(v[ALB_IRQ_PRQ], "IRQ_STATUS.PRQ is not cleared by a write");
    wr(ALB_REG_IRQ_ENABLE, 32'h7);
    @(negedge clk);
    check(!irq_prq, "irq_prq masked by IRQ_ENABLE.PRQ");
    wr(ALB_REG_IRQ_ENABLE, 32'hF);
    wr(ALB_REG_PRQ_HEAD, 32'd2);
    @(negedge clk);
    check(!irq_prq, "irq_prq drops when the head reaches the tail");

    // A PRQ_LOG2 write moves head and tail together, so irq_prq stays low
    fq_rg_prq_tail = 16'd6;
    wr(ALB_REG_PRQ_HEAD, 32'd6);
    @(negedge clk);
    fork
      wr(ALB_REG_PRQ_LOG2, 32'd3);
      begin
        bit clr_seen = 1'b0;
        repeat (8) begin
          @(negedge clk);
          if (clr_seen) fq_rg_prq_tail = 16'd0;
          clr_seen = rg_prq_ring_clr;
          check(!irq_prq, "no irq_prq pulse around a PRQ_LOG2 write");
        end
      end
    join
    fq_rg_prq_tail = '0;
    wr(ALB_REG_IRQ_ENABLE, 32'h0);
    $display("regs: page-request ring writes taken %0d, ignored %0d", prq_cfg_taken, prq_cfg_ignored);
  endtask

  initial begin
    automatic int seed = 1;
    logic [31:0] v;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("regs: seed %0d", seed);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    pb_rg_busy = 1'b0;
    cq_rg_head = '0;
    cq_rg_busy = 1'b0;
    cq_rg_err = 1'b0;
    cq_rg_err_code = '0;
    cq_rg_cmd_irq = 1'b0;
    fq_rg_tail = '0;
    fq_rg_ovf = 1'b0;
    fq_rg_err = 1'b0;
    fq_rg_prq_tail = '0;
    fq_rg_prq_ovf = 1'b0;
    fq_rg_prq_err = 1'b0;
    fq_rg_prq_busy = 1'b0;

    // Reset, with the setup phase of a write in the first cycle after it
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wr(ALB_REG_CTRL, 32'h1);
    rd(ALB_REG_CTRL, v);
    check(v == 32'h1, "write right after reset");

    // A page-request size write right after reset is taken and empties the ring
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wr(ALB_REG_PRQ_LOG2, 32'd5);
    rd(ALB_REG_PRQ_LOG2, v);
    check(v == 32'd5, "PRQ_LOG2 write right after reset");

    // Reset again so that the reset values are seen
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    test_reset_values();
    test_decode();
    test_access();
    test_unaligned();
    test_ctx_num();
    test_interrupts();
    test_prq();
    test_random(4000);

    // Reset in the middle of traffic
    $display("test: reset in mid-traffic");
    fork
      test_random(200);
      begin
        repeat (150) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join

    // Reset in the access phase of a write, then read the reset values
    $display("test: reset during a write");
    pb_rg_busy = 1'b0;
    cq_rg_busy = 1'b0;
    cq_rg_head = '0;
    fq_rg_tail = '0;
    fq_rg_prq_tail = '0;
    fork
      wr(ALB_REG_CLIENT_EN, 32'h0);
      begin
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    test_reset_values();

    // Count the failed assertions of the bound checkers
    n_fail += alb_chk_pkg::failures();
    $display("regs: %0d checks passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "regs: %0d checks passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
