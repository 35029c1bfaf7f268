// ============================================================================
// crw_stb_fill.v : Store-buffer fill window and register ownership
// ============================================================================

module crw_stb_fill (
    head_slot,
    valid_q,
    committed_q,
    dead_q,
    empty_q,
    chk_q,
    kind_q,
    mask_q,
    dwaddr_q,
    done_q,
    fdone_q,
    fown_q,
    freg_q,
    squash_kept,
    head_dwaddr,
    head_fown,
    own_now,
    freg_now,
    st_freg_is,
    st_fwait_is,
    st_frel_is,
    pf_valid_is,
    pf_dwaddr_is,
    pf_freg_is
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // ---------------------------------------------------------------- sizes
  parameter integer DEPTH = CRW_STB_DEPTH;

  localparam integer DW_BYTES = CRW_DW_BYTES;
  localparam integer HALF_BYTES = CRW_DW_BYTES / CRW_DW_WORDS;
  localparam integer HALVES = DEPTH * CRW_DW_WORDS;
  localparam integer WINDOW = (CRW_PF_DEPTH < DEPTH) ? CRW_PF_DEPTH + 1 : DEPTH;
  localparam integer W_HALVES = WINDOW * CRW_DW_WORDS;
  localparam integer PF_HALVES = CRW_PF_DEPTH * CRW_DW_WORDS;
  localparam integer PF_DWADDR_W = CRW_PF_DEPTH * CRW_DWADDR_W;
  localparam integer PAIR_W = CRW_BANK_W - 1;
  localparam integer FREL_W = CRW_NUM_BANKS * 2;

  // verilog_format: off
  // ---------------------------------------------------------------- slot state
  input  wire [DEPTH-1:0]              head_slot;
  input  wire [DEPTH-1:0]              valid_q;
  input  wire [DEPTH-1:0]              committed_q;
  input  wire [DEPTH-1:0]              dead_q;
  input  wire [DEPTH-1:0]              empty_q;
  input  wire [DEPTH-1:0]              chk_q;
  input  wire [DEPTH*CRW_KIND_W-1:0]   kind_q;
  input  wire [DEPTH*DW_BYTES-1:0]     mask_q;
  input  wire [DEPTH*CRW_DWADDR_W-1:0] dwaddr_q;
  input  wire [HALVES-1:0]             done_q;
  input  wire [HALVES-1:0]             fdone_q;
  input  wire [HALVES-1:0]             fown_q;
  input  wire [HALVES-1:0]             freg_q;
  input  wire [DEPTH-1:0]              squash_kept;
  input  wire [CRW_DWADDR_W-1:0]       head_dwaddr;
  input  wire [CRW_DW_WORDS-1:0]       head_fown;

  // ---------------------------------------------------------------- ownership
  output reg  [HALVES-1:0]             own_now;
  output reg  [HALVES-1:0]             freg_now;

  // ---------------------------------------------------------------- lane
  output wire [CRW_DW_WORDS-1:0]       st_freg_is;
  output reg  [CRW_DW_WORDS-1:0]       st_fwait_is;
  output reg  [FREL_W-1:0]             st_frel_is;
  output reg  [PF_HALVES-1:0]          pf_valid_is;
  output reg  [PF_DWADDR_W-1:0]        pf_dwaddr_is;
  output reg  [PF_HALVES-1:0]          pf_freg_is;
  // verilog_format: on

  // ============================================================================
  // Slot terms
  // ============================================================================

  // A half needs a fill register while it is partial or an AMO, or holds a
  // fill from before a merge made it whole.
  reg [ DEPTH-1:0] head_ok;
  reg [ DEPTH-1:0] run_ok;
  reg [HALVES-1:0] fill_kind;
  reg [HALVES-1:0] open;
  reg [HALVES-1:0] threat_src;

  always @(*) begin : slot_terms
    integer                  i;
    integer                  e;
    reg                      store;
    reg     [CRW_KIND_W-1:0] kind;
    reg     [HALF_BYTES-1:0] bytes;
    for (i = 0; i < DEPTH; i = i + 1) begin
      kind = kind_q[i*CRW_KIND_W+:CRW_KIND_W];
      store = kind == CRW_KIND_STORE;
      head_ok[i] = valid_q[i] & ~dead_q[i] & ~empty_q[i]
                   & ((committed_q[i] & (kind != CRW_KIND_LR)) | (chk_q[i] & store));
      run_ok[i] = valid_q[i] & (empty_q[i] | (~dead_q[i] & (chk_q[i] | committed_q[i]) & store));
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        bytes = mask_q[(i*CRW_DW_WORDS+e)*HALF_BYTES+:HALF_BYTES];
        fill_kind[i*CRW_DW_WORDS+e] = (|bytes) & ((kind == CRW_KIND_AMO) | (store & ~&bytes));
        open[i*CRW_DW_WORDS+e]       = ~done_q[i*CRW_DW_WORDS+e]
                                       & (fill_kind[i*CRW_DW_WORDS+e] | fdone_q[i*CRW_DW_WORDS+e]);
        threat_src[i*CRW_DW_WORDS+e] = valid_q[i] & fill_kind[i*CRW_DW_WORDS+e]
                                       & ~done_q[i*CRW_DW_WORDS+e] & ~fown_q[i*CRW_DW_WORDS+e];
      end
    end
  end

  // ============================================================================
  // Window positions
  // ============================================================================

  // Position p of the window is the slot p places after the head. The head
  // slot is one-hot, so each position takes its slot through an AND-OR on a
  // rotation of it and no adder on the head pointer lies before the window.
  reg [       WINDOW*DEPTH-1:0] at_pos;
  reg                           pos_head_ok;
  reg [             WINDOW-1:0] pos_run_ok;
  reg [             WINDOW-1:0] pos_empty;
  reg [             WINDOW-1:0] pos_kept;
  reg [           W_HALVES-1:0] pos_open;
  reg [           W_HALVES-1:0] pos_kind;
  reg [           W_HALVES-1:0] pos_fdone;
  reg [           W_HALVES-1:0] pos_fown;
  reg [           W_HALVES-1:0] pos_freg;
  reg [           W_HALVES-1:0] pos_threat;
  reg [WINDOW*CRW_DWADDR_W-1:0] pos_dwaddr;

  always @(*) begin : window_slots
    integer p;
    integer i;
    integer e;
    reg     hit;
    pos_head_ok = |(head_slot & head_ok);
    pos_run_ok  = {WINDOW{1'b0}};
    pos_empty   = {WINDOW{1'b0}};
    pos_kept    = {WINDOW{1'b0}};
    pos_open    = {W_HALVES{1'b0}};
    pos_kind    = {W_HALVES{1'b0}};
    pos_fdone   = {W_HALVES{1'b0}};
    pos_fown    = {W_HALVES{1'b0}};
    pos_freg    = {W_HALVES{1'b0}};
    pos_threat  = {W_HALVES{1'b0}};
    pos_dwaddr  = {WINDOW * CRW_DWADDR_W{1'b0}};
    for (p = 0; p < WINDOW; p = p + 1) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        hit = head_slot[(i+DEPTH-p)%DEPTH];
        at_pos[p*DEPTH+i] = hit;
        pos_run_ok[p] = pos_run_ok[p] | (hit & run_ok[i]);
        pos_empty[p] = pos_empty[p] | (hit & empty_q[i]);
        pos_kept[p] = pos_kept[p] | (hit & squash_kept[i]);
        pos_dwaddr[p*CRW_DWADDR_W+:CRW_DWADDR_W] = pos_dwaddr[p*CRW_DWADDR_W+:CRW_DWADDR_W]
            | ({CRW_DWADDR_W{hit}} & dwaddr_q[i*CRW_DWADDR_W+:CRW_DWADDR_W]);
        for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
          pos_open[p*CRW_DW_WORDS+e] = pos_open[p*CRW_DW_WORDS+e] | (hit & open[i*CRW_DW_WORDS+e]);
          pos_kind[p*CRW_DW_WORDS+e]   = pos_kind[p*CRW_DW_WORDS+e]
                                         | (hit & fill_kind[i*CRW_DW_WORDS+e]);
          pos_fdone[p*CRW_DW_WORDS+e]  = pos_fdone[p*CRW_DW_WORDS+e] | (hit & fdone_q[i*CRW_DW_WORDS+e]);
          pos_fown[p*CRW_DW_WORDS+e]   = pos_fown[p*CRW_DW_WORDS+e] | (hit & fown_q[i*CRW_DW_WORDS+e]);
          pos_freg[p*CRW_DW_WORDS+e]   = pos_freg[p*CRW_DW_WORDS+e] | (hit & freg_q[i*CRW_DW_WORDS+e]);
          pos_threat[p*CRW_DW_WORDS+e] = pos_threat[p*CRW_DW_WORDS+e]
                                         | (hit & threat_src[i*CRW_DW_WORDS+e]);
        end
      end
    end
  end

  // ---------------------------------------------------------------- address relations
  // The relations are compared between slots and then rotated, which is
  // shallower than rotating the addresses first.
  reg [DEPTH*DEPTH-1:0] slot_word;
  reg [DEPTH*DEPTH-1:0] slot_pair;
  reg [   HALVES*2-1:0] slot_held;
  reg [     FREL_W-1:0] fill_held;

  always @(*) begin : slot_relations
    integer i;
    integer j;
    integer e;
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) begin
        slot_word[i*DEPTH+j] = dwaddr_q[i*CRW_DWADDR_W+:CRW_DWADDR_W]
                               == dwaddr_q[j*CRW_DWADDR_W+:CRW_DWADDR_W];
        slot_pair[i*DEPTH+j] = dwaddr_q[i*CRW_DWADDR_W+:PAIR_W] == dwaddr_q[j*CRW_DWADDR_W+:PAIR_W];
      end
    end

    // registers holding a fill, and those at the bank of each half
    fill_held = {FREL_W{1'b0}};
    for (i = 0; i < HALVES; i = i + 1) begin
      if (fdone_q[i]) begin
        fill_held[{dwaddr_q[(i/CRW_DW_WORDS)*CRW_DWADDR_W+:PAIR_W], i[0], freg_q[i]}] = 1'b1;
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        slot_held[(i*CRW_DW_WORDS+e)*2] = fill_held[{dwaddr_q[i*CRW_DWADDR_W+:PAIR_W], e[0], 1'b0}];
        slot_held[(i*CRW_DW_WORDS+e)*2+1] = fill_held[{
          dwaddr_q[i*CRW_DWADDR_W+:PAIR_W], e[0], 1'b1
        }];
      end
    end
  end

  reg [WINDOW*WINDOW-1:0] same_word;
  reg [WINDOW*WINDOW-1:0] same_pair;
  reg [   W_HALVES*2-1:0] pos_held;

  always @(*) begin : window_relations
    integer p;
    integer q;
    integer h;
    integer e;
    for (p = 0; p < WINDOW; p = p + 1) begin
      for (q = 0; q < WINDOW; q = q + 1) begin
        same_word[p*WINDOW+q] = 1'b0;
        same_pair[p*WINDOW+q] = 1'b0;
        for (h = 0; h < DEPTH; h = h + 1) begin
          same_word[p*WINDOW+q] = same_word[p*WINDOW+q]
                                  | (head_slot[h] & slot_word[((h+p)%DEPTH)*DEPTH+(h+q)%DEPTH]);
          same_pair[p*WINDOW+q] = same_pair[p*WINDOW+q]
                                  | (head_slot[h] & slot_pair[((h+p)%DEPTH)*DEPTH+(h+q)%DEPTH]);
        end
      end
      for (e = 0; e < 2 * CRW_DW_WORDS; e = e + 1) begin
        pos_held[p*2*CRW_DW_WORDS+e] = 1'b0;
        for (h = 0; h < DEPTH; h = h + 1) begin
          pos_held[p*2*CRW_DW_WORDS+e] = pos_held[p*2*CRW_DW_WORDS+e]
                                         | (head_slot[h] & slot_held[((h+p)%DEPTH)*2*CRW_DW_WORDS+e]);
        end
      end
    end
  end

  // ============================================================================
  // Fill window
  // ============================================================================

  // The window is the head and the candidates behind it. A partial half or an
  // AMO owns one of the lane's two fill registers at its bank while it is one
  // of the two oldest halves in the window there that need or hold a fill.
  reg [W_HALVES-1:0] need_any;
  reg [W_HALVES-1:0] need;
  reg [W_HALVES-1:0] older;
  reg [W_HALVES-1:0] own;

  always @(*) begin : fill_window
    integer p;
    integer q;
    integer e;
    reg     run;
    reg     elig;
    reg     shadow;
    reg     one;
    reg     two;

    // eligible slots in program order
    run = 1'b1;
    for (p = 0; p < WINDOW; p = p + 1) begin
      if (p == 0) begin
        elig = pos_head_ok;
      end else begin
        run  = run & pos_run_ok[p];
        elig = run & ~pos_empty[p];
      end
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        need_any[p*CRW_DW_WORDS+e] = elig & pos_open[p*CRW_DW_WORDS+e];
      end
    end

    // A younger half of a word that an older half in the window still needs
    // waits, because it usually merges into the older one at commit, which
    // then writes both with a single fill.
    for (p = 0; p < WINDOW; p = p + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        shadow = 1'b0;
        for (q = 0; q < p; q = q + 1) begin
          shadow = shadow | (need_any[q*CRW_DW_WORDS+e] & same_word[q*WINDOW+p]);
        end
        need[p*CRW_DW_WORDS+e] = need_any[p*CRW_DW_WORDS+e] & ~shadow;
      end
    end

    // two oldest holders per bank
    for (p = 0; p < WINDOW; p = p + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        one = 1'b0;
        two = 1'b0;
        for (q = 0; q < p; q = q + 1) begin
          two = two | (one & need[q*CRW_DW_WORDS+e] & same_pair[q*WINDOW+p]);
          one = one | (need[q*CRW_DW_WORDS+e] & same_pair[q*WINDOW+p]);
        end
        older[p*CRW_DW_WORDS+e] = one;
        own[p*CRW_DW_WORDS+e]   = need[p*CRW_DW_WORDS+e] & ~two;
      end
    end
  end

  // ---------------------------------------------------------------- register choice
  // A continuing holder keeps its register. Any other half takes the register
  // that its mate does not keep, the mate being the youngest other holder at
  // its bank. Without a mate that keeps one, a half behind its mate takes
  // register 1 and any other half register 0.
  reg [W_HALVES-1:0] pos_reg;

  always @(*) begin : register_choice
    integer p;
    integer q;
    integer r;
    integer e;
    reg     mate;
    reg     younger;
    reg     keep;
    reg     behind;
    reg     other;
    for (p = 0; p < WINDOW; p = p + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        keep   = 1'b0;
        behind = 1'b0;
        other  = 1'b0;
        for (q = 0; q < WINDOW; q = q + 1) begin
          if (q != p) begin
            mate    = own[q*CRW_DW_WORDS+e] & same_pair[q*WINDOW+p];
            younger = 1'b0;
            for (r = q + 1; r < WINDOW; r = r + 1) begin
              if (r != p) begin
                younger = younger | (own[r*CRW_DW_WORDS+e] & same_pair[r*WINDOW+p]);
              end
            end
            keep = keep | (mate & ~younger & pos_fown[q*CRW_DW_WORDS+e]);
            other  = other | (mate & ~younger & pos_fown[q*CRW_DW_WORDS+e]
                              & ~pos_freg[q*CRW_DW_WORDS+e]);
            behind = behind | (mate & ~younger & (q < p));
          end
        end
        if (own[p*CRW_DW_WORDS+e] && pos_fown[p*CRW_DW_WORDS+e]) begin
          pos_reg[p*CRW_DW_WORDS+e] = pos_freg[p*CRW_DW_WORDS+e];
        end else begin
          pos_reg[p*CRW_DW_WORDS+e] = keep ? other : behind;
        end
      end
    end
  end

  // ---------------------------------------------------------------- back to slots
  always @(*) begin : slot_ownership
    integer p;
    integer i;
    integer e;
    reg     in_window;
    reg     reg_at;
    for (i = 0; i < DEPTH; i = i + 1) begin
      in_window = 1'b0;
      for (p = 0; p < WINDOW; p = p + 1) begin
        in_window = in_window | at_pos[p*DEPTH+i];
      end
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        own_now[i*CRW_DW_WORDS+e] = 1'b0;
        reg_at = 1'b0;
        for (p = 0; p < WINDOW; p = p + 1) begin
          own_now[i*CRW_DW_WORDS+e] = own_now[i*CRW_DW_WORDS+e]
                                      | (at_pos[p*DEPTH+i] & own[p*CRW_DW_WORDS+e]);
          reg_at = reg_at | (at_pos[p*DEPTH+i] & pos_reg[p*CRW_DW_WORDS+e]);
        end
        freg_now[i*CRW_DW_WORDS+e] = in_window ? reg_at : freg_q[i*CRW_DW_WORDS+e];
      end
    end
  end

  // ============================================================================
  // Head fill register
  // ============================================================================

  // A head half that fills or merges holds a register of its bank. One it
  // held in the cycle before names it from its slot. A new holder takes the
  // register its mate does not keep, the mate being the first half after the
  // head at that bank which needs a fill and does not wait for the head or
  // another older half of its word. The search agrees with the window's
  // choice whenever the head half needs a fill, which is the only case in
  // which a bank uses the index.
  reg [CRW_DW_WORDS-1:0] head_new_reg;

  always @(*) begin : head_register
    integer p;
    integer q;
    integer e;
    reg     covered;
    reg     found;
    reg     first;
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      head_new_reg[e] = 1'b0;
      found           = 1'b0;
      for (p = 1; p < WINDOW; p = p + 1) begin
        covered = pos_dwaddr[p*CRW_DWADDR_W+:CRW_DWADDR_W] == head_dwaddr;
        for (q = 1; q < p; q = q + 1) begin
          covered = covered | (need_any[q*CRW_DW_WORDS+e] & same_word[q*WINDOW+p]);
        end
        first = need_any[p*CRW_DW_WORDS+e] & ~covered
                & (pos_dwaddr[p*CRW_DWADDR_W+:PAIR_W] == head_dwaddr[PAIR_W-1:0]);
        head_new_reg[e] = head_new_reg[e]
                          | (first & ~found & pos_fown[p*CRW_DW_WORDS+e] & ~pos_freg[p*CRW_DW_WORDS+e]);
        found = found | first;
      end
    end
  end

  assign st_freg_is = (head_fown & pos_freg[CRW_DW_WORDS-1:0]) | (~head_fown & head_new_reg);

  // ============================================================================
  // FILL requests
  // ============================================================================

  // A candidate asks from the cycle in which it takes its register, and only
  // while no older half at its bank that holds no register could take it
  // from the candidate in this cycle. In its first cycle as a holder it asks
  // with the register chosen now, and only if no half at its bank holds a
  // fill in that register, because such a fill is released in this cycle.
  // Later it asks from registers and the squash inputs alone.
  // The head asks with the register chosen now, but in its first cycle as a
  // holder not while another half at its bank holds a fill, which it could
  // give up to the head in this cycle.
  reg [W_HALVES-1:0] fill_threat;

  always @(*) begin : fill_hold
    integer p;
    integer q;
    integer i;
    integer e;
    for (p = 0; p < WINDOW; p = p + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        fill_threat[p*CRW_DW_WORDS+e] = 1'b0;
        for (q = 0; q < p; q = q + 1) begin
          fill_threat[p*CRW_DW_WORDS+e] = fill_threat[p*CRW_DW_WORDS+e]
              | (pos_threat[q*CRW_DW_WORDS+e] & same_pair[q*WINDOW+p]);
        end
      end
    end

    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      st_fwait_is[e] = 1'b0;
      for (i = 0; i < DEPTH; i = i + 1) begin
        st_fwait_is[e] = st_fwait_is[e] | (~head_slot[i] & fdone_q[i*CRW_DW_WORDS+e] & ~head_fown[e]
            & (dwaddr_q[i*CRW_DWADDR_W+:PAIR_W] == head_dwaddr[PAIR_W-1:0]));
      end
    end

  end

  // ---------------------------------------------------------------- fill-ahead candidates
  // Candidate c is the slot head + 1 + c. A candidate squashed in this cycle
  // asks for no FILL, because it gives its register up now. A new holder
  // takes a register only if no fill is held in it at its bank. Its mate is
  // the one older half at its bank that needs a fill, or else the first
  // younger one, so the register it takes is found from the need of the
  // others without their ownership.
  always @(*) begin : fill_ahead
    integer c;
    integer p;
    integer q;
    integer e;
    reg     near;
    reg     mate_reg;
    reg     found;
    reg     free;
    reg     take;
    for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
      p = (c + 1) % DEPTH;
      pf_dwaddr_is[c*CRW_DWADDR_W+:CRW_DWADDR_W] = pos_dwaddr[p*CRW_DWADDR_W+:CRW_DWADDR_W];
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        found = 1'b0;
        free  = 1'b0;
        for (q = 0; q < WINDOW; q = q + 1) begin
          if (q != p) begin
            near = need[q*CRW_DW_WORDS+e] & same_pair[q*WINDOW+p]
                   & ((q < p) | (~older[p*CRW_DW_WORDS+e] & ~found));
            mate_reg = pos_fown[q*CRW_DW_WORDS+e] ? ~pos_freg[q*CRW_DW_WORDS+e] : (q < p);
            free = free | (near & ~pos_held[(p*CRW_DW_WORDS+e)*2+mate_reg]);
            found = found | (need[q*CRW_DW_WORDS+e] & same_pair[q*WINDOW+p] & (q > p));
          end
        end
        take = own[p*CRW_DW_WORDS+e] & (free | (~older[p*CRW_DW_WORDS+e] & ~found
                                                & ~pos_held[(p*CRW_DW_WORDS+e)*2]));
        pf_valid_is[c*CRW_DW_WORDS+e] = (c + 1 < DEPTH) & (pos_fown[p*CRW_DW_WORDS+e] | take)
                                        & pos_kind[p*CRW_DW_WORDS+e] & ~pos_fdone[p*CRW_DW_WORDS+e]
                                        & ~fill_threat[p*CRW_DW_WORDS+e] & ~pos_kept[p];
        pf_freg_is[c*CRW_DW_WORDS+e]  = pos_fown[p*CRW_DW_WORDS+e] ? pos_freg[p*CRW_DW_WORDS+e]
                                                                   : pos_reg[p*CRW_DW_WORDS+e];
      end
    end
  end

  // ---------------------------------------------------------------- fill register release
  // A holder with a FILL granted that loses its register to an older half or
  // is squashed releases the register at its bank in that cycle. A merge
  // that leaves a fill needless always finds the merging half displaced by
  // the target, which needs the same word, so the release does not wait for
  // the merge and the grants. No half is granted a FILL in a cycle in which
  // it gives up its register.
  always @(*) begin : fill_free
    integer i;
    integer s;
    st_frel_is = {FREL_W{1'b0}};
    for (i = 0; i < HALVES; i = i + 1) begin
      s = i / CRW_DW_WORDS;
      if (fdone_q[i] && (!own_now[i] || squash_kept[s])) begin
        st_frel_is[{dwaddr_q[s*CRW_DWADDR_W+:PAIR_W], i[0], freg_q[i]}] = 1'b1;
      end
    end
  end

endmodule
