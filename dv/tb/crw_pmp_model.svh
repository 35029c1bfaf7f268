// ============================================================================
// crw_pmp_model.svh : PMP registers and access check of one hart
// ============================================================================

class crw_pmp_model;
  bit [7:0]  cfg  [CRW_PMP_ENTRIES];
  bit [31:0] paddr[CRW_PMP_ENTRIES];

  function void reset();
    foreach (cfg[i]) begin
      cfg[i]   = '0;
      paddr[i] = '0;
    end
  endfunction

  function bit locked(int i);
    return cfg[i][CRW_PMPCFG_L];
  endfunction

  function bit [1:0] mode(int i);
    return cfg[i][CRW_PMPCFG_A_HI:CRW_PMPCFG_A_LO];
  endfunction

  // A locked TOR entry also freezes the pmpaddr below it
  function bit addr_locked(int i);
    if (locked(i)) return 1;
    if (i + 1 < CRW_PMP_ENTRIES && locked(i + 1) && mode(i + 1) == CRW_PMP_TOR) return 1;
    return 0;
  endfunction

  function void csr_write(bit [11:0] csr, bit [31:0] value);
    if (csr >= CRW_CSR_PMPCFG0 && csr <= CRW_CSR_PMPCFG3) begin
      int base = (csr - CRW_CSR_PMPCFG0) * 4;
      for (int b = 0; b < 4; b++) begin
        bit [7:0] v = value[8*b +: 8] & 8'h9f;
        if (!v[CRW_PMPCFG_R] && v[CRW_PMPCFG_W]) v[CRW_PMPCFG_W] = 1'b0;
        if (!locked(base + b)) cfg[base + b] = v;
      end
    end else if (csr >= CRW_CSR_PMPADDR0 && csr <= CRW_CSR_PMPADDR15) begin
      int i = csr - CRW_CSR_PMPADDR0;
      if (!addr_locked(i)) paddr[i] = value;
    end
  endfunction

  function bit [31:0] csr_read(bit [11:0] csr);
    if (csr >= CRW_CSR_PMPCFG0 && csr <= CRW_CSR_PMPCFG3) begin
      int base = (csr - CRW_CSR_PMPCFG0) * 4;
      return {cfg[base+3], cfg[base+2], cfg[base+1], cfg[base]};
    end
    if (csr >= CRW_CSR_PMPADDR0 && csr <= CRW_CSR_PMPADDR15) return paddr[csr - CRW_CSR_PMPADDR0];
    return 0;
  endfunction

  // word index is the byte address divided by four
  function bit entry_match(int i, bit [33:0] word);
    bit [33:0] lo;
    bit [33:0] hi;
    bit [33:0] mask;
    case (mode(i))
      CRW_PMP_TOR: begin
        lo = (i == 0) ? 0 : {2'b00, paddr[i-1]};
        hi = {2'b00, paddr[i]};
        return word >= lo && word < hi;
      end
      CRW_PMP_NA4: return word == {2'b00, paddr[i]};
      CRW_PMP_NAPOT: begin
        // trailing ones of pmpaddr give the size, 2^(k+3) bytes
        mask = '1;
        for (int k = 0; k < 32; k++) begin
          if (!paddr[i][k]) begin
            mask = ~((34'd1 << (k + 1)) - 1);
            break;
          end
        end
        return (word & mask) == ({2'b00, paddr[i]} & mask);
      end
      default: return 0;
    endcase
  endfunction

  function bit word_allowed(bit [31:0] byte_addr, bit priv, bit need_r, bit need_w);
    bit [33:0] word = {2'b00, byte_addr[31:2]};
    for (int i = 0; i < CRW_PMP_ENTRIES; i++) begin
      if (entry_match(i, word)) begin
        if (priv == CRW_PRIV_M && !locked(i)) return 1;
        if (need_r && !cfg[i][CRW_PMPCFG_R]) return 0;
        if (need_w && !cfg[i][CRW_PMPCFG_W]) return 0;
        return 1;
      end
    end
    return priv == CRW_PRIV_M;
  endfunction
endclass
