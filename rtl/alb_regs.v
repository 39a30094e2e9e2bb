// APB4 register file

module alb_regs (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq_cmd,
    irq_fault,
    irq_error,
    irq_prq,
    rg_pb_en,
    rg_cc_base,
    rg_cc_num,
    rg_cq_base,
    rg_cq_log2,
    rg_cq_tail,
    rg_cq_en,
    rg_cq_err,
    rg_cq_client_en,
    rg_cq_ring_clr,
    rg_fq_base,
    rg_fq_log2,
    rg_fq_head,
    rg_fq_en,
    rg_fq_ring_clr,
    rg_prq_base,
    rg_prq_log2,
    rg_prq_head,
    rg_prq_en,
    rg_prq_ring_clr,
    rg_pb_prq_limit,
    rg_in_limit,
    rg_in_weight,
    pb_rg_busy,
    cq_rg_head,
    cq_rg_busy,
    cq_rg_err,
    cq_rg_err_code,
    cq_rg_cmd_irq,
    fq_rg_tail,
    fq_rg_ovf,
    fq_rg_err,
    fq_rg_prq_tail,
    fq_rg_prq_ovf,
    fq_rg_prq_err,
    fq_rg_prq_busy
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RG_DATA_W = ALB_APB_DATA_W;
  localparam RG_STRB_W = ALB_APB_DATA_W / 8;
  localparam RG_CODE_W = ALB_CMDQ_STATUS_CODE_HI - ALB_CMDQ_STATUS_CODE_LO + 1;
  localparam RG_IRQ_W = 4;
  localparam RG_BASE_LO_W = 32 - ALB_LINE_SHIFT;
  localparam RG_BASE_HI_W = ALB_PA_W - 32;
  localparam RG_CFG_IDX_LO = 2;
  localparam RG_CFG_IDX_HI = RG_CFG_IDX_LO + ALB_CLI_W - 1;
  localparam [ALB_RING_LOG2_W-1:0] RG_CMDQ_LOG2_MIN = ALB_CMDQ_LOG2_MIN;
  localparam [ALB_RING_LOG2_W-1:0] RG_CMDQ_LOG2_MAX = ALB_CMDQ_LOG2_MAX;
  localparam [ALB_RING_LOG2_W-1:0] RG_FQ_LOG2_MIN = ALB_FQ_LOG2_MIN;
  localparam [ALB_RING_LOG2_W-1:0] RG_FQ_LOG2_MAX = ALB_FQ_LOG2_MAX;
  localparam [ALB_RING_LOG2_W-1:0] RG_PRQ_LOG2_MIN = ALB_PRQ_LOG2_MIN;
  localparam [ALB_RING_LOG2_W-1:0] RG_PRQ_LOG2_MAX = ALB_PRQ_LOG2_MAX;
  localparam [ALB_PRQ_LIMIT_W-1:0] RG_PRQ_LIMIT_MAX = ALB_PRQ_LIMIT_MAX;
  localparam [ALB_CTX_NUM_W-1:0] RG_CTX_NUM_MAX = ALB_CTX_NUM_MAX;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [ALB_APB_ADDR_W-1:0] apb_paddr;
  input wire [RG_DATA_W-1:0] apb_pwdata;
  input wire [RG_STRB_W-1:0] apb_pstrb;
  // Protection attributes do not restrict access.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire apb_pready;
  output reg [RG_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // Interrupts
  output reg irq_cmd;
  output reg irq_fault;
  output reg irq_error;
  output reg irq_prq;

  // Configuration outputs
  output wire rg_pb_en;
  output wire [ALB_PA_W-1:0] rg_cc_base;
  output wire [ALB_CTX_NUM_W-1:0] rg_cc_num;
  output wire [ALB_PA_W-1:0] rg_cq_base;
  output wire [ALB_RING_LOG2_W-1:0] rg_cq_log2;
  output wire [ALB_RING_IDX_W-1:0] rg_cq_tail;
  output wire rg_cq_en;
  output wire rg_cq_err;
  output wire [ALB_NCLI-1:0] rg_cq_client_en;
  output wire rg_cq_ring_clr;
  output wire [ALB_PA_W-1:0] rg_fq_base;
  output wire [ALB_RING_LOG2_W-1:0] rg_fq_log2;
  output wire [ALB_RING_IDX_W-1:0] rg_fq_head;
  output wire rg_fq_en;
  output wire rg_fq_ring_clr;
  output wire [ALB_PA_W-1:0] rg_prq_base;
  output wire [ALB_RING_LOG2_W-1:0] rg_prq_log2;
  output wire [ALB_RING_IDX_W-1:0] rg_prq_head;
  output wire rg_prq_en;
  output wire rg_prq_ring_clr;
  output wire [ALB_PRQ_LIMIT_W-1:0] rg_pb_prq_limit;
  output wire [ALB_NCLI*ALB_CRED_W-1:0] rg_in_limit;
  output wire [ALB_NCLI*ALB_WEIGHT_W-1:0] rg_in_weight;

  // Status and events from the units
  input wire pb_rg_busy;
  input wire [ALB_RING_IDX_W-1:0] cq_rg_head;
  input wire cq_rg_busy;
  input wire cq_rg_err;
  input wire [RG_CODE_W-1:0] cq_rg_err_code;
  input wire cq_rg_cmd_irq;
  input wire [ALB_RING_IDX_W-1:0] fq_rg_tail;
  input wire fq_rg_ovf;
  input wire fq_rg_err;
  input wire [ALB_RING_IDX_W-1:0] fq_rg_prq_tail;
  input wire fq_rg_prq_ovf;
  input wire fq_rg_prq_err;
  input wire fq_rg_prq_busy;

  integer i;

  // Register storage
  reg rg_ready_q;
  reg rg_ctrl_en;
  reg [RG_BASE_LO_W-1:0] rg_ctx_base_lo;
  reg [RG_BASE_HI_W-1:0] rg_ctx_base_hi;
  reg [ALB_CTX_NUM_W-1:0] rg_ctx_num;
  reg [RG_BASE_LO_W-1:0] rg_cmdq_base_lo;
  reg [RG_BASE_HI_W-1:0] rg_cmdq_base_hi;
  reg [ALB_RING_LOG2_W-1:0] rg_cmdq_log2;
  reg [ALB_RING_IDX_W-1:0] rg_cmdq_tail;
  reg rg_cmdq_en;
  reg rg_cmdq_err;
  reg [RG_CODE_W-1:0] rg_cmdq_code;
  reg [RG_BASE_LO_W-1:0] rg_fq_base_lo;
  reg [RG_BASE_HI_W-1:0] rg_fq_base_hi;
  reg [ALB_RING_LOG2_W-1:0] rg_fq_log2_q;
  reg [ALB_RING_IDX_W-1:0] rg_fq_head_q;
  reg rg_fq_en_q;
  reg rg_fq_ovf;
  reg rg_fq_err;
  reg [RG_BASE_LO_W-1:0] rg_prq_base_lo;
  reg [RG_BASE_HI_W-1:0] rg_prq_base_hi;
  reg [ALB_RING_LOG2_W-1:0] rg_prq_log2_q;
  reg [ALB_RING_LOG2_W-1:0] rg_prq_log2_wr;
  reg [ALB_RING_IDX_W-1:0] rg_prq_head_q;
  reg rg_prq_en_q;
  reg rg_prq_ovf;
  reg rg_prq_err;
  reg [ALB_PRQ_LIMIT_W-1:0] rg_prq_limit;
  reg rg_irq_cmd_q;
  reg rg_irq_error_q;
  reg [RG_IRQ_W-1:0] rg_irq_enable;
  reg [ALB_NCLI-1:0] rg_client_en;
  reg [ALB_CRED_W-1:0] rg_cfg_limit[0:ALB_NCLI-1];
  reg [ALB_WEIGHT_W-1:0] rg_cfg_weight[0:ALB_NCLI-1];

  // Access decode
  wire rg_setup;
  wire [ALB_APB_ADDR_W-1:0] rg_setup_addr;
  reg [ALB_APB_ADDR_W-1:0] rg_addr_q;
  reg rg_cq_clr_q;
  reg rg_fq_clr_q;
  reg rg_prq_clr_q;
  wire rg_prq_open;
  wire rg_access;
  wire [ALB_APB_ADDR_W-1:0] rg_addr;
  wire [ALB_APB_ADDR_W-1:0] rg_cfg_off;
  wire rg_sel_cfg;
  wire [ALB_CLI_W-1:0] rg_cfg_idx;
  reg rg_mapped;
  wire rg_wr;
  wire [RG_DATA_W-1:0] rg_byte_mask;
  wire [RG_DATA_W-1:0] rg_clear;
  wire [RG_IRQ_W-1:0] rg_irq_status;

  // Merged write values
  reg [RG_DATA_W-1:0] rg_old;
  wire [RG_DATA_W-1:0] rg_new;

  // Clamp helpers
  wire [ALB_RING_LOG2_W-1:0] rg_new_log2;
  wire [ALB_RING_IDX_W-1:0] rg_cmdq_idx_mask;
  wire [ALB_RING_IDX_W-1:0] rg_fq_idx_mask;
  wire [ALB_RING_LOG2_W-1:0] rg_new_cmdq_log2;
  wire [ALB_RING_LOG2_W-1:0] rg_new_fq_log2;
  wire [ALB_RING_IDX_W-1:0] rg_prq_idx_mask;
  wire [ALB_RING_LOG2_W-1:0] rg_new_prq_log2;
  wire [ALB_PRQ_LIMIT_W-1:0] rg_new_limit;
  wire [ALB_PRQ_LIMIT_W-1:0] rg_new_prq_limit;
  wire [ALB_CTX_NUM_W-1:0] rg_new_num;
  wire [ALB_CTX_NUM_W-1:0] rg_new_ctx_num;

  // Register the offset in the setup phase
  // APB4 holds the address and direction from the setup phase through the access phase, so the
  // access decodes from a flop and the ring clears are flops set by the setup phase of a write.
  // This keeps the APB inputs off the fault queue's and command queue's pointer paths.
  assign rg_setup = apb_psel && !apb_penable;
  assign rg_setup_addr = apb_paddr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_addr_q   <= {ALB_APB_ADDR_W{1'b0}};
      rg_cq_clr_q <= 1'b0;
      rg_fq_clr_q <= 1'b0;
    end else begin
      if (rg_setup) begin
        rg_addr_q <= rg_setup_addr;
      end
      rg_cq_clr_q <= rg_setup && apb_pwrite && (rg_setup_addr == ALB_REG_CMDQ_LOG2);
      rg_fq_clr_q <= rg_setup && apb_pwrite && (rg_setup_addr == ALB_REG_FQ_LOG2);
    end
  end

  // Decode the access
  assign rg_access = apb_psel && apb_penable && rg_ready_q;
  assign rg_addr = rg_addr_q;
  assign rg_cfg_off = rg_addr - ALB_REG_CLIENT_CFG0;
  assign rg_sel_cfg = (rg_addr >= ALB_REG_CLIENT_CFG0) &&
      (rg_cfg_off[ALB_APB_ADDR_W-1:RG_CFG_IDX_HI+1] == {(ALB_APB_ADDR_W - RG_CFG_IDX_HI - 1) {1'b0}}) &&
      (rg_cfg_off[RG_CFG_IDX_LO-1:0] == {RG_CFG_IDX_LO{1'b0}});
  assign rg_cfg_idx = rg_cfg_off[RG_CFG_IDX_HI:RG_CFG_IDX_LO];

  always @(*) begin
    case (rg_addr)
      ALB_REG_ID, ALB_REG_CTRL, ALB_REG_STATUS, ALB_REG_CTX_BASE_LO, ALB_REG_CTX_BASE_HI,
      ALB_REG_CTX_NUM, ALB_REG_CMDQ_BASE_LO, ALB_REG_CMDQ_BASE_HI, ALB_REG_CMDQ_LOG2,
      ALB_REG_CMDQ_HEAD, ALB_REG_CMDQ_TAIL, ALB_REG_CMDQ_CTRL, ALB_REG_CMDQ_STATUS,
      ALB_REG_FQ_BASE_LO, ALB_REG_FQ_BASE_HI, ALB_REG_FQ_LOG2, ALB_REG_FQ_HEAD, ALB_REG_FQ_TAIL,
      ALB_REG_FQ_CTRL, ALB_REG_FQ_STATUS, ALB_REG_IRQ_STATUS, ALB_REG_IRQ_ENABLE,
      ALB_REG_CLIENT_EN, ALB_REG_PRQ_BASE_LO, ALB_REG_PRQ_BASE_HI, ALB_REG_PRQ_LOG2,
      ALB_REG_PRQ_HEAD, ALB_REG_PRQ_TAIL, ALB_REG_PRQ_CTRL, ALB_REG_PRQ_STATUS,
      ALB_REG_PRQ_LIMIT:
      rg_mapped = 1'b1;
      default: rg_mapped = rg_sel_cfg;
    endcase
  end

  // Complete every access at once, out of reset
  // Ready comes from a flop released by the first clock after reset, so no
  // output depends on the reset net itself.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ready_q <= 1'b0;
    end else begin
      rg_ready_q <= 1'b1;
    end
  end

  assign apb_pready = rg_ready_q;
  assign apb_pslverr = rg_access && !rg_mapped;
  assign rg_wr = rg_access && apb_pwrite && rg_mapped;

  // Expand byte strobes
  assign rg_byte_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  assign rg_new = (rg_old & ~rg_byte_mask) | (apb_pwdata & rg_byte_mask);
  assign rg_clear = apb_pwdata & rg_byte_mask;

  // Read the selected register
  assign rg_irq_status = {
    (rg_prq_head_q != fq_rg_prq_tail), rg_irq_error_q, (rg_fq_head_q != fq_rg_tail), rg_irq_cmd_q
  };

  always @(*) begin
    rg_old = {RG_DATA_W{1'b0}};
    case (rg_addr)
      ALB_REG_ID: rg_old = ALB_ID_VALUE;
      ALB_REG_CTRL: rg_old[ALB_CTRL_EN] = rg_ctrl_en;
      ALB_REG_STATUS: begin
        rg_old[ALB_STATUS_BUSY] = pb_rg_busy || cq_rg_busy;
        rg_old[ALB_STATUS_CMDQ_ERR] = rg_cmdq_err;
        rg_old[ALB_STATUS_FQ_OVF] = rg_fq_ovf;
        rg_old[ALB_STATUS_FQ_ERR] = rg_fq_err;
        rg_old[ALB_STATUS_PRQ_OVF] = rg_prq_ovf;
        rg_old[ALB_STATUS_PRQ_ERR] = rg_prq_err;
      end
      ALB_REG_CTX_BASE_LO: rg_old[31:ALB_LINE_SHIFT] = rg_ctx_base_lo;
      ALB_REG_CTX_BASE_HI: rg_old[RG_BASE_HI_W-1:0] = rg_ctx_base_hi;
      ALB_REG_CTX_NUM: rg_old[ALB_CTX_NUM_W-1:0] = rg_ctx_num;
      ALB_REG_CMDQ_BASE_LO: rg_old[31:ALB_LINE_SHIFT] = rg_cmdq_base_lo;
      ALB_REG_CMDQ_BASE_HI: rg_old[RG_BASE_HI_W-1:0] = rg_cmdq_base_hi;
      ALB_REG_CMDQ_LOG2: rg_old[ALB_RING_LOG2_W-1:0] = rg_cmdq_log2;
      ALB_REG_CMDQ_HEAD: rg_old[ALB_RING_IDX_W-1:0] = cq_rg_head;
      ALB_REG_CMDQ_TAIL: rg_old[ALB_RING_IDX_W-1:0] = rg_cmdq_tail;
      ALB_REG_CMDQ_CTRL: rg_old[ALB_QCTRL_EN] = rg_cmdq_en;
      ALB_REG_CMDQ_STATUS: begin
        rg_old[ALB_CMDQ_STATUS_ERR] = rg_cmdq_err;
        rg_old[ALB_CMDQ_STATUS_BUSY] = cq_rg_busy;
        rg_old[ALB_CMDQ_STATUS_CODE_HI:ALB_CMDQ_STATUS_CODE_LO] = rg_cmdq_code;
      end
      ALB_REG_FQ_BASE_LO: rg_old[31:ALB_LINE_SHIFT] = rg_fq_base_lo;
      ALB_REG_FQ_BASE_HI: rg_old[RG_BASE_HI_W-1:0] = rg_fq_base_hi;
      ALB_REG_FQ_LOG2: rg_old[ALB_RING_LOG2_W-1:0] = rg_fq_log2_q;
      ALB_REG_FQ_HEAD: rg_old[ALB_RING_IDX_W-1:0] = rg_fq_head_q;
      ALB_REG_FQ_TAIL: rg_old[ALB_RING_IDX_W-1:0] = fq_rg_tail;
      ALB_REG_FQ_CTRL: rg_old[ALB_QCTRL_EN] = rg_fq_en_q;
      ALB_REG_FQ_STATUS: begin
        rg_old[ALB_FQ_STATUS_OVF] = rg_fq_ovf;
        rg_old[ALB_FQ_STATUS_ERR] = rg_fq_err;
      end
      ALB_REG_PRQ_BASE_LO: rg_old[31:ALB_LINE_SHIFT] = rg_prq_base_lo;
      ALB_REG_PRQ_BASE_HI: rg_old[RG_BASE_HI_W-1:0] = rg_prq_base_hi;
      ALB_REG_PRQ_LOG2: rg_old[ALB_RING_LOG2_W-1:0] = rg_prq_log2_q;
      ALB_REG_PRQ_HEAD: rg_old[ALB_RING_IDX_W-1:0] = rg_prq_head_q;
      ALB_REG_PRQ_TAIL: rg_old[ALB_RING_IDX_W-1:0] = fq_rg_prq_tail;
      ALB_REG_PRQ_CTRL: rg_old[ALB_QCTRL_EN] = rg_prq_en_q;
      ALB_REG_PRQ_STATUS: begin
        rg_old[ALB_FQ_STATUS_OVF]   = rg_prq_ovf;
        rg_old[ALB_FQ_STATUS_ERR]   = rg_prq_err;
        rg_old[ALB_PRQ_STATUS_BUSY] = fq_rg_prq_busy;
      end
      ALB_REG_PRQ_LIMIT: rg_old[ALB_PRQ_LIMIT_W-1:0] = rg_prq_limit;
      ALB_REG_IRQ_STATUS: rg_old[RG_IRQ_W-1:0] = rg_irq_status;
      ALB_REG_IRQ_ENABLE: rg_old[RG_IRQ_W-1:0] = rg_irq_enable;
      ALB_REG_CLIENT_EN: rg_old[ALB_NCLI-1:0] = rg_client_en;
      default: begin
        if (rg_sel_cfg) begin
          rg_old[ALB_CCFG_LIMIT_HI:ALB_CCFG_LIMIT_LO]   = rg_cfg_limit[rg_cfg_idx];
          rg_old[ALB_CCFG_WEIGHT_HI:ALB_CCFG_WEIGHT_LO] = rg_cfg_weight[rg_cfg_idx];
        end
      end
    endcase
  end

  always @(*) begin
    apb_prdata = rg_old;
  end

  // Clamp written ring sizes into their legal range
  assign rg_new_log2 = rg_new[ALB_RING_LOG2_W-1:0];
  assign rg_new_cmdq_log2 = (rg_new_log2 < RG_CMDQ_LOG2_MIN) ? RG_CMDQ_LOG2_MIN :
      (rg_new_log2 > RG_CMDQ_LOG2_MAX) ? RG_CMDQ_LOG2_MAX : rg_new_log2;
  assign rg_new_fq_log2 = (rg_new_log2 < RG_FQ_LOG2_MIN) ? RG_FQ_LOG2_MIN :
      (rg_new_log2 > RG_FQ_LOG2_MAX) ? RG_FQ_LOG2_MAX : rg_new_log2;

  assign rg_new_prq_log2 = (rg_new_log2 < RG_PRQ_LOG2_MIN) ? RG_PRQ_LOG2_MIN :
      (rg_new_log2 > RG_PRQ_LOG2_MAX) ? RG_PRQ_LOG2_MAX : rg_new_log2;

  // Saturate the stall limit
  assign rg_new_limit = rg_new[ALB_PRQ_LIMIT_W-1:0];
  assign rg_new_prq_limit = (rg_new_limit > RG_PRQ_LIMIT_MAX) ? RG_PRQ_LIMIT_MAX : rg_new_limit;

  // Saturate the context count
  assign rg_new_num = rg_new[ALB_CTX_NUM_W-1:0];
  assign rg_new_ctx_num = (rg_new_num > RG_CTX_NUM_MAX) ? RG_CTX_NUM_MAX : rg_new_num;

  // Keep ring indexes inside the ring
  assign rg_cmdq_idx_mask = ~({ALB_RING_IDX_W{1'b1}} << rg_cmdq_log2);
  assign rg_fq_idx_mask = ~({ALB_RING_IDX_W{1'b1}} << rg_fq_log2_q);
  assign rg_prq_idx_mask = ~({ALB_RING_IDX_W{1'b1}} << rg_prq_log2_q);

  // A ring size write empties that ring
  assign rg_cq_ring_clr = rg_cq_clr_q;
  assign rg_fq_ring_clr = rg_fq_clr_q;
  assign rg_prq_ring_clr = rg_prq_clr_q;

  // Open the page-request ring's base and size to writes only while it is off and idle
  assign rg_prq_open = !rg_prq_en_q && !fq_rg_prq_busy;

  // Resize and empty the page-request ring in the cycle after an accepted size write
  // The write is decided in the access phase, where the busy flag is known. The size, head and
  // tail then change together, so that IRQ_STATUS.PRQ does not pulse and the tail never
  // meets the new size before it is cleared.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_prq_clr_q   <= 1'b0;
      rg_prq_log2_wr <= ALB_PRQ_LOG2_RESET;
    end else begin
      rg_prq_clr_q <= rg_wr && (rg_addr == ALB_REG_PRQ_LOG2) && rg_prq_open;
      if (rg_wr && (rg_addr == ALB_REG_PRQ_LOG2)) begin
        rg_prq_log2_wr <= rg_new_prq_log2;
      end
    end
  end

  // Write configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ctrl_en <= 1'b0;
      rg_ctx_base_lo <= {RG_BASE_LO_W{1'b0}};
      rg_ctx_base_hi <= {RG_BASE_HI_W{1'b0}};
      rg_ctx_num <= {ALB_CTX_NUM_W{1'b0}};
      rg_cmdq_base_lo <= {RG_BASE_LO_W{1'b0}};
      rg_cmdq_base_hi <= {RG_BASE_HI_W{1'b0}};
      rg_cmdq_log2 <= RG_CMDQ_LOG2_MIN;
      rg_cmdq_tail <= {ALB_RING_IDX_W{1'b0}};
      rg_cmdq_en <= 1'b0;
      rg_fq_base_lo <= {RG_BASE_LO_W{1'b0}};
      rg_fq_base_hi <= {RG_BASE_HI_W{1'b0}};
      rg_fq_log2_q <= RG_FQ_LOG2_MIN;
      rg_fq_head_q <= {ALB_RING_IDX_W{1'b0}};
      rg_fq_en_q <= 1'b0;
      rg_prq_base_lo <= {RG_BASE_LO_W{1'b0}};
      rg_prq_base_hi <= {RG_BASE_HI_W{1'b0}};
      rg_prq_log2_q <= ALB_PRQ_LOG2_RESET;
      rg_prq_head_q <= {ALB_RING_IDX_W{1'b0}};
      rg_prq_en_q <= 1'b0;
      rg_prq_limit <= ALB_PRQ_LIMIT_RESET;
      rg_irq_enable <= {RG_IRQ_W{1'b0}};
      rg_client_en <= {ALB_NCLI{1'b1}};
      for (i = 0; i < ALB_NCLI; i = i + 1) begin
        rg_cfg_limit[i]  <= ALB_CCFG_LIMIT_RESET;
        rg_cfg_weight[i] <= ALB_CCFG_WEIGHT_RESET;
      end
    end else if (rg_prq_clr_q) begin
      // No access completes in the cycle after one, so the clear never meets a write.
      rg_prq_log2_q <= rg_prq_log2_wr;
      rg_prq_head_q <= {ALB_RING_IDX_W{1'b0}};
    end else if (rg_wr) begin
      case (rg_addr)
        ALB_REG_CTRL: rg_ctrl_en <= rg_new[ALB_CTRL_EN];
        ALB_REG_CTX_BASE_LO: rg_ctx_base_lo <= rg_new[31:ALB_LINE_SHIFT];
        ALB_REG_CTX_BASE_HI: rg_ctx_base_hi <= rg_new[RG_BASE_HI_W-1:0];
        ALB_REG_CTX_NUM: rg_ctx_num <= rg_new_ctx_num;
        ALB_REG_CMDQ_BASE_LO: rg_cmdq_base_lo <= rg_new[31:ALB_LINE_SHIFT];
        ALB_REG_CMDQ_BASE_HI: rg_cmdq_base_hi <= rg_new[RG_BASE_HI_W-1:0];
        ALB_REG_CMDQ_LOG2: begin
          rg_cmdq_log2 <= rg_new_cmdq_log2;
          rg_cmdq_tail <= {ALB_RING_IDX_W{1'b0}};
        end
        ALB_REG_CMDQ_TAIL: rg_cmdq_tail <= rg_new[ALB_RING_IDX_W-1:0] & rg_cmdq_idx_mask;
        ALB_REG_CMDQ_CTRL: rg_cmdq_en <= rg_new[ALB_QCTRL_EN];
        ALB_REG_FQ_BASE_LO: rg_fq_base_lo <= rg_new[31:ALB_LINE_SHIFT];
        ALB_REG_FQ_BASE_HI: rg_fq_base_hi <= rg_new[RG_BASE_HI_W-1:0];
        ALB_REG_FQ_LOG2: begin
          rg_fq_log2_q <= rg_new_fq_log2;
          rg_fq_head_q <= {ALB_RING_IDX_W{1'b0}};
        end
        ALB_REG_FQ_HEAD: rg_fq_head_q <= rg_new[ALB_RING_IDX_W-1:0] & rg_fq_idx_mask;
        ALB_REG_FQ_CTRL: rg_fq_en_q <= rg_new[ALB_QCTRL_EN];
        ALB_REG_PRQ_BASE_LO: begin
          if (rg_prq_open) begin
            rg_prq_base_lo <= rg_new[31:ALB_LINE_SHIFT];
          end
        end
        ALB_REG_PRQ_BASE_HI: begin
          if (rg_prq_open) begin
            rg_prq_base_hi <= rg_new[RG_BASE_HI_W-1:0];
          end
        end
        ALB_REG_PRQ_HEAD: rg_prq_head_q <= rg_new[ALB_RING_IDX_W-1:0] & rg_prq_idx_mask;
        ALB_REG_PRQ_CTRL: rg_prq_en_q <= rg_new[ALB_QCTRL_EN];
        ALB_REG_PRQ_LIMIT: rg_prq_limit <= rg_new_prq_limit;
        ALB_REG_IRQ_ENABLE: rg_irq_enable <= rg_new[RG_IRQ_W-1:0];
        ALB_REG_CLIENT_EN: rg_client_en <= rg_new[ALB_NCLI-1:0];
        default: begin
          if (rg_sel_cfg) begin
            rg_cfg_limit[rg_cfg_idx]  <= rg_new[ALB_CCFG_LIMIT_HI:ALB_CCFG_LIMIT_LO];
            rg_cfg_weight[rg_cfg_idx] <= rg_new[ALB_CCFG_WEIGHT_HI:ALB_CCFG_WEIGHT_LO];
          end
        end
      endcase
    end
  end

  // Update sticky status bits
  // A set pulse wins over a clear written in the same cycle, so no event is lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_cmdq_err <= 1'b0;
      rg_cmdq_code <= ALB_CMDQ_ERR_NONE;
      rg_fq_ovf <= 1'b0;
      rg_fq_err <= 1'b0;
      rg_prq_ovf <= 1'b0;
      rg_prq_err <= 1'b0;
      rg_irq_cmd_q <= 1'b0;
      rg_irq_error_q <= 1'b0;
    end else begin
      // Command-queue error and its code
      if (cq_rg_err) begin
        rg_cmdq_err  <= 1'b1;
        rg_cmdq_code <= cq_rg_err_code;
      end else if (rg_wr && (rg_addr == ALB_REG_CMDQ_STATUS) && rg_clear[ALB_CMDQ_STATUS_ERR]) begin
        rg_cmdq_err  <= 1'b0;
        rg_cmdq_code <= ALB_CMDQ_ERR_NONE;
      end

      // Fault-queue overflow
      if (fq_rg_ovf) begin
        rg_fq_ovf <= 1'b1;
      end else if (rg_wr && (rg_addr == ALB_REG_FQ_STATUS) && rg_clear[ALB_FQ_STATUS_OVF]) begin
        rg_fq_ovf <= 1'b0;
      end

      // Fault-queue error
      if (fq_rg_err) begin
        rg_fq_err <= 1'b1;
      end else if (rg_wr && (rg_addr == ALB_REG_FQ_STATUS) && rg_clear[ALB_FQ_STATUS_ERR]) begin
        rg_fq_err <= 1'b0;
      end

      // Page-request ring overflow
      if (fq_rg_prq_ovf) begin
        rg_prq_ovf <= 1'b1;
      end else if (rg_wr && (rg_addr == ALB_REG_PRQ_STATUS) && rg_clear[ALB_FQ_STATUS_OVF]) begin
        rg_prq_ovf <= 1'b0;
      end

      // Page-request ring error
      if (fq_rg_prq_err) begin
        rg_prq_err <= 1'b1;
      end else if (rg_wr && (rg_addr == ALB_REG_PRQ_STATUS) && rg_clear[ALB_FQ_STATUS_ERR]) begin
        rg_prq_err <= 1'b0;
      end

      // Command interrupt
      if (cq_rg_cmd_irq) begin
        rg_irq_cmd_q <= 1'b1;
      end else if (rg_wr && (rg_addr == ALB_REG_IRQ_STATUS) && rg_clear[ALB_IRQ_CMD]) begin
        rg_irq_cmd_q <= 1'b0;
      end

      // Error interrupt, set by every error that sets a ring's ERR flag
      if (cq_rg_err || fq_rg_err || fq_rg_prq_err) begin
        rg_irq_error_q <= 1'b1;
      end else if (rg_wr && (rg_addr == ALB_REG_IRQ_STATUS) && rg_clear[ALB_IRQ_ERROR]) begin
        rg_irq_error_q <= 1'b0;
      end
    end
  end

  // Drive interrupts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_cmd   <= 1'b0;
      irq_fault <= 1'b0;
      irq_error <= 1'b0;
      irq_prq   <= 1'b0;
    end else begin
      irq_cmd   <= rg_irq_status[ALB_IRQ_CMD] && rg_irq_enable[ALB_IRQ_CMD];
      irq_fault <= rg_irq_status[ALB_IRQ_FAULT] && rg_irq_enable[ALB_IRQ_FAULT];
      irq_error <= rg_irq_status[ALB_IRQ_ERROR] && rg_irq_enable[ALB_IRQ_ERROR];
      irq_prq   <= rg_irq_status[ALB_IRQ_PRQ] && rg_irq_enable[ALB_IRQ_PRQ];
    end
  end

  // Drive configuration outputs
  assign rg_pb_en = rg_ctrl_en;
  assign rg_cc_base = {rg_ctx_base_hi, rg_ctx_base_lo, {ALB_LINE_SHIFT{1'b0}}};
  assign rg_cc_num = rg_ctx_num;
  assign rg_cq_base = {rg_cmdq_base_hi, rg_cmdq_base_lo, {ALB_LINE_SHIFT{1'b0}}};
  assign rg_cq_log2 = rg_cmdq_log2;
  assign rg_cq_tail = rg_cmdq_tail;
  assign rg_cq_en = rg_cmdq_en;
  assign rg_cq_err = rg_cmdq_err;
  assign rg_cq_client_en = rg_client_en;
  assign rg_fq_base = {rg_fq_base_hi, rg_fq_base_lo, {ALB_LINE_SHIFT{1'b0}}};
  assign rg_fq_log2 = rg_fq_log2_q;
  assign rg_fq_head = rg_fq_head_q;
  assign rg_fq_en = rg_fq_en_q;
  assign rg_prq_base = {rg_prq_base_hi, rg_prq_base_lo, {ALB_LINE_SHIFT{1'b0}}};
  assign rg_prq_log2 = rg_prq_log2_q;
  assign rg_prq_head = rg_prq_head_q;
  assign rg_prq_en = rg_prq_en_q;
  assign rg_pb_prq_limit = rg_prq_limit;

  genvar g;
  generate
    for (g = 0; g < ALB_NCLI; g = g + 1) begin : g_client
      assign rg_in_limit[g*ALB_CRED_W+:ALB_CRED_W] = rg_cfg_limit[g];
      assign rg_in_weight[g*ALB_WEIGHT_W+:ALB_WEIGHT_W] = rg_cfg_weight[g];
    end
  endgenerate

endmodule
