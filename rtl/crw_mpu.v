// ============================================================================
// crw_mpu.v : PMP registers and two-word access check
// ============================================================================

module crw_mpu (
    clk,
    rst_ni,
    csr_req_valid,
    csr_req_write,
    csr_req_addr,
    csr_req_wdata,
    csr_rsp_valid,
    csr_rsp_rdata,
    csr_rsp_error,
    chk_valid_bk,
    chk_priv_bk,
    chk_read_bk,
    chk_write_bk,
    chk_two_bk,
    chk_addr_bk,
    chk_deny_bk,
    chk_deny_word_bk
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_csr.vh"

  // verilog_format: off
  input  wire                      clk;
  input  wire                      rst_ni;

  // ---------------------------------------------------------------- CSR
  input  wire                      csr_req_valid;
  input  wire                      csr_req_write;
  input  wire [CRW_CSR_ADDR_W-1:0] csr_req_addr;
  input  wire [CRW_XLEN-1:0]       csr_req_wdata;
  output wire                      csr_rsp_valid;
  output wire [CRW_XLEN-1:0]       csr_rsp_rdata;
  output wire                      csr_rsp_error;

  // ---------------------------------------------------------------- check
  input  wire                      chk_valid_bk;
  input  wire                      chk_priv_bk;
  input  wire                      chk_read_bk;
  input  wire                      chk_write_bk;
  input  wire                      chk_two_bk;
  // The byte offset is never checked because the grain is one word.
  // verilator lint_off UNUSEDSIGNAL
  input  wire [CRW_XLEN-1:0]       chk_addr_bk;
  // verilator lint_on UNUSEDSIGNAL
  output wire                      chk_deny_bk;
  output wire [CRW_DW_WORDS-1:0]   chk_deny_word_bk;
  // verilog_format: on

  // ---------------------------------------------------------------- local constants
  localparam integer NUM_ENTRIES = CRW_PMP_ENTRIES;
  localparam integer CFG_W = 8;
  localparam integer CFG_SEL_W = 2;

  // Region bounds are kept as word addresses clipped to the TCM window. Every
  // word at or above the window top is denied anyway, so a 16-bit compare
  // gives the same answer as the full 32-bit one for every word that matters.
  localparam integer WORD_AW = CRW_TCM_AW - 2;
  localparam integer BOUND_W = WORD_AW + 1;
  localparam [BOUND_W-1:0] WINDOW_TOP = {1'b1, {WORD_AW{1'b0}}};
  localparam [CRW_XLEN:0] WINDOW_WORD = {{(CRW_XLEN + 1 - BOUND_W) {1'b0}}, WINDOW_TOP};

  genvar e;

  // ================================================================ CSR decode
  wire                     csr_is_cfg;
  wire                     csr_is_addr;
  wire                     csr_hit;
  wire                     csr_write_ok;
  wire [    CFG_SEL_W-1:0] csr_cfg_sel;
  wire [CRW_PMP_IDX_W-1:0] csr_addr_sel;

  assign csr_is_cfg   = (csr_req_addr >= CRW_CSR_PMPCFG0) && (csr_req_addr <= CRW_CSR_PMPCFG3);
  assign csr_is_addr  = (csr_req_addr >= CRW_CSR_PMPADDR0) && (csr_req_addr <= CRW_CSR_PMPADDR15);
  assign csr_hit      = csr_is_cfg || csr_is_addr;
  assign csr_write_ok = csr_req_valid && csr_req_write && csr_hit;
  assign csr_cfg_sel  = csr_req_addr[1:0];
  assign csr_addr_sel = csr_req_addr[CRW_PMP_IDX_W-1:0];

  // ================================================================ registers
  reg  [   CFG_W-1:0] cfg_q    [0:NUM_ENTRIES-1];
  reg  [CRW_XLEN-1:0] pmpaddr_q[0:NUM_ENTRIES-1];
  reg  [ BOUND_W-1:0] base_q   [0:NUM_ENTRIES-1];
  reg  [ BOUND_W-1:0] top_q    [0:NUM_ENTRIES-1];

  wire [   CFG_W-1:0] cfg_d    [0:NUM_ENTRIES-1];
  wire [CRW_XLEN-1:0] pmpaddr_d[0:NUM_ENTRIES-1];
  wire [ BOUND_W-1:0] base_d   [0:NUM_ENTRIES-1];
  wire [ BOUND_W-1:0] top_d    [0:NUM_ENTRIES-1];

  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_entry

      // ------------------------------------------------------------ lock state
      wire cfg_locked;
      wire addr_locked;

      assign cfg_locked = cfg_q[e][CRW_PMPCFG_L];

      if (e < NUM_ENTRIES - 1) begin : g_above
        assign addr_locked = cfg_locked
            || (cfg_q[e+1][CRW_PMPCFG_L]
                && (cfg_q[e+1][CRW_PMPCFG_A_HI:CRW_PMPCFG_A_LO] == CRW_PMP_TOR));
      end else begin : g_last
        assign addr_locked = cfg_locked;
      end

      // ------------------------------------------------------------ next state
      // The reserved R=0,W=1 combination is stored with W cleared, and bits
      // 6:5 are not stored, so they read back as zero.
      localparam integer CFG_REG = e / 4;

      wire [CFG_W-1:0] cfg_byte;
      wire             cfg_write;
      wire             addr_write;

      assign cfg_byte = csr_req_wdata[(e%4)*CFG_W+:CFG_W];
      assign cfg_write = csr_write_ok && csr_is_cfg && (csr_cfg_sel == CFG_REG[1:0]) && !cfg_locked;
      assign addr_write = csr_write_ok && csr_is_addr && (csr_addr_sel == e) && !addr_locked;

      assign cfg_d[e] = cfg_write ? {cfg_byte[CRW_PMPCFG_L],
                                     2'b00,
                                     cfg_byte[CRW_PMPCFG_A_HI:CRW_PMPCFG_A_LO],
                                     cfg_byte[CRW_PMPCFG_X],
                                     cfg_byte[CRW_PMPCFG_W] && cfg_byte[CRW_PMPCFG_R],
                                     cfg_byte[CRW_PMPCFG_R]}
                                  : cfg_q[e];

      assign pmpaddr_d[e] = addr_write ? csr_req_wdata : pmpaddr_q[e];

      // ------------------------------------------------------------ region bounds
      // Bounds are computed from the stored registers and loaded one cycle
      // after a write, which keeps the CSR input path off the bound adders. A
      // request accepted in the cycle after the write is checked in the cycle
      // after that, so it already sees the new regions.
      wire [CRW_XLEN-1:0] below;
      wire [CRW_XLEN-1:0] napot_span;
      reg  [  CRW_XLEN:0] base_word;
      reg  [  CRW_XLEN:0] top_word;

      if (e == 0) begin : g_first
        assign below = {CRW_XLEN{1'b0}};
      end else begin : g_next
        assign below = pmpaddr_q[e-1];
      end

      assign napot_span = pmpaddr_q[e] ^ (pmpaddr_q[e] + 1'b1);

      always @(*) begin
        case (cfg_q[e][CRW_PMPCFG_A_HI:CRW_PMPCFG_A_LO])
          CRW_PMP_TOR: begin
            base_word = {1'b0, below};
            top_word  = {1'b0, pmpaddr_q[e]};
          end
          CRW_PMP_NA4: begin
            base_word = {1'b0, pmpaddr_q[e]};
            top_word  = {1'b0, pmpaddr_q[e]} + 1'b1;
          end
          CRW_PMP_NAPOT: begin
            base_word = {1'b0, pmpaddr_q[e] & ~napot_span};
            top_word  = {1'b0, pmpaddr_q[e] | napot_span} + 1'b1;
          end
          // an OFF entry gets an empty range
          default: begin
            base_word = WINDOW_WORD;
            top_word  = {(CRW_XLEN + 1) {1'b0}};
          end
        endcase
      end

      assign base_d[e] = (base_word >= WINDOW_WORD) ? WINDOW_TOP : base_word[BOUND_W-1:0];
      assign top_d[e]  = (top_word >= WINDOW_WORD) ? WINDOW_TOP : top_word[BOUND_W-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------- state flops
  reg bounds_load_q;

  always @(posedge clk or negedge rst_ni) begin : p_state
    integer i;
    if (!rst_ni) begin
      bounds_load_q <= 1'b0;
      for (i = 0; i < NUM_ENTRIES; i = i + 1) begin
        cfg_q[i]     <= {CFG_W{1'b0}};
        pmpaddr_q[i] <= {CRW_XLEN{1'b0}};
        base_q[i]    <= WINDOW_TOP;
        top_q[i]     <= {BOUND_W{1'b0}};
      end
    end else begin
      bounds_load_q <= csr_write_ok;
      for (i = 0; i < NUM_ENTRIES; i = i + 1) begin
        if (csr_write_ok) begin
          cfg_q[i]     <= cfg_d[i];
          pmpaddr_q[i] <= pmpaddr_d[i];
        end
        if (bounds_load_q) begin
          base_q[i] <= base_d[i];
          top_q[i]  <= top_d[i];
        end
      end
    end
  end

  // ================================================================ CSR response
  reg [CRW_XLEN-1:0] read_value;

  always @(*) begin : p_read
    integer i;
    read_value = {CRW_XLEN{1'b0}};
    if (csr_is_cfg) begin
      for (i = 0; i < 4; i = i + 1) begin
        read_value[i*CFG_W+:CFG_W] = cfg_q[{csr_cfg_sel, i[1:0]}];
      end
    end else if (csr_is_addr) begin
      read_value = pmpaddr_q[csr_addr_sel];
    end
  end

  reg                rsp_valid_q;
  reg                rsp_error_q;
  reg [CRW_XLEN-1:0] rsp_rdata_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= {CRW_XLEN{1'b0}};
    end else begin
      rsp_valid_q <= csr_req_valid;
      if (csr_req_valid) begin
        rsp_error_q <= !csr_hit;
        rsp_rdata_q <= read_value;
      end
    end
  end

  assign csr_rsp_valid = rsp_valid_q;
  assign csr_rsp_error = rsp_error_q;
  assign csr_rsp_rdata = rsp_rdata_q;

  // ================================================================ check
  // ---------------------------------------------------------------- word addresses
  wire [     BOUND_W-1:0] word_addr   [0:CRW_DW_WORDS-1];
  wire [CRW_DW_WORDS-1:0] word_inside;
  wire [CRW_DW_WORDS-1:0] word_used;

  assign word_addr[0]   = {1'b0, chk_addr_bk[CRW_TCM_AW-1:2]};
  assign word_addr[1]   = word_addr[0] + 1'b1;
  assign word_inside[0] = (chk_addr_bk[CRW_XLEN-1:CRW_TCM_AW] == {(CRW_XLEN - CRW_TCM_AW) {1'b0}});
  assign word_inside[1] = word_inside[0] && !word_addr[1][WORD_AW];
  assign word_used      = {chk_valid_bk && chk_two_bk, chk_valid_bk};

  // ---------------------------------------------------------------- region match
  wire [NUM_ENTRIES-1:0] match[0:CRW_DW_WORDS-1];

  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_match
      assign match[0][e] = (word_addr[0] >= base_q[e]) && (word_addr[0] < top_q[e]);
      assign match[1][e] = (word_addr[1] >= base_q[e]) && (word_addr[1] < top_q[e]);
    end
  endgenerate

  // ---------------------------------------------------------------- priority and permission
  reg [CRW_DW_WORDS-1:0] hit;
  reg [CRW_DW_WORDS-1:0] hit_locked;
  reg [CRW_DW_WORDS-1:0] hit_read;
  reg [CRW_DW_WORDS-1:0] hit_write;
  reg [CRW_DW_WORDS-1:0] word_allowed;
  reg [CRW_DW_WORDS-1:0] deny_word;

  always @(*) begin : p_decide
    integer w;
    integer i;
    for (w = 0; w < 2; w = w + 1) begin
      hit[w]        = 1'b0;
      hit_locked[w] = 1'b0;
      hit_read[w]   = 1'b0;
      hit_write[w]  = 1'b0;
      for (i = NUM_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (match[w][i]) begin
          hit[w]        = 1'b1;
          hit_locked[w] = cfg_q[i][CRW_PMPCFG_L];
          hit_read[w]   = cfg_q[i][CRW_PMPCFG_R];
          hit_write[w]  = cfg_q[i][CRW_PMPCFG_W];
        end
      end

      if (hit[w] && (chk_priv_bk == CRW_PRIV_U || hit_locked[w])) begin
        word_allowed[w] = (hit_read[w] || !chk_read_bk) && (hit_write[w] || !chk_write_bk);
      end else begin
        word_allowed[w] = (chk_priv_bk == CRW_PRIV_M);
      end

      deny_word[w] = word_used[w] && !(word_inside[w] && word_allowed[w]);
    end
  end

  assign chk_deny_word_bk = deny_word;
  assign chk_deny_bk      = |deny_word;

endmodule
