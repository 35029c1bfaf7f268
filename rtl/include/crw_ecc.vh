// ============================================================================
// crw_ecc.vh : SECDED code, ECC registers and scrubber constants
// ============================================================================

// ---------------------------------------------------------------- codeword
// Codeword bits 31:0 hold the data and bits 38:32 the check bits. Check bit
// j is the parity of the data bits whose column has bit j set.
localparam integer                 CRW_CHECK_W       = 7;
localparam integer                 CRW_CW_W          = 39;
localparam integer                 CRW_CW_BIT_W      = 6;
localparam integer                 CRW_SYND_W        = 7;

// ---------------------------------------------------------------- check-bit rows
localparam [31:0]                  CRW_ECC_ROW0      = 32'h088c_965b;
localparam [31:0]                  CRW_ECC_ROW1      = 32'h1135_2aad;
localparam [31:0]                  CRW_ECC_ROW2      = 32'h225a_4d36;
localparam [31:0]                  CRW_ECC_ROW3      = 32'h4460_71c7;
localparam [31:0]                  CRW_ECC_ROW4      = 32'h8783_81f8;
localparam [31:0]                  CRW_ECC_ROW5      = 32'hf803_fe00;
localparam [31:0]                  CRW_ECC_ROW6      = 32'hfffc_0000;

// ---------------------------------------------------------------- data-bit columns
// Seven bits per data bit, data bit 0 in the lowest bits: every weight-3
// column except 0x07, 0x38 and 0x49, in increasing order.
localparam [32*CRW_SYND_W-1:0]     CRW_ECC_COLUMNS   = 224'he1a3262c362a52a3325468b0da3262b15294c9519c3464b15263868b;

// ---------------------------------------------------------------- bank operations
localparam integer                 CRW_BOP_W         = 3;
localparam [CRW_BOP_W-1:0]         CRW_BOP_READ      = 3'd0;
localparam [CRW_BOP_W-1:0]         CRW_BOP_FILL      = 3'd1;
localparam [CRW_BOP_W-1:0]         CRW_BOP_WRITE     = 3'd2;
localparam [CRW_BOP_W-1:0]         CRW_BOP_MERGE     = 3'd3;
localparam [CRW_BOP_W-1:0]         CRW_BOP_AMO       = 3'd4;

// ---------------------------------------------------------------- fill registers and write sources
// Each bank has two fill registers per hart lane and one for the DMA lane.
// Hart h register r is index 2h + r, the DMA register is index 4. A write
// source is the head or the second entry of a hart's store lane, or the DMA
// beat, in the order below.
localparam integer                 CRW_FILL_REGS     = 2;
localparam integer                 CRW_NUM_FREGS     = 5;
localparam integer                 CRW_FREG_W        = 3;
localparam [CRW_FREG_W-1:0]        CRW_FREG_DMA      = 3'd4;
localparam integer                 CRW_NUM_WSRC      = 5;
localparam integer                 CRW_WSRC_H0_HEAD  = 0;
localparam integer                 CRW_WSRC_H0_NEXT  = 1;
localparam integer                 CRW_WSRC_H1_HEAD  = 2;
localparam integer                 CRW_WSRC_H1_NEXT  = 3;
localparam integer                 CRW_WSRC_DMA      = 4;

// ---------------------------------------------------------------- writing lanes and error agents
localparam integer                 CRW_NUM_LANES     = 3;
localparam integer                 CRW_LANE_W        = 2;
localparam integer                 CRW_ERR_AGENT_W   = 2;
localparam [CRW_ERR_AGENT_W-1:0]   CRW_ERR_HART0     = 2'd0;
localparam [CRW_ERR_AGENT_W-1:0]   CRW_ERR_HART1     = 2'd1;
localparam [CRW_ERR_AGENT_W-1:0]   CRW_ERR_DMA       = 2'd2;
localparam [CRW_ERR_AGENT_W-1:0]   CRW_ERR_SCRUB     = 2'd3;

// ---------------------------------------------------------------- eccctl fields
localparam integer                 CRW_ECCCTL_SCRUB  = 0;
localparam integer                 CRW_ECCCTL_CEIE   = 1;
localparam integer                 CRW_ECCCTL_UEIE   = 2;
localparam integer                 CRW_ECCCTL_INIT   = 31;

// ---------------------------------------------------------------- eccscrub fields
localparam integer                 CRW_SCRUB_IVL_W   = 16;
localparam integer                 CRW_SCRUB_PASS_W  = 16;
localparam integer                 CRW_SCRUB_PASS_LO = 16;
localparam [CRW_SCRUB_IVL_W-1:0]   CRW_SCRUB_IVL_RST = 16'h03ff;

// ---------------------------------------------------------------- eccrec fields
localparam integer                 CRW_ECCREC_VALID  = 0;
localparam integer                 CRW_ECCREC_UE     = 1;
localparam integer                 CRW_ECCREC_OVF    = 2;
localparam integer                 CRW_ECCREC_AGT_LO = 3;
localparam integer                 CRW_ECCREC_SYN_LO = 8;

// ---------------------------------------------------------------- ecccnt fields
localparam integer                 CRW_ECC_CNT_W     = 16;
localparam integer                 CRW_ECCCNT_UE_LO  = 16;

// ---------------------------------------------------------------- eccinj fields
localparam integer                 CRW_ECCINJ_A_LO   = 0;
localparam integer                 CRW_ECCINJ_B_LO   = 8;
localparam integer                 CRW_ECCINJ_DOUBLE = 16;
localparam integer                 CRW_ECCINJ_DONE   = 30;
localparam integer                 CRW_ECCINJ_ARM    = 31;
