// ============================================================================
// crw_csr.vh : PMP CSR numbers and pmpcfg fields
// ============================================================================

localparam integer              CRW_CSR_ADDR_W    = 12;

localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPCFG0   = 12'h3a0;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPCFG3   = 12'h3a3;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPADDR0  = 12'h3b0;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPADDR15 = 12'h3bf;

// ---------------------------------------------------------------- pmpcfg byte
localparam integer              CRW_PMPCFG_R      = 0;
localparam integer              CRW_PMPCFG_W      = 1;
localparam integer              CRW_PMPCFG_X      = 2;
localparam integer              CRW_PMPCFG_A_LO   = 3;
localparam integer              CRW_PMPCFG_A_HI   = 4;
localparam integer              CRW_PMPCFG_L      = 7;

// ---------------------------------------------------------------- address-matching mode
localparam integer              CRW_PMP_MODE_W    = 2;
localparam [CRW_PMP_MODE_W-1:0] CRW_PMP_OFF       = 2'd0;
localparam [CRW_PMP_MODE_W-1:0] CRW_PMP_TOR       = 2'd1;
localparam [CRW_PMP_MODE_W-1:0] CRW_PMP_NA4       = 2'd2;
localparam [CRW_PMP_MODE_W-1:0] CRW_PMP_NAPOT     = 2'd3;
