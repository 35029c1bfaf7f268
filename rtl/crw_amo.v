// ============================================================================
// crw_amo.v : LR/SC reservations and guard
// ============================================================================

module crw_amo (
    clk,
    rst_ni,
    st_valid,
    st_kind,
    st_dwaddr,
    sc_ok,
    lr_gnt,
    sc_gnt,
    wr_valid,
    wr_dwaddr,
    wr_gnt,
    wr_last,
    wr2_gnt,
    wr2_dwaddr,
    lr_ue,
    guard_valid,
    guard_dwaddr
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // verilog_format: off
  input  wire                                   clk;
  input  wire                                   rst_ni;

  // ---------------------------------------------------------------- store lanes
  input  wire [CRW_NUM_HARTS*2-1:0]             st_valid;
  input  wire [CRW_NUM_HARTS*CRW_KIND_W-1:0]    st_kind;
  input  wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]  st_dwaddr;
  output wire [CRW_NUM_HARTS-1:0]               sc_ok;

  // ---------------------------------------------------------------- grants and writes
  input  wire [CRW_NUM_HARTS-1:0]               lr_gnt;
  input  wire [CRW_NUM_HARTS-1:0]               sc_gnt;
  input  wire [CRW_NUM_AGENTS-1:0]              wr_valid;
  input  wire [CRW_NUM_AGENTS*CRW_DWADDR_W-1:0] wr_dwaddr;
  input  wire [CRW_NUM_AGENTS-1:0]              wr_gnt;
  input  wire [CRW_NUM_AGENTS-1:0]              wr_last;
  input  wire [CRW_NUM_HARTS-1:0]               wr2_gnt;
  input  wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]  wr2_dwaddr;
  input  wire [CRW_NUM_HARTS-1:0]               lr_ue;

  // ---------------------------------------------------------------- guards
  output wire [CRW_NUM_HARTS-1:0]               guard_valid;
  output wire [CRW_NUM_HARTS*CRW_DWADDR_W-1:0]  guard_dwaddr;
  // verilog_format: on


  localparam integer HARTS = CRW_NUM_HARTS;
  localparam integer DW = CRW_DWADDR_W;
  localparam integer CNT_W = CRW_GUARD_CNT_W;
  localparam integer CLAIM_W = CRW_CLAIM_CNT_W;

  localparam [CNT_W-1:0] GUARD_LOAD = CRW_GUARD_CYCLES[CNT_W-1:0] - 1'b1;
  localparam [CLAIM_W-1:0] CLAIM_LOAD = CRW_CLAIM_CYCLES[CLAIM_W-1:0] - 1'b1;

  integer                      h;
  integer                      g;
  integer                      a;

  // ==========================================================================
  // Reservations
  // ==========================================================================

  reg     [         HARTS-1:0] resv_valid_q;
  reg     [      HARTS*DW-1:0] resv_dwaddr_q;
  reg     [         HARTS-1:0] resv_valid_d;
  reg     [      HARTS*DW-1:0] resv_dwaddr_d;

  reg     [         HARTS-1:0] lane_busy;
  reg     [         HARTS-1:0] lane_sc;
  reg     [         HARTS-1:0] resv_match;
  reg     [CRW_NUM_AGENTS-1:0] write_done;

  // ---------------------------------------------------------------- store lane decode
  always @* begin
    for (h = 0; h < HARTS; h = h + 1) begin
      lane_busy[h]  = st_valid[h*2] | st_valid[h*2+1];
      lane_sc[h]    = st_kind[h*CRW_KIND_W+:CRW_KIND_W] == CRW_KIND_SC;
      resv_match[h] = resv_valid_q[h]
                      & (resv_dwaddr_q[h*DW+:DW] == st_dwaddr[h*DW+:DW]);
    end
  end

  assign sc_ok = lane_busy & lane_sc & resv_match;

  // ---------------------------------------------------------------- writes that change memory
  // A failing SC may still be granted its bank slot, but it writes nothing
  // and must not break the other hart's reservation.
  always @* begin
    for (a = 0; a < CRW_NUM_AGENTS; a = a + 1) begin
      write_done[a] = wr_gnt[a];
    end
    for (h = 0; h < HARTS; h = h + 1) begin
      write_done[h] = wr_gnt[h] & ~(lane_sc[h] & ~sc_ok[h]);
    end
  end

  // ---------------------------------------------------------------- next reservation
  // A write granted in the same cycle as an LR to its granule is ordered
  // before the LR, so it leaves the new reservation alone. That write always
  // touches the other word of the granule, because the LR holds its own bank.
  // Ordering it after the LR instead lets another agent that writes the
  // granule every cycle break every reservation before the guard can act.
  // The second store of a pair is a plain store granted with the head, so
  // both writes of the other hart are ordered before an LR and after an SC
  // of the same cycle, and either one breaks the reservation.
  // An LR that read an uncorrectable word answers with a fault, so its
  // reservation and its guard end in the response cycle (lr_ue).
  always @* begin
    resv_valid_d  = resv_valid_q;
    resv_dwaddr_d = resv_dwaddr_q;
    for (h = 0; h < HARTS; h = h + 1) begin
      for (a = 0; a < CRW_NUM_AGENTS; a = a + 1) begin
        if (a != h && write_done[a] && wr_dwaddr[a*DW+:DW] == resv_dwaddr_q[h*DW+:DW]) begin
          resv_valid_d[h] = 1'b0;
        end
      end
      for (g = 0; g < HARTS; g = g + 1) begin
        if (g != h && wr2_gnt[g] && wr2_dwaddr[g*DW+:DW] == resv_dwaddr_q[h*DW+:DW]) begin
          resv_valid_d[h] = 1'b0;
        end
      end
      if (lr_ue[h]) begin
        resv_valid_d[h] = 1'b0;
      end
      if (lr_gnt[h]) begin
        resv_valid_d[h]         = 1'b1;
        resv_dwaddr_d[h*DW+:DW] = st_dwaddr[h*DW+:DW];
      end
      if (sc_gnt[h]) begin
        resv_valid_d[h] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q  <= {HARTS{1'b0}};
      resv_dwaddr_q <= {HARTS * DW{1'b0}};
    end else begin
      resv_valid_q  <= resv_valid_d;
      resv_dwaddr_q <= resv_dwaddr_d;
    end
  end

  // ==========================================================================
  // Guards
  // ==========================================================================

  reg [            HARTS-1:0] guard_on_q;
  reg [         HARTS*DW-1:0] guard_dwaddr_q;
  reg [      HARTS*CNT_W-1:0] guard_count_q;
  reg                         turn_q;

  reg [   CRW_NUM_AGENTS-1:0] wait_q;
  reg [CRW_NUM_AGENTS*DW-1:0] wait_dwaddr_q;
  reg [   CRW_NUM_AGENTS-1:0] wait_last_q;

  reg [            HARTS-1:0] guard_end;
  reg [            HARTS-1:0] guard_stays;
  reg [   CRW_NUM_AGENTS-1:0] held_now;
  reg [   CRW_NUM_AGENTS-1:0] blocking;
  reg [            HARTS-1:0] eligible;
  reg [            HARTS-1:0] arm;
  reg                         tie;

  reg [            HARTS-1:0] claim_on_q;
  reg [         HARTS*DW-1:0] claim_dwaddr_q;
  reg [    HARTS*CLAIM_W-1:0] claim_count_q;

  reg [            HARTS-1:0] claim_block;
  reg [            HARTS-1:0] claim_end;
  reg [            HARTS-1:0] take;

  // ---------------------------------------------------------------- guard end
  always @* begin
    for (h = 0; h < HARTS; h = h + 1) begin
      guard_end[h]   = guard_on_q[h]
                       & (sc_gnt[h] | lr_gnt[h] | wr_gnt[h] | wr2_gnt[h] | lr_ue[h]
                          | (guard_count_q[h*CNT_W+:CNT_W] == {CNT_W{1'b0}}));
      guard_stays[h] = guard_on_q[h] & ~guard_end[h];
    end
  end

  // ---------------------------------------------------------------- writes held by a guard
  // A held write keeps blocking new guards on its granule up to the grant of
  // its last word. That grant is registered and masks the record in the next
  // cycle, so the grant path ends at a flop and a following write of the
  // agent to the granule blocks only while a guard holds it.
  always @* begin
    for (a = 0; a < CRW_NUM_AGENTS; a = a + 1) begin
      held_now[a] = 1'b0;
      for (g = 0; g < HARTS; g = g + 1) begin
        if (g != a && guard_on_q[g] && guard_dwaddr_q[g*DW+:DW] == wr_dwaddr[a*DW+:DW]) begin
          held_now[a] = wr_valid[a];
        end
      end
      blocking[a] = wr_valid[a]
                    & (held_now[a]
                       | (wait_q[a] & ~wait_last_q[a]
                          & (wait_dwaddr_q[a*DW+:DW] == wr_dwaddr[a*DW+:DW])));
    end
  end

  // ---------------------------------------------------------------- granule claimed by the other hart
  // Compared from the claim flops and the lane address only, so the grants
  // stay off this path. A claim ending in this cycle still blocks.
  always @* begin
    for (h = 0; h < HARTS; h = h + 1) begin
      claim_block[h] = 1'b0;
      for (g = 0; g < HARTS; g = g + 1) begin
        if (g != h && claim_on_q[g] && claim_dwaddr_q[g*DW+:DW] == st_dwaddr[h*DW+:DW]) begin
          claim_block[h] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- arming
  // A guard ending in this cycle no longer counts as active, so an LR granted
  // with the guard's own SC, LR or expiry can arm at once unless a held write
  // is still waiting on the granule.
  always @* begin
    for (h = 0; h < HARTS; h = h + 1) begin
      eligible[h] = lr_gnt[h] & ~claim_block[h];
      for (g = 0; g < HARTS; g = g + 1) begin
        if (guard_stays[g] && guard_dwaddr_q[g*DW+:DW] == st_dwaddr[h*DW+:DW]) begin
          eligible[h] = 1'b0;
        end
      end
      for (a = 0; a < CRW_NUM_AGENTS; a = a + 1) begin
        if (blocking[a] && wr_dwaddr[a*DW+:DW] == st_dwaddr[h*DW+:DW]) begin
          eligible[h] = 1'b0;
        end
      end
    end

    tie = eligible[0] & eligible[1] & (st_dwaddr[0+:DW] == st_dwaddr[DW+:DW]);
    arm = eligible;
    if (tie) begin
      arm = turn_q ? 2'b10 : 2'b01;
    end
  end

  // ---------------------------------------------------------------- claim take and end
  // An LR that arms nothing claims its granule unless the other hart holds
  // it. Two such LRs to one granule in one cycle go by the turn, which is
  // left alone here.
  always @* begin
    for (h = 0; h < HARTS; h = h + 1) begin
      take[h] = lr_gnt[h] & ~arm[h] & ~claim_block[h];
      claim_end[h] = claim_on_q[h]
                     & (lr_gnt[h] | (wr_gnt[h] & ~lane_sc[h]) | wr2_gnt[h]
                        | (claim_count_q[h*CLAIM_W+:CLAIM_W] == {CLAIM_W{1'b0}}));
    end
    if (take[0] && take[1] && st_dwaddr[0+:DW] == st_dwaddr[DW+:DW]) begin
      take = turn_q ? 2'b10 : 2'b01;
    end
  end

  // ---------------------------------------------------------------- guard state
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_on_q     <= {HARTS{1'b0}};
      guard_dwaddr_q <= {HARTS * DW{1'b0}};
      guard_count_q  <= {HARTS * CNT_W{1'b0}};
      turn_q         <= 1'b0;
    end else begin
      for (h = 0; h < HARTS; h = h + 1) begin
        if (arm[h]) begin
          guard_on_q[h]                 <= 1'b1;
          guard_dwaddr_q[h*DW+:DW]      <= st_dwaddr[h*DW+:DW];
          guard_count_q[h*CNT_W+:CNT_W] <= GUARD_LOAD;
        end else if (guard_end[h]) begin
          guard_on_q[h] <= 1'b0;
        end else if (guard_on_q[h]) begin
          guard_count_q[h*CNT_W+:CNT_W] <= guard_count_q[h*CNT_W+:CNT_W] - 1'b1;
        end
      end
      if (tie) begin
        turn_q <= ~turn_q;
      end
    end
  end

  // ---------------------------------------------------------------- claim state
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_on_q     <= {HARTS{1'b0}};
      claim_dwaddr_q <= {HARTS * DW{1'b0}};
      claim_count_q  <= {HARTS * CLAIM_W{1'b0}};
    end else begin
      for (h = 0; h < HARTS; h = h + 1) begin
        if (take[h]) begin
          claim_on_q[h]                     <= 1'b1;
          claim_dwaddr_q[h*DW+:DW]          <= st_dwaddr[h*DW+:DW];
          claim_count_q[h*CLAIM_W+:CLAIM_W] <= CLAIM_LOAD;
        end else if (claim_end[h]) begin
          claim_on_q[h] <= 1'b0;
        end else if (claim_on_q[h]) begin
          claim_count_q[h*CLAIM_W+:CLAIM_W] <= claim_count_q[h*CLAIM_W+:CLAIM_W] - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- held-write record
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= {CRW_NUM_AGENTS{1'b0}};
      wait_dwaddr_q <= {CRW_NUM_AGENTS * DW{1'b0}};
      wait_last_q   <= {CRW_NUM_AGENTS{1'b0}};
    end else begin
      wait_last_q <= wr_last;
      for (a = 0; a < CRW_NUM_AGENTS; a = a + 1) begin
        wait_q[a] <= blocking[a];
        if (blocking[a]) begin
          wait_dwaddr_q[a*DW+:DW] <= wr_dwaddr[a*DW+:DW];
        end
      end
    end
  end

  assign guard_valid  = guard_on_q;
  assign guard_dwaddr = guard_dwaddr_q;

endmodule
