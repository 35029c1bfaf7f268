// ============================================================================
// crw_axi.vh : AXI4 slave constants
// ============================================================================

localparam integer               CRW_AXI_AW        = 32;
localparam integer               CRW_AXI_DW        = 64;
localparam integer               CRW_AXI_STRB_W    = 8;
localparam integer               CRW_AXI_LEN_W     = 8;
localparam integer               CRW_AXI_MAX_BEATS = 16;
localparam integer               CRW_AXI_RD_OUTST  = 4;

// ---------------------------------------------------------------- field widths
localparam integer               CRW_AXI_SIZE_W    = 3;
localparam integer               CRW_AXI_BURST_W   = 2;
localparam integer               CRW_AXI_CACHE_W   = 4;
localparam integer               CRW_AXI_PROT_W    = 3;
localparam integer               CRW_AXI_RESP_W    = 2;

// ---------------------------------------------------------------- burst type
localparam [CRW_AXI_BURST_W-1:0] CRW_AXI_FIXED     = 2'b00;
localparam [CRW_AXI_BURST_W-1:0] CRW_AXI_INCR      = 2'b01;
localparam [CRW_AXI_BURST_W-1:0] CRW_AXI_WRAP      = 2'b10;

// ---------------------------------------------------------------- response
localparam [CRW_AXI_RESP_W-1:0]  CRW_AXI_OKAY      = 2'b00;
localparam [CRW_AXI_RESP_W-1:0]  CRW_AXI_EXOKAY    = 2'b01;
localparam [CRW_AXI_RESP_W-1:0]  CRW_AXI_SLVERR    = 2'b10;
localparam [CRW_AXI_RESP_W-1:0]  CRW_AXI_DECERR    = 2'b11;
