// ============================================================================
// crw_geometry.vh : TCM geometry, queue sizes and tag widths
// ============================================================================

// ---------------------------------------------------------------- data path
localparam integer        CRW_XLEN         = 32;
localparam integer        CRW_DW_BYTES     = 8;
localparam integer        CRW_WORD_BYTES   = 4;
localparam integer        CRW_DW_WORDS     = 2;

// ---------------------------------------------------------------- TCM window
localparam [CRW_XLEN-1:0] CRW_TCM_BASE     = 32'h0000_0000;
localparam [CRW_XLEN-1:0] CRW_TCM_SIZE     = 32'h0002_0000;
localparam integer        CRW_TCM_AW       = 17;
localparam integer        CRW_WADDR_W      = 15;
localparam integer        CRW_DWADDR_W     = 14;

// ---------------------------------------------------------------- banks
localparam integer        CRW_NUM_BANKS    = 8;
localparam integer        CRW_BANK_W       = 3;
localparam integer        CRW_ROWS         = 4096;
localparam integer        CRW_ROW_W        = 12;

// ---------------------------------------------------------------- agents
localparam integer        CRW_NUM_HARTS    = 2;
localparam integer        CRW_NUM_AGENTS   = 3;
localparam integer        CRW_AGENT_HART0  = 0;
localparam integer        CRW_AGENT_HART1  = 1;
localparam integer        CRW_AGENT_DMA    = 2;

// ---------------------------------------------------------------- tags and queues
localparam integer        CRW_TAG_W        = 6;
localparam integer        CRW_TAG_WINDOW   = 32;
localparam integer        CRW_LDQ_DEPTH    = 8;
localparam integer        CRW_LDQ_IDX_W    = 3;
localparam integer        CRW_STB_DEPTH    = 8;
localparam integer        CRW_STB_IDX_W    = 3;
localparam integer        CRW_STB_PTR_W    = 4;
localparam integer        CRW_PF_DEPTH     = 4;

// ---------------------------------------------------------------- PMP
localparam integer        CRW_PMP_ENTRIES  = 32;
localparam integer        CRW_PMP_IDX_W    = 5;

// ---------------------------------------------------------------- atomics
localparam integer        CRW_GUARD_CYCLES = 64;
localparam integer        CRW_GUARD_CNT_W  = 7;
localparam integer        CRW_CLAIM_CYCLES = 128;
localparam integer        CRW_CLAIM_CNT_W  = 8;
