// ============================================================================
// crw_bxb.v : Per-bank arbitration and return routing
// ============================================================================

module crw_bxb (
    clk,
    rst_ni,
    ld_valid,
    ld_waddr,
    ld_gnt,
    ld_rvalid,
    ld_rdata,
    ld_rue,
    st_valid,
    st_atom,
    st_dwaddr,
    st_wdata,
    st_wmask,
    st_kind,
    st_func,
    st_full,
    st_fill,
    st_ripe,
    st_freg,
    st_wo_freg,
    st_fwait,
    st_frel,
    nx_valid,
    nx_dwaddr,
    nx_wdata,
    nx_wmask,
    nx_fill,
    nx_freg,
    pf_valid,
    pf_dwaddr,
    pf_freg,
    st_gnt,
    st_fgnt,
    nx_gnt,
    pf_gnt,
    st_held,
    st_rvalid,
    st_rdata,
    st_rue,
    dma_valid,
    dma_we,
    dma_dwaddr,
    dma_wdata,
    dma_wstrb,
    dma_gnt,
    dma_poison,
    dma_rvalid,
    dma_rdata,
    dma_rue,
    sc_ok,
    guard_valid,
    guard_dwaddr,
    lr_gnt,
    sc_gnt,
    lr_ue,
    wr_valid,
    wr_dwaddr,
    wr_gnt,
    wr_last,
    wr2_gnt,
    wr2_dwaddr,
    init_busy,
    inj_armed,
    inj_used,
    bank_req,
    bank_op,
    bank_lane,
    bank_agent,
    bank_row,
    bank_freg,
    bank_wsel,
    bank_wo_data,
    bank_wo_mask,
    bank_wo_freg,
    bank_wo_func,
    bank_wo_row,
    bank_wo_op,
    bank_wo_rel,
    bank_inj,
    bank_hold,
    bank_frel,
    bank_rdata,
    bank_rue,
    bank_fill_ue
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_ecc.vh"

  // verilog_format: off
  input  wire                                                 clk;
  input  wire                                                 rst_ni;

  // ---------------------------------------------------------------- hart load lanes
  input  wire [CRW_NUM_HARTS*2-1:0]                           ld_valid;
  input  wire [CRW_NUM_HARTS*2*CRW_WADDR_W-1:0]               ld_waddr;
  output wire [CRW_NUM_HARTS*2-1:0]                           ld_gnt;
  output wire [CRW_NUM_HARTS*2-1:0]                           ld_rvalid;
  output wire [CRW_NUM_HARTS*2*CRW_XLEN-1:0]                  ld_rdata;
  output wire [CRW_NUM_HARTS*2-1:0]                           ld_rue;

  // ---------------------------------------------------------------- hart store lanes
  input  wire [CRW_NUM_HARTS*2-1:0]                           st_valid;
  input  wire [CRW_NUM_HARTS-1:0]                             st_atom;
  input  wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]                st_dwaddr;
  input  wire [CRW_NUM_HARTS*2*CRW_XLEN-1:0]                  st_wdata;
  input  wire [CRW_NUM_HARTS*CRW_DW_BYTES-1:0]                st_wmask;
  input  wire [CRW_NUM_HARTS*CRW_KIND_W-1:0]                  st_kind;
  input  wire [CRW_NUM_HARTS*CRW_AMO_FN_W-1:0]                st_func;
  input  wire [CRW_NUM_HARTS-1:0]                             st_full;
  input  wire [CRW_NUM_HARTS*2-1:0]                           st_fill;
  input  wire [CRW_NUM_HARTS*2-1:0]                           st_ripe;
  input  wire [CRW_NUM_HARTS*2-1:0]                           st_freg;
  input  wire [CRW_NUM_HARTS*2-1:0]                           st_wo_freg;
  input  wire [CRW_NUM_HARTS*2-1:0]                           st_fwait;
  input  wire [CRW_NUM_HARTS*CRW_NUM_BANKS*2-1:0]             st_frel;
  input  wire [CRW_NUM_HARTS*2-1:0]                           nx_valid;
  input  wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]                nx_dwaddr;
  input  wire [CRW_NUM_HARTS*2*CRW_XLEN-1:0]                  nx_wdata;
  input  wire [CRW_NUM_HARTS*CRW_DW_BYTES-1:0]                nx_wmask;
  input  wire [CRW_NUM_HARTS*2-1:0]                           nx_fill;
  input  wire [CRW_NUM_HARTS*2-1:0]                           nx_freg;
  input  wire [CRW_NUM_HARTS*CRW_PF_DEPTH*2-1:0]              pf_valid;
  input  wire [CRW_NUM_HARTS*CRW_PF_DEPTH*CRW_DWADDR_W-1:0]   pf_dwaddr;
  input  wire [CRW_NUM_HARTS*CRW_PF_DEPTH*2-1:0]              pf_freg;
  output wire [CRW_NUM_HARTS*2-1:0]                           st_gnt;
  output wire [CRW_NUM_HARTS*2-1:0]                           st_fgnt;
  output wire [CRW_NUM_HARTS*2-1:0]                           nx_gnt;
  output wire [CRW_NUM_HARTS*CRW_PF_DEPTH*2-1:0]              pf_gnt;
  output wire [CRW_NUM_HARTS-1:0]                             st_held;
  output wire [CRW_NUM_HARTS-1:0]                             st_rvalid;
  output wire [CRW_NUM_HARTS*CRW_XLEN-1:0]                    st_rdata;
  output wire [CRW_NUM_HARTS-1:0]                             st_rue;

  // ---------------------------------------------------------------- DMA lane
  input  wire [CRW_DW_WORDS-1:0]                              dma_valid;
  input  wire                                                 dma_we;
  input  wire [CRW_DWADDR_W-1:0]                              dma_dwaddr;
  input  wire [2*CRW_XLEN-1:0]                                dma_wdata;
  input  wire [CRW_DW_BYTES-1:0]                              dma_wstrb;
  output wire [CRW_DW_WORDS-1:0]                              dma_gnt;
  output wire [CRW_DW_WORDS-1:0]                              dma_poison;
  output wire [CRW_DW_WORDS-1:0]                              dma_rvalid;
  output wire [2*CRW_XLEN-1:0]                                dma_rdata;
  output wire [CRW_DW_WORDS-1:0]                              dma_rue;

  // ---------------------------------------------------------------- reservations and guards
  input  wire [CRW_NUM_HARTS-1:0]                             sc_ok;
  input  wire [CRW_NUM_HARTS-1:0]                             guard_valid;
  input  wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]                guard_dwaddr;
  output wire [CRW_NUM_HARTS-1:0]                             lr_gnt;
  output wire [CRW_NUM_HARTS-1:0]                             sc_gnt;
  output wire [CRW_NUM_HARTS-1:0]                             lr_ue;
  output wire [CRW_NUM_AGENTS-1:0]                            wr_valid;
  output wire [CRW_NUM_AGENTS*CRW_DWADDR_W-1:0]               wr_dwaddr;
  output wire [CRW_NUM_AGENTS-1:0]                            wr_gnt;
  output wire [CRW_NUM_AGENTS-1:0]                            wr_last;
  output wire [CRW_NUM_HARTS-1:0]                             wr2_gnt;
  output wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]                wr2_dwaddr;

  // ---------------------------------------------------------------- initialization and injection
  input  wire                                                 init_busy;
  input  wire [CRW_NUM_HARTS-1:0]                             inj_armed;
  output wire [CRW_NUM_HARTS-1:0]                             inj_used;

  // ---------------------------------------------------------------- banks
  output wire [CRW_NUM_BANKS-1:0]                             bank_req;
  output wire [CRW_NUM_BANKS*CRW_BOP_W-1:0]                   bank_op;
  output wire [CRW_NUM_BANKS*CRW_LANE_W-1:0]                  bank_lane;
  output wire [CRW_NUM_BANKS*CRW_ERR_AGENT_W-1:0]             bank_agent;
  output wire [CRW_NUM_BANKS*CRW_ROW_W-1:0]                   bank_row;
  output wire [CRW_NUM_BANKS*CRW_FREG_W-1:0]                  bank_freg;
  output wire [CRW_NUM_BANKS*CRW_NUM_WSRC-1:0]                bank_wsel;
  output wire [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_XLEN-1:0]       bank_wo_data;
  output wire [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_WORD_BYTES-1:0] bank_wo_mask;
  output wire [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_FREG_W-1:0]     bank_wo_freg;
  output wire [CRW_NUM_BANKS*CRW_NUM_HARTS*CRW_AMO_FN_W-1:0]  bank_wo_func;
  output wire [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_ROW_W-1:0]      bank_wo_row;
  output wire [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_BOP_W-1:0]      bank_wo_op;
  output wire [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_FREG_W-1:0]     bank_wo_rel;
  output wire [CRW_NUM_BANKS-1:0]                             bank_inj;
  output wire [CRW_NUM_BANKS-1:0]                             bank_hold;
  output wire [CRW_NUM_BANKS*CRW_NUM_FREGS-1:0]               bank_frel;
  input  wire [CRW_NUM_BANKS*CRW_XLEN-1:0]                    bank_rdata;
  input  wire [CRW_NUM_BANKS-1:0]                             bank_rue;
  input  wire [CRW_NUM_BANKS*CRW_NUM_FREGS-1:0]               bank_fill_ue;
  // verilog_format: on

  // ---------------------------------------------------------------- return codes
  localparam integer RET_W = 3;
  localparam [RET_W-1:0] RET_LD = 3'd0;  // 0..3: hart h load word w at h*2+w
  localparam [RET_W-1:0] RET_ST = 3'd4;  // 4..5: hart h atomic read
  localparam [RET_W-1:0] RET_DMA = 3'd6;  // 6..7: DMA half e

  localparam integer HALF_BYTES = CRW_WORD_BYTES;
  localparam integer AGENT_W = 2;
  localparam [AGENT_W-1:0] LAST_AGENT = 2'd2;

  // Writing halves: index lane*2 + parity, lanes 0 and 1 the harts, 2 the DMA port.
  localparam integer NUM_HALVES = CRW_NUM_LANES * CRW_DW_WORDS;
  localparam integer PAIR_W = CRW_BANK_W - 1;

  // ---------------------------------------------------------------- store-lane kind decode
  reg [CRW_NUM_HARTS-1:0] st_write;
  reg [CRW_NUM_HARTS-1:0] st_amo;
  reg [CRW_NUM_HARTS-1:0] st_sc;
  reg [CRW_NUM_HARTS-1:0] st_lr;

  always @* begin : p_kind_decode
    integer h;
    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      st_lr[h]    = st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_LR;
      st_sc[h]    = st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_SC;
      st_amo[h]   = st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_AMO;
      st_write[h] = ~st_lr[h];
    end
  end

  // ---------------------------------------------------------------- guard holds
  // A hart's write is held by the other hart's guard, a DMA write by either.
  reg [CRW_NUM_HARTS-1:0] guard_hit_dma;
  reg [CRW_NUM_HARTS-1:0] st_hold;
  reg                     dma_hold;

  always @* begin : p_guard_hold
    integer h;
    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      guard_hit_dma[h] = guard_valid[h] &
                         (guard_dwaddr[h*CRW_DWADDR_W+:CRW_DWADDR_W] == dma_dwaddr);
      st_hold[h]       = st_write[h] & guard_valid[CRW_NUM_HARTS-1-h] &
                         (guard_dwaddr[(CRW_NUM_HARTS-1-h)*CRW_DWADDR_W+:CRW_DWADDR_W] ==
                          st_dwaddr[h*CRW_DWADDR_W+:CRW_DWADDR_W]);
    end
    dma_hold = dma_we & (|guard_hit_dma);
  end

  // The hold is not gated by st_valid, because the store buffer decides from
  // it whether to offer its atomic at all.
  assign st_held = st_hold;

  // ---------------------------------------------------------------- writing halves
  // A partial half and every AMO take a FILL grant first and their writing
  // grant from two cycles later. The store buffer keeps the phases of the
  // hart lanes per slot, the DMA lane keeps its own here. The phase stays
  // through holds and cycles without an offer, because the DMA lane keeps the
  // same beat until its writing grant.
  reg  [CRW_DW_WORDS-1:0] dma_fill_q;
  reg  [CRW_DW_WORDS-1:0] dma_ripe_q;
  wire [  NUM_HALVES-1:0] fill_done = {dma_fill_q, st_fill};
  wire [  NUM_HALVES-1:0] fill_ripe = {dma_ripe_q, st_ripe};

  // fill register of each writing half
  function automatic [CRW_FREG_W-1:0] hart_freg;
    input [CRW_FREG_W-2:0] hart;
    input reg_index;
    begin
      hart_freg = {hart, reg_index};
    end
  endfunction

  // The grant names the register of the FILL, which a new holder at the
  // head chooses late. The offer names the register a filled half merges
  // over, which the store buffer keeps in a register, so the UE flag of a
  // MERGE or AMO is taken from the offer.
  reg [NUM_HALVES*CRW_FREG_W-1:0] half_freg;
  reg [NUM_HALVES*CRW_FREG_W-1:0] half_wo_freg;

  always @* begin : p_half_freg
    integer i;
    for (i = 0; i < NUM_HALVES; i = i + 1) begin
      if (i < CRW_NUM_HARTS * 2) begin
        half_freg[i*CRW_FREG_W+:CRW_FREG_W]    = hart_freg(i[CRW_FREG_W-1:1], st_freg[i]);
        half_wo_freg[i*CRW_FREG_W+:CRW_FREG_W] = hart_freg(i[CRW_FREG_W-1:1], st_wo_freg[i]);
      end else begin
        half_freg[i*CRW_FREG_W+:CRW_FREG_W]    = CRW_FREG_DMA;
        half_wo_freg[i*CRW_FREG_W+:CRW_FREG_W] = CRW_FREG_DMA;
      end
    end
  end

  reg [          NUM_HALVES-1:0] half_valid;
  reg [          NUM_HALVES-1:0] half_ready;
  reg [   NUM_HALVES*PAIR_W-1:0] half_pair;
  reg [NUM_HALVES*CRW_BOP_W-1:0] half_op;
  reg [          NUM_HALVES-1:0] half_fill_ue;

  always @* begin : p_half
    integer                       i;
    integer                       l;
    integer                       e;
    reg                           write;
    reg                           whole;
    reg                           fill;
    reg                           amo;
    reg                           ue;
    reg                           wait_fill;
    reg     [(1<<CRW_FREG_W)-1:0] bank_ue;
    reg     [         PAIR_W-1:0] pair;
    reg     [      CRW_BOP_W-1:0] op;
    for (i = 0; i < NUM_HALVES; i = i + 1) begin
      l = i / 2;
      e = i % 2;
      if (l < CRW_NUM_HARTS) begin
        half_valid[i] = st_valid[l*2+e] & ~st_hold[l];
        pair          = st_dwaddr[l*CRW_DWADDR_W+:PAIR_W];
        write         = st_write[l];
        amo           = st_amo[l];
        whole         = st_sc[l] | (&st_wmask[l*CRW_DW_BYTES+e*HALF_BYTES+:HALF_BYTES]);
        wait_fill     = st_fwait[l*2+e];
      end else begin
        half_valid[i] = dma_valid[e] & ~dma_hold;
        pair          = dma_dwaddr[PAIR_W-1:0];
        write         = dma_we;
        amo           = 1'b0;
        whole         = &dma_wstrb[e*HALF_BYTES+:HALF_BYTES];
        wait_fill     = 1'b0;
      end
      fill = write & (amo | ~whole);
      // The unused register indices read as no error.
      bank_ue = {(1 << CRW_FREG_W) {1'b0}};
      bank_ue[CRW_NUM_FREGS-1:0] = bank_fill_ue[{pair, e[0]}*CRW_NUM_FREGS+:CRW_NUM_FREGS];
      ue = bank_ue[half_wo_freg[i*CRW_FREG_W+:CRW_FREG_W]];

      // A filled half is always written as a MERGE, so that its fill register
      // is freed, also when a later store merged at commit made it whole.
      if (fill_done[i]) begin
        op = amo ? CRW_BOP_AMO : CRW_BOP_MERGE;
      end else if (fill) begin
        op = CRW_BOP_FILL;
      end else if (write) begin
        op = CRW_BOP_WRITE;
      end else begin
        op = CRW_BOP_READ;
      end

      // The store buffer holds back a head FILL while a register of its
      // hart at that bank may be released.
      half_ready[i]                   = fill_done[i] ? fill_ripe[i] : ~(fill & wait_fill);
      half_pair[i*PAIR_W+:PAIR_W]     = pair;
      half_op[i*CRW_BOP_W+:CRW_BOP_W] = op;
      half_fill_ue[i]                 = ue;
    end
  end

  // ---------------------------------------------------------------- fill-ahead candidates
  // Candidate c of hart h is the store-buffer entry c + 1 places behind the
  // head, index (h*CRW_PF_DEPTH + c)*2 + parity. The store buffer offers a
  // candidate half only while it owns one of the lane's fill registers at
  // that bank. Its FILL is the lowest request of its hart there, and the
  // oldest candidate of the hart at a bank is offered.
  localparam integer PF_HALVES = CRW_NUM_HARTS * CRW_PF_DEPTH * CRW_DW_WORDS;

  reg [CRW_NUM_BANKS-1:0] pf_hit[              0:CRW_NUM_HARTS-1];
  reg [    CRW_ROW_W-1:0] pf_row[0:CRW_NUM_HARTS*CRW_NUM_BANKS-1];
  reg                     pf_reg[0:CRW_NUM_HARTS*CRW_NUM_BANKS-1];
  reg [ CRW_PF_DEPTH-1:0] pf_sel[0:CRW_NUM_HARTS*CRW_NUM_BANKS-1];

  // The candidate bits are the latest inputs of the crossbar. The bank
  // compare and the row of each candidate are formed before them, and the
  // valid bits only pick among the results.
  always @* begin : p_fill_ahead
    integer                    h;
    integer                    b;
    integer                    c;
    integer                    j;
    reg     [CRW_PF_DEPTH-1:0] match;
    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
        for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
          j = h * CRW_PF_DEPTH + c;
          match[c] = pf_valid[j*CRW_DW_WORDS+b%2] &
                     (pf_dwaddr[j*CRW_DWADDR_W+:PAIR_W] == b[CRW_BANK_W-1:1]);
        end
        pf_hit[h][b] = |match;
        pf_row[h*CRW_NUM_BANKS+b] = {CRW_ROW_W{1'b0}};
        pf_reg[h*CRW_NUM_BANKS+b] = 1'b0;
        for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
          j = h * CRW_PF_DEPTH + c;
          pf_sel[h*CRW_NUM_BANKS+b][c] = match[c] & ~|(match & ~({CRW_PF_DEPTH{1'b1}} << c));
          pf_row[h*CRW_NUM_BANKS+b] = pf_row[h*CRW_NUM_BANKS+b] |
                                      ({CRW_ROW_W{pf_sel[h*CRW_NUM_BANKS+b][c]}} &
                                       pf_dwaddr[j*CRW_DWADDR_W+PAIR_W+:CRW_ROW_W]);
          pf_reg[h*CRW_NUM_BANKS+b] = pf_reg[h*CRW_NUM_BANKS+b] |
                                      (pf_sel[h*CRW_NUM_BANKS+b][c] & pf_freg[j*CRW_DW_WORDS+b%2]);
        end
      end
    end
  end

  // ---------------------------------------------------------------- offers per bank
  // At most one request per agent and bank. A hart offers its load word ahead
  // of its own store-lane half, unless the store buffer is full or that half
  // has already given way once at this bank. Neither exception applies while
  // own_turn is set, which marks a store-half grant of the hart at this bank
  // during the current wait of its load, so a drain takes one turn per wait.
  reg [ CRW_NUM_BANKS-1:0] ld_hit    [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] ld_word   [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] st_hit    [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] st_first  [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] dma_hit;
  reg [ CRW_NUM_BANKS-1:0] gave_way_q[0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] own_turn_q[0:CRW_NUM_HARTS-1];
  reg [CRW_NUM_AGENTS-1:0] agent_req [0:CRW_NUM_BANKS-1];
  reg [ CRW_NUM_BANKS-1:0] bank_idle;

  always @* begin : p_offer
    integer                    h;
    integer                    b;
    integer                    i;
    reg     [CRW_DW_WORDS-1:0] ld_match;
    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
        ld_match[0] = ld_valid[h*2] & (ld_waddr[(h*2)*CRW_WADDR_W+:CRW_BANK_W] == b[CRW_BANK_W-1:0]);
        ld_match[1] = ld_valid[h*2+1] &
                      (ld_waddr[(h*2+1)*CRW_WADDR_W+:CRW_BANK_W] == b[CRW_BANK_W-1:0]);
        ld_hit[h][b] = |ld_match;
        ld_word[h][b] = ld_match[1] & ~ld_match[0];
        i = h * 2 + b % 2;
        st_hit[h][b] = half_valid[i] & half_ready[i] &
                       (half_pair[i*PAIR_W+:PAIR_W] == b[CRW_BANK_W-1:1]);
        st_first[h][b] = st_hit[h][b] &
                         (~ld_hit[h][b] | ((st_full[h] | gave_way_q[h][b]) & ~own_turn_q[h][b]));
      end
    end

    // The idle term of a second entry is formed from the offers alone, in
    // parallel with the request vector.
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      i = CRW_NUM_HARTS * 2 + b % 2;
      dma_hit[b] = half_valid[i] & half_ready[i] &
                   (half_pair[i*PAIR_W+:PAIR_W] == b[CRW_BANK_W-1:1]);
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        agent_req[b][h] = (ld_hit[h][b] | st_hit[h][b] | pf_hit[h][b]) & ~init_busy;
      end
      agent_req[b][CRW_AGENT_DMA] = dma_hit[b] & ~init_busy;
      bank_idle[b] = ~(ld_hit[0][b] | st_hit[0][b] | ld_hit[1][b] | st_hit[1][b] | dma_hit[b]) &
                     ~(pf_hit[0][b] | pf_hit[1][b]);
    end
  end

  // ---------------------------------------------------------------- round-robin
  // The pointer names the agent with the highest priority and moves past the
  // agent granted. A bank with no grant keeps its pointer. Code 3 is never
  // reached and grants as 0 does without the DMA port.
  // A hart that offers its load or half requests the bank whatever its own
  // candidates do, so its priority is split into a term that wins alone and
  // a term that wins while the other hart offers no candidate fill there.
  // The candidate bits, the latest inputs, then pass one AND-OR.
  reg [       AGENT_W-1:0] rr_ptr_q[0:CRW_NUM_BANKS-1];
  reg [ CRW_NUM_BANKS-1:0] pri_free[0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] pri_pf  [0:CRW_NUM_HARTS-1];
  reg [CRW_NUM_AGENTS-1:0] rr_win  [0:CRW_NUM_BANKS-1];
  reg [CRW_NUM_AGENTS-1:0] bank_gnt[0:CRW_NUM_BANKS-1];
  reg [       AGENT_W-1:0] rr_ptr_d[0:CRW_NUM_BANKS-1];

  always @* begin : p_round_robin
    integer       b;
    reg     [3:0] at;
    reg     [1:0] offer;
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      at = 4'b0001 << rr_ptr_q[b];
      offer[0] = ld_hit[0][b] | st_hit[0][b];
      offer[1] = ld_hit[1][b] | st_hit[1][b];
      pri_free[0][b] = at[0] | at[3] | (at[2] & ~dma_hit[b]);
      pri_pf[0][b] = at[1] & ~offer[1] & ~dma_hit[b];
      pri_free[1][b] = at[1];
      pri_pf[1][b] = (at[0] | at[3] | (at[2] & ~dma_hit[b])) & ~offer[0];
      rr_win[b][0] = pri_free[0][b] | (pri_pf[0][b] & ~pf_hit[1][b]);
      rr_win[b][1] = pri_free[1][b] | (pri_pf[1][b] & ~pf_hit[0][b]);
      rr_win[b][2] = at[2] | (at[1] & ~offer[1] & ~pf_hit[1][b]) |
                     (at[0] & ~offer[0] & ~offer[1] & ~pf_hit[0][b] & ~pf_hit[1][b]);
      bank_gnt[b] = agent_req[b] & rr_win[b];
      if (bank_gnt[b][0]) begin
        rr_ptr_d[b] = 2'd1;
      end else if (bank_gnt[b][1]) begin
        rr_ptr_d[b] = LAST_AGENT;
      end else if (bank_gnt[b][2]) begin
        rr_ptr_d[b] = 2'd0;
      end else begin
        rr_ptr_d[b] = rr_ptr_q[b];
      end
    end
  end

  // ---------------------------------------------------------------- grants per bank
  reg [  CRW_NUM_BANKS-1:0] ld_won   [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] st_won   [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] pf_won   [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] pf_go    [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] dma_won;
  reg [CRW_NUM_HARTS*2-1:0] ld_gnt_d;

  always @* begin : p_bank_grant
    integer h;
    integer b;
    reg     go;
    ld_gnt_d = {CRW_NUM_HARTS * 2{1'b0}};
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        go = rr_win[b][h] & ~init_busy;
        st_won[h][b] = go & st_first[h][b];
        ld_won[h][b] = go & ~st_first[h][b] & ld_hit[h][b];
        pf_go[h][b] = go & ~st_first[h][b] & ~ld_hit[h][b];
        pf_won[h][b] = pf_go[h][b] & pf_hit[h][b];
        ld_gnt_d[h*2+1] = ld_gnt_d[h*2+1] | (ld_won[h][b] & ld_word[h][b]);
        ld_gnt_d[h*2] = ld_gnt_d[h*2] | (ld_won[h][b] & ~ld_word[h][b]);
      end
      dma_won[b] = bank_gnt[b][CRW_AGENT_DMA];
    end
  end

  // ---------------------------------------------------------------- lane grants
  // A FILL grant is not reported on the lane, so the store buffer and the AXI
  // slave see one grant per half, its writing grant.
  // A half is granted at the one bank its address names, so its grant is
  // taken from the terms of that bank, selected by the address from
  // registers, and the candidate hits of that bank enter last. A candidate
  // is granted where it is the oldest of its hart.
  reg [NUM_HALVES-1:0] half_gnt;
  reg [NUM_HALVES-1:0] half_fill_gnt;
  reg [NUM_HALVES-1:0] half_done_gnt;
  reg [ PF_HALVES-1:0] pf_fill_gnt;

  always @* begin : p_lane_grant
    integer                      h;
    integer                      e;
    integer                      c;
    integer                      b;
    integer                      i;
    reg     [        PAIR_W-1:0] pair;
    reg                          first;
    reg                          free;
    reg                          pf;
    reg                          cand;
    reg     [CRW_NUM_AGENTS-1:0] win;
    reg                          dma;
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        // head half
        i = h * 2 + e;
        pair = half_pair[i*PAIR_W+:PAIR_W];
        first = 1'b0;
        free = 1'b0;
        pf = 1'b0;
        cand = 1'b0;
        for (b = e; b < CRW_NUM_BANKS; b = b + 2) begin
          if (b[CRW_BANK_W-1:1] == pair) begin
            first = st_first[h][b];
            free  = pri_free[h][b];
            pf    = pri_pf[h][b];
            cand  = pf_hit[CRW_NUM_HARTS-1-h][b];
          end
        end
        half_gnt[i] = ~init_busy & first & (free | (pf & ~cand));

        // candidates
        for (c = 0; c < CRW_PF_DEPTH; c = c + 1) begin
          i = (h * CRW_PF_DEPTH + c) * CRW_DW_WORDS + e;
          pf_fill_gnt[i] = 1'b0;
          for (b = e; b < CRW_NUM_BANKS; b = b + 2) begin
            pf_fill_gnt[i] = pf_fill_gnt[i] | (pf_sel[h*CRW_NUM_BANKS+b][c] & pf_go[h][b]);
          end
        end
      end

      // DMA half
      i = CRW_NUM_HARTS * 2 + e;
      pair = half_pair[i*PAIR_W+:PAIR_W];
      win = {CRW_NUM_AGENTS{1'b0}};
      dma = 1'b0;
      for (b = e; b < CRW_NUM_BANKS; b = b + 2) begin
        if (b[CRW_BANK_W-1:1] == pair) begin
          win = rr_win[b];
          dma = dma_hit[b];
        end
      end
      half_gnt[i] = ~init_busy & dma & win[CRW_AGENT_DMA];
    end

    for (i = 0; i < NUM_HALVES; i = i + 1) begin
      half_fill_gnt[i] = half_gnt[i] & (half_op[i*CRW_BOP_W+:CRW_BOP_W] == CRW_BOP_FILL);
      half_done_gnt[i] = half_gnt[i] & ~half_fill_gnt[i];
    end
  end

  wire [CRW_NUM_HARTS*2-1:0] st_gnt_d = half_done_gnt[CRW_NUM_HARTS*2-1:0];
  wire [   CRW_DW_WORDS-1:0] dma_gnt_d = half_done_gnt[NUM_HALVES-1:CRW_NUM_HARTS*2];

  assign ld_gnt  = ld_gnt_d;
  assign st_gnt  = st_gnt_d;
  assign st_fgnt = half_fill_gnt[CRW_NUM_HARTS*2-1:0];
  assign pf_gnt  = pf_fill_gnt;
  assign dma_gnt = dma_gnt_d;

  // ---------------------------------------------------------------- second entries
  // A second half is offered only at a bank with no other request, so it
  // never meets the round robin and leaves the pointer and the own-turn and
  // give-way flags alone. Seconds of both harts at one bank are split by the
  // pointer. No second is offered while its head is held, which would keep
  // the bank from scrubbing for the length of a guard. The pick is formed
  // from registers, the idle term of the bank is ANDed in next, and the
  // grant of the head's last half at its own bank last. That AND is the
  // only cross-bank path and must stay shallow. As with the head, the grant
  // reported to the store buffer is selected at the bank of the half.
  reg [  CRW_NUM_HARTS-1:0] nx_hold;
  reg [  CRW_NUM_BANKS-1:0] nx_ready      [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] nx_pick       [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] nx_won        [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_HARTS-1:0] head_last_gnt;
  reg [  CRW_NUM_BANKS-1:0] hold_d;
  reg [CRW_NUM_HARTS*2-1:0] nx_gnt_d;

  always @* begin : p_second
    integer              h;
    integer              b;
    integer              e;
    reg     [PAIR_W-1:0] pair;
    reg                  idle;
    reg                  pick;
    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      nx_hold[h] = guard_valid[CRW_NUM_HARTS-1-h] &
                   (guard_dwaddr[(CRW_NUM_HARTS-1-h)*CRW_DWADDR_W+:CRW_DWADDR_W] ==
                    nx_dwaddr[h*CRW_DWADDR_W+:CRW_DWADDR_W]);
      head_last_gnt[h] = |st_gnt_d[h*2+:2];
      for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
        nx_ready[h][b] = nx_valid[h*2+b%2] & ~nx_hold[h] & ~st_hold[h] & ~init_busy &
                         (nx_dwaddr[h*CRW_DWADDR_W+:PAIR_W] == b[CRW_BANK_W-1:1]);
      end
    end
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      nx_pick[0][b] = nx_ready[0][b] & (~nx_ready[1][b] | (rr_ptr_q[b] != 2'd1));
      nx_pick[1][b] = nx_ready[1][b] & (~nx_ready[0][b] | (rr_ptr_q[b] == 2'd1));
      hold_d[b]     = bank_idle[b] & (nx_ready[0][b] | nx_ready[1][b]);
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        nx_won[h][b] = bank_idle[b] & nx_pick[h][b] & head_last_gnt[h];
      end
    end

    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        pair = nx_dwaddr[h*CRW_DWADDR_W+:PAIR_W];
        idle = 1'b0;
        pick = 1'b0;
        for (b = e; b < CRW_NUM_BANKS; b = b + 2) begin
          if (b[CRW_BANK_W-1:1] == pair) begin
            idle = bank_idle[b];
            pick = nx_pick[h][b];
          end
        end
        nx_gnt_d[h*2+e] = pick & idle & head_last_gnt[h];
      end
    end
  end

  assign nx_gnt     = nx_gnt_d;
  assign bank_hold  = hold_d;
  assign wr2_gnt    = {|nx_gnt_d[3:2], |nx_gnt_d[1:0]};
  assign wr2_dwaddr = nx_dwaddr;

  // ---------------------------------------------------------------- DMA poison
  reg [CRW_DW_WORDS-1:0] dma_poison_d;

  always @* begin : p_dma_poison
    integer e;
    integer i;
    for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
      i = CRW_NUM_HARTS * 2 + e;
      dma_poison_d[e] = dma_gnt_d[e] & half_fill_ue[i] & ~(&dma_wstrb[e*HALF_BYTES+:HALF_BYTES]) &
                        (half_op[i*CRW_BOP_W+:CRW_BOP_W] == CRW_BOP_MERGE);
    end
  end

  assign dma_poison  = dma_poison_d;

  // ---------------------------------------------------------------- reservation interface
  // A failed SC writes nothing, so its grant is not reported as a write.
  assign lr_gnt[0]   = (|st_gnt_d[1:0]) & st_lr[0];
  assign lr_gnt[1]   = (|st_gnt_d[3:2]) & st_lr[1];
  assign sc_gnt[0]   = (|st_gnt_d[1:0]) & st_sc[0];
  assign sc_gnt[1]   = (|st_gnt_d[3:2]) & st_sc[1];

  // A ready SC or AMO off the lane, held or waiting for its slot, is still a
  // write for the guards.
  assign wr_valid[0] = (|st_valid[1:0] | st_atom[0]) & st_write[0];
  assign wr_valid[1] = (|st_valid[3:2] | st_atom[1]) & st_write[1];
  assign wr_valid[2] = (|dma_valid) & dma_we;
  assign wr_dwaddr   = {dma_dwaddr, st_dwaddr};
  assign wr_gnt[0]   = (|st_gnt_d[1:0]) & st_write[0] & (~st_sc[0] | sc_ok[0]);
  assign wr_gnt[1]   = (|st_gnt_d[3:2]) & st_write[1] & (~st_sc[1] | sc_ok[1]);
  assign wr_gnt[2]   = (|dma_gnt_d) & dma_we;

  // A write ends with the grant of the last word it still offers, a failed SC
  // with the grant of its slot.
  assign wr_last[0]  = (|st_gnt_d[1:0]) & (st_gnt_d[1:0] == st_valid[1:0]) & st_write[0];
  assign wr_last[1]  = (|st_gnt_d[3:2]) & (st_gnt_d[3:2] == st_valid[3:2]) & st_write[1];
  assign wr_last[2]  = (|dma_gnt_d) & (dma_gnt_d == dma_valid) & dma_we;

  // ---------------------------------------------------------------- injection
  // The armed flip goes to the first writing grant of the hart's store lane
  // that writes a fresh codeword, the even half when both halves qualify.
  // MERGE and AMO over a fill with a UE do not qualify, since they write
  // poison or nothing.
  reg [CRW_NUM_HARTS*2-1:0] inj_half;
  reg [  CRW_NUM_HARTS-1:0] inj_used_d;

  always @* begin : p_injection
    integer                 h;
    integer                 e;
    integer                 i;
    reg     [CRW_BOP_W-1:0] op;
    reg     [          1:0] fresh;
    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      for (e = 0; e < CRW_DW_WORDS; e = e + 1) begin
        i = h * 2 + e;
        op = half_op[i*CRW_BOP_W+:CRW_BOP_W];
        fresh[e] = st_gnt_d[i] & st_write[h] & (~st_sc[h] | sc_ok[h]) &
                   ~(half_fill_ue[i] & (op == CRW_BOP_AMO ||
                                        (op == CRW_BOP_MERGE &
                                         ~(&st_wmask[h*CRW_DW_BYTES+e*HALF_BYTES+:HALF_BYTES]))));
      end
      inj_half[h*2]   = inj_armed[h] & fresh[0];
      inj_half[h*2+1] = inj_armed[h] & fresh[1] & ~fresh[0];
      inj_used_d[h]   = inj_half[h*2] | inj_half[h*2+1];
    end
  end

  assign inj_used = inj_used_d;

  // ---------------------------------------------------------------- write offers
  // Every source offers its word at each bank of its parity, granted or not,
  // so that the bank can encode all of them and compare their rows while
  // the arbitration runs. The operation and the register a MERGE or AMO
  // frees are those that a grant of the source will carry on op and freg.
  function automatic is_write_op;
    input [CRW_BOP_W-1:0] op;
    begin
      is_write_op = (op == CRW_BOP_WRITE) || (op == CRW_BOP_MERGE) || (op == CRW_BOP_AMO);
    end
  endfunction

  reg [      CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_XLEN-1:0] wo_data;
  reg [CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_WORD_BYTES-1:0] wo_mask;
  reg [    CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_FREG_W-1:0] wo_freg;
  reg [ CRW_NUM_BANKS*CRW_NUM_HARTS*CRW_AMO_FN_W-1:0] wo_func;
  reg [     CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_ROW_W-1:0] wo_row;
  reg [     CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_BOP_W-1:0] wo_op;
  reg [    CRW_NUM_BANKS*CRW_NUM_WSRC*CRW_FREG_W-1:0] wo_rel;

  always @* begin : p_write_offer
    integer b;
    integer h;
    integer s;
    integer e;
    wo_data = {CRW_NUM_BANKS * CRW_NUM_WSRC * CRW_XLEN{1'b0}};
    wo_mask = {CRW_NUM_BANKS * CRW_NUM_WSRC * CRW_WORD_BYTES{1'b0}};
    wo_freg = {CRW_NUM_BANKS * CRW_NUM_WSRC * CRW_FREG_W{1'b0}};
    wo_func = {CRW_NUM_BANKS * CRW_NUM_HARTS * CRW_AMO_FN_W{1'b0}};
    wo_row  = {CRW_NUM_BANKS * CRW_NUM_WSRC * CRW_ROW_W{1'b0}};
    wo_op   = {CRW_NUM_BANKS * CRW_NUM_WSRC * CRW_BOP_W{1'b0}};
    wo_rel  = {CRW_NUM_BANKS * CRW_NUM_WSRC * CRW_FREG_W{1'b0}};
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      e = b % 2;
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        s = b * CRW_NUM_WSRC + h * 2;
        wo_data[s*CRW_XLEN+:CRW_XLEN] = st_wdata[(h*2+e)*CRW_XLEN+:CRW_XLEN];
        wo_mask[s*CRW_WORD_BYTES+:CRW_WORD_BYTES] =
            st_wmask[h*CRW_DW_BYTES+e*HALF_BYTES+:HALF_BYTES];
        wo_freg[s*CRW_FREG_W+:CRW_FREG_W] = half_wo_freg[(h*2+e)*CRW_FREG_W+:CRW_FREG_W];
        wo_row[s*CRW_ROW_W+:CRW_ROW_W] = st_dwaddr[h*CRW_DWADDR_W+PAIR_W+:CRW_ROW_W];
        wo_op[s*CRW_BOP_W+:CRW_BOP_W] = half_op[(h*2+e)*CRW_BOP_W+:CRW_BOP_W];
        wo_rel[s*CRW_FREG_W+:CRW_FREG_W] = half_freg[(h*2+e)*CRW_FREG_W+:CRW_FREG_W];
        s = b * CRW_NUM_WSRC + h * 2 + 1;
        wo_data[s*CRW_XLEN+:CRW_XLEN] = nx_wdata[(h*2+e)*CRW_XLEN+:CRW_XLEN];
        wo_mask[s*CRW_WORD_BYTES+:CRW_WORD_BYTES] =
            nx_wmask[h*CRW_DW_BYTES+e*HALF_BYTES+:HALF_BYTES];
        wo_freg[s*CRW_FREG_W+:CRW_FREG_W] = hart_freg(h[CRW_FREG_W-2:0], nx_freg[h*2+e]);
        wo_row[s*CRW_ROW_W+:CRW_ROW_W] = nx_dwaddr[h*CRW_DWADDR_W+PAIR_W+:CRW_ROW_W];
        wo_op[s*CRW_BOP_W+:CRW_BOP_W] = nx_fill[h*2+e] ? CRW_BOP_MERGE : CRW_BOP_WRITE;
        wo_rel[s*CRW_FREG_W+:CRW_FREG_W] = hart_freg(h[CRW_FREG_W-2:0], nx_freg[h*2+e]);
        wo_func[(b*CRW_NUM_HARTS+h)*CRW_AMO_FN_W+:CRW_AMO_FN_W] =
            st_func[h*CRW_AMO_FN_W+:CRW_AMO_FN_W];
      end
      s = b * CRW_NUM_WSRC + CRW_WSRC_DMA;
      wo_data[s*CRW_XLEN+:CRW_XLEN] = dma_wdata[e*CRW_XLEN+:CRW_XLEN];
      wo_mask[s*CRW_WORD_BYTES+:CRW_WORD_BYTES] = dma_wstrb[e*HALF_BYTES+:HALF_BYTES];
      wo_freg[s*CRW_FREG_W+:CRW_FREG_W] = CRW_FREG_DMA;
      wo_row[s*CRW_ROW_W+:CRW_ROW_W] = dma_dwaddr[PAIR_W+:CRW_ROW_W];
      wo_op[s*CRW_BOP_W+:CRW_BOP_W] = half_op[(CRW_NUM_HARTS*2+e)*CRW_BOP_W+:CRW_BOP_W];
      wo_rel[s*CRW_FREG_W+:CRW_FREG_W] = CRW_FREG_DMA;
    end
  end

  // ---------------------------------------------------------------- fill register release
  // The DMA lane keeps its beat until the writing grant, so its register is
  // never given up.
  reg [CRW_NUM_BANKS*CRW_NUM_FREGS-1:0] frel;

  always @* begin : p_release
    integer b;
    integer h;
    frel = {CRW_NUM_BANKS * CRW_NUM_FREGS{1'b0}};
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        frel[b*CRW_NUM_FREGS+h*2+:2] = st_frel[(h*CRW_NUM_BANKS+b)*2+:2];
      end
    end
  end

  assign bank_frel    = frel;
  assign bank_wo_data = wo_data;
  assign bank_wo_mask = wo_mask;
  assign bank_wo_freg = wo_freg;
  assign bank_wo_func = wo_func;
  assign bank_wo_row  = wo_row;
  assign bank_wo_op   = wo_op;
  assign bank_wo_rel  = wo_rel;

  // ---------------------------------------------------------------- bank requests
  // At most one of the grants of a bank is set, so every field is an AND-OR
  // of the grants with the offer of each source.
  reg [                CRW_NUM_BANKS-1:0] bank_req_d;
  reg [      CRW_NUM_BANKS*CRW_BOP_W-1:0] bank_op_d;
  reg [     CRW_NUM_BANKS*CRW_LANE_W-1:0] bank_lane_d;
  reg [CRW_NUM_BANKS*CRW_ERR_AGENT_W-1:0] bank_agent_d;
  reg [      CRW_NUM_BANKS*CRW_ROW_W-1:0] bank_row_d;
  reg [     CRW_NUM_BANKS*CRW_FREG_W-1:0] bank_freg_d;
  reg [   CRW_NUM_BANKS*CRW_NUM_WSRC-1:0] bank_wsel_d;
  reg [                CRW_NUM_BANKS-1:0] bank_inj_d;
  reg [                CRW_NUM_BANKS-1:0] ret_valid_d;
  reg [          CRW_NUM_BANKS*RET_W-1:0] ret_code_d;
  reg [                CRW_NUM_BANKS-1:0] ret_lr_d;

  always @* begin : p_bank_request
    integer                  h;
    integer                  b;
    integer                  i;
    reg     [ CRW_BOP_W-1:0] op;
    reg     [ CRW_ROW_W-1:0] ld_row;
    reg     [CRW_FREG_W-1:0] freg;
    reg     [CRW_LANE_W-1:0] lane;
    reg     [     RET_W-1:0] code;
    reg                      any;
    reg                      st_go;
    reg                      dma_write;
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      bank_req_d[b] = 1'b0;
      bank_op_d[b*CRW_BOP_W+:CRW_BOP_W] = {CRW_BOP_W{1'b0}};
      bank_lane_d[b*CRW_LANE_W+:CRW_LANE_W] = {CRW_LANE_W{1'b0}};
      bank_agent_d[b*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W] = {CRW_ERR_AGENT_W{1'b0}};
      bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] = {CRW_ROW_W{1'b0}};
      bank_freg_d[b*CRW_FREG_W+:CRW_FREG_W] = {CRW_FREG_W{1'b0}};
      bank_wsel_d[b*CRW_NUM_WSRC+:CRW_NUM_WSRC] = {CRW_NUM_WSRC{1'b0}};
      bank_inj_d[b] = 1'b0;
      ret_valid_d[b] = 1'b0;
      ret_code_d[b*RET_W+:RET_W] = {RET_W{1'b0}};
      ret_lr_d[b] = 1'b0;

      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        i = h * 2 + b % 2;
        op = half_op[i*CRW_BOP_W+:CRW_BOP_W];
        ld_row = ld_word[h][b] ? ld_waddr[(h*2+1)*CRW_WADDR_W+CRW_BANK_W+:CRW_ROW_W] :
                                 ld_waddr[(h*2)*CRW_WADDR_W+CRW_BANK_W+:CRW_ROW_W];
        lane = h[CRW_LANE_W-1:0];
        any = ld_won[h][b] | pf_won[h][b] | nx_won[h][b] | st_won[h][b];
        st_go = st_won[h][b] & (~st_sc[h] | sc_ok[h]);

        // request and operation
        bank_req_d[b] = bank_req_d[b] | ld_won[h][b] | pf_won[h][b] | nx_won[h][b] | st_go;
        bank_op_d[b*CRW_BOP_W+:CRW_BOP_W] = bank_op_d[b*CRW_BOP_W+:CRW_BOP_W] |
            ({CRW_BOP_W{pf_won[h][b]}} & CRW_BOP_FILL) |
            ({CRW_BOP_W{nx_won[h][b]}} & (nx_fill[i] ? CRW_BOP_MERGE : CRW_BOP_WRITE)) |
            ({CRW_BOP_W{st_won[h][b]}} & op);

        // lane and agent of the hart
        bank_lane_d[b*CRW_LANE_W+:CRW_LANE_W] = bank_lane_d[b*CRW_LANE_W+:CRW_LANE_W] |
                                                ({CRW_LANE_W{any}} & lane);
        bank_agent_d[b*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W] =
            bank_agent_d[b*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W] |
            ({CRW_ERR_AGENT_W{any}} & h[CRW_ERR_AGENT_W-1:0]);

        // row
        bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] = bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] |
            ({CRW_ROW_W{ld_won[h][b]}} & ld_row) |
            ({CRW_ROW_W{pf_won[h][b]}} & pf_row[h*CRW_NUM_BANKS+b]) |
            ({CRW_ROW_W{nx_won[h][b]}} & nx_dwaddr[h*CRW_DWADDR_W+PAIR_W+:CRW_ROW_W]) |
            ({CRW_ROW_W{st_won[h][b]}} & st_dwaddr[h*CRW_DWADDR_W+PAIR_W+:CRW_ROW_W]);

        // fill register
        freg = ({CRW_FREG_W{pf_won[h][b]}} & hart_freg(h[CRW_FREG_W-2:0], pf_reg[h*CRW_NUM_BANKS+b])
            ) | ({CRW_FREG_W{nx_won[h][b]}} & hart_freg(h[CRW_FREG_W-2:0], nx_freg[i])) |
            ({CRW_FREG_W{st_won[h][b]}} & half_freg[i*CRW_FREG_W+:CRW_FREG_W]);
        bank_freg_d[b*CRW_FREG_W+:CRW_FREG_W] = bank_freg_d[b*CRW_FREG_W+:CRW_FREG_W] | freg;

        // write source and injection
        bank_wsel_d[b*CRW_NUM_WSRC+h*2] = st_go & is_write_op(op);
        bank_wsel_d[b*CRW_NUM_WSRC+h*2+1] = nx_won[h][b];
        bank_inj_d[b] = bank_inj_d[b] | (st_won[h][b] & inj_half[i]);

        // return record
        code = ({RET_W{ld_won[h][b]}} & (RET_LD + {h[1:0], ld_word[h][b]})) |
               ({RET_W{st_won[h][b]}} & (RET_ST + h[RET_W-1:0]));
        ret_valid_d[b] = ret_valid_d[b] | ld_won[h][b] |
                         (st_won[h][b] & (op == CRW_BOP_READ || op == CRW_BOP_AMO));
        ret_code_d[b*RET_W+:RET_W] = ret_code_d[b*RET_W+:RET_W] | code;
        ret_lr_d[b] = ret_lr_d[b] | (st_won[h][b] & st_lr[h]);
      end

      // DMA half
      i = CRW_NUM_HARTS * 2 + b % 2;
      op = half_op[i*CRW_BOP_W+:CRW_BOP_W];
      dma_write = is_write_op(op);
      bank_req_d[b] = bank_req_d[b] | dma_won[b];
      bank_op_d[b*CRW_BOP_W+:CRW_BOP_W] = bank_op_d[b*CRW_BOP_W+:CRW_BOP_W] |
                                          ({CRW_BOP_W{dma_won[b]}} & op);
      bank_lane_d[b*CRW_LANE_W+:CRW_LANE_W] = bank_lane_d[b*CRW_LANE_W+:CRW_LANE_W] |
          ({CRW_LANE_W{dma_won[b]}} & CRW_AGENT_DMA[CRW_LANE_W-1:0]);
      bank_agent_d[b*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W] =
          bank_agent_d[b*CRW_ERR_AGENT_W+:CRW_ERR_AGENT_W] |
          ({CRW_ERR_AGENT_W{dma_won[b]}} & CRW_ERR_DMA);
      bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] = bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] |
                                           ({CRW_ROW_W{dma_won[b]}} & dma_dwaddr[PAIR_W+:CRW_ROW_W]);
      bank_freg_d[b*CRW_FREG_W+:CRW_FREG_W] = bank_freg_d[b*CRW_FREG_W+:CRW_FREG_W] |
                                              ({CRW_FREG_W{dma_won[b]}} & CRW_FREG_DMA);
      bank_wsel_d[b*CRW_NUM_WSRC+CRW_WSRC_DMA] = dma_won[b] & dma_write;
      ret_valid_d[b] = ret_valid_d[b] | (dma_won[b] & (op == CRW_BOP_READ));
      ret_code_d[b*RET_W+:RET_W] = ret_code_d[b*RET_W+:RET_W] |
                                   ({RET_W{dma_won[b]}} & (RET_DMA + {2'b00, b[0]}));
    end
  end

  assign bank_req   = bank_req_d;
  assign bank_op    = bank_op_d;
  assign bank_lane  = bank_lane_d;
  assign bank_agent = bank_agent_d;
  assign bank_row   = bank_row_d;
  assign bank_freg  = bank_freg_d;
  assign bank_wsel  = bank_wsel_d;
  assign bank_inj   = bank_inj_d;

  // ---------------------------------------------------------------- DMA fill phase
  wire [CRW_DW_WORDS-1:0] dma_fill_gnt = half_fill_gnt[NUM_HALVES-1:CRW_NUM_HARTS*2];
  wire [CRW_DW_WORDS-1:0] dma_fill_d = (dma_fill_q | dma_fill_gnt) & ~dma_gnt_d;
  wire [CRW_DW_WORDS-1:0] dma_ripe_d = dma_fill_q & ~dma_gnt_d;

  // ---------------------------------------------------------------- arbitration state
  always @(posedge clk or negedge rst_ni) begin : p_arbitration_state
    integer b;
    integer h;
    if (!rst_ni) begin
      for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
        rr_ptr_q[b] <= 2'd0;
      end
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        gave_way_q[h] <= {CRW_NUM_BANKS{1'b0}};
        own_turn_q[h] <= {CRW_NUM_BANKS{1'b0}};
      end
      dma_fill_q <= {CRW_DW_WORDS{1'b0}};
      dma_ripe_q <= {CRW_DW_WORDS{1'b0}};
    end else begin
      for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
        rr_ptr_q[b] <= rr_ptr_d[b];
      end
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        gave_way_q[h] <= (gave_way_q[h] | (ld_won[h] & st_hit[h])) & ~st_won[h];
        own_turn_q[h] <= ld_hit[h] & ~ld_won[h] & (own_turn_q[h] | st_won[h]);
      end
      dma_fill_q <= dma_fill_d;
      dma_ripe_q <= dma_ripe_d;
    end
  end

  // ---------------------------------------------------------------- return pipeline
  // One stage follows the macro edge and one the output register, so the
  // record lines up with crw_bank.rdata two cycles after the grant.
  reg [      CRW_NUM_BANKS-1:0] ret_valid_q[0:1];
  reg [CRW_NUM_BANKS*RET_W-1:0] ret_code_q [0:1];
  reg [      CRW_NUM_BANKS-1:0] ret_lr_q   [0:1];

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q[0] <= {CRW_NUM_BANKS{1'b0}};
      ret_valid_q[1] <= {CRW_NUM_BANKS{1'b0}};
      ret_code_q[0]  <= {CRW_NUM_BANKS * RET_W{1'b0}};
      ret_code_q[1]  <= {CRW_NUM_BANKS * RET_W{1'b0}};
      ret_lr_q[0]    <= {CRW_NUM_BANKS{1'b0}};
      ret_lr_q[1]    <= {CRW_NUM_BANKS{1'b0}};
    end else begin
      ret_valid_q[0] <= ret_valid_d;
      ret_valid_q[1] <= ret_valid_q[0];
      ret_code_q[0]  <= ret_code_d;
      ret_code_q[1]  <= ret_code_q[0];
      ret_lr_q[0]    <= ret_lr_d;
      ret_lr_q[1]    <= ret_lr_q[0];
    end
  end

  // ---------------------------------------------------------------- return select
  reg [         CRW_NUM_HARTS*2-1:0] ld_rvalid_d;
  reg [CRW_NUM_HARTS*2*CRW_XLEN-1:0] ld_rdata_d;
  reg [         CRW_NUM_HARTS*2-1:0] ld_rue_d;
  reg [           CRW_NUM_HARTS-1:0] st_rvalid_d;
  reg [  CRW_NUM_HARTS*CRW_XLEN-1:0] st_rdata_d;
  reg [           CRW_NUM_HARTS-1:0] st_rue_d;
  reg [           CRW_NUM_HARTS-1:0] lr_ue_d;
  reg [            CRW_DW_WORDS-1:0] dma_rvalid_d;
  reg [              2*CRW_XLEN-1:0] dma_rdata_d;
  reg [            CRW_DW_WORDS-1:0] dma_rue_d;

  always @* begin : p_return_select
    integer b;
    integer d;
    reg     hit;
    ld_rvalid_d  = {CRW_NUM_HARTS * 2{1'b0}};
    ld_rdata_d   = {CRW_NUM_HARTS * 2 * CRW_XLEN{1'b0}};
    ld_rue_d     = {CRW_NUM_HARTS * 2{1'b0}};
    st_rvalid_d  = {CRW_NUM_HARTS{1'b0}};
    st_rdata_d   = {CRW_NUM_HARTS * CRW_XLEN{1'b0}};
    st_rue_d     = {CRW_NUM_HARTS{1'b0}};
    lr_ue_d      = {CRW_NUM_HARTS{1'b0}};
    dma_rvalid_d = 2'b00;
    dma_rdata_d  = {2 * CRW_XLEN{1'b0}};
    dma_rue_d    = 2'b00;
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      for (d = 0; d < CRW_NUM_HARTS * 2; d = d + 1) begin
        hit = ret_valid_q[1][b] && ret_code_q[1][b*RET_W+:RET_W] == RET_LD + d[RET_W-1:0];
        if (hit) begin
          ld_rvalid_d[d] = 1'b1;
          ld_rdata_d[d*CRW_XLEN+:CRW_XLEN] = ld_rdata_d[d*CRW_XLEN+:CRW_XLEN] |
                                             bank_rdata[b*CRW_XLEN+:CRW_XLEN];
          ld_rue_d[d] = ld_rue_d[d] | bank_rue[b];
        end
      end
      for (d = 0; d < CRW_NUM_HARTS; d = d + 1) begin
        hit = ret_valid_q[1][b] && ret_code_q[1][b*RET_W+:RET_W] == RET_ST + d[RET_W-1:0];
        if (hit) begin
          st_rvalid_d[d] = 1'b1;
          st_rdata_d[d*CRW_XLEN+:CRW_XLEN] = st_rdata_d[d*CRW_XLEN+:CRW_XLEN] |
                                             bank_rdata[b*CRW_XLEN+:CRW_XLEN];
          st_rue_d[d] = st_rue_d[d] | bank_rue[b];
          lr_ue_d[d] = lr_ue_d[d] | (bank_rue[b] & ret_lr_q[1][b]);
        end
      end
      for (d = 0; d < 2; d = d + 1) begin
        hit = ret_valid_q[1][b] && ret_code_q[1][b*RET_W+:RET_W] == RET_DMA + d[RET_W-1:0];
        if (hit) begin
          dma_rvalid_d[d] = 1'b1;
          dma_rdata_d[d*CRW_XLEN+:CRW_XLEN] = dma_rdata_d[d*CRW_XLEN+:CRW_XLEN] |
                                              bank_rdata[b*CRW_XLEN+:CRW_XLEN];
          dma_rue_d[d] = dma_rue_d[d] | bank_rue[b];
        end
      end
    end
  end

  assign ld_rvalid  = ld_rvalid_d;
  assign ld_rdata   = ld_rdata_d;
  assign ld_rue     = ld_rue_d;
  assign st_rvalid  = st_rvalid_d;
  assign st_rdata   = st_rdata_d;
  assign st_rue     = st_rue_d;
  assign lr_ue      = lr_ue_d;
  assign dma_rvalid = dma_rvalid_d;
  assign dma_rdata  = dma_rdata_d;
  assign dma_rue    = dma_rue_d;

endmodule
