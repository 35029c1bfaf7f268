// ============================================================================
// crw_stb_tb.sv : Store buffer unit testbench against an entry model
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

module crw_stb_tb;

  localparam logic [1:0] K_STORE = 2'd0;
  localparam logic [1:0] K_LR    = 2'd1;
  localparam logic [1:0] K_SC    = 2'd2;
  localparam logic [1:0] K_AMO   = 2'd3;

  // ---------------------------------------------------------------- clock and reset
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk = ~clk;

  longint cycle;
  int     errors;
  int     max_print = 50;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR: crw_stb_tb: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------- DUT
  logic        alloc_valid_is;
  logic        alloc_two_is;
  logic [5:0]  alloc_tag_is;
  logic [1:0]  alloc_kind_is;
  logic [3:0]  alloc_func_is;
  logic        alloc_aq_is;
  logic        alloc_rl_is;
  logic [13:0] alloc_dwaddr_is;
  logic [7:0]  alloc_mask0_is;
  logic [7:0]  alloc_mask1_is;
  logic [1:0]  alloc_off_is;
  logic [2:0]  alloc_idx_is;
  logic [3:0]  stb_head_ptr;
  logic [3:0]  stb_tail_ptr;
  logic [1:0]  stb_room;
  logic        stb_empty;
  logic [7:0]  stb_event;
  logic        sd_valid;
  logic [5:0]  sd_tag;
  logic [31:0] sd_data;
  logic        kill_valid_bk;
  logic [2:0]  kill_idx_bk;
  logic        kill_two_bk;
  logic        pass_valid_bk;
  logic [2:0]  pass_idx_bk;
  logic        pass_two_bk;
  logic        cmt_valid;
  logic [5:0]  cmt_tag;
  logic        sq_valid;
  logic [5:0]  sq_from;
  logic        fwd_valid_bk;
  logic [29:0] fwd_waddr_bk;
  logic [7:0]  fwd_bmask_bk;
  logic [3:0]  fwd_tail_bk;
  logic [7:0]  fwd_hit_bk;
  logic [63:0] fwd_data_bk;
  logic        fwd_wait_bk;
  logic [2:0]  fwd_wait_idx_bk;
  logic        atom_req;
  logic [5:0]  atom_tag;
  logic [1:0]  atom_kind;
  logic        atom_slot_is;
  logic [1:0]  st_valid_is;
  logic        st_atom_is;
  logic [13:0] st_dwaddr_is;
  logic [63:0] st_wdata_is;
  logic [7:0]  st_wmask_is;
  logic [1:0]  st_kind_is;
  logic [3:0]  st_func_is;
  logic        st_full;
  logic [1:0]  st_fill_is;
  logic [1:0]  st_ripe_is;
  logic [1:0]  st_freg_is;
  logic [1:0]  st_wo_freg_is;
  logic [1:0]  st_fwait_is;
  logic [15:0] st_frel_is;
  logic [1:0]  st_gnt_is;
  logic [1:0]  st_fgnt_is;
  logic        st_held_is;
  logic [1:0]  nx_valid_is;
  logic [13:0] nx_dwaddr_is;
  logic [63:0] nx_wdata_is;
  logic [7:0]  nx_wmask_is;
  logic [1:0]  nx_fill_is;
  logic [1:0]  nx_freg_is;
  logic [1:0]  nx_gnt_is;
  logic [7:0]  pf_valid_is;
  logic [55:0] pf_dwaddr_is;
  logic [7:0]  pf_freg_is;
  logic [7:0]  pf_gnt_is;

  crw_stb dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .alloc_valid_is (alloc_valid_is),
      .alloc_two_is   (alloc_two_is),
      .alloc_tag_is   (alloc_tag_is),
      .alloc_kind_is  (alloc_kind_is),
      .alloc_func_is  (alloc_func_is),
      .alloc_aq_is    (alloc_aq_is),
      .alloc_rl_is    (alloc_rl_is),
      .alloc_dwaddr_is(alloc_dwaddr_is),
      .alloc_mask0_is (alloc_mask0_is),
      .alloc_mask1_is (alloc_mask1_is),
      .alloc_off_is   (alloc_off_is),
      .alloc_idx_is   (alloc_idx_is),
      .stb_head_ptr   (stb_head_ptr),
      .stb_tail_ptr   (stb_tail_ptr),
      .stb_room       (stb_room),
      .stb_empty      (stb_empty),
      .stb_event      (stb_event),
      .sd_valid       (sd_valid),
      .sd_tag         (sd_tag),
      .sd_data        (sd_data),
      .kill_valid_bk  (kill_valid_bk),
      .kill_idx_bk    (kill_idx_bk),
      .kill_two_bk    (kill_two_bk),
      .pass_valid_bk  (pass_valid_bk),
      .pass_idx_bk    (pass_idx_bk),
      .pass_two_bk    (pass_two_bk),
      .cmt_valid      (cmt_valid),
      .cmt_tag        (cmt_tag),
      .sq_valid       (sq_valid),
      .sq_from        (sq_from),
      .fwd_valid_bk   (fwd_valid_bk),
      .fwd_waddr_bk   (fwd_waddr_bk),
      .fwd_bmask_bk   (fwd_bmask_bk),
      .fwd_tail_bk    (fwd_tail_bk),
      .fwd_hit_bk     (fwd_hit_bk),
      .fwd_data_bk    (fwd_data_bk),
      .fwd_wait_bk    (fwd_wait_bk),
      .fwd_wait_idx_bk(fwd_wait_idx_bk),
      .atom_req       (atom_req),
      .atom_tag       (atom_tag),
      .atom_kind      (atom_kind),
      .atom_slot_is   (atom_slot_is),
      .st_valid_is    (st_valid_is),
      .st_atom_is     (st_atom_is),
      .st_dwaddr_is   (st_dwaddr_is),
      .st_wdata_is    (st_wdata_is),
      .st_wmask_is    (st_wmask_is),
      .st_kind_is     (st_kind_is),
      .st_func_is     (st_func_is),
      .st_full        (st_full),
      .st_fill_is     (st_fill_is),
      .st_ripe_is     (st_ripe_is),
      .st_freg_is     (st_freg_is),
      .st_wo_freg_is  (st_wo_freg_is),
      .st_fwait_is    (st_fwait_is),
      .st_frel_is     (st_frel_is),
      .st_gnt_is      (st_gnt_is),
      .st_fgnt_is     (st_fgnt_is),
      .st_held_is     (st_held_is),
      .nx_valid_is    (nx_valid_is),
      .nx_dwaddr_is   (nx_dwaddr_is),
      .nx_wdata_is    (nx_wdata_is),
      .nx_wmask_is    (nx_wmask_is),
      .nx_fill_is     (nx_fill_is),
      .nx_freg_is     (nx_freg_is),
      .nx_gnt_is      (nx_gnt_is),
      .pf_valid_is    (pf_valid_is),
      .pf_dwaddr_is   (pf_dwaddr_is),
      .pf_freg_is     (pf_freg_is),
      .pf_gnt_is      (pf_gnt_is)
  );

  // ================================================================ entry model
  typedef struct {
    bit        valid;
    bit [5:0]  tag;
    bit [1:0]  kind;
    bit [3:0]  func;
    bit        aq;
    bit        rl;
    bit [13:0] dwaddr;
    bit [7:0]  mask;
    bit [63:0] data;
    int        shift;
    bit        data_valid;
    bit        committed;
    bit        dead;
    bit [1:0]  done;
    bit        empty;
    bit        chk;
    bit [1:0]  fdone;
    bit [1:0]  fripe;
    bit [1:0]  fown;
    bit [1:0]  freg;
  } entry_t;

  entry_t m_ent[8];
  int     m_head;
  int     m_tail;
  bit [7:0] m_events;
  string    m_cause[8];
  string    due_cause[8];

  function automatic int occupancy();
    return (m_tail - m_head) & 15;
  endfunction

  function automatic int commit_ptr();
    int p = m_head;
    while (p != m_tail && m_ent[p&7].committed) p = (p + 1) & 15;
    return p;
  endfunction

  function automatic bit at_or_after(bit [5:0] a, bit [5:0] b);
    return 6'(a - b) < 32;
  endfunction

  function automatic bit [1:0] half_bits(bit [7:0] mask);
    return {|mask[7:4], |mask[3:0]};
  endfunction

  // store lane content the model expects this cycle
  typedef struct {
    bit [1:0]  valid;
    bit [13:0] dwaddr;
    bit [63:0] wdata;
    bit [7:0]  wmask;
    bit [1:0]  kind;
    bit [3:0]  func;
  } lane_t;

  function automatic bit head_is_drain();
    entry_t e = m_ent[m_head&7];
    return occupancy() != 0 && e.valid && e.committed && !e.dead && !e.empty &&
           e.kind == K_STORE;
  endfunction

  function automatic bit head_is_atomic();
    entry_t e = m_ent[m_head&7];
    return occupancy() != 0 && e.valid && e.committed && !e.dead && e.kind != K_STORE;
  endfunction

  function automatic bit expect_atom_req(bit held);
    entry_t e = m_ent[m_head&7];
    if (!head_is_atomic()) return 0;
    if (e.kind != K_LR && !e.data_valid) return 0;
    if (e.kind != K_LR && held) return 0;
    return 1;
  endfunction

  function automatic lane_t expect_lane(bit slot);
    lane_t  l;
    entry_t e = m_ent[m_head&7];
    l.valid  = 2'b00;
    l.dwaddr = e.dwaddr;
    l.wdata  = e.data;
    l.wmask  = e.mask;
    l.kind   = e.kind;
    l.func   = e.func;
    if (head_is_drain()) l.valid = half_bits(e.mask) & ~e.done;
    else if (head_is_atomic() && slot) l.valid = half_bits(e.mask);
    return l;
  endfunction

  // ---------------------------------------------------------------- forwarding model
  // Entries from the head up to the load's recorded tail are older. A byte
  // comes from the youngest older live entry holding it in a half that has
  // not been granted in an earlier cycle.
  function automatic bit [7:0] view_mask(entry_t e);
    bit [7:0] m = e.mask;
    if (!e.valid || e.dead || e.empty) return 8'h00;
    if (e.done[0]) m[3:0] = 4'h0;
    if (e.done[1]) m[7:4] = 4'h0;
    return m;
  endfunction

  function automatic bit blocks(entry_t e);
    return e.kind != K_STORE || !e.data_valid;
  endfunction

  int fwd_cases[string];

  task automatic check_forward();
    int        count = (fwd_tail_bk - m_head) & 15;
    bit [7:0]  want_hit = 0;
    bit [63:0] want_data = 0;
    bit        youngest_blocks = 0;
    bit [7:0]  blockers = 0;
    int        entries_hit[int];
    if (count > 8) count = 0;

    for (int w = 0; w < 2; w++) begin
      bit [14:0] waddr = fwd_waddr_bk[w*15+:15];
      for (int k = 0; k < 4; k++) begin
        int pos = waddr[0] * 4 + k;
        if (!fwd_bmask_bk[w*4+k]) continue;
        for (int n = count - 1; n >= 0; n--) begin
          int       p = (m_head + n) & 7;
          entry_t   e = m_ent[p];
          bit [7:0] vm = view_mask(e);
          if (e.dwaddr != waddr[14:1] || !vm[pos]) continue;
          if (blocks(e)) youngest_blocks = 1;
          else begin
            want_hit[w*4+k]          = 1'b1;
            want_data[w*32+k*8+:8]   = e.data[pos*8+:8];
            entries_hit[p]           = 1;
          end
          break;
        end
        for (int n = 0; n < count; n++) begin
          int       p = (m_head + n) & 7;
          entry_t   e = m_ent[p];
          bit [7:0] vm = view_mask(e);
          if (e.dwaddr == waddr[14:1] && vm[pos] && blocks(e)) blockers[p] = 1'b1;
        end
      end
    end

    if (fwd_wait_bk === 1'b1) begin
      fwd_cases["wait"]++;
      if (blockers == 0)
        fail($sformatf("load at %h/%h mask %b tail %0d waits on entry %0d, but no older entry blocks it",
                       fwd_waddr_bk[14:0], fwd_waddr_bk[29:15], fwd_bmask_bk, fwd_tail_bk,
                       fwd_wait_idx_bk));
      else if (!blockers[fwd_wait_idx_bk])
        fail($sformatf("load waits on entry %0d, blocking entries are %b", fwd_wait_idx_bk,
                       blockers));
    end else if (fwd_wait_bk !== 1'b0) begin
      fail("fwd_wait_bk unknown");
    end else if (youngest_blocks) begin
      fail($sformatf("load at %h/%h mask %b tail %0d does not wait, blocking entries %b",
                     fwd_waddr_bk[14:0], fwd_waddr_bk[29:15], fwd_bmask_bk, fwd_tail_bk,
                     blockers));
    end else begin
      bit bad = 0;
      if (blockers != 0) fwd_cases["older blocker passed"]++;
      if (want_hit != 0) fwd_cases["hit"]++;
      if (entries_hit.num() > 1) fwd_cases["several entries"]++;
      if ((want_hit & fwd_bmask_bk) != fwd_bmask_bk && want_hit != 0) fwd_cases["partial"]++;
      for (int b = 0; b < 8; b++) begin
        if (!fwd_bmask_bk[b]) continue;
        if (fwd_hit_bk[b] !== want_hit[b]) bad = 1;
        else if (want_hit[b] && fwd_data_bk[b*8+:8] !== want_data[b*8+:8]) bad = 1;
      end
      if (bad)
        fail($sformatf("load at %h/%h mask %b tail %0d: hit %b data %h, expected hit %b data %h",
                       fwd_waddr_bk[14:0], fwd_waddr_bk[29:15], fwd_bmask_bk, fwd_tail_bk,
                       fwd_hit_bk & fwd_bmask_bk, fwd_data_bk, want_hit, want_data));
    end
  endtask

  // ---------------------------------------------------------------- fill-ahead model
  // The window is the head and the four entries behind it. An entry behind
  // the head is a candidate while every entry from head + 1 up to it is a
  // merged entry or a live plain store whose check passed. A half needs a
  // fill register while it is unwritten and partial, or an AMO, or holds a
  // fill. A half of a word that an older half in the window needs waits. At
  // each bank the two oldest halves that need a register hold one.
  localparam int PF = 4;

  int       pf_cases[string];
  bit [1:0] m_owner[8];

  function automatic bit in_use(int p);
    return ((p - m_head) & 15) < occupancy();
  endfunction

  function automatic bit [1:0] fill_kind(entry_t e);
    bit [1:0] k;
    for (int h = 0; h < 2; h++) begin
      bit [3:0] m = e.mask[h*4+:4];
      k[h] = m != 0 && (e.kind == K_AMO || (e.kind == K_STORE && m != 4'hf));
    end
    return k;
  endfunction

  function automatic bit window_ok(int n);
    entry_t e = m_ent[(m_head+n)&7];
    if (!in_use(m_head + n) || !e.valid || e.empty || e.dead) return 0;
    if (n == 0) return (e.committed && e.kind != K_LR) || (e.chk && e.kind == K_STORE);
    for (int k = 1; k <= n; k++) begin
      entry_t o = m_ent[(m_head+k)&7];
      if (!in_use(m_head + k) || !o.valid) return 0;
      if (!o.empty && (o.dead || !(o.chk || o.committed) || o.kind != K_STORE)) return 0;
    end
    return 1;
  endfunction

  // owners of the lane's fill registers, per slot and half
  function automatic void plan_owners(output bit [1:0] owner[8], output bit [1:0] need_of[8]);
    bit [1:0] raw[8];
    for (int i = 0; i < 8; i++) begin
      owner[i]   = 0;
      need_of[i] = 0;
      raw[i]     = 0;
    end
    for (int n = 0; n <= PF && n < 8; n++) begin
      int     p = (m_head + n) & 7;
      entry_t e = m_ent[p];
      if (window_ok(n)) raw[p] = ~e.done & half_bits(e.mask) & (fill_kind(e) | e.fdone);
    end
    for (int n = 0; n <= PF && n < 8; n++) begin
      int p = (m_head + n) & 7;
      need_of[p] = raw[p];
      for (int k = 0; k < n; k++) begin
        int q = (m_head + k) & 7;
        for (int h = 0; h < 2; h++)
          if (n > 0 && raw[q][h] && m_ent[q].dwaddr == m_ent[p].dwaddr) need_of[p][h] = 0;
      end
    end
    for (int n = 0; n <= PF && n < 8; n++) begin
      int p = (m_head + n) & 7;
      for (int h = 0; h < 2; h++) begin
        int older = 0;
        for (int k = 0; k < n; k++) begin
          int q = (m_head + k) & 7;
          if (need_of[q][h] && m_ent[q].dwaddr[1:0] == m_ent[p].dwaddr[1:0]) older++;
        end
        owner[p][h] = need_of[p][h] && older < 2;
      end
    end
  endfunction

  // register each owner is given in this cycle
  bit [1:0] m_reg_now[8];

  // A candidate that holds its register waits while an older half of its
  // bank without a register could take it in this cycle.
  function automatic bit [1:0] threatened(int n);
    int p = (m_head + n) & 7;
    threatened = 0;
    for (int k = 0; k < n; k++) begin
      int     q = (m_head + k) & 7;
      entry_t o = m_ent[q];
      for (int h = 0; h < 2; h++)
        if (in_use(m_head + k) && o.valid && !o.empty && fill_kind(o)[h] && !o.done[h] && !o.fown[h] &&
            o.dwaddr[1:0] == m_ent[p].dwaddr[1:0])
          threatened[h] = 1;
    end
  endfunction

  // A candidate may ask in its first cycle as a holder when the register it
  // takes holds no fill of another half at the start of the cycle. With a
  // kept holder at the bank it takes the other register, so any fill held by
  // a half that is not kept is in that register. With none kept the choice
  // is open, and open[h] is set when exactly one register holds such a fill.
  function automatic bit [1:0] first_clean(int n, output bit [1:0] open, output bit [1:0] dirty_reg);
    int p = (m_head + n) & 7;
    first_clean = 0;
    open        = 0;
    dirty_reg   = 0;
    for (int h = 0; h < 2; h++) begin
      bit       kept = 0;
      bit       loser_fill = 0;
      bit [1:0] dirty = 0;
      for (int k = 0; k <= PF && k < 8; k++) begin
        int q = (m_head + k) & 7;
        if (q == p || m_ent[q].dwaddr[1:0] != m_ent[p].dwaddr[1:0]) continue;
        if (m_owner[q][h] && m_ent[q].fown[h]) kept = 1;
      end
      for (int i = 0; i < 8; i++) begin
        bit q_kept = 0;
        if (i == p || !m_ent[i].valid || !m_ent[i].fdone[h] || m_ent[i].dwaddr[1:0] != m_ent[p].dwaddr[1:0])
          continue;
        dirty[m_ent[i].freg[h]] = 1;
        for (int k = 0; k <= PF && k < 8; k++)
          if (((m_head + k) & 7) == i && m_owner[i][h] && m_ent[i].fown[h]) q_kept = 1;
        if (!q_kept) loser_fill = 1;
      end
      if (kept) first_clean[h] = !loser_fill;
      else if (dirty == 2'b00) first_clean[h] = 1;
      else if (dirty != 2'b11) begin
        open[h]      = 1;
        dirty_reg[h] = dirty[1];
      end
    end
  endfunction

  // The head asks for no FILL in its first cycle as a holder while another
  // half of its bank holds a fill.
  function automatic bit [1:0] head_waits();
    entry_t hd = m_ent[m_head&7];
    head_waits = 0;
    for (int h = 0; h < 2; h++)
      if (!hd.fown[h])
        for (int i = 0; i < 8; i++)
          if (i != (m_head & 7) && m_ent[i].fdone[h] && m_ent[i].dwaddr[1:0] == hd.dwaddr[1:0])
            head_waits[h] = 1;
  endfunction

  // squashed in this cycle: uncommitted, at or after the squash tag and not
  // committed in the same cycle
  function automatic bit squashed_now(int p);
    entry_t e = m_ent[p];
    if (!sq_valid || !e.valid || e.committed || !at_or_after(e.tag, sq_from)) return 0;
    return !(cmt_valid && e.tag == cmt_tag && !e.dead);
  endfunction

  task automatic check_candidates();
    bit [1:0] need_of[8];
    plan_owners(m_owner, need_of);
    for (int c = 0; c < PF; c++) begin
      int       p = (m_head + 1 + c) & 7;
      entry_t   e = m_ent[p];
      bit [1:0] open;
      bit [1:0] dirty_reg;
      bit [1:0] clean = first_clean(1 + c, open, dirty_reg);
      bit [1:0] held;
      bit [1:0] want;
      for (int h = 0; h < 2; h++)
        if (open[h]) clean[h] = pf_freg_is[c*2+h] != dirty_reg[h];
      held = e.fown | (m_owner[p] & clean);
      want = held & fill_kind(e) & ~e.fdone & ~threatened(1 + c);
      if (!in_use(m_head + 1 + c) || squashed_now(p)) want = 0;
      if (pf_valid_is[c*2+:2] !== want) begin
        fail($sformatf("pf_valid_is[%0d]=%b, expected %b (head %0d, entry %0d, held %b, fill %b, older %b)", c,
                       pf_valid_is[c*2+:2], want, m_head, p, e.fown, e.fdone, threatened(1 + c)));
      end else if (want != 0 && pf_dwaddr_is[c*14+:14] !== e.dwaddr) begin
        fail($sformatf("candidate %0d dwaddr=%h, expected %h", c, pf_dwaddr_is[c*14+:14], e.dwaddr));
      end
      for (int h = 0; h < 2; h++) m_reg_now[p][h] = pf_freg_is[c*2+h];
      if (in_use(m_head + 1 + c) && (m_owner[p] & ~e.fown & fill_kind(e) & ~e.fdone) != 0)
        pf_cases["first cycle as a holder"]++;
      if (in_use(m_head + 1 + c) && (want & ~e.fown) != 0)
        pf_cases["asks in its first cycle as a holder"]++;
      if (in_use(m_head + 1 + c) && (m_owner[p] & ~e.fown & ~clean & fill_kind(e) & ~e.fdone) != 0)
        pf_cases["takes a register that holds another fill"]++;
      if (in_use(m_head + 1 + c) && (e.fown & fill_kind(e) & ~e.fdone & threatened(1 + c)) != 0)
        pf_cases["waits for an older half without a register"]++;
      if (want != 0) begin
        pf_cases[$sformatf("candidate %0d", c)]++;
        if (want == 2'b11) pf_cases["both halves"]++;
        if (!e.committed) pf_cases["uncommitted"]++;
        if (head_is_atomic()) pf_cases["behind an atomic"]++;
      end
      if (in_use(m_head + 1 + c) && e.valid && window_ok(1 + c) && (fill_kind(e) & ~need_of[p] & ~e.done) != 0)
        pf_cases["waits for an older half of its word"]++;
    end
    for (int h = 0; h < 2; h++) m_reg_now[m_head&7][h] = st_freg_is[h];

    // One register per owner at each bank, kept while the fill is held
    for (int n = 0; n <= PF && n < 8; n++) begin
      int p = (m_head + n) & 7;
      for (int h = 0; h < 2; h++) begin
        if (!m_owner[p][h]) continue;
        if (m_ent[p].fdone[h] && m_reg_now[p][h] !== m_ent[p].freg[h])
          fail($sformatf("entry %0d half %0d changed its fill register while holding a fill", p, h));
        for (int k = 0; k < n; k++) begin
          int q = (m_head + k) & 7;
          if (m_owner[q][h] && m_ent[q].dwaddr[1:0] == m_ent[p].dwaddr[1:0] &&
              m_reg_now[q][h] === m_reg_now[p][h])
            fail($sformatf("entries %0d and %0d share fill register %0d at one bank", q, p, m_reg_now[p][h]));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------- second entry model
  function automatic bit [1:0] ready_halves(entry_t e);
    return (e.fdone & e.fripe) | (~e.fdone & ~fill_kind(e));
  endfunction

  function automatic bit [1:0] expect_second();
    entry_t   h = m_ent[m_head&7];
    entry_t   s = m_ent[(m_head+1)&7];
    bit [1:0] left;
    if (!head_is_drain() || !h.data_valid || occupancy() < 2) return 0;
    left = half_bits(h.mask) & ~h.done;
    if (!$onehot(left) || (left & ready_halves(h)) == 0) return 0;
    if (!s.valid || !s.committed || !s.data_valid || s.dead || s.empty || s.kind != K_STORE) return 0;
    return half_bits(s.mask) & ~s.done & ready_halves(s);
  endfunction

  // ---------------------------------------------------------------- output checks
  bit [7:0] event_due;
  int       lane_cases[string];

  task automatic check_outputs();
    lane_t l;
    bit    want_req;
    int    occ = occupancy();

    if (alloc_valid_is && alloc_idx_is !== 3'(m_tail))
      fail($sformatf("alloc_idx_is=%0d, expected %0d", alloc_idx_is, m_tail & 7));
    if (stb_head_ptr !== 4'(m_head) || stb_tail_ptr !== 4'(m_tail))
      fail($sformatf("head/tail=%0d/%0d, expected %0d/%0d", stb_head_ptr, stb_tail_ptr, m_head,
                     m_tail));
    if (stb_room !== {occ <= 6, occ <= 7})
      fail($sformatf("stb_room=%b with %0d slots in use", stb_room, occ));
    if (stb_empty !== (occ == 0)) fail($sformatf("stb_empty=%b with %0d in use", stb_empty, occ));
    if (st_full !== (occ == 8)) fail($sformatf("st_full=%b with %0d in use", st_full, occ));

    // wake-up events owed from the previous cycle
    for (int i = 0; i < 8; i++)
      if (event_due[i] && stb_event[i] !== 1'b1)
        fail($sformatf("no stb_event for entry %0d in the cycle of its change (%s) or the next",
                       i, due_cause[i]));

    // atomic request and store lane
    want_req = expect_atom_req(st_held_is);
    if (atom_req !== want_req)
      fail($sformatf("atom_req=%b, expected %b (head %0d kind %0d)", atom_req, want_req, m_head,
                     m_ent[m_head&7].kind));
    else if (want_req && (atom_tag !== m_ent[m_head&7].tag || atom_kind !== m_ent[m_head&7].kind))
      fail($sformatf("atom tag/kind=%0d/%0d, expected %0d/%0d", atom_tag, atom_kind,
                     m_ent[m_head&7].tag, m_ent[m_head&7].kind));

    // a ready atomic counts for the guards also while held or without its slot
    if (st_atom_is !== expect_atom_req(1'b0))
      fail($sformatf("st_atom_is=%b, expected %b (head %0d)", st_atom_is, expect_atom_req(1'b0), m_head));
    else if (st_atom_is && st_held_is && m_ent[m_head&7].kind != K_LR)
      lane_cases["held atomic"]++;

    l = expect_lane(atom_slot_is);
    if (st_valid_is !== l.valid) begin
      fail($sformatf("st_valid_is=%b, expected %b (head %0d)", st_valid_is, l.valid, m_head));
    end else if (l.valid != 0) begin
      bit [7:0] m = 0;
      if (l.valid[0]) m[3:0] = 4'hf;
      if (l.valid[1]) m[7:4] = 4'hf;
      if (st_dwaddr_is !== l.dwaddr || st_kind_is !== l.kind || (st_wmask_is & m) !== (l.wmask & m))
        fail($sformatf("store lane dwaddr/kind/mask=%h/%0d/%b, expected %h/%0d/%b", st_dwaddr_is,
                       st_kind_is, st_wmask_is & m, l.dwaddr, l.kind, l.wmask & m));
      else if (l.kind == K_AMO && st_func_is !== l.func)
        fail($sformatf("st_func_is=%0d, expected %0d", st_func_is, l.func));
      else if (l.kind != K_LR)
        for (int b = 0; b < 8; b++)
          if (l.wmask[b] && m[b] && st_wdata_is[b*8+:8] !== l.wdata[b*8+:8]) begin
            fail($sformatf("store lane data %h, expected %h under mask %b", st_wdata_is, l.wdata,
                           l.wmask & m));
            break;
          end
      lane_cases[l.kind == K_STORE ? "drain" : "atomic"]++;
      if (l.valid == 2'b11) lane_cases["both halves"]++;
    end

    // FILL hold and write register of the head
    if (st_fwait_is !== head_waits())
      fail($sformatf("st_fwait_is=%b, expected %b (head %0d)", st_fwait_is, head_waits(), m_head));
    else if ((st_valid_is & st_fwait_is & fill_kind(m_ent[m_head&7]) & ~m_ent[m_head&7].fdone) != 0)
      pf_cases["head waits for its FILL"]++;
    for (int h = 0; h < 2; h++)
      if (m_ent[m_head&7].fripe[h] && st_wo_freg_is[h] !== m_ent[m_head&7].freg[h])
        fail($sformatf("head half %0d offers register %0d, holds %0d", h, st_wo_freg_is[h],
                       m_ent[m_head&7].freg[h]));

    // fill phase of the head and the second entry
    if (occ != 0 && (st_valid_is != 0) &&
        ((st_fill_is & st_valid_is) !== (m_ent[m_head&7].fdone & st_valid_is) ||
         (st_ripe_is & st_valid_is) !== (m_ent[m_head&7].fripe & st_valid_is)))
      fail($sformatf("head fill phase %b/%b, expected %b/%b", st_fill_is, st_ripe_is,
                     m_ent[m_head&7].fdone, m_ent[m_head&7].fripe));
    begin
      bit [1:0] want_nx = expect_second();
      entry_t   sn = m_ent[(m_head+1)&7];
      if (nx_valid_is !== want_nx) begin
        fail($sformatf("nx_valid_is=%b, expected %b (head %0d)", nx_valid_is, want_nx, m_head));
      end else if (want_nx != 0) begin
        bit [7:0] m = 0;
        if (want_nx[0]) m[3:0] = 4'hf;
        if (want_nx[1]) m[7:4] = 4'hf;
        if (nx_dwaddr_is !== sn.dwaddr || (nx_wmask_is & m) !== (sn.mask & m) ||
            (nx_fill_is & want_nx) !== (sn.fdone & want_nx))
          fail($sformatf("second dwaddr/mask/fill=%h/%b/%b, expected %h/%b/%b", nx_dwaddr_is,
                         nx_wmask_is & m, nx_fill_is & want_nx, sn.dwaddr, sn.mask & m, sn.fdone & want_nx));
        for (int b = 0; b < 8; b++)
          if (sn.mask[b] && m[b] && nx_wdata_is[b*8+:8] !== sn.data[b*8+:8]) begin
            fail($sformatf("second data %h, expected %h under mask %b", nx_wdata_is, sn.data, sn.mask & m));
            break;
          end
        for (int h = 0; h < 2; h++)
          if (want_nx[h] && sn.fdone[h] && nx_freg_is[h] !== sn.freg[h])
            fail($sformatf("second half %0d merges over register %0d, its fill is in %0d", h,
                           nx_freg_is[h], sn.freg[h]));
        lane_cases["second offered"]++;
      end
    end

    check_candidates();
    if (fwd_valid_bk) check_forward();
  endtask

  // ---------------------------------------------------------------- model update at the edge
  bit [7:0] lane_mem[int];
  bit [7:0] ref_mem[int];

  function automatic void place_data(ref entry_t e, input bit [31:0] value);
    for (int j = 0; j < 4; j++) begin
      int pos = j + e.shift;
      if (pos >= 0 && pos < 8 && e.mask[pos]) e.data[pos*8+:8] = value[j*8+:8];
    end
  endfunction

  int merges;
  int sq_with_cmt;
  int frees;

  // Fill phases after the grants of this cycle: a fill granted now is held
  // from the next cycle and ripe from the one after; a half that is written
  // or loses its register drops its phase.
  // Registers given up in this cycle with a FILL granted before it are
  // released in this cycle. None may be given up in the cycle of its FILL.
  bit [15:0] m_rel_now;
  bit [1:0]  m_prev_fdone[8];
  bit [1:0]  m_fg[8];

  function automatic void give_up(int i, int h, bit [1:0] reg_index);
    bit [3:0] r = {m_ent[i].dwaddr[1:0], 1'(h), reg_index[h]};
    if (m_prev_fdone[i][h]) m_rel_now[r] = 1;
    if (m_fg[i][h]) fail($sformatf("entry %0d half %0d gave up its register in the cycle of its FILL", i, h));
  endfunction

  function automatic int older_owners(int i, int h);
    int n = (i - m_head) & 7;
    older_owners = 0;
    for (int k = 0; k < n; k++) begin
      int q = (m_head + k) & 7;
      if (m_owner[q][h] && m_ent[q].dwaddr[1:0] == m_ent[i].dwaddr[1:0]) older_owners++;
    end
  endfunction

  task automatic update_fills(lane_t l, bit [1:0] nx);
    bit [1:0] fg[8];
    m_rel_now = 0;
    for (int i = 0; i < 8; i++) fg[i] = 0;
    fg[m_head&7] = st_fgnt_is & l.valid;
    for (int c = 0; c < PF; c++) fg[(m_head+1+c)&7] |= pf_gnt_is[c*2+:2] & pf_valid_is[c*2+:2];
    for (int i = 0; i < 8; i++) begin
      bit [1:0] written = 0;
      bit [1:0] keep;
      if (i == (m_head & 7)) written = st_gnt_is & l.valid;
      if (i == ((m_head + 1) & 7)) written |= nx;
      keep = m_owner[i] & ~written;
      m_prev_fdone[i] = m_ent[i].fdone;
      m_fg[i]         = fg[i];
      for (int h = 0; h < 2; h++) begin
        if (m_ent[i].fdone[h] && !keep[h] && !written[h] && m_ent[i].valid)
          pf_cases[older_owners(i, h) >= 2 ? "holder with a fill gives up to an older half" :
                   "holder with a fill leaves the window"]++;
        if (fg[i][h] && !m_ent[i].committed && i != (m_head & 7)) pf_cases["filled before commit"]++;
        if (fg[i][h]) m_ent[i].freg[h] = m_reg_now[i][h];
        if (!keep[h] && !written[h] && m_ent[i].valid) give_up(i, h, m_ent[i].freg);
      end
      m_ent[i].fown  = keep;
      m_ent[i].fripe = m_ent[i].fdone & keep;
      m_ent[i].fdone = (m_ent[i].fdone | fg[i]) & keep;
      m_ent[i].fripe &= m_ent[i].fdone;
    end
  endtask

  // A half younger than slot i at the same bank that holds a fill
  function automatic bit younger_filled(int i, int h);
    for (int n = ((i - m_head) & 7) + 1; n < occupancy(); n++) begin
      int q = (m_head + n) & 7;
      if (m_ent[q].valid && m_ent[q].fdone[h] && m_ent[q].dwaddr[1:0] == m_ent[i].dwaddr[1:0]) return 1;
    end
    return 0;
  endfunction

  task automatic advance();
    lane_t  l = expect_lane(atom_slot_is);
    entry_t h = m_ent[m_head&7];
    bit [1:0] gnt = st_gnt_is & l.valid;
    bit [1:0] nx = nx_gnt_is & nx_valid_is;
    int       second = (m_head + 1) & 15;
    m_events = 0;
    update_fills(l, nx);
    h = m_ent[m_head&7];

    // grants at the head
    if (gnt != 0) begin
      for (int e = 0; e < 2; e++)
        if (gnt[e] && h.kind == K_STORE)
          for (int b = e * 4; b < e * 4 + 4; b++)
            if (h.mask[b]) lane_mem[h.dwaddr*8+b] = h.data[b*8+:8];
      m_events[m_head&7] = 1;
      m_cause[m_head&7]  = "grant";
      if (head_is_drain()) begin
        m_ent[m_head&7].done |= gnt;
        if ((half_bits(h.mask) & ~m_ent[m_head&7].done) == 0) begin
          m_ent[m_head&7].valid = 0;
          m_head = (m_head + 1) & 15;
          frees++;
        end
      end else begin
        m_ent[m_head&7].valid = 0;
        m_head = (m_head + 1) & 15;
        frees++;
      end
      // merged slots leave as the head passes them
      while (m_head != m_tail && m_ent[m_head&7].committed && m_ent[m_head&7].empty) begin
        m_ent[m_head&7].valid = 0;
        m_events[m_head&7] = 1;
        m_cause[m_head&7]  = "merged slot freed";
        m_head = (m_head + 1) & 15;
      end
    end

    // second entry written with the head's last half
    if (nx != 0) begin
      entry_t sn = m_ent[second&7];
      if (m_head != second) fail("second entry granted while the head stays");
      for (int e = 0; e < 2; e++)
        if (nx[e])
          for (int b = e * 4; b < e * 4 + 4; b++)
            if (sn.mask[b]) lane_mem[sn.dwaddr*8+b] = sn.data[b*8+:8];
      m_ent[second&7].done |= nx;
      m_events[second&7] = 1;
      m_cause[second&7]  = "pair grant";
      lane_cases["pair"]++;
      if ((half_bits(sn.mask) & ~m_ent[second&7].done) == 0) begin
        m_ent[second&7].valid = 0;
        m_head = (m_head + 1) & 15;
        frees++;
        while (m_head != m_tail && m_ent[m_head&7].committed && m_ent[m_head&7].empty) begin
          m_ent[m_head&7].valid = 0;
          m_events[m_head&7] = 1;
          m_cause[m_head&7]  = "merged slot freed";
          m_head = (m_head + 1) & 15;
        end
      end else begin
        lane_cases["pair, second stays"]++;
      end
    end

    // allocation
    if (alloc_valid_is) begin
      int n = alloc_two_is ? 2 : 1;
      for (int i = 0; i < n; i++) begin
        entry_t e;
        e.valid      = 1;
        e.tag        = alloc_tag_is;
        e.kind       = alloc_kind_is;
        e.func       = alloc_func_is;
        e.aq         = alloc_aq_is;
        e.rl         = alloc_rl_is;
        e.dwaddr     = alloc_dwaddr_is + i;
        e.mask       = i ? alloc_mask1_is : alloc_mask0_is;
        e.data       = 0;
        e.shift      = 0;
        while (!alloc_mask0_is[e.shift]) e.shift++;
        if (i) e.shift -= 8;
        e.data_valid = 0;
        e.committed  = 0;
        e.dead       = 0;
        e.done       = 2'b00;
        e.empty      = 0;
        e.chk        = 0;
        e.fdone      = 0;
        e.fripe      = 0;
        e.fown       = 0;
        e.freg       = 0;
        m_ent[m_tail&7] = e;
        m_tail = (m_tail + 1) & 15;
      end
    end

    // store data
    if (sd_valid)
      for (int n = 0; n < occupancy(); n++) begin
        int p = (m_head + n) & 7;
        if (m_ent[p].valid && !m_ent[p].committed && m_ent[p].tag == sd_tag &&
            m_ent[p].kind != K_LR) begin
          place_data(m_ent[p], sd_data);
          m_ent[p].data_valid = 1;
          // an entry that gets its data in its own allocation cycle has no waiter
          m_events[p] = !(alloc_valid_is && alloc_tag_is == sd_tag);
          m_cause[p]  = (alloc_valid_is && alloc_tag_is == sd_tag) ? "data with its allocation" :
                        m_ent[p].dead ? "data of a dead entry" : "data";
        end
      end

    // passed checks
    if (pass_valid_bk) begin
      m_ent[pass_idx_bk].chk = 1;
      if (pass_two_bk) m_ent[3'(pass_idx_bk+1)].chk = 1;
    end

    // failed checks
    if (kill_valid_bk) begin
      m_ent[kill_idx_bk].dead = 1;
      m_events[kill_idx_bk] = 1;
      m_cause[kill_idx_bk]  = "kill";
      if (kill_two_bk) begin
        m_ent[3'(kill_idx_bk+1)].dead = 1;
        m_events[3'(kill_idx_bk+1)] = 1;
        m_cause[3'(kill_idx_bk+1)]  = "kill";
      end
    end

    // commit, with the merge into the youngest committed entry
    if (cmt_valid) begin
      int p = commit_ptr();
      while (p != m_tail && m_ent[p&7].tag == cmt_tag && !m_ent[p&7].dead) begin
        int target = -1;
        for (int q = m_head; q != p; q = (q + 1) & 15)
          if (!m_ent[q&7].empty) target = q;
        m_ent[p&7].committed = 1;
        if (m_ent[p&7].kind == K_STORE)
          for (int b = 0; b < 8; b++)
            if (m_ent[p&7].mask[b]) ref_mem[m_ent[p&7].dwaddr*8+b] = m_ent[p&7].data[b*8+:8];
        if (target >= 0 && m_ent[p&7].kind == K_STORE) begin
          entry_t t = m_ent[target&7];
          if (t.kind == K_STORE && !t.dead && t.dwaddr == m_ent[p&7].dwaddr && t.done == 0 &&
              t.valid) begin
            for (int b = 0; b < 8; b++)
              if (m_ent[p&7].mask[b]) t.data[b*8+:8] = m_ent[p&7].data[b*8+:8];
            for (int h = 0; h < 2; h++)
              if (t.mask[h*4+:4] == 4'h0 && fill_kind(m_ent[p&7])[h]) begin
                pf_cases["merge makes an older half partial"]++;
                if (!m_ent[p&7].fdone[h] && younger_filled(target & 7, h))
                  pf_cases["merge makes an older half partial, younger holder filled"]++;
              end
            t.mask |= m_ent[p&7].mask;
            // the merging store hands a fill over to the target
            for (int h = 0; h < 2; h++) begin
              if (m_ent[p&7].fdone[h] && !t.fdone[h]) begin
                t.fdone[h] = 1;
                t.fripe[h] = m_ent[p&7].fripe[h];
                t.fown[h]  = 1;
                t.freg[h]  = m_ent[p&7].freg[h];
                pf_cases["fill handed over"]++;
              end else if (m_ent[p&7].fdone[h]) begin
                give_up(p & 7, h, m_ent[p&7].freg);
              end
            end
            m_ent[target&7]  = t;
            m_ent[p&7].empty = 1;
            m_ent[p&7].fdone = 0;
            m_ent[p&7].fripe = 0;
            m_ent[p&7].fown  = 0;
            merges++;
          end
        end
        p = (p + 1) & 15;
      end
    end

    // squash back to the oldest uncommitted entry at or after from
    if (sq_valid) begin
      int p = commit_ptr();
      if (cmt_valid) sq_with_cmt++;
      while (p != m_tail && !at_or_after(m_ent[p&7].tag, sq_from)) p = (p + 1) & 15;
      while (m_tail != p) begin
        m_tail = (m_tail - 1) & 15;
        if (m_owner[m_tail&7] != 0) pf_cases["squashed holder"]++;
        for (int h = 0; h < 2; h++) give_up(m_tail & 7, h, m_ent[m_tail&7].freg);
        m_ent[m_tail&7].valid = 0;
        m_ent[m_tail&7].fdone = 0;
        m_ent[m_tail&7].fripe = 0;
        m_ent[m_tail&7].fown  = 0;
        m_events[m_tail&7] = 1;
        m_cause[m_tail&7]  = "squash";
      end
    end

    // releases of the registers given up
    if (st_frel_is !== m_rel_now) fail($sformatf("st_frel_is=%b, expected %b", st_frel_is, m_rel_now));
    if (m_rel_now != 0) pf_cases["register released"]++;
  endtask

  // ================================================================ hart-side stimulus
  typedef struct {
    bit [5:0]  tag;
    bit [1:0]  kind;
    bit        two;
    int        slot;
    bit [31:0] data;
    bit        data_sent;
    longint    data_at;
    longint    alloc_at;
    bit        dead;
    longint    dead_at;
  } op_t;

  op_t    ops[$];
  bit [5:0] next_tag;
  longint sd_cycle_of[int];
  int     n_alloc;
  int     n_commit;
  int     n_squash;
  int     n_kill;
  int     n_two;
  int     n_atomic;
  int     sq_same_tag;

  // knobs drawn per run
  int alloc_pct;
  int gnt_pct;
  int held_pct;
  int cmt_pct;
  int slot_pct;
  int sq_pct;
  int kill_pct;
  int addr_span;

  function automatic bit [13:0] pick_dwaddr();
    if (occupancy() != 0 && $urandom_range(99) < 70) begin
      int n = $urandom_range(occupancy() - 1);
      return m_ent[(m_head+n)&7].dwaddr + $urandom_range(1);
    end
    return 14'($urandom_range(addr_span));
  endfunction

  task automatic drive_idle();
    alloc_valid_is <= 1'b0;
    sd_valid       <= 1'b0;
    kill_valid_bk  <= 1'b0;
    pass_valid_bk  <= 1'b0;
    cmt_valid      <= 1'b0;
    sq_valid       <= 1'b0;
    fwd_valid_bk   <= 1'b0;
    atom_slot_is   <= 1'b0;
    st_gnt_is      <= 2'b00;
    st_fgnt_is     <= 2'b00;
    nx_gnt_is      <= 2'b00;
    pf_gnt_is      <= 8'h00;
    st_held_is     <= 1'b0;
  endtask

  bit   draining;
  bit   quiet;

  // Chooses the inputs of the next cycle from the model state after the edge.
  task automatic plan_next();
    bit    sq = 0;
    bit    cmt = 0;
    int    oldest = -1;
    bit    held;
    bit    slot;
    lane_t l;

    // A directed sequence drives every input itself, and the coverage build
    // may apply these assignments after its own in the same time step.
    if (quiet) return;
    drive_idle();

    // ops holds the uncommitted ops in program order; commit the oldest
    // once its data has arrived in an earlier cycle
    if (ops.size() != 0 && !ops[0].dead && cycle >= ops[0].alloc_at + 2 &&
        (ops[0].kind == K_LR || (ops[0].data_sent && cycle >= ops[0].data_at)) &&
        (draining || $urandom_range(99) < cmt_pct)) begin
      cmt = 1;
      cmt_valid <= 1'b1;
      cmt_tag   <= ops[0].tag;
    end

    // squash after a kill, or now and then; a squash from the tag being
    // committed in the same cycle must leave that op in place
    begin
      int victim = -1;
      foreach (ops[i])
        if (victim < 0 && ops[i].dead && cycle >= ops[i].dead_at + 2) victim = i;
      if (victim < 0 && !draining && ops.size() != 0 && $urandom_range(999) < sq_pct * 10)
        victim = $urandom_range(ops.size() - 1);
      if (victim >= 0) begin
        sq = 1;
        n_squash++;
        sq_valid <= 1'b1;
        sq_from  <= ops[victim].tag;
        next_tag = ops[victim].tag;
        if (victim == 0 && cmt) begin
          sq_same_tag++;
          victim = 1;
        end
        for (int i = ops.size() - 1; i >= victim; i--) ops.delete(i);
      end else if (!draining && $urandom_range(999) < sq_pct * 2) begin
        sq = 1;
        n_squash++;
        sq_valid <= 1'b1;
        sq_from  <= next_tag;
      end
    end
    if (cmt) begin
      void'(ops.pop_front());
      n_commit++;
    end

    // kill the op allocated last cycle
    if (!sq && ops.size() != 0 && ops[$].alloc_at == cycle && !ops[$].dead &&
        $urandom_range(99) < kill_pct) begin
      kill_valid_bk    <= 1'b1;
      kill_idx_bk      <= 3'(ops[$].slot);
      kill_two_bk      <= ops[$].two;
      ops[$].dead      = 1;
      ops[$].dead_at   = cycle;
      n_kill++;
    end else if (!sq && ops.size() != 0 && ops[$].alloc_at == cycle && !ops[$].dead) begin
      pass_valid_bk    <= 1'b1;
      pass_idx_bk      <= 3'(ops[$].slot);
      pass_two_bk      <= ops[$].two;
    end

    // allocate a store, LR, SC or AMO
    if (!sq && !draining && $urandom_range(99) < alloc_pct) begin
      int        occ = occupancy();
      int        pick = $urandom_range(99);
      bit [1:0]  kind = pick < 88 ? K_STORE : (pick < 92 ? K_LR : (pick < 96 ? K_SC : K_AMO));
      int        size = 1 << $urandom_range(2);
      bit [13:0] dw = pick_dwaddr();
      int        off = $urandom_range(7);
      bit [15:0] bytes;
      bit        two;
      if (kind != K_STORE) begin
        size = 4;
        off  = off & 4;
      end else if ($urandom_range(3) != 0) begin
        off = off & ~(size - 1);
      end
      bytes = ((16'd1 << size) - 1) << off;
      two   = bytes[15:8] != 0;
      if (occ <= (two ? 6 : 7)) begin
        op_t o;
        o.tag       = next_tag;
        o.kind      = kind;
        o.two       = two;
        o.slot      = m_tail & 7;
        o.data      = $urandom;
        o.data_sent = (kind == K_LR);
        o.alloc_at  = cycle + 1;
        o.dead      = 0;
        ops.push_back(o);
        alloc_valid_is  <= 1'b1;
        alloc_two_is    <= two;
        alloc_tag_is    <= next_tag;
        alloc_kind_is   <= kind;
        alloc_func_is   <= 4'($urandom_range(8));
        alloc_aq_is     <= 1'($urandom);
        alloc_rl_is     <= 1'($urandom);
        alloc_dwaddr_is <= dw;
        alloc_mask0_is  <= bytes[7:0];
        alloc_mask1_is  <= two ? bytes[15:8] : 8'($urandom);
        alloc_off_is    <= 2'(off);
        next_tag        = next_tag + 1 + ($urandom_range(3) == 0);
        n_alloc++;
        if (two) n_two++;
        if (kind != K_STORE) n_atomic++;
      end
    end

    // store data, in the request cycle or later, oldest waiting first
    begin
      int pick = -1;
      foreach (ops[i])
        if (pick < 0 && !ops[i].data_sent && (draining || $urandom_range(99) < 40)) pick = i;
      if (pick >= 0 && !(sq && pick >= ops.size())) begin
        if (ops[pick].alloc_at <= cycle + 1) begin
          sd_valid <= 1'b1;
          sd_tag   <= ops[pick].tag;
          sd_data  <= ops[pick].data;
          ops[pick].data_sent = 1;
          ops[pick].data_at   = cycle + 1;
        end
      end
    end

    // load lookup with a tail between the commit point and the tail
    if ($urandom_range(99) < 70) begin
      int        cp = commit_ptr();
      int        span = (m_tail - cp) & 15;
      int        size = 1 << $urandom_range(2);
      bit [16:0] a;
      bit [15:0] bytes;
      a = {pick_dwaddr(), 3'($urandom)};
      if ($urandom_range(2) != 0) a = a & ~(size - 1);
      bytes = ((16'd1 << size) - 1) << a[1:0];
      fwd_valid_bk <= 1'b1;
      fwd_waddr_bk <= {15'(a[16:2] + 1), a[16:2]};
      fwd_bmask_bk <= bytes[7:0];
      fwd_tail_bk  <= 4'(cp + $urandom_range(span));
    end

    // head handshakes: held, slot and grants for the planned state
    held = 0;
    if ((head_is_drain() || (head_is_atomic() && m_ent[m_head&7].kind != K_LR)) &&
        $urandom_range(99) < held_pct)
      held = 1;
    slot = expect_atom_req(held) && $urandom_range(99) < slot_pct;
    st_held_is   <= held;
    atom_slot_is <= slot;
    l = expect_lane(slot);

    // A half that needs a fill takes its FILL first and its writing grant
    // from the second cycle after, and one grant goes to each bank.
    begin
      entry_t   hd = m_ent[m_head&7];
      bit [1:0] fk = fill_kind(hd);
      bit [7:0] busy = 0;
      bit [1:0] wgnt = 0;
      bit [1:0] fgnt = 0;
      bit [1:0] owner[8];
      bit [1:0] need_of[8];
      bit [1:0] nx_want;
      bit [7:0] pf_g = 0;
      bit [1:0] nx_g = 0;
      bit [1:0] hw = head_waits();
      for (int e = 0; e < 2; e++) begin
        if (!l.valid[e] || held || $urandom_range(99) >= gnt_pct) continue;
        if (fk[e] && !hd.fdone[e]) fgnt[e] = !hw[e];
        else if (!hd.fdone[e] || hd.fripe[e]) wgnt[e] = 1;
        if (fgnt[e] || wgnt[e]) busy[{hd.dwaddr[1:0], 1'(e)}] = 1;
      end
      st_fgnt_is <= fgnt;
      st_gnt_is  <= wgnt;

      // the second with the head's last half, at another bank
      nx_want = expect_second();
      if (nx_want != 0 && (half_bits(hd.mask) & ~hd.done & ~wgnt) == 0 && wgnt != 0)
        for (int e = 0; e < 2; e++) begin
          bit [2:0] b = {m_ent[(m_head+1)&7].dwaddr[1:0], 1'(e)};
          if (nx_want[e] && !busy[b] && $urandom_range(99) < 70) begin
            nx_g[e] = 1;
            busy[b] = 1;
          end
        end
      nx_gnt_is <= nx_g;

      // No grant to a new holder whose register the specification leaves open
      plan_owners(owner, need_of);
      m_owner = owner;
      for (int c = 0; c < PF; c++) begin
        int       p = (m_head + 1 + c) & 7;
        entry_t   e = m_ent[p];
        bit [1:0] open;
        bit [1:0] dirty_reg;
        bit [1:0] held = e.fown | (owner[p] & first_clean(1 + c, open, dirty_reg) & ~open);
        for (int h = 0; h < 2; h++) begin
          bit [2:0] b = {e.dwaddr[1:0], 1'(h)};
          if (in_use(m_head + 1 + c) && held[h] && fill_kind(e)[h] && !e.fdone[h] && !busy[b] &&
              !sq && !threatened(1 + c)[h] && $urandom_range(99) < gnt_pct) begin
            pf_g[c*2+h] = 1;
            busy[b]     = 1;
          end
        end
      end
      pf_gnt_is <= pf_g;
    end
  endtask

  // ================================================================ main loop
  bit [7:0] event_seen;

  task automatic run_cycles(int n);
    repeat (n) begin
      @(posedge clk);
      if (!rst_ni) continue;
      check_outputs();
      event_seen = stb_event;
      advance();
      event_due = m_events & ~event_seen;
      due_cause = m_cause;
      plan_next();
    end
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_ni = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    foreach (m_ent[i]) begin
      m_ent[i].valid = 0;
      m_ent[i].fdone = 0;
      m_ent[i].fripe = 0;
      m_ent[i].fown  = 0;
    end
    m_head         = 0;
    m_tail         = 0;
    event_due      = 0;
    ops.delete();
    lane_mem.delete();
    ref_mem.delete();
  endtask


  task automatic drain_all(string where);
    int n = 0;
    draining = 1;
    while (ops.size() != 0 || occupancy() != 0) begin
      run_cycles(1);
      if (++n > 5000) begin
        fail($sformatf("%s: store buffer did not drain in 5000 cycles (watchdog)", where));
        break;
      end
    end
    draining = 0;
    foreach (ref_mem[a])
      if (!lane_mem.exists(a) || lane_mem[a] != ref_mem[a]) begin
        fail($sformatf("%s: byte %h drained as %h, program order gives %h", where, a,
                       lane_mem.exists(a) ? lane_mem[a] : 8'hxx, ref_mem[a]));
        break;
      end
  endtask

  // ================================================================ merge over a filled holder
  // Store p merges at its commit into the older store t of the same 64-bit
  // word and gives t a partial half at a bank where the younger store y
  // already holds a fill. t is the head (variant 0) or the first candidate
  // behind a head at other banks (variant 1). p holds its register without
  // a FILL until it commits, and y is granted its FILL first. Only this
  // testbench can grant in that order, because the crossbar offers the older
  // candidate of a bank first.
  int merge_rounds;

  task automatic present_store(bit [13:0] dwaddr, bit [7:0] mask, output int slot);
    op_t o;
    int  first = 0;
    while (!mask[first]) first++;
    slot        = m_tail & 7;
    o.tag       = next_tag;
    o.kind      = K_STORE;
    o.two       = 0;
    o.slot      = slot;
    o.data      = $urandom;
    o.data_sent = 1;
    o.data_at   = cycle + 1;
    o.alloc_at  = cycle + 1;
    o.dead      = 0;
    ops.push_back(o);
    alloc_valid_is  <= 1'b1;
    alloc_two_is    <= 1'b0;
    alloc_tag_is    <= next_tag;
    alloc_kind_is   <= K_STORE;
    alloc_func_is   <= 4'd0;
    alloc_aq_is     <= 1'b0;
    alloc_rl_is     <= 1'b0;
    alloc_dwaddr_is <= dwaddr;
    alloc_mask0_is  <= mask;
    alloc_mask1_is  <= 8'($urandom);
    alloc_off_is    <= 2'(first);
    sd_valid        <= 1'b1;
    sd_tag          <= next_tag;
    sd_data         <= o.data;
    next_tag        = next_tag + 1;
    n_alloc++;
  endtask

  task automatic commit_oldest();
    cmt_valid <= 1'b1;
    cmt_tag   <= ops[0].tag;
    void'(ops.pop_front());
    n_commit++;
  endtask

  // FILL request the model expects of candidate c in the coming cycle
  function automatic bit [1:0] expected_ask(int c);
    int       p = (m_head + 1 + c) & 7;
    entry_t   e = m_ent[p];
    bit [1:0] owner[8];
    bit [1:0] need_of[8];
    bit [1:0] open;
    bit [1:0] dirty_reg;
    bit [1:0] held;
    plan_owners(owner, need_of);
    m_owner = owner;
    held = e.fown | (owner[p] & first_clean(1 + c, open, dirty_reg) & ~open);
    return held & fill_kind(e) & ~e.fdone & ~threatened(1 + c);
  endfunction

  task automatic merge_over_holder(int variant);
    bit [13:0] word_t = 14'($urandom);
    bit [13:0] word_y = word_t + 14'(4 * $urandom_range(1, 1000));
    bit [13:0] word_h = word_t + 14'(4 * $urandom_range(1, 1000) + $urandom_range(1, 3));
    bit [7:0]  mask_t = $urandom_range(1) ? 8'h0f : 8'(1 << $urandom_range(3));
    bit [7:0]  mask_p = 8'(1 << $urandom_range(4, 7));
    bit [7:0]  mask_y = $urandom_range(1) ? 8'(1 << $urandom_range(4, 7)) : 8'h30;
    bit [13:0] words[$];
    bit [7:0]  masks[$];
    int        slots[$];
    int        last;
    int        slot_y;
    int        c;

    if (variant == 1) begin
      words.push_back(word_h);
      masks.push_back(8'(1 << $urandom_range(7)));
    end
    words.push_back(word_t);
    masks.push_back(mask_t);
    words.push_back(word_t);
    masks.push_back(mask_p);
    words.push_back(word_y);
    masks.push_back(mask_y);
    last = words.size() - 1;

    // one cycle on the inputs planned before, then allocations in
    // consecutive cycles, each checked in the next, and every store older
    // than p committed two cycles after its allocation
    quiet = 1;
    run_cycles(1);
    for (int k = 0; k <= last + 1; k++) begin
      drive_idle();
      if (k <= last) begin
        int slot;
        present_store(words[k], masks[k], slot);
        slots.push_back(slot);
      end
      if (k >= 1) begin
        pass_valid_bk <= 1'b1;
        pass_idx_bk   <= 3'(slots[k-1]);
        pass_two_bk   <= 1'b0;
      end
      if (k >= 2 && k - 2 < last - 1) commit_oldest();
      run_cycles(1);
    end

    // y takes its FILL while p waits without one
    slot_y = slots[last];
    c      = ((slot_y - m_head) & 7) - 1;
    for (int n = 0; n < 8 && m_ent[slot_y].fdone == 2'b00; n++) begin
      drive_idle();
      pf_gnt_is[c*2+:2] <= expected_ask(c);
      run_cycles(1);
    end
    if (m_ent[slot_y].fdone == 2'b00) fail($sformatf("merge over a holder: slot %0d never asked for its FILL", slot_y));

    // p merges, then t holds the new half for a cycle with no grant
    drive_idle();
    commit_oldest();
    run_cycles(1);
    drive_idle();
    run_cycles(1);
    quiet = 0;
    merge_rounds++;
  endtask

  task automatic draw_knobs();
    alloc_pct = $urandom_range(90, 20);
    gnt_pct   = $urandom_range(90, 10);
    held_pct  = $urandom_range(3) * 10;
    cmt_pct   = $urandom_range(80, 10);
    slot_pct  = $urandom_range(100, 30);
    sq_pct    = $urandom_range(4);
    kill_pct  = $urandom_range(8);
    addr_span = $urandom_range(1) ? 7 : 16383;
  endtask

  // A candidate asks for no FILL while an older half of its bank needs one
  // without a register, and a merging half passes its place among the
  // holders to its target. No holder with a fill therefore loses its
  // register to an older half, and no new holder takes a register that holds
  // a fill. These counts are printed, not required.
  string unreached[$] = '{"holder with a fill gives up to an older half", "holder with a fill leaves the window",
                          "takes a register that holds another fill"};

  initial begin
    int phases;
    if (!$value$plusargs("phases=%d", phases)) phases = 40;
    if (!$value$plusargs("max_print=%d", max_print)) max_print = 50;
    drive_idle();
    alloc_two_is = 0;
    fwd_waddr_bk = 0;
    fwd_bmask_bk = 0;
    fwd_tail_bk  = 0;
    #1 rst_ni = 1'b0;
    reset_all();

    for (int ph = 0; ph < phases; ph++) begin
      draw_knobs();
      run_cycles(400);
      drain_all($sformatf("phase %0d", ph));
      merge_over_holder(ph % 2);
      drain_all($sformatf("phase %0d, merge over a holder", ph));
      if (ph % 10 == 9) begin
        draw_knobs();
        run_cycles($urandom_range(100, 10));
        reset_all();
        if (stb_empty !== 1'b1 || stb_room !== 2'b11) fail("store buffer not empty after reset");
      end
    end

    $display("crw_stb_tb: %0d allocated (%0d split, %0d atomic), %0d committed, %0d merged, %0d freed",
             n_alloc, n_two, n_atomic, n_commit, merges, frees);
    $display("crw_stb_tb: %0d squashed (%0d with a commit, %0d from the committed tag), %0d killed",
             n_squash, sq_with_cmt, sq_same_tag, n_kill);
    foreach (fwd_cases[s]) $display("crw_stb_tb: forward %s: %0d", s, fwd_cases[s]);
    foreach (lane_cases[s]) $display("crw_stb_tb: lane %s: %0d", s, lane_cases[s]);
    foreach (pf_cases[s]) $display("crw_stb_tb: fill-ahead %s: %0d", s, pf_cases[s]);
    foreach (unreached[k])
      if (!pf_cases.exists(unreached[k])) $display("crw_stb_tb: fill-ahead %s: 0", unreached[k]);
    $display("crw_stb_tb: %0d merges over a filled holder", merge_rounds);
    if (merges == 0 || sq_with_cmt == 0 || sq_same_tag == 0 || n_kill == 0 || !fwd_cases.exists("several entries") ||
        !fwd_cases.exists("wait") || !lane_cases.exists("atomic") || !lane_cases.exists("held atomic") ||
        !pf_cases.exists("candidate 3") || !pf_cases.exists("uncommitted") ||
        !pf_cases.exists("behind an atomic") || !pf_cases.exists("filled before commit") ||
        !pf_cases.exists("fill handed over") || !pf_cases.exists("register released") ||
        !pf_cases.exists("squashed holder") || !pf_cases.exists("waits for an older half of its word") ||
        !pf_cases.exists("asks in its first cycle as a holder") || !pf_cases.exists("head waits for its FILL") ||
        !pf_cases.exists("merge makes an older half partial, younger holder filled") ||
        !lane_cases.exists("pair") || !lane_cases.exists("pair, second stays"))
      fail("a required case was never exercised");
    if (errors == 0) begin
      $display("crw_stb_tb: PASS");
      $finish;
    end else begin
      $display("crw_stb_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end

  // cycle watchdog
  always @(posedge clk)
    if (cycle == 2_000_000) begin
      fail("watchdog: 2000000 cycles");
      $display("crw_stb_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end

endmodule
