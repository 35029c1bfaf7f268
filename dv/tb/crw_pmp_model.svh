// ============================================================================
// crw_pmp_model.svh : PMP and Smepmp state and access check of one hart
// ============================================================================

class crw_pmp_model;
  localparam int        ENTRIES         = 32;
  localparam bit [11:0] CFG_FIRST       = 12'h3a0;
  localparam bit [11:0] CFG_LAST        = 12'h3a7;
  localparam bit [11:0] CFG_ZERO_FIRST  = 12'h3a8;
  localparam bit [11:0] CFG_ZERO_LAST   = 12'h3af;
  localparam bit [11:0] ADDR_FIRST      = 12'h3b0;
  localparam bit [11:0] ADDR_LAST       = 12'h3cf;
  localparam bit [11:0] ADDR_ZERO_FIRST = 12'h3d0;
  localparam bit [11:0] ADDR_ZERO_LAST  = 12'h3ef;
  localparam bit [11:0] SEC             = 12'h747;
  localparam bit [11:0] SEC_HIGH        = 12'h757;

  bit [7:0]  cfg  [ENTRIES];
  bit [31:0] paddr[ENTRIES];
  bit        mml;
  bit        mmwp;
  bit        rlb;

  // outcome of the last csr_write
  int        last_refused;
  int        last_lock_dropped;
  int        last_rlb_applied;
  int        last_reserved;
  bit        last_rlb_refused;

  function void reset();
    foreach (cfg[i]) begin
      cfg[i]   = '0;
      paddr[i] = '0;
    end
    mml  = 0;
    mmwp = 0;
    rlb  = 0;
  endfunction

  // ------------------------------------------------------------- fields
  function bit locked(int i);
    return cfg[i][CRW_PMPCFG_L];
  endfunction

  function bit [1:0] mode(int i);
    return cfg[i][CRW_PMPCFG_A_HI:CRW_PMPCFG_A_LO];
  endfunction

  function bit [3:0] lrwx(int i);
    return {cfg[i][CRW_PMPCFG_L], cfg[i][CRW_PMPCFG_R], cfg[i][CRW_PMPCFG_W], cfg[i][CRW_PMPCFG_X]};
  endfunction

  function bit any_locked();
    foreach (cfg[i]) if (locked(i)) return 1;
    return 0;
  endfunction

  function bit [31:0] mseccfg();
    return {29'd0, rlb, mmwp, mml};
  endfunction

  // ------------------------------------------------------------- locks
  function bit cfg_locked(int i);
    return locked(i) && !rlb;
  endfunction

  // A locked TOR entry also freezes the pmpaddr below it
  function bit addr_locked(int i);
    if (rlb) return 0;
    if (locked(i)) return 1;
    if (i + 1 < ENTRIES && locked(i + 1) && mode(i + 1) == CRW_PMP_TOR) return 1;
    return 0;
  endfunction

  // Bits 6:5 are never stored, and R = 0, W = 1 is reserved while MML is clear
  function bit [7:0] legalize(bit [7:0] b);
    b[6:5] = 2'b00;
    if (!mml && !b[CRW_PMPCFG_R] && b[CRW_PMPCFG_W]) b[CRW_PMPCFG_W] = 1'b0;
    return b;
  endfunction

  // Locked rules with execute permission and locked shared code regions
  // cannot be added under MML without RLB
  function bit byte_refused(bit [7:0] b);
    bit [3:0] v = {b[CRW_PMPCFG_L], b[CRW_PMPCFG_R], b[CRW_PMPCFG_W], b[CRW_PMPCFG_X]};
    return mml && !rlb && v inside {4'b1001, 4'b1010, 4'b1011, 4'b1101};
  endfunction

  // ------------------------------------------------------------- CSR access
  // mseccfgh and the CSRs of entries 32 to 63 hold no field
  function bit csr_zero(bit [11:0] csr);
    return (csr >= CFG_ZERO_FIRST && csr <= CFG_ZERO_LAST) ||
           (csr >= ADDR_ZERO_FIRST && csr <= ADDR_ZERO_LAST) || csr == SEC_HIGH;
  endfunction

  function bit csr_known(bit [11:0] csr);
    return (csr >= CFG_FIRST && csr <= CFG_LAST) || (csr >= ADDR_FIRST && csr <= ADDR_LAST) ||
           csr == SEC || csr_zero(csr);
  endfunction

  function bit [31:0] csr_read(bit [11:0] csr);
    if (csr >= CFG_FIRST && csr <= CFG_LAST) begin
      int base = (csr - CFG_FIRST) * 4;
      return {cfg[base+3], cfg[base+2], cfg[base+1], cfg[base]};
    end
    if (csr >= ADDR_FIRST && csr <= ADDR_LAST) return paddr[csr - ADDR_FIRST];
    if (csr == SEC) return mseccfg();
    return 0;
  endfunction

  function void csr_write(bit [11:0] csr, bit [31:0] value);
    last_refused      = 0;
    last_lock_dropped = 0;
    last_rlb_applied  = 0;
    last_reserved     = 0;
    last_rlb_refused  = 0;
    if (csr >= CFG_FIRST && csr <= CFG_LAST) begin
      int base = (csr - CFG_FIRST) * 4;
      for (int b = 0; b < 4; b++) begin
        bit [7:0] v = legalize(value[8*b +: 8]);
        int       i = base + b;
        if (cfg_locked(i)) last_lock_dropped++;
        else if (byte_refused(v)) last_refused++;
        else begin
          if (locked(i) && rlb) last_rlb_applied++;
          if (v[CRW_PMPCFG_W] != value[8*b + CRW_PMPCFG_W]) last_reserved++;
          cfg[i] = v;
        end
      end
    end else if (csr >= ADDR_FIRST && csr <= ADDR_LAST) begin
      int i = csr - ADDR_FIRST;
      if (addr_locked(i)) last_lock_dropped++;
      else begin
        if (rlb && (locked(i) || (i + 1 < ENTRIES && locked(i + 1) && mode(i + 1) == CRW_PMP_TOR)))
          last_rlb_applied++;
        paddr[i] = value;
      end
    end else if (csr == SEC) begin
      mml  |= value[CRW_MSECCFG_MML];
      mmwp |= value[CRW_MSECCFG_MMWP];
      if (!rlb && any_locked()) last_rlb_refused = value[CRW_MSECCFG_RLB];
      else rlb = value[CRW_MSECCFG_RLB];
    end
  endfunction

  // ------------------------------------------------------------- matching
  // word is the byte address divided by four, as pmpaddr holds it
  function bit entry_match(int i, bit [31:0] word);
    bit [31:0] low;
    bit [31:0] mask;
    int        ones;
    case (mode(i))
      CRW_PMP_TOR: begin
        low = (i == 0) ? 32'd0 : paddr[i-1];
        return word >= low && word < paddr[i];
      end
      CRW_PMP_NA4: return word == paddr[i];
      CRW_PMP_NAPOT: begin
        // k trailing ones cover 2^(k+1) words, all ones the whole space
        ones = 0;
        while (ones < 32 && paddr[i][ones]) ones++;
        if (ones >= 31) return 1;
        mask = ~((32'd1 << (ones + 1)) - 1);
        return (word & mask) == (paddr[i] & mask);
      end
      default: return 0;
    endcase
  endfunction

  function int lowest_match(bit [31:0] byte_addr);
    bit [31:0] word = {2'b00, byte_addr[31:2]};
    for (int i = 0; i < ENTRIES; i++) if (entry_match(i, word)) return i;
    return -1;
  endfunction

  // ------------------------------------------------------------- permission
  // Smepmp truth table with MML set, data columns only:
  // {M read, M write, U read, U write} by L R W X
  function bit [3:0] mml_rights(bit [3:0] v);
    case (v)
      4'b0000: return 4'b00_00;
      4'b0001: return 4'b00_00;
      4'b0010: return 4'b11_10;
      4'b0011: return 4'b11_11;
      4'b0100: return 4'b00_10;
      4'b0101: return 4'b00_10;
      4'b0110: return 4'b00_11;
      4'b0111: return 4'b00_11;
      4'b1000: return 4'b00_00;
      4'b1001: return 4'b00_00;
      4'b1010: return 4'b00_00;
      4'b1011: return 4'b10_00;
      4'b1100: return 4'b10_00;
      4'b1101: return 4'b10_00;
      4'b1110: return 4'b11_00;
      default: return 4'b10_10;
    endcase
  endfunction

  // {read, write} of a word decided by entry i, or by no entry for i < 0
  function bit [1:0] rights(int i, bit priv);
    bit [3:0] row;
    if (i < 0) return (priv == CRW_PRIV_M && !mmwp) ? 2'b11 : 2'b00;
    if (mml) begin
      row = mml_rights(lrwx(i));
      return (priv == CRW_PRIV_M) ? row[3:2] : row[1:0];
    end
    if (priv == CRW_PRIV_M && !locked(i)) return 2'b11;
    return {cfg[i][CRW_PMPCFG_R], cfg[i][CRW_PMPCFG_W]};
  endfunction

  function bit word_allowed(bit [31:0] byte_addr, bit priv, bit need_r, bit need_w);
    bit [1:0] r = rights(lowest_match(byte_addr), priv);
    return (!need_r || r[1]) && (!need_w || r[0]);
  endfunction
endclass
