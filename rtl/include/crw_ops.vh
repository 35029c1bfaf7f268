// ============================================================================
// crw_ops.vh : request, store-lane and fault encodings
// ============================================================================

// ---------------------------------------------------------------- request op
localparam integer              CRW_OP_W         = 5;
localparam [CRW_OP_W-1:0]       CRW_OP_LB        = 5'h00;
localparam [CRW_OP_W-1:0]       CRW_OP_LH        = 5'h01;
localparam [CRW_OP_W-1:0]       CRW_OP_LW        = 5'h02;
localparam [CRW_OP_W-1:0]       CRW_OP_LBU       = 5'h04;
localparam [CRW_OP_W-1:0]       CRW_OP_LHU       = 5'h05;
localparam [CRW_OP_W-1:0]       CRW_OP_SB        = 5'h08;
localparam [CRW_OP_W-1:0]       CRW_OP_SH        = 5'h09;
localparam [CRW_OP_W-1:0]       CRW_OP_SW        = 5'h0a;
localparam [CRW_OP_W-1:0]       CRW_OP_FENCE     = 5'h0e;
localparam [CRW_OP_W-1:0]       CRW_OP_FENCE_TSO = 5'h0f;
localparam [CRW_OP_W-1:0]       CRW_OP_LR        = 5'h10;
localparam [CRW_OP_W-1:0]       CRW_OP_SC        = 5'h11;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOSWAP   = 5'h12;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOADD    = 5'h13;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOXOR    = 5'h14;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOAND    = 5'h15;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOOR     = 5'h16;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOMIN    = 5'h17;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOMAX    = 5'h18;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOMINU   = 5'h19;
localparam [CRW_OP_W-1:0]       CRW_OP_AMOMAXU   = 5'h1a;

// ---------------------------------------------------------------- access size (op[1:0] of loads and stores)
localparam integer              CRW_ACC_SIZE_W   = 2;
localparam integer              CRW_BYTE_OFF_W   = 2;
localparam [CRW_ACC_SIZE_W-1:0] CRW_SIZE_B       = 2'd0;
localparam [CRW_ACC_SIZE_W-1:0] CRW_SIZE_H       = 2'd1;
localparam [CRW_ACC_SIZE_W-1:0] CRW_SIZE_W       = 2'd2;

// ---------------------------------------------------------------- fence set bits
localparam integer              CRW_FENCE_SET_W  = 4;
localparam integer              CRW_FENCE_W_BIT  = 0;
localparam integer              CRW_FENCE_R_BIT  = 1;
localparam integer              CRW_FENCE_O_BIT  = 2;
localparam integer              CRW_FENCE_I_BIT  = 3;

// ---------------------------------------------------------------- privilege
localparam                      CRW_PRIV_U       = 1'b0;
localparam                      CRW_PRIV_M       = 1'b1;

// ---------------------------------------------------------------- fault causes
localparam integer              CRW_CAUSE_W      = 4;
localparam [CRW_CAUSE_W-1:0]    CRW_CAUSE_NONE   = 4'd0;
localparam [CRW_CAUSE_W-1:0]    CRW_CAUSE_LD_MIS = 4'd4;
localparam [CRW_CAUSE_W-1:0]    CRW_CAUSE_LD_ACC = 4'd5;
localparam [CRW_CAUSE_W-1:0]    CRW_CAUSE_ST_MIS = 4'd6;
localparam [CRW_CAUSE_W-1:0]    CRW_CAUSE_ST_ACC = 4'd7;

// ---------------------------------------------------------------- store-lane kind
localparam integer              CRW_KIND_W       = 2;
localparam [CRW_KIND_W-1:0]     CRW_KIND_STORE   = 2'd0;
localparam [CRW_KIND_W-1:0]     CRW_KIND_LR      = 2'd1;
localparam [CRW_KIND_W-1:0]     CRW_KIND_SC      = 2'd2;
localparam [CRW_KIND_W-1:0]     CRW_KIND_AMO     = 2'd3;

// ---------------------------------------------------------------- AMO function
localparam integer              CRW_AMO_FN_W     = 4;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_SWAP     = 4'd0;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_ADD      = 4'd1;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_XOR      = 4'd2;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_AND      = 4'd3;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_OR       = 4'd4;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_MIN      = 4'd5;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_MAX      = 4'd6;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_MINU     = 4'd7;
localparam [CRW_AMO_FN_W-1:0]   CRW_AMO_MAXU     = 4'd8;

// ---------------------------------------------------------------- response class
localparam integer              CRW_CLASS_W      = 2;
localparam [CRW_CLASS_W-1:0]    CRW_CLASS_LOAD   = 2'd0;
localparam [CRW_CLASS_W-1:0]    CRW_CLASS_ACK    = 2'd1;
localparam [CRW_CLASS_W-1:0]    CRW_CLASS_ATOMIC = 2'd2;
localparam [CRW_CLASS_W-1:0]    CRW_CLASS_SC     = 2'd3;
