// ============================================================================
// crw_mpu_chk.sv : PMP CSR, lock and check assertions
// ============================================================================

module crw_mpu_chk (
    input logic        clk,
    input logic        rst_ni,
    input logic        csr_req_valid,
    input logic        csr_req_write,
    input logic [11:0] csr_req_addr,
    input logic        csr_rsp_valid,
    input logic [31:0] csr_rsp_rdata,
    input logic        csr_rsp_error,
    input logic        chk_valid_bk,
    input logic        chk_priv_bk,
    input logic        chk_read_bk,
    input logic        chk_write_bk,
    input logic        chk_two_bk,
    input logic [31:0] chk_addr_bk,
    input logic        chk_deny_bk,
    input logic [1:0]  chk_deny_word_bk,
    input logic [255:0]  cfg_q,
    input logic [1023:0] pmpaddr_q,
    input logic [2:0]    mseccfg_q
);

  `include "crw_chk_reset.svh"

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_csr.vh"

  // ---------------------------------------------------------------- helpers
  logic        csr_is_cfg;
  logic        csr_is_sec;
  logic        csr_hit;
  logic        csr_is_zero;
  logic [1:0]  word_inside;
  logic [31:0] upper_word;
  logic        pristine_q;
  logic        mml;
  logic        mmwp;
  logic        rlb;
  logic        any_locked;

  assign csr_is_cfg     = (csr_req_addr >= CRW_CSR_PMPCFG0) && (csr_req_addr <= CRW_CSR_PMPCFG7);
  assign csr_is_sec     = (csr_req_addr == CRW_CSR_MSECCFG) || (csr_req_addr == CRW_CSR_MSECCFGH);
  assign csr_is_zero    = ((csr_req_addr >= CRW_CSR_PMPCFG8) && (csr_req_addr <= CRW_CSR_PMPCFG15))
                          || ((csr_req_addr >= CRW_CSR_PMPADDR32) && (csr_req_addr <= CRW_CSR_PMPADDR63));
  assign csr_hit        = csr_is_cfg || csr_is_sec || csr_is_zero
                          || ((csr_req_addr >= CRW_CSR_PMPADDR0) && (csr_req_addr <= CRW_CSR_PMPADDR31));
  assign mml            = mseccfg_q[CRW_MSECCFG_MML];
  assign mmwp           = mseccfg_q[CRW_MSECCFG_MMWP];
  assign rlb            = mseccfg_q[CRW_MSECCFG_RLB];

  always_comb begin
    any_locked = 1'b0;
    for (int e = 0; e < 32; e++) any_locked |= cfg_q[e*8+7];
  end
  assign upper_word     = {chk_addr_bk[31:2], 2'b00} + 32'd4;
  assign word_inside[0] = chk_addr_bk < CRW_TCM_BASE + CRW_TCM_SIZE;
  assign word_inside[1] = word_inside[0] && (upper_word < CRW_TCM_BASE + CRW_TCM_SIZE);

  // No write has been accepted since reset, so every entry is OFF.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pristine_q <= 1'b1;
    end else if (csr_req_valid && csr_req_write) begin
      pristine_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- CSR response
  a_rsp_follows_req: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_req_valid |=> csr_rsp_valid)
    else $error("CSR request without a response in the next cycle");

  a_rsp_needs_req: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      !csr_req_valid |=> !csr_rsp_valid)
    else $error("CSR response without a request in the cycle before");

  a_rsp_error: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_req_valid |=> csr_rsp_error == $past(!csr_hit))
    else $error("CSR error flag does not match the CSR number");

  a_error_no_data: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_rsp_valid && csr_rsp_error |-> csr_rsp_rdata == '0)
    else $error("CSR error response carries data");

  a_upper_zero: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_req_valid && csr_is_zero |=> csr_rsp_rdata == '0)
    else $error("CSR of entries 32 to 63 reads as nonzero");

  a_cfg_reserved_zero: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_req_valid && csr_is_cfg |=> (csr_rsp_rdata & 32'h6060_6060) == '0)
    else $error("pmpcfg bits 6:5 read as nonzero");

  // R=0,W=1 is a shared region under MML and reserved without it
  for (genvar e = 0; e < 4; e++) begin : g_cfg_byte
    a_cfg_no_write_only: assert property (
        @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
        csr_req_valid && csr_is_cfg && !mml |=> csr_rsp_rdata[e*8+:2] != 2'b10)
      else $error("pmpcfg byte %0d holds the reserved R=0,W=1 combination", e);
  end

  a_sec_reserved_zero: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_req_valid && csr_is_sec |=> csr_rsp_rdata[31:3] == '0)
    else $error("mseccfg or mseccfgh reads nonzero outside MML, MMWP and RLB");

  a_sech_zero: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_req_valid && csr_req_addr == CRW_CSR_MSECCFGH |=> csr_rsp_rdata == '0)
    else $error("mseccfgh reads nonzero");

  // ---------------------------------------------------------------- mseccfg and locks
  a_mml_sticky: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      mml |=> mml)
    else $error("MML cleared before reset");

  a_mmwp_sticky: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      mmwp |=> mmwp)
    else $error("MMWP cleared before reset");

  a_rlb_stays_clear: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      !rlb && any_locked |=> !rlb)
    else $error("RLB set while an entry was locked");

  for (genvar e = 0; e < 32; e++) begin : g_lock
    a_locked_cfg_holds: assert property (
        @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
        cfg_q[e*8+7] && !rlb |=> $stable(cfg_q[e*8+:8]))
      else $error("locked pmpcfg byte of entry %0d changed with RLB clear", e);

    a_locked_addr_holds: assert property (
        @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
        cfg_q[e*8+7] && !rlb |=> $stable(pmpaddr_q[e*32+:32]))
      else $error("pmpaddr of locked entry %0d changed with RLB clear", e);

    if (e < 31) begin : g_tor
      a_tor_below_holds: assert property (
          @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
          cfg_q[(e+1)*8+7] && cfg_q[(e+1)*8+3+:2] == CRW_PMP_TOR && !rlb
          |=> $stable(pmpaddr_q[e*32+:32]))
        else $error("pmpaddr %0d below a locked TOR entry changed with RLB clear", e);
    end
  end

  a_reset_regs_zero: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      pristine_q && csr_req_valid |=> csr_rsp_rdata == '0)
    else $error("PMP or mseccfg register nonzero before any write");

  // ---------------------------------------------------------------- check outputs
  a_deny_is_or: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_deny_bk == |chk_deny_word_bk)
    else $error("chk_deny_bk differs from the OR of the word denials");

  a_idle_no_deny: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      !chk_valid_bk |-> chk_deny_word_bk == 2'b00)
    else $error("deny without a check");

  a_one_word: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && !chk_two_bk |-> !chk_deny_word_bk[1])
    else $error("upper word denied for a one-word access");

  a_known: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && !$isunknown({chk_addr_bk, chk_priv_bk, chk_read_bk, chk_write_bk, chk_two_bk})
      |-> !$isunknown(chk_deny_word_bk))
    else $error("unknown deny for a known check");

  a_window_lower: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && !word_inside[0] |-> chk_deny_word_bk[0])
    else $error("word 0 outside the TCM window not denied");

  a_window_upper: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && chk_two_bk && !word_inside[1] |-> chk_deny_word_bk[1])
    else $error("word 1 outside the TCM window not denied");

  a_reset_m_allowed: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && pristine_q && chk_priv_bk == CRW_PRIV_M && word_inside[0]
      |-> !chk_deny_word_bk[0])
    else $error("M access denied with every entry OFF");

  a_reset_u_denied: assert property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && pristine_q && chk_priv_bk == CRW_PRIV_U |-> chk_deny_word_bk[0])
    else $error("U access allowed with every entry OFF");

  // ---------------------------------------------------------------- cover points
  c_upper_only: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && chk_two_bk && word_inside[1] && chk_deny_word_bk == 2'b10);

  c_lower_only: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && chk_two_bk && chk_deny_word_bk == 2'b01);

  c_m_denied_inside: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && chk_priv_bk == CRW_PRIV_M && word_inside[0] && chk_deny_word_bk[0]);

  c_u_allowed: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      chk_valid_bk && chk_priv_bk == CRW_PRIV_U && !chk_deny_bk);

  c_csr_error: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      csr_rsp_valid && csr_rsp_error);

  c_mml_set: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      mml && chk_valid_bk);

  c_mmwp_m_denied: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      mmwp && chk_valid_bk && chk_priv_bk == CRW_PRIV_M && chk_deny_bk);

  c_rlb_locked: cover property (
      @(posedge clk) disable iff (rst_ni !== 1'b1 || !reset_seen)
      rlb && cfg_q[7]);

endmodule

bind crw_mpu crw_mpu_chk u_mpu_chk (.*);
