// ============================================================================
// crw_mpu.v : PMP and mseccfg registers, two-word access check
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
  input  wire [CRW_XLEN-1:0]       chk_addr_bk;
  output wire                      chk_deny_bk;
  output wire [CRW_DW_WORDS-1:0]   chk_deny_word_bk;
  // verilog_format: on

  // ---------------------------------------------------------------- local constants
  localparam integer NUM_ENTRIES = CRW_PMP_ENTRIES;
  localparam integer CFG_W = 8;
  localparam integer CFG_PER_CSR = CRW_XLEN / CFG_W;
  localparam integer CFG_SEL_W = 3;
  localparam integer SEC_W = CRW_MSECCFG_W;
  localparam integer WORD_AW = CRW_TCM_AW - 2;
  localparam integer BOUND_W = WORD_AW + 1;
  localparam integer PERM_W = 4;

  genvar e;

  // ================================================================ CSR decode
  wire                     csr_is_cfg;
  wire                     csr_is_addr;
  wire                     csr_is_sec;
  wire                     csr_is_sech;
  wire                     csr_is_zero;
  wire                     csr_hit;
  wire                     csr_write_ok;
  wire [    CFG_SEL_W-1:0] csr_cfg_sel;
  wire [CRW_PMP_IDX_W-1:0] csr_addr_sel;
  wire [    CFG_SEL_W-1:0] csr_group;

  assign csr_is_cfg      = (csr_req_addr >= CRW_CSR_PMPCFG0) && (csr_req_addr <= CRW_CSR_PMPCFG7);
  assign csr_is_addr     = (csr_req_addr >= CRW_CSR_PMPADDR0) && (csr_req_addr <= CRW_CSR_PMPADDR31);
  assign csr_is_sec      = csr_req_addr == CRW_CSR_MSECCFG;
  assign csr_is_sech     = csr_req_addr == CRW_CSR_MSECCFGH;
  assign csr_is_zero     = ((csr_req_addr >= CRW_CSR_PMPCFG8) && (csr_req_addr <= CRW_CSR_PMPCFG15))
                           || ((csr_req_addr >= CRW_CSR_PMPADDR32) && (csr_req_addr <= CRW_CSR_PMPADDR63));
  assign csr_hit         = csr_is_cfg || csr_is_addr || csr_is_sec || csr_is_sech || csr_is_zero;
  assign csr_write_ok    = csr_req_valid && csr_req_write && csr_hit;
  assign csr_cfg_sel     = csr_req_addr[CFG_SEL_W-1:0];
  assign csr_addr_sel    = csr_req_addr[CRW_PMP_IDX_W-1:0] - CRW_CSR_PMPADDR0[CRW_PMP_IDX_W-1:0];

  // group of four entries whose bounds the write can change
  assign csr_group = csr_is_cfg ? csr_cfg_sel : csr_addr_sel[CRW_PMP_IDX_W-1:2];

  // ================================================================ registers
  reg  [NUM_ENTRIES*CFG_W-1:0]    cfg_q;
  reg  [NUM_ENTRIES*CRW_XLEN-1:0] pmpaddr_q;
  reg  [SEC_W-1:0]                mseccfg_q;

  wire [NUM_ENTRIES*CFG_W-1:0]    cfg_d;
  wire [NUM_ENTRIES*CRW_XLEN-1:0] pmpaddr_d;
  wire [SEC_W-1:0]                mseccfg_d;

  wire                            mml;
  wire                            rlb;
  wire [NUM_ENTRIES-1:0]          entry_locked;

  assign mml = mseccfg_q[CRW_MSECCFG_MML];
  assign rlb = mseccfg_q[CRW_MSECCFG_RLB];

  generate
    for (e = 0; e < NUM_ENTRIES; e = e + 1) begin : g_entry

      // ------------------------------------------------------------ lock state
      // Under RLB every entry takes writes.
      wire [CFG_W-1:0] cfg_old;
      wire             cfg_locked;
      wire             addr_locked;

      assign cfg_old         = cfg_q[e*CFG_W+:CFG_W];
      assign entry_locked[e] = cfg_old[CRW_PMPCFG_L];
      assign cfg_locked      = entry_locked[e] && !rlb;

      if (e < NUM_ENTRIES - 1) begin : g_above
        wire [CFG_W-1:0] cfg_above = cfg_q[(e+1)*CFG_W+:CFG_W];
        assign addr_locked = cfg_locked
            || (!rlb && cfg_above[CRW_PMPCFG_L]
                && (cfg_above[CRW_PMPCFG_A_HI:CRW_PMPCFG_A_LO] == CRW_PMP_TOR));
      end else begin : g_last
        assign addr_locked = cfg_locked;
      end

      // ------------------------------------------------------------ pmpcfg byte
      // Bits 6:5 are not stored. R=0,W=1 is kept only under MML, where it
      // marks a shared region, and is stored with W cleared otherwise.
      localparam integer CFG_REG = e / CFG_PER_CSR;

      wire [CFG_W-1:0] cfg_byte;
      wire [CFG_W-1:0] cfg_legal;
      wire             cfg_exec_lock;
      wire             cfg_write;
      wire             addr_write;

      assign cfg_byte  = csr_req_wdata[(e%CFG_PER_CSR)*CFG_W+:CFG_W];
      assign cfg_legal = {cfg_byte[CRW_PMPCFG_L],
                          2'b00,
                          cfg_byte[CRW_PMPCFG_A_HI:CRW_PMPCFG_A_LO],
                          cfg_byte[CRW_PMPCFG_X],
                          cfg_byte[CRW_PMPCFG_W] && (cfg_byte[CRW_PMPCFG_R] || mml),
                          cfg_byte[CRW_PMPCFG_R]};

      // locked executable rules and locked shared code (LRWX 1001, 1010, 1011, 1101)
      assign cfg_exec_lock = cfg_byte[CRW_PMPCFG_L]
          && ((cfg_byte[CRW_PMPCFG_X] && !(cfg_byte[CRW_PMPCFG_R] && cfg_byte[CRW_PMPCFG_W]))
              || (!cfg_byte[CRW_PMPCFG_R] && cfg_byte[CRW_PMPCFG_W]));

      assign cfg_write = csr_write_ok && csr_is_cfg && (csr_cfg_sel == CFG_REG[CFG_SEL_W-1:0])
          && !cfg_locked && !(mml && !rlb && cfg_exec_lock);
      assign addr_write = csr_write_ok && csr_is_addr && (csr_addr_sel == e) && !addr_locked;

      assign cfg_d[e*CFG_W+:CFG_W]           = cfg_write ? cfg_legal : cfg_old;
      assign pmpaddr_d[e*CRW_XLEN+:CRW_XLEN] = addr_write ? csr_req_wdata
                                                          : pmpaddr_q[e*CRW_XLEN+:CRW_XLEN];
    end
  endgenerate

  // ---------------------------------------------------------------- mseccfg
  // MML and MMWP can only be set, and only reset clears them. RLB cannot be
  // set while it is clear and some entry is locked.
  wire sec_write;
  wire rlb_open;

  assign sec_write = csr_write_ok && csr_is_sec;
  assign rlb_open  = rlb || !(|entry_locked);

  assign mseccfg_d[CRW_MSECCFG_MML]  = mml || (sec_write && csr_req_wdata[CRW_MSECCFG_MML]);
  assign mseccfg_d[CRW_MSECCFG_MMWP] = mseccfg_q[CRW_MSECCFG_MMWP]
                                       || (sec_write && csr_req_wdata[CRW_MSECCFG_MMWP]);
  assign mseccfg_d[CRW_MSECCFG_RLB]  = (sec_write && rlb_open) ? csr_req_wdata[CRW_MSECCFG_RLB]
                                                               : rlb;

  // ---------------------------------------------------------------- state flops
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q     <= {(NUM_ENTRIES * CFG_W) {1'b0}};
      pmpaddr_q <= {(NUM_ENTRIES * CRW_XLEN) {1'b0}};
      mseccfg_q <= {SEC_W{1'b0}};
    end else if (csr_write_ok) begin
      cfg_q     <= cfg_d;
      pmpaddr_q <= pmpaddr_d;
      mseccfg_q <= mseccfg_d;
    end
  end

  // ================================================================ CSR response
  reg [CRW_XLEN-1:0] read_value;

  // pmpcfg n holds the bytes of entries 4n to 4n+3, which lie in that order
  // in cfg_q
  always @(*) begin
    read_value = {CRW_XLEN{1'b0}};
    if (csr_is_cfg) begin
      read_value = cfg_q[csr_cfg_sel*CRW_XLEN+:CRW_XLEN];
    end else if (csr_is_addr) begin
      read_value = pmpaddr_q[csr_addr_sel*CRW_XLEN+:CRW_XLEN];
    end else if (csr_is_sec) begin
      read_value[SEC_W-1:0] = mseccfg_q;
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

  // ================================================================ rules and check
  wire [NUM_ENTRIES*BOUND_W-1:0] rule_below;
  wire [NUM_ENTRIES*BOUND_W-1:0] rule_last;
  wire [ NUM_ENTRIES*PERM_W-1:0] rule_perm;
  wire                           rule_m_default;

  crw_mpu_rules u_rules (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .reload      (csr_write_ok),
      .group       (csr_group),
      .cfg         (cfg_q),
      .pmpaddr     (pmpaddr_q),
      .mseccfg     (mseccfg_q),
      .rule_below  (rule_below),
      .rule_last   (rule_last),
      .rule_perm   (rule_perm),
      .m_default   (rule_m_default)
  );

  crw_mpu_match u_match (
      .rule_below      (rule_below),
      .rule_last       (rule_last),
      .rule_perm       (rule_perm),
      .m_default       (rule_m_default),
      .chk_valid_bk    (chk_valid_bk),
      .chk_priv_bk     (chk_priv_bk),
      .chk_read_bk     (chk_read_bk),
      .chk_write_bk    (chk_write_bk),
      .chk_two_bk      (chk_two_bk),
      .chk_addr_bk     (chk_addr_bk),
      .chk_deny_bk     (chk_deny_bk),
      .chk_deny_word_bk(chk_deny_word_bk)
  );

endmodule
