// ============================================================================
// crw_tests_axi.svh : AXI slave tests at the top level
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

localparam bit [31:0] CRW_AXI_AREA = 32'h0000_8000;
localparam int        CRW_AXI_SPAN = 32'h3000;
localparam bit [31:0] CRW_AXI_LOW  = 32'h0000_0000;
localparam bit [31:0] CRW_AXI_TOP  = 32'h0001_FC00;
localparam int        CRW_AXI_EDGE = 32'h400;

// ---------------------------------------------------------------- shared steps
// Every AXI test fills its target areas by DMA, then keeps both harts busy on
// the same banks: loads, stores and atomics on the shared region and loads on
// the DMA area, which the model checks against the DMA writes in flight.
class crw_test_axi extends crw_test;
  int  traffic_run;
  bit  harts_on;
  int  bursts;

  function new(crw_env env);
    super.new(env);
    env.axi.strict_read_order  = 1;
    env.axi.strict_write_order = 1;
  endfunction

  // ------------------------------------------------------------- background
  task automatic dma_fill(bit [31:0] base, int bytes);
    for (int a = 0; a < bytes; a += 128) dma.write_words(base + a, 16);
    env.axi.wait_idle();
  endtask

  task automatic hart_traffic(int run);
    while (harts_on && traffic_run == run) begin
      for (int k = 0; k < 2; k++) begin
        if (h[k].prog.size() < 8) begin
          random_ops(k, CRW_TB_SHARED, 1024, 24, 40, 3, 2, 10);
          random_ops(k, CRW_AXI_AREA, CRW_AXI_SPAN, 16, 0, 0, 0, 10);
        end
      end
      env.cycles(4);
    end
  endtask

  task automatic start_harts();
    harts_on = 1;
    traffic_run++;
    fork
      hart_traffic(traffic_run);
    join_none
  endtask

  task automatic setup();
    preload(0, CRW_TB_SHARED, 1024);
    dma_fill(CRW_AXI_AREA, CRW_AXI_SPAN);
    dma_fill(CRW_AXI_LOW, CRW_AXI_EDGE);
    dma_fill(CRW_AXI_TOP, CRW_AXI_EDGE);
    wait_quiet();
    start_harts();
  endtask

  task automatic drain();
    harts_on = 0;
    env.axi.wait_idle();
    wait_quiet();
  endtask

  // ------------------------------------------------------------- bursts
  function bit [7:0] lanes_of(bit [31:0] addr, int len, int size, bit [1:0] kind, int n);
    crw_axi_burst b = new();
    bit [31:0]    a;
    bit [7:0]     l;
    b.addr  = addr;
    b.len   = len;
    b.size  = size;
    b.burst = kind;
    dma.beat_lanes(b, n, a, l);
    return l;
  endfunction

  // Strobes are the beat's lanes, a random part of them (sparse), or none
  task automatic put_write(bit [31:0] addr, int len, int size, bit [1:0] kind,
                           output crw_axi_burst b, input bit sparse = 0);
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    for (int n = 0; n <= len; n++) begin
      bit [7:0] l = lanes_of(addr, len, size, kind, n);
      data.push_back({$urandom(), $urandom()});
      if (sparse) l = ($urandom_range(0, 5) == 0) ? 8'h00 : l & 8'($urandom());
      strb.push_back(l);
    end
    env.axi.start_write(addr, len, size, kind, data, strb);
    b = env.axi.last_burst;
    bursts++;
  endtask

  task automatic put_read(bit [31:0] addr, int len, int size, bit [1:0] kind, output crw_axi_burst b);
    env.axi.start_read(addr, len, size, kind);
    b = env.axi.last_burst;
    bursts++;
  endtask

  // ------------------------------------------------------------- checks
  function void expect_write(crw_axi_burst b, bit [1:0] resp);
    crw_log::checks++;
    if (b.aborted || b.resp !== resp)
      crw_log::fail("AXI write response", CRW_DMA, b.id, "axi-write", b.addr,
                    $sformatf("bresp %0d", resp),
                    b.aborted ? "burst aborted" : $sformatf("bresp %0d (%s)", b.resp, b.describe()));
  endfunction

  // Every beat carries resp, and error beats carry zero data
  function void expect_read(crw_axi_burst b, bit [1:0] resp);
    crw_log::checks++;
    if (b.aborted || b.data.size() != b.len + 1) begin
      crw_log::fail("AXI read beats", CRW_DMA, b.id, "axi-read", b.addr, $sformatf("%0d beats", b.len + 1),
                    b.aborted ? "burst aborted" : $sformatf("%0d beats (%s)", b.data.size(), b.describe()));
      return;
    end
    foreach (b.data[n]) begin
      crw_log::checks++;
      if (b.rresp[n] !== resp || (resp != CRW_AXI_OKAY && b.data[n] !== 0))
        crw_log::fail("AXI read beat", CRW_DMA, b.id, "axi-read", b.addr,
                      $sformatf("beat %0d rresp %0d%s", n, resp, resp != CRW_AXI_OKAY ? " data 0" : ""),
                      $sformatf("rresp %0d data 0x%016h (%s)", b.rresp[n], b.data[n], b.describe()));
    end
  endfunction

  // A read of the area with full beats, checked by the model
  task automatic view(bit [31:0] addr, int bytes);
    crw_axi_burst b;
    bit [31:0]    a = {addr[31:3], 3'b000};
    int           beats = (addr + bytes - a + 7) / 8;
    while (beats > 0) begin
      int n = (beats > 16) ? 16 : beats;
      put_read(a, n - 1, 3, CRW_AXI_INCR, b);
      a += 8 * n;
      beats -= n;
    end
  endtask

  task automatic wait_all();
    env.axi.wait_idle();
  endtask

  task automatic close();
    drain();
    crw_log::note($sformatf("%0d bursts, peak of %0d reads outstanding, %0d beats cut by reset",
                            bursts, env.axi.reads_peak, dma.beats_cut));
  endtask
endclass

// ---------------------------------------------------------------- WRAP bursts
// Every length and size, started inside the wrap container. Each write is
// read back as a WRAP burst and as full INCR beats over its container.
class crw_test_axi_wrap extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    int lengths[4] = '{2, 4, 8, 16};
    setup();
    for (int round = 0; round < 4; round++) begin
      foreach (lengths[i]) begin
        for (int size = 0; size < 4; size++) begin
          crw_axi_burst w;
          crw_axi_burst r;
          int           total = lengths[i] << size;
          bit [31:0]    base  = CRW_AXI_AREA + total * $urandom_range(0, CRW_AXI_SPAN / total - 1);
          bit [31:0]    addr  = base + ($urandom_range(1, lengths[i] - 1) << size);
          put_write(addr, lengths[i] - 1, size, CRW_AXI_WRAP, w);
          env.axi.wait_burst(w);
          expect_write(w, CRW_AXI_OKAY);
          put_read(addr, lengths[i] - 1, size, CRW_AXI_WRAP, r);
          view(base, total);
          env.axi.wait_burst(r);
          expect_read(r, CRW_AXI_OKAY);
        end
      end
    end
    wait_all();
    close();
  endtask
endclass

// ---------------------------------------------------------------- INCR over a 4 KiB boundary
// The burst must go on at the addresses it counts to, so both pages are read
// back on their own and the start of the lower page must be left alone.
class crw_test_axi_incr_4k extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    setup();
    for (int round = 0; round < 24; round++) begin
      crw_axi_burst w;
      crw_axi_burst r;
      int           size     = round % 4;
      int           nbytes   = 1 << size;
      int           beats    = $urandom_range(2, 16);
      bit [31:0]    boundary = CRW_AXI_AREA + 32'h1000 * $urandom_range(1, 2);
      bit [31:0]    addr     = boundary - nbytes * $urandom_range(1, beats - 1);
      if (size > 0 && $urandom_range(0, 1)) addr += $urandom_range(1, nbytes - 1);
      put_write(addr, beats - 1, size, CRW_AXI_INCR, w);
      env.axi.wait_burst(w);
      expect_write(w, CRW_AXI_OKAY);
      put_read(addr, beats - 1, size, CRW_AXI_INCR, r);
      view(boundary - 128, 128);
      view(boundary, 128);
      view(boundary - 32'h1000, 128);
      env.axi.wait_burst(r);
      expect_read(r, CRW_AXI_OKAY);
    end
    wait_all();
    close();
  endtask
endclass

// ---------------------------------------------------------------- SLVERR
// FIXED bursts, WRAP of a wrong length or unaligned, and bursts over 16
// beats. Every write is followed at once by a good write, so a slave that
// takes too few or too many W beats corrupts it.
class crw_test_axi_slverr extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic one_case(bit [31:0] addr, int len, int size, bit [1:0] kind);
    crw_axi_burst w;
    crw_axi_burst good;
    crw_axi_burst r;
    bit [31:0]    next = CRW_AXI_AREA + 32'h2800 + 8 * $urandom_range(0, 200);
    put_write(addr, len, size, kind, w);
    put_write(next, $urandom_range(0, 15), 3, CRW_AXI_INCR, good);
    env.axi.wait_burst(good);
    expect_write(w, CRW_AXI_SLVERR);
    expect_write(good, CRW_AXI_OKAY);
    put_read(addr, len, size, kind, r);
    env.axi.wait_burst(r);
    expect_read(r, CRW_AXI_SLVERR);
    view(addr & 32'h0001_ff80, 128);
  endtask

  function bit [31:0] spot(int size);
    return (CRW_AXI_AREA + $urandom_range(0, 32'h2000)) & ~((1 << size) - 1);
  endfunction

  virtual task body();
    int bad_wrap[8] = '{1, 3, 5, 6, 7, 9, 12, 15};
    setup();
    for (int round = 0; round < 3; round++) begin
      for (int size = 0; size < 4; size++) begin
        one_case(spot(size), $urandom_range(0, 15), size, CRW_AXI_FIXED);
        one_case(spot(size), bad_wrap[$urandom_range(0, 7)] - 1, size, CRW_AXI_WRAP);
        if (size > 0) one_case(spot(size) + $urandom_range(1, (1 << size) - 1), 2 * $urandom_range(0, 1) + 1, size, CRW_AXI_WRAP);
        one_case(spot(size), $urandom_range(16, 40), size, CRW_AXI_INCR);
      end
      one_case(spot(3), 255, 3, CRW_AXI_INCR);
      one_case(spot(2), 31, 2, CRW_AXI_WRAP);
      // SLVERR ahead of DECERR
      one_case(32'h0002_0040, 3, 3, CRW_AXI_FIXED);
      one_case(32'h0001_FFF0, 19, 3, CRW_AXI_INCR);
    end
    wait_all();
    close();
  endtask
endclass

// ---------------------------------------------------------------- DECERR
// Bursts that start outside the window or run past its end. The outside
// addresses are chosen so their low 17 bits fall on filled words, so a
// slave that decodes too few address bits writes a word the model checks.
class crw_test_axi_decerr extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic outside(bit [31:0] addr, int len, int size, bit [1:0] kind);
    crw_axi_burst w;
    crw_axi_burst r;
    put_write(addr, len, size, kind, w);
    put_read(addr, len, size, kind, r);
    env.axi.wait_burst(w);
    env.axi.wait_burst(r);
    expect_write(w, CRW_AXI_DECERR);
    expect_read(r, CRW_AXI_DECERR);
    view(addr & 32'h0001_ff80, 256);
  endtask

  // Beats inside the window are carried out, the rest answer DECERR
  task automatic past_end(bit [31:0] addr, int len, int size);
    crw_axi_burst w;
    crw_axi_burst r;
    put_write(addr, len, size, CRW_AXI_INCR, w);
    env.axi.wait_burst(w);
    expect_write(w, CRW_AXI_DECERR);
    put_read(addr, len, size, CRW_AXI_INCR, r);
    env.axi.wait_burst(r);
    view(CRW_AXI_TOP + CRW_AXI_EDGE - 128, 128);
    view(CRW_AXI_LOW, 128);
  endtask

  virtual task body();
    setup();
    for (int round = 0; round < 3; round++) begin
      outside(32'h0002_0000 + 8 * $urandom_range(0, 60), $urandom_range(0, 15), 3, CRW_AXI_INCR);
      outside(32'h0002_0000 + $urandom_range(0, 255), $urandom_range(0, 15), 0, CRW_AXI_INCR);
      outside(32'h0003_FF00 + 4 * $urandom_range(0, 40), $urandom_range(0, 15), 2, CRW_AXI_INCR);
      outside(32'h0002_8010, 3, 2, CRW_AXI_WRAP);
      outside(32'h0002_8100 + 16 * $urandom_range(0, 7), 15, 3, CRW_AXI_WRAP);
      outside(32'h8000_0100, $urandom_range(0, 15), 1, CRW_AXI_INCR);
      outside(32'hFFFE_8000 + 8 * $urandom_range(0, 100), 15, 3, CRW_AXI_INCR);
      outside(32'h0004_0000, 7, 3, CRW_AXI_INCR);
      past_end(32'h0001_FFF8, 3, 3);
      past_end(32'h0001_FFFC, 3, 2);
      past_end(32'h0001_FFE3, 15, 3);
      past_end(32'h0001_FFFE, 3, 0);
      past_end(32'h0001_FFC0 + 8 * $urandom_range(0, 7), 15, 3);
    end
    wait_all();
    close();
  endtask
endclass

// ---------------------------------------------------------------- exclusive access
// A slave without exclusive monitors answers OKAY and carries the access out,
// so an exclusive write after an exclusive read always lands, even when a
// hart store hits the same word in between.
class crw_test_axi_exclusive extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    setup();
    env.axi.lock_next = 1;
    for (int round = 0; round < 24; round++) begin
      crw_axi_burst r;
      crw_axi_burst w;
      crw_axi_burst again;
      int           size = $urandom_range(0, 3);
      int           len  = (round % 2) ? (1 << $urandom_range(1, 4)) - 1 : $urandom_range(0, 15);
      bit [1:0]     kind = (round % 2) ? CRW_AXI_WRAP : CRW_AXI_INCR;
      bit [31:0]    addr = (CRW_AXI_AREA + $urandom_range(0, 32'h2000)) & ~((1 << size) - 1);
      put_read(addr, len, size, kind, r);
      env.axi.wait_burst(r);
      expect_read(r, CRW_AXI_OKAY);
      if (round % 3 == 0) begin
        crw_op st = mk(CRW_OP_SW, {addr[31:2], 2'b00}, $urandom());
        h[round % 2].push(st);
        h[round % 2].exec(fence(4'b0011, 4'b0011));
      end
      put_write(addr, len, size, kind, w);
      env.axi.wait_burst(w);
      expect_write(w, CRW_AXI_OKAY);
      put_read(addr, len, size, kind, again);
      env.axi.wait_burst(again);
      expect_read(again, CRW_AXI_OKAY);
    end
    env.axi.lock_next = 0;
    wait_all();
    close();
  endtask
endclass

// ---------------------------------------------------------------- WLAST early and late
// Bursts go back to back with WLAST on a wrong beat, on none, on every beat,
// or on the first beat only. The length ends each burst, so every beat lands
// in its own burst and B follows the last beat.
class crw_test_axi_wlast extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    setup();
    env.axi.w_gap_pct = 20;
    for (int round = 0; round < 16; round++) begin
      crw_axi_burst w[6];
      for (int i = 0; i < 6; i++) begin
        int        size = $urandom_range(0, 3);
        int        len  = $urandom_range(0, 15);
        bit [31:0] addr = (CRW_AXI_AREA + 128 * (6 * (round % 4) + i) + $urandom_range(0, 7)) & ~((1 << size) - 1);
        int        mode = $urandom_range(0, 3);
        int        early = (len > 0) ? $urandom_range(0, len - 1) : -1;
        put_write(addr, len, size, CRW_AXI_INCR, w[i]);
        for (int n = 0; n <= len; n++) begin
          case (mode)
            0: w[i].wlast.push_back(n == early);
            1: w[i].wlast.push_back(1'b0);
            2: w[i].wlast.push_back(1'b1);
            default: w[i].wlast.push_back(n == 0 && len > 0);
          endcase
        end
      end
      foreach (w[i]) begin
        env.axi.wait_burst(w[i]);
        expect_write(w[i], CRW_AXI_OKAY);
      end
      view(CRW_AXI_AREA + 128 * 6 * (round % 4), 6 * 128);
      wait_all();
    end
    env.axi.w_gap_pct = 0;
    close();
  endtask
endclass

// ---------------------------------------------------------------- sparse strobes
// Narrow and full beats with random strobes inside their lanes, beats with no
// strobe at all, INCR from unaligned addresses and WRAP.
class crw_test_axi_strobes extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    setup();
    for (int round = 0; round < 48; round++) begin
      crw_axi_burst w;
      int           size = round % 4;
      bit           wrap = $urandom_range(0, 2) == 0;
      int           len  = wrap ? (1 << $urandom_range(1, 4)) - 1 : $urandom_range(0, 15);
      bit [31:0]    addr = CRW_AXI_AREA + $urandom_range(0, 32'h2000);
      if (wrap || $urandom_range(0, 1)) addr = addr & ~((1 << size) - 1);
      put_write(addr, len, size, wrap ? CRW_AXI_WRAP : CRW_AXI_INCR, w, 1);
      env.axi.wait_burst(w);
      expect_write(w, CRW_AXI_OKAY);
      if (round % 4 == 3) view(addr & ~32'h7f, 256);
    end
    wait_all();
    view(CRW_AXI_AREA, 32'h2100);
    close();
  endtask
endclass

// ---------------------------------------------------------------- long R and B stalls
// Six reads are offered at a time with RREADY held low for long stretches, so
// the read buffer fills and the slave must stop at four accepted reads.
// Writes queue behind BREADY held low. Data, order and counts must survive.
class crw_test_axi_stall extends crw_test_axi;
  function new(crw_env env);
    super.new(env);
  endfunction

  virtual task body();
    setup();
    env.axi.max_reads  = 6;
    env.axi.max_writes = 8;
    for (int round = 0; round < 8; round++) begin
      crw_axi_burst b;
      env.axi.rready_hold = 1;
      env.axi.bready_hold = (round % 4) != 3;
      for (int i = 0; i < 6; i++) begin
        int        size = (i < 3) ? 3 : $urandom_range(0, 3);
        bit [31:0] addr = (CRW_AXI_AREA + $urandom_range(0, 32'h2f00)) & ~((1 << size) - 1);
        put_read(addr, 15, size, $urandom_range(0, 3) == 0 ? CRW_AXI_WRAP : CRW_AXI_INCR, b);
      end
      for (int i = 0; i < 5; i++) begin
        bit [31:0] addr = CRW_AXI_AREA + 32'h1000 + 128 * (5 * (round % 4) + i);
        put_write(addr, $urandom_range(7, 15), 3, CRW_AXI_INCR, b);
      end
      env.cycles($urandom_range(200, 600));
      for (int stretch = 0; stretch < 3; stretch++) begin
        env.axi.rready_hold = 0;
        env.cycles($urandom_range(4, 24));
        env.axi.rready_hold = 1;
        env.cycles($urandom_range(100, 400));
      end
      env.axi.bready_hold = 0;
      env.cycles($urandom_range(20, 100));
      env.axi.rready_hold = 0;
      wait_all();
      crw_log::checks++;
      if (env.axi.reads_peak > CRW_AXI_RD_OUTST)
        crw_log::fail("AXI reads accepted", CRW_DMA, 0, "axi-read", 0,
                      $sformatf("at most %0d outstanding", CRW_AXI_RD_OUTST),
                      $sformatf("%0d outstanding", env.axi.reads_peak));
    end
    close();
  endtask
endclass

// ---------------------------------------------------------------- reset inside a burst
// Reset falls while a long write has taken part of its beats and reads are
// returning data. Beats that crossed W may or may not land, the others must
// not. Bursts after reset use other IDs, so a stale B or R is caught. A read
// queued in reset is offered in the first or second cycle after it, and with
// first_check set it must be accepted by the third, counted as for the harts.
class crw_test_axi_reset extends crw_test_axi;
  bit first_check;

  function new(crw_env env, bit first_check);
    super.new(env);
    this.first_check = first_check;
  endfunction

  virtual task body();
    setup();
    for (int round = 0; round < 4; round++) begin
      crw_axi_burst b;
      crw_axi_burst w;
      crw_axi_burst first;
      int           wait_cycles = 0;
      env.axi.id_min    = 0;
      env.axi.id_max    = 7;
      env.axi.w_gap_pct = 40;
      env.axi.rready_pct = 60;
      for (int i = 0; i < 3; i++) put_read(CRW_AXI_AREA + 32'h2000 + 128 * $urandom_range(0, 15), 15, 3, CRW_AXI_INCR, b);
      for (int i = 0; i < 3; i++) put_write(CRW_AXI_AREA + 128 * (3 * (round % 8) + i), 15, $urandom_range(2, 3), CRW_AXI_INCR, w);

      // reset once the last write is part way through
      while (!(w.w_taken > 0 && w.w_taken < w.len - 2) && !w.done && wait_cycles < 2000) begin
        env.cycles(1);
        wait_cycles++;
      end
      crw_reset_ctl::hold       = 4 + $urandom_range(0, 3);
      crw_reset_ctl::assert_req = 1;
      while (!env.in_reset) env.cycles(1);
      harts_on = 0;
      h[0].prog.delete();
      h[1].prog.delete();

      // the master aborts after the edge that ends r + 1
      env.cycles(2);
      crw_log::checks++;
      if (env.axi.busy())
        crw_log::fail("AXI bursts in reset", CRW_DMA, 0, "axi", 0, "every burst dropped", "bursts still open");
      env.axi.id_min     = 8;
      env.axi.id_max     = 15;
      env.axi.w_gap_pct  = 0;
      env.axi.rready_pct = 100;
      env.axi.offer_at_release = round % 2;
      put_read(CRW_AXI_AREA + 32'h2000 + 128 * round, 15, 3, CRW_AXI_INCR, first);
      while (env.in_reset) env.cycles(1);
      env.axi.wait_burst(first);
      expect_read(first, CRW_AXI_OKAY);
      if (first_check) crw_log::checks++;
      if (first_check && (first.aborted || first.addr_cycle - env.axi.reset_cycle > 3))
        crw_log::fail("first AXI request after reset", CRW_DMA, first.id, "axi-read", first.addr,
                      "accepted by the third cycle",
                      first.aborted ? "aborted" : $sformatf("cycle %0d, offered from cycle %0d",
                      first.addr_cycle - env.axi.reset_cycle, 2 - env.axi.offer_at_release));
      env.axi.offer_at_release = 0;
      wait_quiet();
      start_harts();
      view(CRW_AXI_AREA + 128 * 3 * (round % 8), 3 * 128);
      put_write(CRW_AXI_AREA + 32'h2800 + 128 * round, 15, 3, CRW_AXI_INCR, w);
      env.axi.wait_burst(w);
      expect_write(w, CRW_AXI_OKAY);
      view(CRW_AXI_AREA + 32'h2800 + 128 * round, 128);
      wait_all();
      env.cycles($urandom_range(10, 60));
    end
    close();
  endtask
endclass

// ---------------------------------------------------------------- every case mixed
// All the cases above drawn at random and sent back to back with random
// backpressure and long RREADY and BREADY stalls, so error bursts sit between
// good ones in the read buffer and the write path. The DMA agent expects the
// responses and the model checks every good beat.
class crw_test_axi_mix extends crw_test_axi;
  int count = 400;

  function new(crw_env env);
    super.new(env);
  endfunction

  task automatic random_corner();
    crw_axi_burst b;
    int           size = $urandom_range(0, 3);
    int           len  = $urandom_range(0, 15);
    bit [1:0]     kind = CRW_AXI_INCR;
    bit [31:0]    addr = (CRW_AXI_AREA + $urandom_range(0, 32'h2700)) & ~((1 << size) - 1);
    bit           sparse = $urandom_range(0, 3) == 0;
    case ($urandom_range(0, 11))
      0, 1: begin
        kind = CRW_AXI_WRAP;
        len  = (1 << $urandom_range(1, 4)) - 1;
      end
      2: begin
        len  = $urandom_range(1, 15);
        addr = CRW_AXI_AREA + 32'h1000 * $urandom_range(1, 2) - (1 << size) * $urandom_range(1, len);
      end
      3: kind = CRW_AXI_FIXED;
      4: begin
        kind = CRW_AXI_WRAP;
        len  = 2 * $urandom_range(0, 7);
        if (size > 0 && $urandom_range(0, 1)) begin
          len  = 3;
          addr = addr + $urandom_range(1, (1 << size) - 1);
        end
      end
      5: len = $urandom_range(16, 40);
      6: addr = 32'h0002_0000 + ($urandom_range(0, 32'h3ff) & ~((1 << size) - 1));
      7: begin
        len  = $urandom_range(1, 15);
        addr = CRW_TCM_SIZE - (1 << size) * $urandom_range(1, len);
      end
      default: if ($urandom_range(0, 1)) addr = addr + $urandom_range(0, (1 << size) - 1);
    endcase
    env.axi.lock_next = $urandom_range(0, 7) == 0;
    if ($urandom_range(0, 1)) put_write(addr, len, size, kind, b, sparse);
    else put_read(addr, len, size, kind, b);
    env.axi.lock_next = 0;
  endtask

  task automatic stalls(ref bit stop);
    while (!stop) begin
      env.cycles($urandom_range(50, 300));
      env.axi.rready_hold = $urandom_range(0, 1);
      env.axi.bready_hold = $urandom_range(0, 1);
      env.cycles($urandom_range(20, 300));
      env.axi.rready_hold = 0;
      env.axi.bready_hold = 0;
    end
  endtask

  virtual task body();
    bit stop;
    setup();
    env.axi.rready_pct = 70;
    env.axi.bready_pct = 70;
    env.axi.w_gap_pct  = 15;
    env.axi.ar_gap_pct = 15;
    env.axi.max_reads  = 6;
    fork
      stalls(stop);
    join_none
    for (int i = 0; i < count; i++) begin
      while (dma.pending() >= 10) env.cycles(1);
      random_corner();
    end
    stop = 1;
    env.axi.rready_hold = 0;
    env.axi.bready_hold = 0;
    wait_all();
    env.axi.rready_pct = 100;
    env.axi.bready_pct = 100;
    crw_log::checks++;
    if (env.axi.reads_peak > CRW_AXI_RD_OUTST)
      crw_log::fail("AXI reads accepted", CRW_DMA, 0, "axi-read", 0,
                    $sformatf("at most %0d outstanding", CRW_AXI_RD_OUTST),
                    $sformatf("%0d outstanding", env.axi.reads_peak));
    view(CRW_AXI_AREA, CRW_AXI_SPAN);
    view(CRW_AXI_LOW, CRW_AXI_EDGE);
    view(CRW_AXI_TOP, CRW_AXI_EDGE);
    close();
  endtask
endclass

// ---------------------------------------------------------------- test selection
function automatic crw_test crw_make_test_axi(string name, crw_env env);
  case (name)
    "axi_wrap":      begin crw_test_axi_wrap t = new(env);      return t; end
    "axi_incr_4k":   begin crw_test_axi_incr_4k t = new(env);   return t; end
    "axi_slverr":    begin crw_test_axi_slverr t = new(env);    return t; end
    "axi_decerr":    begin crw_test_axi_decerr t = new(env);    return t; end
    "axi_exclusive": begin crw_test_axi_exclusive t = new(env); return t; end
    "axi_wlast":     begin crw_test_axi_wlast t = new(env);     return t; end
    "axi_strobes":   begin crw_test_axi_strobes t = new(env);   return t; end
    "axi_stall":     begin crw_test_axi_stall t = new(env);     return t; end
    "axi_reset":     begin crw_test_axi_reset t = new(env, 0);  return t; end
    "axi_reset_first": begin crw_test_axi_reset t = new(env, 1); return t; end
    "axi_mix":       begin crw_test_axi_mix t = new(env);       return t; end
    default: return null;
  endcase
endfunction
