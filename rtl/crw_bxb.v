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
    st_valid,
    st_atom,
    st_dwaddr,
    st_wdata,
    st_wmask,
    st_kind,
    st_func,
    st_full,
    st_gnt,
    st_held,
    st_rvalid,
    st_rdata,
    dma_valid,
    dma_we,
    dma_dwaddr,
    dma_wdata,
    dma_wstrb,
    dma_gnt,
    dma_rvalid,
    dma_rdata,
    sc_ok,
    guard_valid,
    guard_dwaddr,
    lr_gnt,
    sc_gnt,
    wr_valid,
    wr_dwaddr,
    wr_gnt,
    wr_last,
    bank_req,
    bank_we,
    bank_rmw,
    bank_row,
    bank_wdata,
    bank_wmask,
    bank_func,
    bank_rdata
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // verilog_format: off
  input  wire                                    clk;
  input  wire                                    rst_ni;

  // ---------------------------------------------------------------- hart load lanes
  input  wire [CRW_NUM_HARTS*2-1:0]              ld_valid;
  input  wire [CRW_NUM_HARTS*2*CRW_WADDR_W-1:0]  ld_waddr;
  output wire [CRW_NUM_HARTS*2-1:0]              ld_gnt;
  output wire [CRW_NUM_HARTS*2-1:0]              ld_rvalid;
  output wire [CRW_NUM_HARTS*2*CRW_XLEN-1:0]     ld_rdata;

  // ---------------------------------------------------------------- hart store lanes
  input  wire [CRW_NUM_HARTS*2-1:0]              st_valid;
  input  wire [CRW_NUM_HARTS-1:0]                st_atom;
  input  wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]   st_dwaddr;
  input  wire [CRW_NUM_HARTS*2*CRW_XLEN-1:0]     st_wdata;
  input  wire [CRW_NUM_HARTS*CRW_DW_BYTES-1:0]   st_wmask;
  input  wire [CRW_NUM_HARTS*CRW_KIND_W-1:0]     st_kind;
  input  wire [CRW_NUM_HARTS*CRW_AMO_FN_W-1:0]   st_func;
  input  wire [CRW_NUM_HARTS-1:0]                st_full;
  output wire [CRW_NUM_HARTS*2-1:0]              st_gnt;
  output wire [CRW_NUM_HARTS-1:0]                st_held;
  output wire [CRW_NUM_HARTS-1:0]                st_rvalid;
  output wire [CRW_NUM_HARTS*CRW_XLEN-1:0]       st_rdata;

  // ---------------------------------------------------------------- DMA lane
  input  wire [CRW_DW_WORDS-1:0]                 dma_valid;
  input  wire                                    dma_we;
  input  wire [CRW_DWADDR_W-1:0]                 dma_dwaddr;
  input  wire [2*CRW_XLEN-1:0]                   dma_wdata;
  input  wire [CRW_DW_BYTES-1:0]                 dma_wstrb;
  output wire [CRW_DW_WORDS-1:0]                 dma_gnt;
  output wire [CRW_DW_WORDS-1:0]                 dma_rvalid;
  output wire [2*CRW_XLEN-1:0]                   dma_rdata;

  // ---------------------------------------------------------------- reservations and guards
  input  wire [CRW_NUM_HARTS-1:0]                sc_ok;
  input  wire [CRW_NUM_HARTS-1:0]                guard_valid;
  input  wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]   guard_dwaddr;
  output wire [CRW_NUM_HARTS-1:0]                lr_gnt;
  output wire [CRW_NUM_HARTS-1:0]                sc_gnt;
  output wire [CRW_NUM_AGENTS-1:0]               wr_valid;
  output wire [CRW_NUM_AGENTS*CRW_DWADDR_W-1:0]  wr_dwaddr;
  output wire [CRW_NUM_AGENTS-1:0]               wr_gnt;
  output wire [CRW_NUM_AGENTS-1:0]               wr_last;

  // ---------------------------------------------------------------- banks
  output wire [CRW_NUM_BANKS-1:0]                bank_req;
  output wire [CRW_NUM_BANKS-1:0]                bank_we;
  output wire [CRW_NUM_BANKS-1:0]                bank_rmw;
  output wire [CRW_NUM_BANKS*CRW_ROW_W-1:0]      bank_row;
  output wire [CRW_NUM_BANKS*CRW_XLEN-1:0]       bank_wdata;
  output wire [CRW_NUM_BANKS*CRW_WORD_BYTES-1:0] bank_wmask;
  output wire [CRW_NUM_BANKS*CRW_AMO_FN_W-1:0]   bank_func;
  input  wire [CRW_NUM_BANKS*CRW_XLEN-1:0]       bank_rdata;
  // verilog_format: on

  // ---------------------------------------------------------------- return codes
  localparam integer RET_W = 3;
  localparam [RET_W-1:0] RET_LD = 3'd0;  // 0..3: hart h load word w at h*2+w
  localparam [RET_W-1:0] RET_ST = 3'd4;  // 4..5: hart h atomic read
  localparam [RET_W-1:0] RET_DMA = 3'd6;  // 6..7: DMA half e

  localparam integer HALF_BYTES = CRW_WORD_BYTES;
  localparam integer AGENT_W = 2;
  localparam [AGENT_W-1:0] LAST_AGENT = 2'd2;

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

  // ---------------------------------------------------------------- offers per bank
  // At most one request per agent and bank. A hart offers its load word ahead
  // of its own store-lane half, unless the store buffer is full or that half
  // has already given way once at this bank.
  reg [ CRW_NUM_BANKS-1:0] ld_hit     [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] ld_word    [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] st_hit     [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] st_first   [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] dma_hit;
  reg [ CRW_NUM_BANKS-1:0] gave_way_q [0:CRW_NUM_HARTS-1];
  reg [ CRW_NUM_BANKS-1:0] rmw_busy_q;
  reg [CRW_NUM_AGENTS-1:0] agent_req  [0:CRW_NUM_BANKS-1];

  always @* begin : p_offer
    integer h;
    integer b;
    integer w;
    for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
      ld_hit[h]  = {CRW_NUM_BANKS{1'b0}};
      ld_word[h] = {CRW_NUM_BANKS{1'b0}};
      st_hit[h]  = {CRW_NUM_BANKS{1'b0}};
      for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
        for (w = 1; w >= 0; w = w - 1) begin
          if (ld_valid[h*2+w] &&
              ld_waddr[(h*2+w)*CRW_WADDR_W+:CRW_BANK_W] == b[CRW_BANK_W-1:0]) begin
            ld_hit[h][b]  = 1'b1;
            ld_word[h][b] = w[0];
          end
        end
        st_hit[h][b] = st_valid[h*2+b%2] & ~st_hold[h] &
                       (st_dwaddr[h*CRW_DWADDR_W+:CRW_BANK_W-1] == b[CRW_BANK_W-1:1]);
        st_first[h][b] = st_hit[h][b] & (~ld_hit[h][b] | st_full[h] | gave_way_q[h][b]);
      end
    end

    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      dma_hit[b] = dma_valid[b%2] & ~dma_hold & (dma_dwaddr[CRW_BANK_W-2:0] == b[CRW_BANK_W-1:1]);
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        agent_req[b][h] = (ld_hit[h][b] | st_hit[h][b]) & ~rmw_busy_q[b];
      end
      agent_req[b][CRW_AGENT_DMA] = dma_hit[b] & ~rmw_busy_q[b];
    end
  end

  // ---------------------------------------------------------------- round-robin
  // The pointer names the agent with the highest priority and moves past the
  // agent granted. A bank with no grant keeps its pointer.
  reg [       AGENT_W-1:0] rr_ptr_q[0:CRW_NUM_BANKS-1];
  reg [CRW_NUM_AGENTS-1:0] bank_gnt[0:CRW_NUM_BANKS-1];
  reg [       AGENT_W-1:0] rr_ptr_d[0:CRW_NUM_BANKS-1];

  always @* begin : p_round_robin
    integer               b;
    integer               k;
    reg     [AGENT_W-1:0] agent;
    reg     [        3:0] request;
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      request     = {1'b0, agent_req[b]};
      bank_gnt[b] = {CRW_NUM_AGENTS{1'b0}};
      rr_ptr_d[b] = rr_ptr_q[b];
      agent       = rr_ptr_q[b];
      for (k = 0; k < CRW_NUM_AGENTS; k = k + 1) begin
        if (request[agent] && bank_gnt[b] == {CRW_NUM_AGENTS{1'b0}}) begin
          bank_gnt[b][agent] = 1'b1;
          rr_ptr_d[b]        = (agent == LAST_AGENT) ? 2'd0 : agent + 2'd1;
        end
        agent = (agent == LAST_AGENT) ? 2'd0 : agent + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------- lane grants
  reg [  CRW_NUM_BANKS-1:0] ld_won    [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] st_won    [0:CRW_NUM_HARTS-1];
  reg [  CRW_NUM_BANKS-1:0] dma_won;
  reg [CRW_NUM_HARTS*2-1:0] ld_gnt_d;
  reg [CRW_NUM_HARTS*2-1:0] st_gnt_d;
  reg [   CRW_DW_WORDS-1:0] dma_gnt_d;

  always @* begin : p_lane_grant
    integer h;
    integer b;
    ld_gnt_d  = {CRW_NUM_HARTS * 2{1'b0}};
    st_gnt_d  = {CRW_NUM_HARTS * 2{1'b0}};
    dma_gnt_d = 2'b00;
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        st_won[h][b] = bank_gnt[b][h] & st_first[h][b];
        ld_won[h][b] = bank_gnt[b][h] & ~st_first[h][b];
        if (ld_won[h][b]) begin
          ld_gnt_d[h*2+ld_word[h][b]] = 1'b1;
        end
        if (st_won[h][b]) begin
          st_gnt_d[h*2+b%2] = 1'b1;
        end
      end
      dma_won[b] = bank_gnt[b][CRW_AGENT_DMA];
      if (dma_won[b]) begin
        dma_gnt_d[b%2] = 1'b1;
      end
    end
  end

  assign ld_gnt = ld_gnt_d;
  assign st_gnt = st_gnt_d;
  assign dma_gnt = dma_gnt_d;

  // ---------------------------------------------------------------- reservation interface
  // A failed SC writes nothing, so its grant is not reported as a write.
  assign lr_gnt[0] = (|st_gnt_d[1:0]) & st_lr[0];
  assign lr_gnt[1] = (|st_gnt_d[3:2]) & st_lr[1];
  assign sc_gnt[0] = (|st_gnt_d[1:0]) & st_sc[0];
  assign sc_gnt[1] = (|st_gnt_d[3:2]) & st_sc[1];

  // A ready SC or AMO off the lane, held or waiting for its slot, is still a
  // write for the guards.
  assign wr_valid[0] = (|st_valid[1:0] | st_atom[0]) & st_write[0];
  assign wr_valid[1] = (|st_valid[3:2] | st_atom[1]) & st_write[1];
  assign wr_valid[2] = (|dma_valid) & dma_we;
  assign wr_dwaddr = {dma_dwaddr, st_dwaddr};
  assign wr_gnt[0] = (|st_gnt_d[1:0]) & st_write[0] & (~st_sc[0] | sc_ok[0]);
  assign wr_gnt[1] = (|st_gnt_d[3:2]) & st_write[1] & (~st_sc[1] | sc_ok[1]);
  assign wr_gnt[2] = (|dma_gnt_d) & dma_we;

  // A write ends with the grant of the last word it still offers, a failed SC
  // with the grant of its slot.
  assign wr_last[0] = (|st_gnt_d[1:0]) & (st_gnt_d[1:0] == st_valid[1:0]) & st_write[0];
  assign wr_last[1] = (|st_gnt_d[3:2]) & (st_gnt_d[3:2] == st_valid[3:2]) & st_write[1];
  assign wr_last[2] = (|dma_gnt_d) & (dma_gnt_d == dma_valid) & dma_we;

  // ---------------------------------------------------------------- bank requests
  reg [               CRW_NUM_BANKS-1:0] bank_req_d;
  reg [               CRW_NUM_BANKS-1:0] bank_we_d;
  reg [               CRW_NUM_BANKS-1:0] bank_rmw_d;
  reg [     CRW_NUM_BANKS*CRW_ROW_W-1:0] bank_row_d;
  reg [      CRW_NUM_BANKS*CRW_XLEN-1:0] bank_wdata_d;
  reg [CRW_NUM_BANKS*CRW_WORD_BYTES-1:0] bank_wmask_d;
  reg [  CRW_NUM_BANKS*CRW_AMO_FN_W-1:0] bank_func_d;
  reg [               CRW_NUM_BANKS-1:0] ret_valid_d;
  reg [         CRW_NUM_BANKS*RET_W-1:0] ret_code_d;

  always @* begin : p_bank_request
    integer h;
    integer b;
    bank_req_d   = {CRW_NUM_BANKS{1'b0}};
    bank_we_d    = {CRW_NUM_BANKS{1'b0}};
    bank_rmw_d   = {CRW_NUM_BANKS{1'b0}};
    bank_row_d   = {CRW_NUM_BANKS*CRW_ROW_W{1'b0}};
    bank_wdata_d = {CRW_NUM_BANKS*CRW_XLEN{1'b0}};
    bank_wmask_d = {CRW_NUM_BANKS*CRW_WORD_BYTES{1'b0}};
    bank_func_d  = {CRW_NUM_BANKS*CRW_AMO_FN_W{1'b0}};
    ret_valid_d  = {CRW_NUM_BANKS{1'b0}};
    ret_code_d   = {CRW_NUM_BANKS*RET_W{1'b0}};

    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        // hart load word
        if (ld_won[h][b]) begin
          bank_req_d[b] = 1'b1;
          bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] = ld_word[h][b] ?
              ld_waddr[(h*2+1)*CRW_WADDR_W+CRW_BANK_W+:CRW_ROW_W] :
              ld_waddr[(h*2)*CRW_WADDR_W+CRW_BANK_W+:CRW_ROW_W];
          ret_valid_d[b] = 1'b1;
          ret_code_d[b*RET_W+:RET_W] = RET_LD + {h[1:0], ld_word[h][b]};
        end

        // hart store-lane half
        if (st_won[h][b]) begin
          bank_req_d[b] = ~st_sc[h] | sc_ok[h];
          bank_we_d[b] = ~st_lr[h] & ~st_amo[h];
          bank_rmw_d[b] = st_amo[h];
          bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] = st_dwaddr[h*CRW_DWADDR_W+CRW_BANK_W-1+:CRW_ROW_W];
          bank_wdata_d[b*CRW_XLEN+:CRW_XLEN] = st_wdata[(h*2+b%2)*CRW_XLEN+:CRW_XLEN];
          bank_wmask_d[b*CRW_WORD_BYTES+:CRW_WORD_BYTES] =
              st_wmask[h*CRW_DW_BYTES+(b%2)*HALF_BYTES+:HALF_BYTES];
          bank_func_d[b*CRW_AMO_FN_W+:CRW_AMO_FN_W] = st_func[h*CRW_AMO_FN_W+:CRW_AMO_FN_W];
          ret_valid_d[b] = st_lr[h] | st_amo[h];
          ret_code_d[b*RET_W+:RET_W] = RET_ST + h[RET_W-1:0];
        end
      end

      // DMA half
      if (dma_won[b]) begin
        bank_req_d[b] = 1'b1;
        bank_we_d[b] = dma_we;
        bank_row_d[b*CRW_ROW_W+:CRW_ROW_W] = dma_dwaddr[CRW_BANK_W-1+:CRW_ROW_W];
        bank_wdata_d[b*CRW_XLEN+:CRW_XLEN] = dma_wdata[(b%2)*CRW_XLEN+:CRW_XLEN];
        bank_wmask_d[b*CRW_WORD_BYTES+:CRW_WORD_BYTES] = dma_wstrb[(b%2)*HALF_BYTES+:HALF_BYTES];
        ret_valid_d[b] = ~dma_we;
        ret_code_d[b*RET_W+:RET_W] = RET_DMA + {2'b00, b[0]};
      end
    end
  end

  assign bank_req   = bank_req_d;
  assign bank_we    = bank_we_d;
  assign bank_rmw   = bank_rmw_d;
  assign bank_row   = bank_row_d;
  assign bank_wdata = bank_wdata_d;
  assign bank_wmask = bank_wmask_d;
  assign bank_func  = bank_func_d;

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
      end
      rmw_busy_q <= {CRW_NUM_BANKS{1'b0}};
    end else begin
      for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
        rr_ptr_q[b] <= rr_ptr_d[b];
      end
      for (h = 0; h < CRW_NUM_HARTS; h = h + 1) begin
        gave_way_q[h] <= (gave_way_q[h] | (ld_won[h] & st_hit[h])) & ~st_won[h];
      end
      rmw_busy_q <= bank_rmw_d;
    end
  end

  // ---------------------------------------------------------------- return pipeline
  // One stage follows the macro edge and one the output register, so the
  // record lines up with crw_bank.rdata two cycles after the grant.
  reg [      CRW_NUM_BANKS-1:0] ret_valid_q[0:1];
  reg [CRW_NUM_BANKS*RET_W-1:0] ret_code_q [0:1];

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q[0] <= {CRW_NUM_BANKS{1'b0}};
      ret_valid_q[1] <= {CRW_NUM_BANKS{1'b0}};
      ret_code_q[0]  <= {CRW_NUM_BANKS * RET_W{1'b0}};
      ret_code_q[1]  <= {CRW_NUM_BANKS * RET_W{1'b0}};
    end else begin
      ret_valid_q[0] <= ret_valid_d;
      ret_valid_q[1] <= ret_valid_q[0];
      ret_code_q[0]  <= ret_code_d;
      ret_code_q[1]  <= ret_code_q[0];
    end
  end

  // ---------------------------------------------------------------- return select
  reg [         CRW_NUM_HARTS*2-1:0] ld_rvalid_d;
  reg [CRW_NUM_HARTS*2*CRW_XLEN-1:0] ld_rdata_d;
  reg [           CRW_NUM_HARTS-1:0] st_rvalid_d;
  reg [  CRW_NUM_HARTS*CRW_XLEN-1:0] st_rdata_d;
  reg [            CRW_DW_WORDS-1:0] dma_rvalid_d;
  reg [              2*CRW_XLEN-1:0] dma_rdata_d;

  always @* begin : p_return_select
    integer b;
    integer d;
    ld_rvalid_d  = {CRW_NUM_HARTS * 2{1'b0}};
    ld_rdata_d   = {CRW_NUM_HARTS * 2 * CRW_XLEN{1'b0}};
    st_rvalid_d  = {CRW_NUM_HARTS{1'b0}};
    st_rdata_d   = {CRW_NUM_HARTS * CRW_XLEN{1'b0}};
    dma_rvalid_d = 2'b00;
    dma_rdata_d  = {2 * CRW_XLEN{1'b0}};
    for (b = 0; b < CRW_NUM_BANKS; b = b + 1) begin
      for (d = 0; d < CRW_NUM_HARTS * 2; d = d + 1) begin
        if (ret_valid_q[1][b] && ret_code_q[1][b*RET_W+:RET_W] == RET_LD + d[RET_W-1:0]) begin
          ld_rvalid_d[d] = 1'b1;
          ld_rdata_d[d*CRW_XLEN+:CRW_XLEN] = ld_rdata_d[d*CRW_XLEN+:CRW_XLEN] |
                                             bank_rdata[b*CRW_XLEN+:CRW_XLEN];
        end
      end
      for (d = 0; d < CRW_NUM_HARTS; d = d + 1) begin
        if (ret_valid_q[1][b] && ret_code_q[1][b*RET_W+:RET_W] == RET_ST + d[RET_W-1:0]) begin
          st_rvalid_d[d] = 1'b1;
          st_rdata_d[d*CRW_XLEN+:CRW_XLEN] = st_rdata_d[d*CRW_XLEN+:CRW_XLEN] |
                                             bank_rdata[b*CRW_XLEN+:CRW_XLEN];
        end
      end
      for (d = 0; d < 2; d = d + 1) begin
        if (ret_valid_q[1][b] && ret_code_q[1][b*RET_W+:RET_W] == RET_DMA + d[RET_W-1:0]) begin
          dma_rvalid_d[d] = 1'b1;
          dma_rdata_d[d*CRW_XLEN+:CRW_XLEN] = dma_rdata_d[d*CRW_XLEN+:CRW_XLEN] |
                                              bank_rdata[b*CRW_XLEN+:CRW_XLEN];
        end
      end
    end
  end

  assign ld_rvalid  = ld_rvalid_d;
  assign ld_rdata   = ld_rdata_d;
  assign st_rvalid  = st_rvalid_d;
  assign st_rdata   = st_rdata_d;
  assign dma_rvalid = dma_rvalid_d;
  assign dma_rdata  = dma_rdata_d;

endmodule
