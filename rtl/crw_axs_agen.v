// ============================================================================
// crw_axs_agen.v : AXI burst beat address generator
// ============================================================================

module crw_axs_agen (
    clk,
    rst_ni,
    load,
    load_addr,
    load_len,
    load_size,
    load_burst,
    step,
    busy,
    beat_dwaddr,
    beat_lanes,
    beat_resp,
    beat_last
);

  `include "crw_geometry.vh"
  `include "crw_axi.vh"

  // verilog_format: off
  input  wire                       clk;
  input  wire                       rst_ni;

  // ---------------------------------------------------------------- burst
  input  wire                       load;
  input  wire [CRW_AXI_AW-1:0]      load_addr;
  input  wire [CRW_AXI_LEN_W-1:0]   load_len;
  input  wire [CRW_AXI_SIZE_W-1:0]  load_size;
  input  wire [CRW_AXI_BURST_W-1:0] load_burst;

  // ---------------------------------------------------------------- current beat
  input  wire                       step;
  output wire                       busy;
  output wire [CRW_DWADDR_W-1:0]    beat_dwaddr;
  output wire [CRW_DW_BYTES-1:0]    beat_lanes;
  output wire [CRW_AXI_RESP_W-1:0]  beat_resp;
  output wire                       beat_last;
  // verilog_format: on

  localparam integer AW = CRW_TCM_AW;
  localparam integer WRAP_W = 7;
  localparam integer BUS_SIZE_W = 2;
  localparam integer BEAT_OFF_W = 3;

  // ==========================================================================
  // Burst decode
  // ==========================================================================

  wire [BEAT_OFF_W-1:0] load_size_mask = {
    load_size[1] & load_size[0], load_size[1], load_size[1] | load_size[0]
  };
  wire load_unaligned = |(load_addr[2:0] & load_size_mask);
  wire              load_wrap_len  = load_len == 8'd1 || load_len == 8'd3
                                     || load_len == 8'd7 || load_len == 8'd15;

  // FIXED, the reserved burst type, beats wider than the bus, more than 16
  // beats and malformed WRAP bursts are refused as a whole.
  wire              load_err       = load_burst == CRW_AXI_FIXED
                                     || load_burst == 2'b11
                                     || load_size[2]
                                     || |load_len[7:4]
                                     || (load_burst == CRW_AXI_WRAP
                                         && (!load_wrap_len || load_unaligned));
  wire load_out = |load_addr[CRW_AXI_AW-1:AW];
  wire [WRAP_W-1:0] load_wrap_mask = ({3'b000, load_len[3:0]} << load_size[1:0])
                                     | {4'b0000, load_size_mask};

  // ==========================================================================
  // Beat state
  // ==========================================================================

  reg busy_q;
  reg [AW-1:0] addr_q;
  reg out_q;
  reg err_q;
  reg wrap_q;
  reg [BUS_SIZE_W-1:0] size_q;
  reg [WRAP_W-1:0] wrap_mask_q;
  reg [CRW_AXI_LEN_W-1:0] left_q;

  wire [BEAT_OFF_W-1:0] size_mask = {size_q[1] & size_q[0], size_q[1], size_q[1] | size_q[0]};
  wire [3:0] size_bytes = 4'd1 << size_q;

  // ---------------------------------------------------------------- next address
  // INCR steps from the size-aligned address and keeps going past a 4 KiB
  // boundary, so a burst that runs off the top of the window marks every
  // later beat outside it.
  wire [AW:0]             incr_addr = {1'b0, addr_q[AW-1:3], addr_q[2:0] & ~size_mask}
                                      + {{(AW - 3) {1'b0}}, size_bytes};
  wire [WRAP_W-1:0] wrap_low = addr_q[WRAP_W-1:0] + {3'b000, size_bytes};
  wire [AW-1:0] wrap_addr = {
    addr_q[AW-1:WRAP_W], (addr_q[WRAP_W-1:0] & ~wrap_mask_q) | (wrap_low & wrap_mask_q)
  };

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      addr_q      <= {AW{1'b0}};
      out_q       <= 1'b0;
      err_q       <= 1'b0;
      wrap_q      <= 1'b0;
      size_q      <= 2'd0;
      wrap_mask_q <= {WRAP_W{1'b0}};
      left_q      <= {CRW_AXI_LEN_W{1'b0}};
    end else if (load) begin
      busy_q      <= 1'b1;
      addr_q      <= load_addr[AW-1:0];
      out_q       <= load_out;
      err_q       <= load_err;
      wrap_q      <= load_burst == CRW_AXI_WRAP;
      size_q      <= load_size[1:0];
      wrap_mask_q <= load_wrap_mask;
      left_q      <= load_len;
    end else if (step) begin
      busy_q <= |left_q;
      left_q <= left_q - 1'b1;
      if (wrap_q) begin
        addr_q <= wrap_addr;
      end else begin
        addr_q <= incr_addr[AW-1:0];
        out_q  <= out_q | incr_addr[AW];
      end
    end
  end

  // ==========================================================================
  // Beat outputs
  // ==========================================================================

  reg [CRW_DW_BYTES-1:0] span;

  always @* begin
    case (size_q)
      2'd0:    span = 8'h01;
      2'd1:    span = 8'h03;
      2'd2:    span = 8'h0f;
      default: span = 8'hff;
    endcase
  end

  assign busy        = busy_q;
  assign beat_dwaddr = addr_q[AW-1:3];
  assign beat_lanes  = (span << (addr_q[2:0] & ~size_mask)) & (8'hff << addr_q[2:0]);
  assign beat_resp   = err_q ? CRW_AXI_SLVERR : out_q ? CRW_AXI_DECERR : CRW_AXI_OKAY;
  assign beat_last   = ~|left_q;

endmodule
