// ============================================================================
// crw_mpu_ref.svh : Reference PMP and Smepmp decision of one word
// ============================================================================

// Words are counted in pmpaddr units, byte address bits [33:2].
localparam logic [31:0] REF_WINDOW_WORDS = 32'h0000_8000;

function automatic logic ref_entry_match(input logic [255:0]  cfg,
                                         input logic [1023:0] pmpaddr,
                                         input int            i,
                                         input logic [31:0]   word);
  logic [1:0]  mode;
  logic [31:0] here;
  logic [31:0] below;
  logic        napot;
  logic        seen_zero;
  mode  = cfg[i*8+3+:2];
  here  = pmpaddr[i*32+:32];
  below = (i == 0) ? 32'd0 : pmpaddr[(i-1)*32+:32];

  // NAPOT compares the bits above the lowest clear bit of pmpaddr
  napot     = 1'b1;
  seen_zero = 1'b0;
  for (int b = 0; b < 32; b++) begin
    if (seen_zero && word[b] != here[b]) napot = 1'b0;
    if (!here[b]) seen_zero = 1'b1;
  end

  case (mode)
    2'd1:    ref_entry_match = below <= word && word < here;
    2'd2:    ref_entry_match = word == here;
    2'd3:    ref_entry_match = napot;
    default: ref_entry_match = 1'b0;
  endcase
endfunction

// Data permissions {U write, U read, M write, M read} of a matching entry,
// from the truth table of the Smepmp specification with MML set, and from
// the privileged specification without it. The table has one nibble per
// LRWX value, 1111 first.
localparam logic [63:0] REF_MML_PERM = {
    4'b0101,  // 1111 shared data, read-only for both
    4'b0011,  // 1110 M read/write
    4'b0001,  // 1101 M read/execute
    4'b0001,  // 1100 M read
    4'b0001,  // 1011 shared code, M read/execute
    4'b0000,  // 1010 shared code, execute only
    4'b0000,  // 1001 M execute
    4'b0000,  // 1000 locked, inaccessible
    4'b1100,  // 0111 U read/write/execute
    4'b1100,  // 0110 U read/write
    4'b0100,  // 0101 U read/execute
    4'b0100,  // 0100 U read
    4'b1111,  // 0011 shared data, read/write for both
    4'b0111,  // 0010 shared data, M read/write, U read
    4'b0000,  // 0001 U execute
    4'b0000   // 0000 inaccessible
};

function automatic logic [3:0] ref_entry_perm(input logic [7:0] entry, input logic mml);
  logic [3:0] lrwx;
  logic       l;
  logic       r;
  logic       w;
  lrwx = {entry[7], entry[0], entry[1], entry[2]};
  l    = entry[7];
  r    = entry[0];
  w    = entry[1];
  if (mml) begin
    ref_entry_perm = REF_MML_PERM[lrwx*4+:4];
  end else begin
    ref_entry_perm = l ? {w, r, w, r} : {w, r, 2'b11};
  end
endfunction

function automatic logic ref_word_allowed(input logic [255:0]  cfg,
                                          input logic [1023:0] pmpaddr,
                                          input logic [2:0]    mseccfg,
                                          input logic          priv,
                                          input logic          read,
                                          input logic          write,
                                          input logic [31:0]   word);
  logic       found;
  logic [3:0] perm;
  logic       can_read;
  logic       can_write;
  found = 1'b0;
  perm  = 4'b0000;
  for (int i = 0; i < 32; i++) begin
    if (!found && ref_entry_match(cfg, pmpaddr, i, word)) begin
      found = 1'b1;
      perm  = ref_entry_perm(cfg[i*8+:8], mseccfg[0]);
    end
  end

  can_read  = priv ? perm[0] : perm[2];
  can_write = priv ? perm[1] : perm[3];

  // no match: M allowed unless MMWP, U denied
  if (found) begin
    ref_word_allowed = (can_read || !read) && (can_write || !write);
  end else begin
    ref_word_allowed = priv && !mseccfg[1];
  end
endfunction

// Denied words of an access, word 1 only for a two-word access
function automatic logic [1:0] ref_deny(input logic [255:0]  cfg,
                                        input logic [1023:0] pmpaddr,
                                        input logic [2:0]    mseccfg,
                                        input logic          valid,
                                        input logic          priv,
                                        input logic          read,
                                        input logic          write,
                                        input logic          two,
                                        input logic [31:0]   addr);
  logic [31:0] word0;
  logic [31:0] word1;
  logic [1:0]  deny;
  word0   = {2'b00, addr[31:2]};
  word1   = word0 + 32'd1;
  deny[0] = !(word0 < REF_WINDOW_WORDS
              && ref_word_allowed(cfg, pmpaddr, mseccfg, priv, read, write, word0));
  deny[1] = !(word1 < REF_WINDOW_WORDS
              && ref_word_allowed(cfg, pmpaddr, mseccfg, priv, read, write, word1));
  ref_deny = deny & {valid && two, valid};
endfunction
