// ============================================================================
// crw_csr.vh : PMP, mseccfg and ECC CSR numbers and fields
// ============================================================================

localparam integer              CRW_CSR_ADDR_W    = 12;

// ---------------------------------------------------------------- PMP CSR numbers
// pmpcfg3 and pmpaddr15 close the first 16 entries.
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPCFG0   = 12'h3a0;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPCFG3   = 12'h3a3;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPCFG7   = 12'h3a7;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPCFG8   = 12'h3a8;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPCFG15  = 12'h3af;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPADDR0  = 12'h3b0;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPADDR15 = 12'h3bf;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPADDR31 = 12'h3cf;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPADDR32 = 12'h3d0;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_PMPADDR63 = 12'h3ef;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_MSECCFG   = 12'h747;
localparam [CRW_CSR_ADDR_W-1:0] CRW_CSR_MSECCFGH  = 12'h757;

// ---------------------------------------------------------------- mseccfg fields
localparam integer              CRW_MSECCFG_W     = 3;
localparam integer              CRW_MSECCFG_MML   = 0;
localparam integer              CRW_MSECCFG_MMWP  = 1;
localparam integer              CRW_MSECCFG_RLB   = 2;

// ---------------------------------------------------------------- ECC CSR numbers
localparam [CRW_CSR_ADDR_W-1:0]  CRW_CSR_ECCCTL    = 12'h7c0;
localparam [CRW_CSR_ADDR_W-1:0]  CRW_CSR_ECCSCRUB  = 12'h7c1;
localparam [CRW_CSR_ADDR_W-1:0]  CRW_CSR_ECCREC    = 12'h7c2;
localparam [CRW_CSR_ADDR_W-1:0]  CRW_CSR_ECCADDR   = 12'h7c3;
localparam [CRW_CSR_ADDR_W-1:0]  CRW_CSR_ECCCNT    = 12'h7c4;
localparam [CRW_CSR_ADDR_W-1:0]  CRW_CSR_ECCINJ    = 12'h7c5;
localparam integer              CRW_CSR_BLOCK_W   = 8;
localparam [CRW_CSR_BLOCK_W-1:0] CRW_CSR_ECC_BLOCK = 8'h7c;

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
