// ============================================================================
// crw_bank.v : Bank controller with SECDED, fill and write-back registers
// ============================================================================

module crw_bank (
    clk,
    rst_ni,
    req,
    op,
    lane,
    agent,
    row,
    wdata,
    wmask,
    func,
    inj,
    inj_flip,
    inj_double,
    amo_old,
    amo_result,
    rdata,
    rue,
    fill_ue,
    scrub_req,
    scrub_row,
    scrub_ack,
    init_valid,
    init_row,
    err_ce,
    err_ue,
    err_syndrome,
    err_row,
    err_agent
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"
  `include "crw_ecc.vh"

  // verilog_format: off
  input  wire                                clk;
  input  wire                                rst_ni;

  // ---------------------------------------------------------------- request
  input  wire                                req;
  input  wire [CRW_BOP_W-1:0]                op;
  input  wire [CRW_LANE_W-1:0]               lane;
  input  wire [CRW_ERR_AGENT_W-1:0]          agent;
  input  wire [CRW_ROW_W-1:0]                row;
  input  wire [CRW_XLEN-1:0]                 wdata;
  input  wire [CRW_WORD_BYTES-1:0]           wmask;
  // The AMO function reaches the ALU in crw_amo straight from the crossbar.
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [CRW_AMO_FN_W-1:0]             func;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------- injection
  input  wire                                inj;
  input  wire [CRW_NUM_HARTS*CRW_CW_W-1:0]   inj_flip;
  input  wire [CRW_NUM_HARTS-1:0]            inj_double;

  // ---------------------------------------------------------------- AMO ALU
  output wire [CRW_XLEN-1:0]                 amo_old;
  input  wire [CRW_XLEN-1:0]                 amo_result;

  // ---------------------------------------------------------------- returns
  output wire [CRW_XLEN-1:0]                 rdata;
  output wire                                rue;
  output wire [CRW_NUM_LANES-1:0]            fill_ue;

  // ---------------------------------------------------------------- scrubber and initialization
  input  wire                                scrub_req;
  input  wire [CRW_ROW_W-1:0]                scrub_row;
  output wire                                scrub_ack;
  input  wire                                init_valid;
  input  wire [CRW_ROW_W-1:0]                init_row;

  // ---------------------------------------------------------------- error event
  output wire                                err_ce;
  output wire                                err_ue;
  output wire [CRW_SYND_W-1:0]               err_syndrome;
  output wire [CRW_ROW_W-1:0]                err_row;
  output wire [CRW_ERR_AGENT_W-1:0]          err_agent;
  // verilog_format: on

  integer                               k;

  // ---------------------------------------------------------------- state
  reg     [          CRW_NUM_LANES-1:0] fill_valid_q;
  reg     [          CRW_NUM_LANES-1:0] fill_ue_q;
  reg     [CRW_NUM_LANES*CRW_ROW_W-1:0] fill_row_q;
  reg     [ CRW_NUM_LANES*CRW_XLEN-1:0] fill_data_q;

  reg                                   wb_valid_q;
  reg     [              CRW_ROW_W-1:0] wb_row_q;
  reg     [               CRW_XLEN-1:0] wb_data_q;

  // ---------------------------------------------------------------- request decode
  wire                                  agent_go = req & ~init_valid;
  wire                                  is_read = (op == CRW_BOP_READ);
  wire                                  is_fill = (op == CRW_BOP_FILL);
  wire                                  is_write = (op == CRW_BOP_WRITE);
  wire                                  is_merge = (op == CRW_BOP_MERGE);
  wire                                  is_amo = (op == CRW_BOP_AMO);

  // ---------------------------------------------------------------- fill register of the lane
  reg     [               CRW_XLEN-1:0] lane_data;
  reg                                   lane_ue;
  reg     [          CRW_NUM_LANES-1:0] lane_hit;

  always @(*) begin
    lane_data = {CRW_XLEN{1'b0}};
    lane_ue   = 1'b0;
    for (k = 0; k < CRW_NUM_LANES; k = k + 1) begin
      lane_hit[k] = (lane == k[CRW_LANE_W-1:0]);
      if (lane_hit[k]) begin
        lane_data = fill_data_q[k*CRW_XLEN+:CRW_XLEN];
        lane_ue   = fill_ue_q[k];
      end
    end
  end

  assign amo_old = lane_data;

  // ---------------------------------------------------------------- write data
  reg [CRW_XLEN-1:0] merge_data;

  always @(*) begin
    for (k = 0; k < CRW_WORD_BYTES; k = k + 1) begin
      merge_data[k*8+:8] = wmask[k] ? wdata[k*8+:8] : lane_data[k*8+:8];
    end
  end

  wire [ CRW_XLEN-1:0] agent_data = is_amo ? amo_result : is_merge ? merge_data : wdata;

  // ---------------------------------------------------------------- macro access
  // Initialization takes the macro first, then the granted agent, then a
  // pending write-back, then a due scrub read.
  // A merge into the entry after its fill can make the mask whole, and a
  // whole word is written clean even over an uncorrectable fill.
  wire                 poison = agent_go & is_merge & lane_ue & ~(&wmask);
  wire                 agent_we = agent_go & (is_write | is_merge | (is_amo & ~lane_ue));
  wire                 agent_re = agent_go & (is_read | is_fill);
  wire                 wb_we = wb_valid_q & ~req & ~init_valid;
  wire                 scrub_re = scrub_req & ~req & ~wb_valid_q & ~init_valid;

  wire                 ram_we = init_valid | agent_we | wb_we;
  wire                 ram_en = ram_we | agent_re | scrub_re;

  reg  [CRW_ROW_W-1:0] ram_addr;
  reg  [ CRW_XLEN-1:0] write_data;

  always @(*) begin
    if (init_valid) begin
      ram_addr   = init_row;
      write_data = {CRW_XLEN{1'b0}};
    end else if (req) begin
      ram_addr   = row;
      write_data = agent_data;
    end else if (wb_valid_q) begin
      ram_addr   = wb_row_q;
      write_data = wb_data_q;
    end else begin
      ram_addr   = scrub_row;
      write_data = wb_data_q;
    end
  end

  // ---------------------------------------------------------------- encoder and injection
  // Injection is never applied over a poisoned word, whose syndrome could
  // then match a column and be corrected to the wrong data.
  wire [CRW_CHECK_W-1:0] write_check;
  wire                   inj_go = inj & agent_we & ~poison;
  reg  [   CRW_CW_W-1:0] lane_flip;
  reg                    lane_double;

  crw_ecc_enc u_enc (
      .data (write_data),
      .check(write_check)
  );

  always @(*) begin
    lane_flip   = {CRW_CW_W{1'b0}};
    lane_double = 1'b0;
    for (k = 0; k < CRW_NUM_HARTS; k = k + 1) begin
      if (lane_hit[k]) begin
        lane_flip   = inj_flip[k*CRW_CW_W+:CRW_CW_W];
        lane_double = inj_double[k];
      end
    end
  end

  // Poison and injection form one mask from registers and control, so that a
  // single XOR follows the encoder on the path to the macro input.
  wire [CRW_CW_W-1:0] write_mask = {{CRW_CHECK_W{poison}}, {CRW_XLEN{1'b0}}}
                                   ^ (lane_flip & {CRW_CW_W{inj_go}});
  wire [CRW_CW_W-1:0] ram_wdata = {write_check, write_data} ^ write_mask;
  wire [CRW_CW_W-1:0] ram_rdata;

  crw_ram_4096x39 u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // The copy registers track the written word before injection. Only a
  // two-bit flip makes it uncorrectable.
  wire                       write_ue = agent_we & (poison | (inj_go & lane_double));

  // ---------------------------------------------------------------- read pipeline
  reg                        read_q;
  reg                        fill_q;
  reg                        scrub_q;
  reg                        amo_q;
  reg  [     CRW_LANE_W-1:0] fill_lane_q;
  reg  [      CRW_ROW_W-1:0] read_row_q;
  reg  [CRW_ERR_AGENT_W-1:0] read_agent_q;
  reg  [       CRW_XLEN-1:0] amo_old_q;
  reg                        amo_ue_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      fill_q  <= 1'b0;
      scrub_q <= 1'b0;
      amo_q   <= 1'b0;
    end else begin
      read_q  <= agent_re & is_read;
      fill_q  <= agent_re & is_fill;
      scrub_q <= scrub_re;
      amo_q   <= agent_go & is_amo;
    end
  end

  always @(posedge clk) begin
    if (agent_re | scrub_re) begin
      read_row_q   <= ram_addr;
      read_agent_q <= scrub_re ? CRW_ERR_SCRUB : agent;
      fill_lane_q  <= lane;
    end
    if (agent_go & is_amo) begin
      amo_old_q <= lane_data;
      amo_ue_q  <= lane_ue;
    end
  end

  // ---------------------------------------------------------------- decoder
  // Only the decoder and the register muxes may follow the macro output.
  wire [  CRW_XLEN-1:0] read_data;
  wire                  read_ce;
  wire                  read_ue;
  wire [CRW_SYND_W-1:0] read_syndrome;

  crw_ecc_dec u_dec (
      .codeword(ram_rdata),
      .data    (read_data),
      .ce      (read_ce),
      .ue      (read_ue),
      .syndrome(read_syndrome)
  );

  wire                       read_any = read_q | fill_q | scrub_q;
  wire                       read_row_written = ram_we & (ram_addr == read_row_q);

  // ---------------------------------------------------------------- output register and error event
  reg                        rue_q;
  reg                        err_ce_q;
  reg                        err_ue_q;
  reg  [       CRW_XLEN-1:0] rdata_q;
  reg  [     CRW_SYND_W-1:0] err_syndrome_q;
  reg  [      CRW_ROW_W-1:0] err_row_q;
  reg  [CRW_ERR_AGENT_W-1:0] err_agent_q;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rue_q    <= 1'b0;
      err_ce_q <= 1'b0;
      err_ue_q <= 1'b0;
    end else begin
      if (read_q) begin
        rue_q <= read_ue;
      end else if (amo_q) begin
        rue_q <= amo_ue_q;
      end
      err_ce_q <= read_any & read_ce;
      err_ue_q <= read_any & read_ue;
    end
  end

  always @(posedge clk) begin
    if (read_q) begin
      rdata_q <= read_data;
    end else if (amo_q) begin
      rdata_q <= amo_old_q;
    end
    if (read_any) begin
      err_syndrome_q <= read_syndrome;
      err_row_q      <= read_row_q;
      err_agent_q    <= read_agent_q;
    end
  end

  // ---------------------------------------------------------------- fill registers
  // A fill is loaded one cycle after its read. A macro write to the same row
  // in that cycle is newer than the read data and is taken instead.
  reg [CRW_NUM_LANES-1:0] fill_load;
  reg [CRW_NUM_LANES-1:0] fill_follow;
  reg [CRW_NUM_LANES-1:0] fill_free;

  always @(*) begin
    for (k = 0; k < CRW_NUM_LANES; k = k + 1) begin
      fill_load[k]   = fill_q & (fill_lane_q == k[CRW_LANE_W-1:0]);
      fill_follow[k] = fill_valid_q[k] & ram_we & (ram_addr == fill_row_q[k*CRW_ROW_W+:CRW_ROW_W]);
      fill_free[k]   = agent_go & (is_merge | is_amo) & lane_hit[k];
    end
  end

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= {CRW_NUM_LANES{1'b0}};
      fill_ue_q    <= {CRW_NUM_LANES{1'b0}};
    end else begin
      for (k = 0; k < CRW_NUM_LANES; k = k + 1) begin
        if (fill_free[k]) begin
          fill_valid_q[k] <= 1'b0;
          fill_ue_q[k]    <= 1'b0;
        end else if (fill_load[k]) begin
          fill_valid_q[k] <= 1'b1;
          fill_ue_q[k]    <= read_row_written ? write_ue : read_ue;
        end else if (fill_follow[k]) begin
          fill_ue_q[k] <= write_ue;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < CRW_NUM_LANES; k = k + 1) begin
      if (fill_load[k]) begin
        fill_row_q[k*CRW_ROW_W+:CRW_ROW_W] <= read_row_q;
      end
      if (fill_load[k] & ~read_row_written) begin
        fill_data_q[k*CRW_XLEN+:CRW_XLEN] <= read_data;
      end else if (fill_load[k] | fill_follow[k]) begin
        fill_data_q[k*CRW_XLEN+:CRW_XLEN] <= write_data;
      end
    end
  end

  // ---------------------------------------------------------------- write-back register
  // A write to its row makes the copy stale, and that write stores a fresh
  // codeword anyway, so the register is emptied rather than updated.
  wire wb_load = read_any & read_ce & ~wb_valid_q & ~read_row_written;
  wire wb_kill = wb_valid_q & ram_we & (ram_addr == wb_row_q);

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else if (wb_load) begin
      wb_valid_q <= 1'b1;
    end else if (wb_kill) begin
      wb_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wb_load) begin
      wb_row_q  <= read_row_q;
      wb_data_q <= read_data;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign rdata        = rdata_q;
  assign rue          = rue_q;
  assign fill_ue      = fill_ue_q;
  assign scrub_ack    = scrub_re;
  assign err_ce       = err_ce_q;
  assign err_ue       = err_ue_q;
  assign err_syndrome = err_syndrome_q;
  assign err_row      = err_row_q;
  assign err_agent    = err_agent_q;

endmodule
