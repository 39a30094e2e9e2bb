// Alberta-PTW sizes and widths

// Walks, walk-cache ways and record slots. The layout of the walk cache and
// the walk engine defines ALB_LAYOUT_REDUCED to halve them, because neither
// unit can be laid out at the full size.
`ifdef ALB_LAYOUT_REDUCED
localparam ALB_WALK_N = 8;
localparam ALB_WALK_W = 3;
localparam ALB_WC_WAYS = 4;
localparam ALB_WC_WAY_W = 2;
localparam ALB_REC_POOL_N = 128;
localparam ALB_REC_W = 8;
`else
localparam ALB_WALK_N = 16;
localparam ALB_WALK_W = 4;
localparam ALB_WC_WAYS = 8;
localparam ALB_WC_WAY_W = 3;
localparam ALB_REC_POOL_N = 256;
localparam ALB_REC_W = 9;
`endif

// Client ports
localparam ALB_NCLI = 16;
localparam ALB_CLI_W = 4;
localparam ALB_TAG_W = 8;
localparam ALB_ACC_W = 2;
localparam ALB_CRED_W = 4;
localparam ALB_WEIGHT_W = 4;
localparam ALB_RSP_CRED_MAX = 15;

// Pending buffer and walk contexts
localparam ALB_PEND_N = 64;
localparam ALB_PEND_W = 6;

// Pending entries kept for the first request of each client, and the rest
// shared by the requests beyond each client's first
localparam ALB_PEND_RESERVE = ALB_NCLI;
localparam ALB_PEND_SHARED = ALB_PEND_N - ALB_PEND_RESERVE;

// Address widths
localparam ALB_VA_W = 64;
localparam ALB_VPN_W = 52;
localparam ALB_PA_W = 56;
localparam ALB_PPN_W = 44;
localparam ALB_GPA_W = 59;
localparam ALB_GPPN_W = 47;
localparam ALB_LINE_W = 50;
localparam ALB_PAGE_SHIFT = 12;
localparam ALB_LINE_SHIFT = 6;

// Context identifiers
localparam ALB_CTXID_W = 16;
localparam ALB_ASID_W = 16;
localparam ALB_VMID_W = 14;

// Result fields
localparam ALB_SIZE_W = 3;
localparam ALB_FAULT_W = 4;
localparam ALB_PERM_W = 8;
localparam ALB_LEVEL_W = 3;
localparam ALB_PTE_W = 64;

// Table-line buffer
localparam ALB_LB_N = 32;
localparam ALB_LB_W = 5;
localparam ALB_LINE_BYTES = 64;
localparam ALB_LINE_BITS = 512;
localparam ALB_BEATS = 4;
localparam ALB_BEAT_IDX_W = 2;

// Walk cache
localparam ALB_WC_PARTS = 8;
localparam ALB_WC_PART_W = 3;
localparam ALB_WC_SETS = 4;
localparam ALB_WC_SET_W = 2;
localparam ALB_WC_N = ALB_WC_PARTS * ALB_WC_SETS * ALB_WC_WAYS;
localparam ALB_WC_W = ALB_WC_PART_W + ALB_WC_SET_W + ALB_WC_WAY_W;

// Context cache
localparam ALB_CC_N = 64;
localparam ALB_CC_W = 6;
localparam ALB_CC_FETCH_N = 4;

// Record of consumed lines: one context slot per walk beside a shared pool
localparam ALB_REC_N = ALB_REC_POOL_N + ALB_WALK_N;

// AXI master
localparam ALB_AXI_ID_W = 6;
localparam ALB_AXI_ADDR_W = 56;
localparam ALB_AXI_DATA_W = 128;
localparam ALB_AXI_STRB_W = 16;
localparam ALB_RD_IDS = 32;
localparam ALB_RD_IDS_KEPT = 4;
localparam ALB_WR_ID = 32;
localparam ALB_RD_TAG_W = 5;
localparam ALB_WR_BEATS_MAX = 2;

// Snoop unit
localparam ALB_SNP_WIN_N = 4;

// Command queue and shootdowns
localparam ALB_CMD_BYTES = 16;
localparam ALB_CMD_BITS = 128;
localparam ALB_CMDQ_AHEAD = 2;
localparam ALB_SD_Q_N = 4;

// Fault queue
localparam ALB_FREC_BYTES = 32;
localparam ALB_FREC_BITS = 256;

// Page-request queue: a stall tag is {generation, pending entry}
localparam ALB_GEN_W = 8;
localparam ALB_STAG_W = ALB_GEN_W + ALB_PEND_W;
localparam ALB_PRQ_LIMIT_W = 7;
localparam ALB_REL_W = 2;

// Hashed tables
localparam ALB_HASH_BOUND_MAX = 8;
localparam ALB_HASH_PROBE_MAX = 5;
localparam ALB_HASH_IDX_W = 24;
localparam ALB_HASH_TAG_W = 45;
localparam ALB_HASH_LOG2_MAX = 24;

// APB register file
localparam ALB_APB_ADDR_W = 12;
localparam ALB_APB_DATA_W = 32;

// Widths of unit ports seen at the top level
localparam ALB_CC_ST_W = 2;
localparam ALB_AMO_CNT_W = ALB_WALK_W + 1;
localparam ALB_CMDQ_CODE_W = 4;
