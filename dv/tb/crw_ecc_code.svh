// ============================================================================
// crw_ecc_code.svh : SECDED code and TCM backdoor of the testbench
// ============================================================================

// ---------------------------------------------------------------- test interface
// Backdoor calls of crw_env, for tests. Every call takes a byte address in
// the TCM window and works on the 39-bit row of its 32-bit word. Call them
// between clock edges (a test step after an edge), never at an edge.
//
//   bd_write_word(addr, data)    write the codeword of data; the model takes
//                                it as a write of the word in this cycle
//   bd_write_cw(addr, cw)        write any 39 bits, e.g. a poisoned word
//   bd_flip(addr, bit)           invert codeword bit 0..38 (31:0 data, 38:32
//                                check bits); numbers over 38 flip nothing
//   bd_read_cw(addr)             the row as stored, 39 bits (a function)
//   bd_kind(addr)                CRW_ECC_CLEAN, CRW_ECC_CE or CRW_ECC_UE of
//                                the stored row (a function)
//   bd_preload_all(mode)         every row of every bank: CRW_FILL_RANDOM
//                                (codewords of random data), CRW_FILL_ZERO
//                                (the zero codeword) or CRW_FILL_KEEP (leave
//                                the power-up rows, and give the model their
//                                decoded state)
//   bd_check_word(addr)          fails the test when the stored row is not
//                                one the model allows (ECC state and data)
//
// crw_ecc_code gives the code itself: encode(data), syndrome(cw),
// kind(syndrome), column(bit), correct(cw) and mask_syndrome(flip mask).
//
// A test that wants the random power-up contents sets powerup_random in its
// constructor. Its rows are then decoded into the model (CRW_FILL_KEEP), so
// the model knows which words are clean, CE or UE. Every other test starts
// with CRW_FILL_RANDOM before reset ends.
//
// The environment watches both CSR channels. Every ECC CSR write, from the
// agents' csr_access or from a test driving the port itself, is applied to
// the model in its cycle, and every ECC CSR response and every cycle of
// ecc_irq is checked against the model once the reads made before it have
// been reported (at the latest when finish() runs). env.irq_mon.level_at(c)
// gives ecc_irq as seen in cycle c. model.ecc_init(first, last) records an
// initialization the monitor cannot have seen (the monitor takes the INIT
// write itself, so a second record of the same start is ignored).

localparam int CRW_ECC_CLEAN  = 0;
localparam int CRW_ECC_CE     = 1;
localparam int CRW_ECC_UE     = 2;

localparam int CRW_FILL_RANDOM = 0;
localparam int CRW_FILL_ZERO   = 1;
localparam int CRW_FILL_KEEP   = 2;

localparam int CRW_CW_BITS    = 39;

typedef bit [127:0] crw_synset;
localparam bit [6:0] CRW_POISON_SYND = 7'h7f;

// ---------------------------------------------------------------- code
// Data bit i has the i-th weight-3 column in increasing order, leaving out
// 0x07, 0x38 and 0x49. Check bit j has the column 1 << j.
class crw_ecc_code;
  static bit [6:0]  cols[CRW_CW_BITS];
  static int        kinds[128];
  static int        bit_of[128];
  static bit        built;

  static function void build();
    int n = 0;
    if (built) return;
    for (int v = 1; v < 128; v++) begin
      if ($countones(v) == 3 && v != 7'h07 && v != 7'h38 && v != 7'h49) begin
        if (n < 32) cols[n] = 7'(v);
        n++;
      end
    end
    for (int j = 0; j < 7; j++) cols[32 + j] = 7'(1 << j);
    for (int s = 0; s < 128; s++) begin
      kinds[s]  = (s == 0) ? CRW_ECC_CLEAN : CRW_ECC_UE;
      bit_of[s] = -1;
    end
    for (int b = 0; b < CRW_CW_BITS; b++) begin
      kinds[cols[b]]  = CRW_ECC_CE;
      bit_of[cols[b]] = b;
    end
    built = 1;
  endfunction

  static function bit [6:0] column(int b);
    build();
    return (b >= 0 && b < CRW_CW_BITS) ? cols[b] : 7'h00;
  endfunction

  static function bit [6:0] check_bits(bit [31:0] data);
    bit [6:0] c = 0;
    build();
    for (int b = 0; b < 32; b++) if (data[b]) c ^= cols[b];
    return c;
  endfunction

  static function bit [38:0] encode(bit [31:0] data);
    return {check_bits(data), data};
  endfunction

  static function bit [6:0] syndrome(bit [38:0] cw);
    return check_bits(cw[31:0]) ^ cw[38:32];
  endfunction

  static function int kind(bit [6:0] syn);
    build();
    return kinds[syn];
  endfunction

  // Codeword bit named by a single-bit syndrome, else -1
  static function int flipped_bit(bit [6:0] syn);
    build();
    return bit_of[syn];
  endfunction

  static function bit [31:0] correct(bit [38:0] cw);
    int b = flipped_bit(syndrome(cw));
    if (b >= 0 && b < 32) cw[b] = ~cw[b];
    return cw[31:0];
  endfunction

  // Syndrome of a flip mask over a clean codeword
  static function bit [6:0] mask_syndrome(bit [38:0] mask);
    bit [6:0] s = 0;
    build();
    for (int b = 0; b < CRW_CW_BITS; b++) if (mask[b]) s ^= cols[b];
    return s;
  endfunction

  // The rows of the check-bit table, as the specification lists them, must
  // match the columns built above.
  static function bit table_ok(output string seen);
    bit [31:0] rows[7] = '{32'h088c_965b, 32'h1135_2aad, 32'h225a_4d36, 32'h4460_71c7,
                           32'h8783_81f8, 32'hf803_fe00, 32'hfffc_0000};
    bit ok = 1;
    build();
    seen = "";
    for (int j = 0; j < 7; j++) begin
      bit [31:0] r = 0;
      for (int b = 0; b < 32; b++) r[b] = cols[b][j];
      if (r != rows[j]) ok = 0;
      seen = {seen, $sformatf(" %08h", r)};
    end
    return ok;
  endfunction
endclass

// ---------------------------------------------------------------- backdoor
// The testbench module extends this class with the hierarchical calls into
// the RAM of each bank, because a package cannot name the module tree.
virtual class crw_backdoor;
  pure virtual function bit [38:0] read_row(int bank, int row);
  pure virtual task write_row(int bank, int row, bit [38:0] cw);
  pure virtual task flip_row(int bank, int row, int index);
endclass
