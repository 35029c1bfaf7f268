// ============================================================================
// crw_axs_tb.sv : AXI slave unit testbench with DMA lane model
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

`include "crw_axi_master.svh"

module crw_axs_tb;

  localparam int          ID_W      = 4;
  localparam int          TCM_BYTES = 131072;
  localparam logic [1:0]  FIXED     = 2'b00;
  localparam logic [1:0]  INCR      = 2'b01;
  localparam logic [1:0]  WRAP      = 2'b10;
  localparam logic [1:0]  OKAY      = 2'b00;
  localparam logic [1:0]  SLVERR    = 2'b10;
  localparam logic [1:0]  DECERR    = 2'b11;

  // ---------------------------------------------------------------- clock and reset
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk = ~clk;

  longint cycle;
  int     errors;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 50) $display("ERROR: crw_axs_tb: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------- DUT
  crw_axi_if #(.AXI_ID_W(ID_W)) axi (
      .clk   (clk),
      .rst_ni(rst_ni)
  );

  logic [1:0]  dma_valid;
  logic        dma_we;
  logic [13:0] dma_dwaddr;
  logic [63:0] dma_wdata;
  logic [7:0]  dma_wstrb;
  logic [1:0]  dma_gnt;
  logic [1:0]  dma_poison;
  logic [1:0]  dma_rvalid;
  logic [63:0] dma_rdata;
  logic [1:0]  dma_rue;

  crw_axs #(
      .AXI_ID_W(ID_W)
  ) dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .s_axi_awid   (axi.s_axi_awid),
      .s_axi_awaddr (axi.s_axi_awaddr),
      .s_axi_awlen  (axi.s_axi_awlen),
      .s_axi_awsize (axi.s_axi_awsize),
      .s_axi_awburst(axi.s_axi_awburst),
      .s_axi_awlock (axi.s_axi_awlock),
      .s_axi_awcache(axi.s_axi_awcache),
      .s_axi_awprot (axi.s_axi_awprot),
      .s_axi_awvalid(axi.s_axi_awvalid),
      .s_axi_awready(axi.s_axi_awready),
      .s_axi_wdata  (axi.s_axi_wdata),
      .s_axi_wstrb  (axi.s_axi_wstrb),
      .s_axi_wlast  (axi.s_axi_wlast),
      .s_axi_wvalid (axi.s_axi_wvalid),
      .s_axi_wready (axi.s_axi_wready),
      .s_axi_bid    (axi.s_axi_bid),
      .s_axi_bresp  (axi.s_axi_bresp),
      .s_axi_bvalid (axi.s_axi_bvalid),
      .s_axi_bready (axi.s_axi_bready),
      .s_axi_arid   (axi.s_axi_arid),
      .s_axi_araddr (axi.s_axi_araddr),
      .s_axi_arlen  (axi.s_axi_arlen),
      .s_axi_arsize (axi.s_axi_arsize),
      .s_axi_arburst(axi.s_axi_arburst),
      .s_axi_arlock (axi.s_axi_arlock),
      .s_axi_arcache(axi.s_axi_arcache),
      .s_axi_arprot (axi.s_axi_arprot),
      .s_axi_arvalid(axi.s_axi_arvalid),
      .s_axi_arready(axi.s_axi_arready),
      .s_axi_rid    (axi.s_axi_rid),
      .s_axi_rdata  (axi.s_axi_rdata),
      .s_axi_rresp  (axi.s_axi_rresp),
      .s_axi_rlast  (axi.s_axi_rlast),
      .s_axi_rvalid (axi.s_axi_rvalid),
      .s_axi_rready (axi.s_axi_rready),
      .dma_valid    (dma_valid),
      .dma_we       (dma_we),
      .dma_dwaddr   (dma_dwaddr),
      .dma_wdata    (dma_wdata),
      .dma_wstrb    (dma_wstrb),
      .dma_gnt      (dma_gnt),
      .dma_poison   (dma_poison),
      .dma_rvalid   (dma_rvalid),
      .dma_rdata    (dma_rdata),
      .dma_rue      (dma_rue)
  );

  // ================================================================ lane model
  // Eight banks behind a per-half grant with random delay. A half granted in
  // cycle t is written at the end of t, or read at the end of t with its data
  // returned in t+2. Words listed in tcm_ue hold an uncorrectable error: a
  // read returns junk with its UE flag, a write of one to three bytes is
  // written poisoned and leaves the error, and a whole-word write clears it.
  bit   [7:0] tcm       [TCM_BYTES];
  bit         tcm_ue    [int];
  logic [1:0] rd_pipe_ue;
  logic [1:0] junk_poison;
  int         ue_reads;
  int         poisoned_writes;
  int         gnt_wait  [2];
  int         gnt_delay_max = 3;
  int         gnt_zero_pct  = 50;
  bit         gnt_freeze;
  logic [1:0]  rd_pipe_valid;
  logic [31:0] rd_pipe_data [2];
  bit         trace;
  int         lane_writes;
  int         lane_reads;

  // last cycle's refused halves, which must be presented again unchanged
  logic [1:0]  held_valid;
  logic        held_we;
  logic [13:0] held_dwaddr;
  logic [63:0] held_wdata;
  logic [7:0]  held_wstrb;

  for (genvar e = 0; e < 2; e++) begin : g_gnt
    assign dma_gnt[e] = dma_valid[e] === 1'b1 && gnt_wait[e] == 0 && !gnt_freeze && rst_ni;

    // Poison is defined only with the grant of a write, so it is junk otherwise.
    assign dma_poison[e] = (dma_gnt[e] && dma_we === 1'b1)
                           ? (dma_wstrb[e*4+:4] != 4'hf && tcm_ue.exists(dma_dwaddr * 2 + e))
                           : junk_poison[e];
  end

  function automatic int draw_wait();
    if ($urandom_range(99) < gnt_zero_pct) return 0;
    return $urandom_range(gnt_delay_max, 1);
  endfunction

  function automatic int bank_of(logic [13:0] dwaddr, int e);
    return {dwaddr[1:0], e[0]};
  endfunction

  always @(posedge clk) begin
    // data of halves read at the previous edge appears in the grant cycle + 2
    for (int e = 0; e < 2; e++) begin
      dma_rvalid[e]       <= rst_ni && rd_pipe_valid[e];
      dma_rdata[e*32+:32] <= (rst_ni && rd_pipe_valid[e]) ? rd_pipe_data[e] : $urandom;
      dma_rue[e]          <= (rst_ni && rd_pipe_valid[e]) ? rd_pipe_ue[e] : 1'($urandom);
    end
    junk_poison <= 2'($urandom);

    if (!rst_ni) begin
      if (dma_valid !== 2'b00) fail($sformatf("dma_valid=%b in reset", dma_valid));
      if (axi.s_axi_bvalid !== 1'b0) fail("s_axi_bvalid high in reset");
      if (axi.s_axi_rvalid !== 1'b0) fail("s_axi_rvalid high in reset");
      rd_pipe_valid    = 2'b00;
      held_valid       = 2'b00;
      gnt_wait[0]      = 0;
      gnt_wait[1]      = 0;
    end else begin
      if ($isunknown(dma_valid)) fail("dma_valid unknown");

      // presentation rules
      for (int e = 0; e < 2; e++) begin
        if (held_valid[e]) begin
          if (dma_valid[e] !== 1'b1)
            fail($sformatf("half %0d withdrawn before its grant", e));
          else if (dma_we !== held_we || dma_dwaddr !== held_dwaddr)
            fail($sformatf("half %0d changed address or direction before its grant", e));
          else if (held_we && (dma_wdata[e*32+:32] !== held_wdata[e*32+:32] ||
                               dma_wstrb[e*4+:4] !== held_wstrb[e*4+:4]))
            fail($sformatf("half %0d changed write data before its grant", e));
        end
        if (dma_valid[e] === 1'b1 && $isunknown({dma_we, dma_dwaddr}))
          fail($sformatf("half %0d presented with unknown address", e));
        if (dma_valid[e] === 1'b1 && dma_we === 1'b1 &&
            $isunknown({dma_wdata[e*32+:32], dma_wstrb[e*4+:4]}))
          fail($sformatf("half %0d write with unknown data or strobes", e));
      end

      // bank access for granted halves
      rd_pipe_valid = 2'b00;
      if (trace && dma_gnt != 2'b00)
        $display("lane: cycle %0d gnt=%b we=%0d dwaddr=%h wdata=%h wstrb=%b", cycle, dma_gnt,
                 dma_we, dma_dwaddr, dma_wdata, dma_wstrb);
      for (int e = 0; e < 2; e++) begin
        if (dma_gnt[e]) begin
          int base;
          base = dma_dwaddr * 8 + e * 4;
          if (dma_we) begin
            lane_writes++;
            for (int k = 0; k < 4; k++)
              if (dma_wstrb[e*4+k]) tcm[base+k] = dma_wdata[(e*4+k)*8+:8];
            if (dma_wstrb[e*4+:4] == 4'hf) tcm_ue.delete(base / 4);
            else if (tcm_ue.exists(base / 4)) poisoned_writes++;
          end else begin
            lane_reads++;
            rd_pipe_valid[e] = 1'b1;
            rd_pipe_ue[e]    = tcm_ue.exists(base / 4);
            for (int k = 0; k < 4; k++) rd_pipe_data[e][k*8+:8] = tcm[base+k];
            if (rd_pipe_ue[e]) begin
              rd_pipe_data[e] = $urandom;
              ue_reads++;
            end
          end
          gnt_wait[e] = draw_wait();
        end else if (dma_valid[e] === 1'b1 && gnt_wait[e] > 0 && !gnt_freeze) begin
          gnt_wait[e]--;
        end
      end

      held_valid  = dma_valid & ~dma_gnt;
      held_we     = dma_we;
      held_dwaddr = dma_dwaddr;
      held_wdata  = dma_wdata;
      held_wstrb  = dma_wstrb;
    end
  end

  // ================================================================ reference model
  bit [7:0] ref_mem[TCM_BYTES];
  bit       ref_ue [int];

  // Mark a random share of the words in [lo, hi) uncorrectable, in the lane
  // model and in the reference.
  function automatic void seed_ue(bit [31:0] lo, bit [31:0] hi, int per_mille);
    for (int w = lo / 4; w < hi / 4; w++)
      if ($urandom_range(999) < per_mille) begin
        tcm_ue[w] = 1'b1;
        ref_ue[w] = 1'b1;
      end
  endfunction

  function automatic void set_ue(bit [31:0] addr);
    tcm_ue[addr / 4] = 1'b1;
    ref_ue[addr / 4] = 1'b1;
  endfunction

  function automatic bit in_window(bit [31:0] addr);
    return addr < TCM_BYTES;
  endfunction

  function automatic bit burst_illegal(crw_axi_burst b);
    int beats = b.len + 1;
    if (b.burst == FIXED || b.burst == 2'b11) return 1;
    if (b.len > 15) return 1;
    if (b.burst == WRAP) begin
      if (!(beats inside {2, 4, 8, 16})) return 1;
      if (b.addr % (1 << b.size) != 0) return 1;
    end
    return 0;
  endfunction

  // beat address and active byte lanes by the AXI burst rules
  function automatic void beat_lanes(crw_axi_burst b, int n, output bit [31:0] addr_n,
                                     output int lo, output int hi);
    int        nb      = 1 << b.size;
    bit [31:0] aligned = (b.addr / nb) * nb;
    if (b.burst == WRAP) begin
      int        total = nb * (b.len + 1);
      bit [31:0] lower = (b.addr / total) * total;
      addr_n = aligned + n * nb;
      if (addr_n >= lower + total) addr_n -= total;
    end else if (b.burst == FIXED) begin
      addr_n = b.addr;
    end else begin
      addr_n = (n == 0) ? b.addr : aligned + n * nb;
    end
    lo = addr_n % 8;
    if (n == 0) hi = (aligned % 8) + nb - 1;
    else hi = lo + nb - 1;
  endfunction

  // A read beat reads the 32-bit halves that hold its byte lanes.
  function automatic bit [1:0] expect_resp(crw_axi_burst b, int n);
    bit [31:0] addr_n;
    int lo, hi;
    int word;
    if (burst_illegal(b)) return SLVERR;
    beat_lanes(b, n, addr_n, lo, hi);
    if (!in_window(addr_n)) return DECERR;
    word = (addr_n & ~32'd7) / 4;
    if (!b.is_write && ((lo < 4 && ref_ue.exists(word)) || (hi >= 4 && ref_ue.exists(word + 1))))
      return SLVERR;
    return OKAY;
  endfunction

  // B of a write burst: the beats are applied to the reference UE words in
  // order, and a half of one to three bytes over a UE word is poisoned.
  function automatic bit [1:0] expect_bresp(crw_axi_burst b);
    bit poisoned = 0;
    bit outside  = 0;
    if (burst_illegal(b)) return SLVERR;
    for (int n = 0; n <= b.len; n++) begin
      bit [31:0] addr_n;
      int lo, hi;
      bit [7:0] lanes = 0;
      bit [7:0] strb;
      beat_lanes(b, n, addr_n, lo, hi);
      if (!in_window(addr_n)) begin
        outside = 1;
        continue;
      end
      for (int k = lo; k <= hi; k++) lanes[k] = 1'b1;
      strb = b.strb[n] & lanes;
      for (int e = 0; e < 2; e++) begin
        int word = (addr_n & ~32'd7) / 4 + e;
        if (strb[e*4+:4] == 4'h0) continue;
        if (strb[e*4+:4] == 4'hf) ref_ue.delete(word);
        else if (ref_ue.exists(word)) poisoned = 1;
      end
    end
    if (poisoned) return SLVERR;
    if (outside) return DECERR;
    return OKAY;
  endfunction

  // a FIXED burst outside the window may be refused either way
  function automatic bit resp_ok(crw_axi_burst b, bit [1:0] want, bit [1:0] seen);
    if (seen == want) return 1;
    if (burst_illegal(b) && want == SLVERR && seen == DECERR && !in_window(b.addr)) return 1;
    return 0;
  endfunction

  // bytes a write burst stores: byte address and value
  function automatic void write_bytes(crw_axi_burst b, ref int addr_q[$], ref bit [7:0] val_q[$]);
    addr_q.delete();
    val_q.delete();
    if (burst_illegal(b)) return;
    for (int n = 0; n <= b.len; n++) begin
      bit [31:0] addr_n;
      int lo, hi;
      beat_lanes(b, n, addr_n, lo, hi);
      if (!in_window(addr_n)) continue;
      for (int k = lo; k <= hi; k++)
        if (b.strb[n][k]) begin
          addr_q.push_back((addr_n & ~32'd7) + k);
          val_q.push_back(b.data[n][k*8+:8]);
        end
    end
  endfunction

  // ---------------------------------------------------------------- scoreboard
  class axs_scoreboard extends crw_axi_observer;
    crw_axi_burst issued_writes[$];
    crw_axi_burst check_writes[$];
    int           writes_done;
    int           reads_done;
    int           error_bursts;
    int           aborted;
    int           max_reads_accepted;
    int           reads_accepted;
    int           ue_beats;
    int           poison_bursts;

    virtual function void write_issued(crw_axi_burst b);
      issued_writes.push_back(b);
    endfunction

    virtual function void write_done(crw_axi_burst b);
      if (trace) $display("sb: cycle %0d B %s resp=%0d", cycle, b.describe(), b.resp);
      if (b.aborted) begin
        aborted++;
        return;
      end
      writes_done++;
      begin
        bit [1:0] want = expect_bresp(b);
        if (!resp_ok(b, want, b.resp))
          fail($sformatf("%s: BRESP %0d, expected %0d", b.describe(), b.resp, want));
        if (want == SLVERR && !burst_illegal(b)) poison_bursts++;
      end
      if (b.resp != OKAY) error_bursts++;
      check_writes.push_back(b);
    endfunction

    virtual function void read_issued(crw_axi_burst b);
      reads_accepted++;
      if (reads_accepted > max_reads_accepted) max_reads_accepted = reads_accepted;
    endfunction

    virtual function void read_done(crw_axi_burst b);
      if (b.addr_done && reads_accepted > 0) reads_accepted--;
      if (b.aborted) begin
        aborted++;
        return;
      end
      reads_done++;
      if (b.data.size() != b.len + 1) begin
        fail($sformatf("%s returned %0d beats", b.describe(), b.data.size()));
        return;
      end
      for (int n = 0; n <= b.len; n++) begin
        bit [1:0]  want = expect_resp(b, n);
        bit [31:0] addr_n;
        int        lo, hi;
        if (!resp_ok(b, want, b.rresp[n])) begin
          fail($sformatf("%s beat %0d: RRESP %0d, expected %0d", b.describe(), n,
                         b.rresp[n], want));
          continue;
        end
        if (want == SLVERR && !burst_illegal(b)) ue_beats++;
        if (want != OKAY) begin
          error_bursts += (n == 0);
          if (b.data[n] != 64'd0)
            fail($sformatf("%s beat %0d: error beat with data %h", b.describe(), n, b.data[n]));
          continue;
        end
        beat_lanes(b, n, addr_n, lo, hi);
        for (int k = lo; k <= hi; k++) begin
          bit [7:0] exp_byte = ref_mem[(addr_n & ~32'd7)+k];
          if (b.data[n][k*8+:8] != exp_byte) begin
            fail($sformatf("%s beat %0d lane %0d: read %h, expected %h", b.describe(), n, k,
                           b.data[n][k*8+:8], exp_byte));
            break;
          end
        end
      end
    endfunction

    // At the falling edge after B: every byte of the burst is in the banks,
    // unless a later accepted write covers it.
    function void check_completed();
      while (check_writes.size() != 0) begin
        crw_axi_burst b = check_writes.pop_front();
        int           addr_q[$];
        bit [7:0]     val_q[$];
        int           pos = -1;
        write_bytes(b, addr_q, val_q);
        foreach (issued_writes[i]) if (issued_writes[i] == b) pos = i;
        foreach (addr_q[j]) begin
          bit covered = 0;
          for (int i = pos + 1; i < issued_writes.size(); i++) begin
            int a2[$];
            bit [7:0] v2[$];
            write_bytes(issued_writes[i], a2, v2);
            foreach (a2[m]) if (a2[m] == addr_q[j]) covered = 1;
            if (covered) break;
          end
          if (!covered && tcm[addr_q[j]] != val_q[j]) begin
            fail($sformatf("%s: byte %h is %h in the banks at B, expected %h", b.describe(),
                           addr_q[j], tcm[addr_q[j]], val_q[j]));
            break;
          end
        end
        foreach (addr_q[j]) ref_mem[addr_q[j]] = val_q[j];
        if (pos >= 0) issued_writes.delete(pos);
      end
    endfunction

    // After reset: bytes of writes cut short hold the old or one new value.
    function void resync_after_reset(crw_axi_burst cut[$]);
      bit [7:0] cand[int][$];
      foreach (cut[i]) begin
        int       addr_q[$];
        bit [7:0] val_q[$];
        if (!cut[i].is_write || !cut[i].addr_done) continue;
        write_bytes(cut[i], addr_q, val_q);
        foreach (addr_q[j]) begin
          cand[addr_q[j]].push_back(val_q[j]);
          if (tcm_ue.exists(addr_q[j] / 4)) ref_ue[addr_q[j] / 4] = 1'b1;
          else ref_ue.delete(addr_q[j] / 4);
        end
      end
      foreach (cand[a]) begin
        bit ok;
        ok = (tcm[a] == ref_mem[a]);
        for (int j = 0; j < cand[a].size(); j++) if (tcm[a] == cand[a][j]) ok = 1;
        if (!ok) fail($sformatf("byte %h is %h after reset, neither old nor written", a, tcm[a]));
        ref_mem[a] = tcm[a];
      end
      issued_writes.delete();
      check_writes.delete();
      reads_accepted = 0;
    endfunction
  endclass

  axs_scoreboard  sb;
  crw_axi_master  master;

  always @(negedge clk) if (sb != null) sb.check_completed();

  function automatic void compare_memory(string where);
    int bad = 0;
    for (int a = 0; a < TCM_BYTES; a++)
      if (tcm[a] != ref_mem[a]) begin
        if (bad < 4) fail($sformatf("%s: byte %h is %h, expected %h", where, a, tcm[a], ref_mem[a]));
        bad++;
      end
    if (bad > 4) fail($sformatf("%s: %0d bytes differ in all", where, bad));
    foreach (tcm_ue[w])
      if (!ref_ue.exists(w)) fail($sformatf("%s: word %h holds a UE the reference lacks", where, w * 4));
    foreach (ref_ue[w])
      if (!tcm_ue.exists(w)) fail($sformatf("%s: word %h lost its UE", where, w * 4));
  endfunction

  // ================================================================ stimulus
  // Dwords covered by outstanding bursts. A read never overlaps an open
  // write, so each read has one expected value whatever the engine order.
  int open_rd[int];
  int open_wr[int];
  crw_axi_burst open_bursts[$];

  function automatic void burst_dwords(crw_axi_burst b, ref int dw_q[$]);
    dw_q.delete();
    if (b.len > 15 || b.burst == FIXED) begin
      dw_q.push_back(b.addr / 8);
      return;
    end
    for (int n = 0; n <= b.len; n++) begin
      bit [31:0] addr_n;
      int lo, hi;
      beat_lanes(b, n, addr_n, lo, hi);
      dw_q.push_back(addr_n / 8);
    end
  endfunction

  function automatic bit conflicts(crw_axi_burst b);
    int dw_q[$];
    burst_dwords(b, dw_q);
    foreach (dw_q[i]) begin
      if (open_wr.exists(dw_q[i]) && open_wr[dw_q[i]] > 0 && !b.is_write) return 1;
      if (open_rd.exists(dw_q[i]) && open_rd[dw_q[i]] > 0 && b.is_write) return 1;
    end
    return 0;
  endfunction

  function automatic void mark_open(crw_axi_burst b, int delta);
    int dw_q[$];
    burst_dwords(b, dw_q);
    foreach (dw_q[i]) begin
      if (b.is_write) open_wr[dw_q[i]] = (open_wr.exists(dw_q[i]) ? open_wr[dw_q[i]] : 0) + delta;
      else open_rd[dw_q[i]] = (open_rd.exists(dw_q[i]) ? open_rd[dw_q[i]] : 0) + delta;
    end
  endfunction

  function automatic void retire_open();
    for (int i = open_bursts.size() - 1; i >= 0; i--)
      if (open_bursts[i].done) begin
        mark_open(open_bursts[i], -1);
        open_bursts.delete(i);
      end
  endfunction

  bit stop_traffic;
  bit traffic_running;

  // random legal or deliberately bad burst
  int err_pct = 0;
  bit [31:0] region_lo = 0;
  bit [31:0] region_hi = TCM_BYTES;

  function automatic crw_axi_burst random_burst(bit is_write);
    crw_axi_burst b;
    int size  = $urandom_range(3);
    int nb    = 1 << size;
    int len;
    bit [1:0] kind;
    bit [31:0] addr;
    int pick = $urandom_range(99);

    if (pick < 60) kind = INCR;
    else kind = WRAP;
    if (kind == WRAP) len = (1 << $urandom_range(4, 1)) - 1;
    else len = $urandom_range(15);

    addr = region_lo + $urandom_range(region_hi - region_lo - 1);
    if (kind == WRAP || $urandom_range(3) != 0) addr = addr & ~(nb - 1);

    // INCR stays inside its 4 KiB page
    if (kind == INCR) begin
      bit [31:0] last = (addr & ~(nb - 1)) + nb * (len + 1) - 1;
      if ((last >> 12) != (addr >> 12)) addr = (addr & ~32'hfff) + 32'h1000 - nb * (len + 1);
      if (addr < region_lo) begin
        addr = region_lo;
        len  = 0;
      end
    end

    if ($urandom_range(99) < err_pct) begin
      case ($urandom_range(5))
        0: kind = FIXED;
        1: begin
          kind = WRAP;
          len  = $urandom_range(1) ? 2 : ($urandom_range(1) ? 0 : 5);
          addr = addr & ~(nb - 1);
        end
        2: begin
          kind = WRAP;
          len  = 3;
          size = $urandom_range(3, 1);
          nb   = 1 << size;
          addr = (addr & ~(nb - 1)) | 1;
        end
        3: begin
          kind = INCR;
          len  = $urandom_range(255, 16);
          size = 0;
          addr = addr & ~32'hfff;
        end
        4: addr = 32'h0002_0000 + ($urandom_range(1023) << 3);
        default: addr = {1'b1, addr[30:0]} & ~32'hfff;
      endcase
    end

    b = master.make_burst(is_write, addr, len, size, kind);
    if ($urandom_range(19) == 0) b.lock = 1;
    b.cache = 4'($urandom);
    b.prot  = 3'($urandom);
    if (is_write) begin
      for (int n = 0; n <= len; n++) begin
        bit [31:0] addr_n;
        int lo, hi;
        bit [7:0] lanes = 0;
        bit [7:0] strb;
        b.data.push_back({$urandom, $urandom});
        if (kind == FIXED || len > 15) begin
          b.strb.push_back(8'($urandom));
          continue;
        end
        beat_lanes(b, n, addr_n, lo, hi);
        for (int k = lo; k <= hi; k++) lanes[k] = 1'b1;
        case ($urandom_range(9))
          0: strb = 8'h00;
          1, 2, 3, 4: strb = lanes;
          default: strb = lanes & 8'($urandom);
        endcase
        b.strb.push_back(strb);
      end
    end
    return b;
  endfunction

  task automatic post(crw_axi_burst b);
    int tries = 0;
    while (conflicts(b)) begin
      @(posedge clk);
      if (stop_traffic) return;
      retire_open();
      if (++tries > 5000) begin
        fail($sformatf("stimulus stuck behind open bursts for %s", b.describe()));
        return;
      end
    end
    if (stop_traffic) return;
    mark_open(b, 1);
    open_bursts.push_back(b);
    master.queue_burst(b);
  endtask

  task automatic drain(string where, int limit = 20000);
    int n = 0;
    while (master.busy()) begin
      @(posedge clk);
      retire_open();
      if (++n > limit) begin
        fail($sformatf("%s: traffic did not finish in %0d cycles (watchdog)", where, limit));
        $display("crw_axs_tb: FAIL (%0d errors)", errors);
        $finish;
      end
    end
    retire_open();
    repeat (4) @(posedge clk);
  endtask

  task automatic random_traffic(int bursts, int write_pct);
    traffic_running = 1;
    for (int i = 0; i < bursts && !stop_traffic; i++) begin
      post(random_burst($urandom_range(99) < write_pct));
      if ($urandom_range(3) == 0) repeat ($urandom_range(6)) @(posedge clk);
      while (master.aw_queue.size() + master.ar_queue.size() > 6 && !stop_traffic)
        @(posedge clk);
      retire_open();
    end
    traffic_running = 0;
  endtask

  task automatic set_knobs(int gap_pct, int ready_pct, int gnt_zero);
    master.aw_gap_pct = gap_pct;
    master.w_gap_pct  = gap_pct;
    master.ar_gap_pct = gap_pct;
    master.rready_pct = ready_pct;
    master.bready_pct = ready_pct;
    gnt_zero_pct      = gnt_zero;
  endtask

  // ---------------------------------------------------------------- directed parts
  task automatic directed_basic();
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    bit [63:0] rdata[$];
    bit [1:0]  rresp[$];
    bit [1:0]  resp;
    for (int size = 0; size < 4; size++) begin
      bit [31:0] addr = 32'h100 + size * 8 + (size == 0 ? 3 : 0);
      data = '{64'h0123_4567_89ab_cdef};
      strb = '{8'hff};
      master.write_burst(addr, 0, size, INCR, data, strb, resp);
      if (resp != OKAY) fail($sformatf("single write size %0d: BRESP %0d", size, resp));
      master.read_burst(addr, 0, size, INCR, rdata, rresp);
    end
    // first-cycle access right after the basic set, full 16-beat INCR and WRAP
    data.delete();
    strb.delete();
    for (int n = 0; n < 16; n++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hff);
    end
    master.write_burst(32'h1_0000, 15, 3, INCR, data, strb, resp);
    master.read_burst(32'h1_0000, 15, 3, INCR, rdata, rresp);
    master.write_burst(32'h1_0238, 15, 3, WRAP, data, strb, resp);
    master.read_burst(32'h1_0238, 15, 3, WRAP, rdata, rresp);
    master.read_burst(32'h1_0206, 7, 1, WRAP, rdata, rresp);
  endtask

  task automatic directed_errors();
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    bit [63:0] rdata[$];
    bit [1:0]  rresp[$];
    bit [1:0]  resp;
    for (int n = 0; n < 4; n++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hff);
    end
    master.write_burst(32'h200, 3, 3, FIXED, data, strb, resp);
    master.read_burst(32'h200, 3, 3, FIXED, rdata, rresp);
    master.write_burst(32'h240, 2, 3, WRAP, data[0:2], strb[0:2], resp);
    master.read_burst(32'h240, 2, 3, WRAP, rdata, rresp);
    master.write_burst(32'h284, 3, 3, WRAP, data, strb, resp);
    master.read_burst(32'h284, 3, 3, WRAP, rdata, rresp);
    master.write_burst(32'h2_0000, 3, 3, INCR, data, strb, resp);
    master.read_burst(32'h2_0000, 3, 3, INCR, rdata, rresp);
    master.write_burst(32'hffff_f000, 3, 3, INCR, data, strb, resp);
    master.read_burst(32'h8000_0000, 3, 3, INCR, rdata, rresp);
    begin
      crw_axi_burst b = master.make_burst(1, 32'h300, 3, 3, INCR);
      b.data = data;
      b.strb = strb;
      b.lock = 1;
      master.queue_burst(b);
      master.wait_burst(b);
      b = master.make_burst(0, 32'h300, 3, 3, INCR);
      b.lock = 1;
      master.queue_burst(b);
      master.wait_burst(b);
    end
    data.delete();
    strb.delete();
    for (int n = 0; n < 20; n++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hff);
    end
    master.write_burst(32'h400, 19, 0, INCR, data, strb, resp);
    master.read_burst(32'h400, 19, 0, INCR, rdata, rresp);
    drain("errors");
  endtask

  // Uncorrectable words under reads and writes. The scoreboard holds the
  // expected responses, and the counts show that each case was reached.
  task automatic directed_ue();
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    bit [63:0] rdata[$];
    bit [1:0]  rresp[$];
    bit [1:0]  resp;
    int        ue_before = sb.ue_beats;
    int        poison_before = sb.poison_bursts;
    for (int n = 0; n < 8; n++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(8'hff);
    end
    master.write_burst(32'h0_5000, 7, 3, INCR, data, strb, resp);

    // one beat with an even-half UE among clean beats, then with an odd-half UE
    set_ue(32'h0_5008);
    master.read_burst(32'h0_5000, 3, 3, INCR, rdata, rresp);
    set_ue(32'h0_501c);
    master.read_burst(32'h0_5010, 3, 3, INCR, rdata, rresp);

    // narrow beats that read only the clean half of a dword with a UE
    master.read_burst(32'h0_500c, 0, 2, INCR, rdata, rresp);
    master.read_burst(32'h0_5018, 1, 1, INCR, rdata, rresp);

    // both halves of a beat uncorrectable, in a WRAP burst
    set_ue(32'h0_5020);
    set_ue(32'h0_5024);
    master.read_burst(32'h0_5028, 3, 3, WRAP, rdata, rresp);

    // partial write over a UE word, which stays uncorrectable
    master.write_burst(32'h0_5000, 1, 3, INCR, data[0:1], '{8'hff, 8'h03}, resp);
    master.read_burst(32'h0_5008, 0, 3, INCR, rdata, rresp);

    // a narrow write of one byte over the odd UE half, then a whole word
    master.write_burst(32'h0_501d, 0, 0, INCR, data[0:0], '{8'hff}, resp);
    master.write_burst(32'h0_5018, 0, 3, INCR, data[1:1], '{8'hf0}, resp);
    master.read_burst(32'h0_5018, 0, 3, INCR, rdata, rresp);

    // whole-word writes clear the UE of both halves
    master.write_burst(32'h0_5020, 0, 3, INCR, data[2:2], '{8'hff}, resp);
    master.read_burst(32'h0_5020, 1, 3, INCR, rdata, rresp);

    // SLVERR for the poisoned half takes precedence over DECERR
    set_ue(32'h1_fff8);
    master.write_burst(32'h1_fff8, 1, 3, INCR, data[0:1], '{8'h07, 8'hff}, resp);
    master.write_burst(32'h1_fff8, 1, 3, INCR, data[0:1], '{8'h0f, 8'hff}, resp);
    master.read_burst(32'h1_fff8, 1, 3, INCR, rdata, rresp);
    drain("ue");
    if (sb.ue_beats - ue_before < 4)
      fail($sformatf("only %0d read beats with a UE seen", sb.ue_beats - ue_before));
    if (sb.poison_bursts - poison_before < 3)
      fail($sformatf("only %0d poisoned write bursts seen", sb.poison_bursts - poison_before));
  endtask

  // RREADY and BREADY held low with four reads and several writes open
  task automatic directed_backpressure();
    int saw_four = 0;
    set_knobs(0, 0, 50);
    region_lo = 32'h0_8000;
    region_hi = 32'h0_9000;
    for (int i = 0; i < 6; i++) post(random_burst(0));
    region_lo = 32'h0_9000;
    region_hi = 32'h0_a000;
    for (int i = 0; i < 4; i++) post(random_burst(1));
    repeat (120) begin
      @(posedge clk);
      if (sb.max_reads_accepted >= 4) saw_four = 1;
    end
    if (!saw_four)
      fail($sformatf("only %0d read bursts accepted with RREADY low", sb.max_reads_accepted));
    set_knobs(0, 30, 50);
    drain("backpressure");
    set_knobs(0, 100, 50);
  endtask

  function automatic void add_unique(ref crw_axi_burst list[$], input crw_axi_burst b);
    foreach (list[i]) if (list[i] == b) return;
    list.push_back(b);
  endfunction

  task automatic reset_in_burst(int delay);
    crw_axi_burst cut[$];
    set_knobs(20, 70, 40);
    region_lo    = 32'h0_c000;
    region_hi    = 32'h0_e000;
    stop_traffic = 0;
    fork
      random_traffic(12, 50);
    join_none
    repeat (delay) @(posedge clk);
    #2;
    stop_traffic = 1;
    foreach (open_bursts[i]) add_unique(cut, open_bursts[i]);
    rst_ni = 1'b0;
    repeat ($urandom_range(8, 4)) @(posedge clk);
    while (traffic_running) @(posedge clk);
    #2;
    foreach (open_bursts[i]) add_unique(cut, open_bursts[i]);
    open_bursts.delete();
    open_rd.delete();
    open_wr.delete();
    sb.resync_after_reset(cut);
    rst_ni       = 1'b1;
    stop_traffic = 0;
    compare_memory("after reset");
    set_knobs(0, 100, 50);
  endtask

  // access in the first cycle after reset ends
  task automatic first_cycle_access();
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    bit [1:0]  resp;
    bit [63:0] rdata[$];
    bit [1:0]  rresp[$];
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    data = '{64'hfeed_f00d_dead_beef, 64'h1111_2222_3333_4444};
    strb = '{8'hff, 8'h3c};
    master.write_burst(32'h0_f010, 1, 3, INCR, data, strb, resp);
    if (resp != OKAY) fail($sformatf("write after reset: BRESP %0d", resp));
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    master.read_burst(32'h0_f010, 1, 3, INCR, rdata, rresp);
  endtask

  // ================================================================ main
  initial begin
    int bursts;
    #1 rst_ni = 1'b0;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 1500;
    trace = $test$plusargs("trace");
    for (int a = 0; a < TCM_BYTES; a++) begin
      tcm[a]     = 8'($urandom);
      ref_mem[a] = tcm[a];
    end
    master                   = new(axi);
    master.strict_read_order = 1;
    sb                       = new();
    master.add_observer(sb);

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;

    directed_basic();
    drain("basic");
    directed_errors();
    directed_ue();
    directed_backpressure();
    compare_memory("after directed");

    // a sprinkle of uncorrectable words for the random phases
    seed_ue(0, TCM_BYTES, 10);

    // random phases with changing knobs
    for (int phase = 0; phase < 8; phase++) begin
      int span;
      span = 32'h400 << $urandom_range(6);
      set_knobs($urandom_range(3) * 15, 40 + $urandom_range(60), $urandom_range(100));
      gnt_delay_max = $urandom_range(6, 1);
      master.w_after_aw = phase[0];
      err_pct   = (phase % 3 == 2) ? 15 : 0;
      region_lo = ($urandom_range(TCM_BYTES - span - 1)) & ~32'hfff;
      region_hi = region_lo + span;
      random_traffic(bursts / 8, 50);
      drain($sformatf("random phase %0d", phase));
      compare_memory($sformatf("random phase %0d", phase));
    end

    for (int r = 0; r < 4; r++) begin
      reset_in_burst($urandom_range(120, 5));
      drain("after reset");
    end
    first_cycle_access();
    drain("first cycle");
    compare_memory("final");

    $display("crw_axs_tb: %0d writes, %0d reads, %0d error bursts, %0d cut by reset, %0d lane writes, %0d lane reads",
             sb.writes_done, sb.reads_done, sb.error_bursts, sb.aborted, lane_writes, lane_reads);
    $display("crw_axs_tb: %0d UE beats, %0d poisoned bursts, %0d UE half reads, %0d poisoned half writes",
             sb.ue_beats, sb.poison_bursts, ue_reads, poisoned_writes);
    errors += master.errors;
    if (sb.reads_done < bursts / 4 || sb.writes_done < bursts / 4)
      fail("too few bursts completed");
    if (errors == 0) begin
      $display("crw_axs_tb: PASS");
      $finish;
    end else begin
      $display("crw_axs_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end

  // cycle watchdog
  always @(posedge clk)
    if (cycle == 2_000_000) begin
      fail("watchdog: 2000000 cycles");
      $display("crw_axs_tb: FAIL (%0d errors)", errors);
      $fatal(1);
    end

endmodule
