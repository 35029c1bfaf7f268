// ============================================================================
// crw_stb_fwd.v : Store-buffer forwarding CAM
// ============================================================================

module crw_stb_fwd (
    head_ptr,
    ent_fwd,
    ent_wait,
    ent_dwaddr,
    ent_mask,
    ent_view,
    ent_data,
    fwd_valid_bk,
    fwd_waddr_bk,
    fwd_bmask_bk,
    fwd_tail_bk,
    fwd_hit_bk,
    fwd_data_bk,
    fwd_wait_bk,
    fwd_wait_idx_bk
);

  `include "crw_geometry.vh"

  // ---------------------------------------------------------------- sizes
  parameter integer DEPTH = CRW_STB_DEPTH;

  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  localparam integer DW_BYTES = CRW_DW_BYTES;
  localparam integer DW_BITS = 8 * CRW_DW_BYTES;
  localparam integer W_BYTES = CRW_WORD_BYTES;
  localparam integer LD_BYTES = CRW_DW_WORDS * CRW_WORD_BYTES;
  localparam integer LD_BITS = CRW_DW_WORDS * CRW_XLEN;
  localparam integer LD_WADDR_W = CRW_DW_WORDS * CRW_WADDR_W;

  // ---------------------------------------------------------------- buffer state
  // verilog_format: off
  input  wire [PTR_W-1:0]              head_ptr;
  input  wire [DEPTH-1:0]              ent_fwd;
  input  wire [DEPTH-1:0]              ent_wait;
  input  wire [DEPTH*CRW_DWADDR_W-1:0] ent_dwaddr;
  input  wire [DEPTH*DW_BYTES-1:0]     ent_mask;
  input  wire [DEPTH*DW_BYTES-1:0]     ent_view;
  input  wire [DEPTH*DW_BITS-1:0]      ent_data;

  // ---------------------------------------------------------------- lookup
  input  wire                          fwd_valid_bk;
  input  wire [LD_WADDR_W-1:0]         fwd_waddr_bk;
  input  wire [LD_BYTES-1:0]           fwd_bmask_bk;
  input  wire [PTR_W-1:0]              fwd_tail_bk;
  output reg  [LD_BYTES-1:0]           fwd_hit_bk;
  output reg  [LD_BITS-1:0]            fwd_data_bk;
  output wire                          fwd_wait_bk;
  output reg  [IDX_W-1:0]              fwd_wait_idx_bk;
  // verilog_format: on

  // ---------------------------------------------------------------- age order
  // Every term here comes from registers. The older count is in 0..DEPTH for
  // any live load because the head never passes an entry younger than a live
  // load.
  wire [      IDX_W-1:0] head_idx = head_ptr[IDX_W-1:0];
  wire [      PTR_W-1:0] older_count = fwd_tail_bk - head_ptr;

  reg  [      IDX_W-1:0] age                                  [0:DEPTH-1];
  reg  [      DEPTH-1:0] older;
  reg  [DEPTH*DEPTH-1:0] younger_than;

  always @(*) begin : age_order
    integer i;
    integer j;
    for (i = 0; i < DEPTH; i = i + 1) begin
      age[i]   = i[IDX_W-1:0] - head_idx;
      older[i] = {1'b0, age[i]} < older_count;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) begin
        younger_than[i*DEPTH+j] = age[j] > age[i];
      end
    end
  end

  // ---------------------------------------------------------------- address match
  reg [CRW_DW_WORDS*DEPTH-1:0] word_hit;

  always @(*) begin : address_match
    integer i;
    integer w;
    for (w = 0; w < CRW_DW_WORDS; w = w + 1) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        word_hit[w*DEPTH+i] = fwd_valid_bk & older[i]
            & (ent_dwaddr[i*CRW_DWADDR_W+:CRW_DWADDR_W]
               == fwd_waddr_bk[w*CRW_WADDR_W+1+:CRW_DWADDR_W]);
      end
    end
  end

  // ---------------------------------------------------------------- byte select
  // For each load byte the youngest older entry that writes it wins. The
  // select is one-hot, so the data mux is a plain AND-OR.
  reg [DEPTH-1:0] byte_match;
  reg [DEPTH-1:0] byte_select;
  reg [DEPTH-1:0] overlap;
  reg [DEPTH-1:0] wait_select;

  always @(*) begin : byte_select_mux
    integer w;
    integer k;
    integer i;
    integer lane;
    fwd_hit_bk  = {LD_BYTES{1'b0}};
    fwd_data_bk = {LD_BITS{1'b0}};
    overlap     = {DEPTH{1'b0}};
    byte_match  = {DEPTH{1'b0}};
    byte_select = {DEPTH{1'b0}};
    for (w = 0; w < CRW_DW_WORDS; w = w + 1) begin
      for (k = 0; k < W_BYTES; k = k + 1) begin
        lane = (fwd_waddr_bk[w*CRW_WADDR_W] ? W_BYTES : 0) + k;
        for (i = 0; i < DEPTH; i = i + 1) begin
          byte_match[i] = word_hit[w*DEPTH+i] & fwd_bmask_bk[w*W_BYTES+k]
              & ent_fwd[i] & ent_view[i*DW_BYTES+lane];
          overlap[i] = overlap[i] | (word_hit[w*DEPTH+i] & fwd_bmask_bk[w*W_BYTES+k]
              & ent_wait[i] & ent_mask[i*DW_BYTES+lane]);
        end
        for (i = 0; i < DEPTH; i = i + 1) begin
          byte_select[i] = byte_match[i] & ~|(byte_match & younger_than[i*DEPTH+:DEPTH]);
          if (byte_select[i]) begin
            fwd_data_bk[(w*W_BYTES+k)*8+:8] = fwd_data_bk[(w*W_BYTES+k)*8+:8]
                | ent_data[(i*DW_BYTES+lane)*8+:8];
          end
        end
        fwd_hit_bk[w*W_BYTES+k] = |byte_match;
      end
    end
  end

  // ---------------------------------------------------------------- wait target
  always @(*) begin : wait_target
    integer i;
    fwd_wait_idx_bk = {IDX_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      wait_select[i] = overlap[i] & ~|(overlap & younger_than[i*DEPTH+:DEPTH]);
      if (wait_select[i]) begin
        fwd_wait_idx_bk = fwd_wait_idx_bk | i[IDX_W-1:0];
      end
    end
  end

  assign fwd_wait_bk = |overlap;

endmodule
