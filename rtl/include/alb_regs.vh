// Alberta-PTW register map (APB byte offsets)

localparam ALB_REG_ID = 12'h000;
localparam ALB_REG_CTRL = 12'h004;
localparam ALB_REG_STATUS = 12'h008;
localparam ALB_REG_CTX_BASE_LO = 12'h010;
localparam ALB_REG_CTX_BASE_HI = 12'h014;
localparam ALB_REG_CTX_NUM = 12'h018;
localparam ALB_REG_CMDQ_BASE_LO = 12'h020;
localparam ALB_REG_CMDQ_BASE_HI = 12'h024;
localparam ALB_REG_CMDQ_LOG2 = 12'h028;
localparam ALB_REG_CMDQ_HEAD = 12'h02C;
localparam ALB_REG_CMDQ_TAIL = 12'h030;
localparam ALB_REG_CMDQ_CTRL = 12'h034;
localparam ALB_REG_CMDQ_STATUS = 12'h038;
localparam ALB_REG_FQ_BASE_LO = 12'h040;
localparam ALB_REG_FQ_BASE_HI = 12'h044;
localparam ALB_REG_FQ_LOG2 = 12'h048;
localparam ALB_REG_FQ_HEAD = 12'h04C;
localparam ALB_REG_FQ_TAIL = 12'h050;
localparam ALB_REG_FQ_CTRL = 12'h054;
localparam ALB_REG_FQ_STATUS = 12'h058;
localparam ALB_REG_IRQ_STATUS = 12'h060;
localparam ALB_REG_IRQ_ENABLE = 12'h064;
localparam ALB_REG_CLIENT_EN = 12'h070;
localparam ALB_REG_CLIENT_CFG0 = 12'h080;
localparam ALB_REG_CLIENT_CFG_STRIDE = 12'h004;
localparam ALB_REG_PRQ_BASE_LO = 12'h0C0;
localparam ALB_REG_PRQ_BASE_HI = 12'h0C4;
localparam ALB_REG_PRQ_LOG2 = 12'h0C8;
localparam ALB_REG_PRQ_HEAD = 12'h0CC;
localparam ALB_REG_PRQ_TAIL = 12'h0D0;
localparam ALB_REG_PRQ_CTRL = 12'h0D4;
localparam ALB_REG_PRQ_STATUS = 12'h0D8;
localparam ALB_REG_PRQ_LIMIT = 12'h0DC;

// Identification value
localparam ALB_ID_VALUE = 32'h414C_4201;

// CTRL
localparam ALB_CTRL_EN = 0;

// STATUS
localparam ALB_STATUS_BUSY = 0;
localparam ALB_STATUS_CMDQ_ERR = 1;
localparam ALB_STATUS_FQ_OVF = 2;
localparam ALB_STATUS_FQ_ERR = 3;
localparam ALB_STATUS_PRQ_OVF = 4;
localparam ALB_STATUS_PRQ_ERR = 5;

// Base registers hold PA bits 31:6 in LO and 55:32 in HI
localparam ALB_BASE_LO_MASK = 32'hFFFF_FFC0;
localparam ALB_BASE_HI_MASK = 32'h00FF_FFFF;

// CTX_NUM holds the number of entries, 0 to 65536
localparam ALB_CTX_NUM_W = 17;

// Ring sizes are log2 of the slot count
localparam ALB_RING_LOG2_W = 5;
localparam ALB_CMDQ_LOG2_MIN = 2;
localparam ALB_CMDQ_LOG2_MAX = 16;
localparam ALB_FQ_LOG2_MIN = 1;
localparam ALB_FQ_LOG2_MAX = 16;
localparam ALB_PRQ_LOG2_MIN = 1;
localparam ALB_PRQ_LOG2_MAX = 16;
localparam ALB_RING_IDX_W = 16;

// CMDQ_CTRL and FQ_CTRL
localparam ALB_QCTRL_EN = 0;

// CMDQ_STATUS
localparam ALB_CMDQ_STATUS_ERR = 0;
localparam ALB_CMDQ_STATUS_BUSY = 1;
localparam ALB_CMDQ_STATUS_CODE_LO = 8;
localparam ALB_CMDQ_STATUS_CODE_HI = 11;
localparam ALB_CMDQ_ERR_NONE = 4'd0;
localparam ALB_CMDQ_ERR_FETCH = 4'd1;
localparam ALB_CMDQ_ERR_OPCODE = 4'd2;
localparam ALB_CMDQ_ERR_WRITE = 4'd3;

// FQ_STATUS and PRQ_STATUS
localparam ALB_FQ_STATUS_OVF = 0;
localparam ALB_FQ_STATUS_ERR = 1;
localparam ALB_PRQ_STATUS_BUSY = 2;

// IRQ_STATUS and IRQ_ENABLE
localparam ALB_IRQ_CMD = 0;
localparam ALB_IRQ_FAULT = 1;
localparam ALB_IRQ_ERROR = 2;
localparam ALB_IRQ_PRQ = 3;

// CLIENT_CFG
localparam ALB_CCFG_LIMIT_LO = 0;
localparam ALB_CCFG_LIMIT_HI = 3;
localparam ALB_CCFG_WEIGHT_LO = 8;
localparam ALB_CCFG_WEIGHT_HI = 11;
localparam ALB_CCFG_LIMIT_RESET = 4'd4;
localparam ALB_CCFG_WEIGHT_RESET = 4'd1;

// Specification: reset values and limits not listed above
localparam ALB_CLIENT_EN_RESET = 16'hFFFF;
localparam ALB_CMDQ_LOG2_RESET = 5'd2;
localparam ALB_FQ_LOG2_RESET = 5'd1;
localparam ALB_PRQ_LOG2_RESET = 5'd1;
localparam ALB_PRQ_LIMIT_RESET = 7'd32;
localparam ALB_PRQ_LIMIT_MAX = 64;
localparam ALB_CTX_NUM_MAX = 65536;
