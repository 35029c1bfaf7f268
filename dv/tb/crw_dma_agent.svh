// ============================================================================
// crw_dma_agent.svh : DMA traffic and its report to the model
// ============================================================================

class crw_dma_agent extends crw_axi_observer;
  crw_axi_master master;
  crw_ref_model  model;
  crw_write      made[int][$];
  int            made_beat[int][$];
  longint        read_start[int];
  longint        writes_done;
  longint        reads_done;
  longint        beats_checked;
  longint        beats_cut;
  longint        poisoned;
  longint        ue_beats;

  function new(crw_axi_master master, crw_ref_model model);
    this.master = master;
    this.model  = model;
    master.add_observer(this);
  endfunction

  // ------------------------------------------------------------- beat geometry
  function bit burst_error(crw_axi_burst b);
    int beats = b.len + 1;
    if (b.burst == CRW_AXI_FIXED || b.burst == 2'b11) return 1;
    if (beats > CRW_AXI_MAX_BEATS) return 1;
    if (b.burst == CRW_AXI_WRAP) begin
      if (!(beats inside {2, 4, 8, 16})) return 1;
      if (b.addr % (1 << b.size) != 0) return 1;
    end
    return 0;
  endfunction

  function void beat_lanes(crw_axi_burst b, int n, output bit [31:0] addr, output bit [7:0] lanes);
    int        nbytes  = 1 << b.size;
    bit [31:0] aligned = b.addr & ~(nbytes - 1);
    bit [31:0] top;
    if (n == 0) addr = b.addr;
    else if (b.burst == CRW_AXI_WRAP) begin
      int        total = nbytes * (b.len + 1);
      bit [31:0] lower = b.addr & ~(total - 1);
      addr = lower + ((aligned - lower + n * nbytes) % total);
    end else begin
      addr = aligned + n * nbytes;
    end
    top   = (addr & ~(nbytes - 1)) + nbytes - 1;
    lanes = 0;
    for (bit [31:0] a = addr; a <= top; a++) lanes[a[2:0]] = 1'b1;
  endfunction

  function bit beat_outside(bit [31:0] addr);
    return addr >= CRW_TCM_BASE + CRW_TCM_SIZE;
  endfunction

  function bit [1:0] expected_bresp(crw_axi_burst b);
    bit [31:0] a;
    bit [7:0]  l;
    if (burst_error(b)) return CRW_AXI_SLVERR;
    for (int n = 0; n <= b.len; n++) begin
      beat_lanes(b, n, a, l);
      if (beat_outside(a)) return CRW_AXI_DECERR;
    end
    return CRW_AXI_OKAY;
  endfunction

  // ------------------------------------------------------------- observer
  virtual function void write_issued(crw_axi_burst b);
    crw_write recs[$];
    int       beat_of[$];
    if (!burst_error(b)) begin
      for (int n = 0; n <= b.len; n++) begin
        bit [31:0] a;
        bit [7:0]  l;
        beat_lanes(b, n, a, l);
        if (!beat_outside(a)) model.dma_write(a, b.strb[n] & l, b.data[n], crw_log::now - 1, recs);
        while (beat_of.size() < recs.size()) beat_of.push_back(n);
      end
    end
    made[b.serial]      = recs;
    made_beat[b.serial] = beat_of;
  endfunction

  // Beats of a burst cut by reset that never crossed W cannot reach a bank,
  // so their records leave the model. The others stay as possible writes.
  function void write_cut(crw_axi_burst b);
    if (!made.exists(b.serial)) return;
    foreach (made[b.serial][i]) begin
      if (made_beat[b.serial][i] >= b.w_taken) begin
        model.remove_write(made[b.serial][i]);
        beats_cut++;
      end
    end
    made.delete(b.serial);
    made_beat.delete(b.serial);
  endfunction

  // A beat half of one to three bytes over an uncorrectable word is written
  // poisoned, and the burst answers SLVERR
  function void poison_check(crw_axi_burst b, output bit may, output bit must);
    may  = 0;
    must = 0;
    if (!made.exists(b.serial)) return;
    foreach (made[b.serial][i]) begin
      crw_write  w = made[b.serial][i];
      crw_synset set;
      bit        exact;
      if (w.mask == 4'hf || !model.ecc.dirty(w.waddr)) continue;
      set = model.ecc.state(w.waddr, w.tmin, crw_log::now, exact);
      if (crw_ecc_model::has_kind(set, CRW_ECC_UE)) may = 1;
      if (crw_ecc_model::only_kind(set, CRW_ECC_UE)) must = 1;
    end
  endfunction

  virtual function void write_done(crw_axi_burst b);
    bit [1:0] expected;
    bit       may;
    bit       must;
    if (b.aborted) begin
      write_cut(b);
      return;
    end
    writes_done++;
    expected = expected_bresp(b);
    if (expected != CRW_AXI_SLVERR) begin
      poison_check(b, may, must);
      if (must || (may && b.resp === CRW_AXI_SLVERR)) begin
        expected = CRW_AXI_SLVERR;
        poisoned++;
      end
    end
    crw_log::checks++;
    if (b.resp !== expected)
      crw_log::fail("DMA write response", CRW_DMA, b.id, "axi-write", b.addr,
                    $sformatf("bresp %0d", expected), $sformatf("bresp %0d", b.resp));
    if (made.exists(b.serial)) begin
      model.dma_write_done(made[b.serial], CRW_AXI_OKAY, crw_log::now);
      made.delete(b.serial);
      made_beat.delete(b.serial);
    end
  endfunction

  virtual function bit protocol_error(string expected, string seen);
    crw_log::fail("AXI protocol", CRW_DMA, 0, "axi", 0, expected, seen);
    return 1;
  endfunction

  virtual function void read_issued(crw_axi_burst b);
    read_start[b.serial] = crw_log::now - 1;
  endfunction

  virtual function void read_done(crw_axi_burst b);
    longint rmin;
    if (b.aborted) begin
      read_start.delete(b.serial);
      return;
    end
    reads_done++;
    rmin = read_start.exists(b.serial) ? read_start[b.serial] : 0;
    read_start.delete(b.serial);
    for (int n = 0; n <= b.len && n < b.data.size(); n++) begin
      bit [31:0] a;
      bit [7:0]  l;
      bit [1:0]  expected;
      string     s;
      beat_lanes(b, n, a, l);
      expected = burst_error(b) ? CRW_AXI_SLVERR : (beat_outside(a) ? CRW_AXI_DECERR : CRW_AXI_OKAY);
      if (expected == CRW_AXI_OKAY) begin
        bit may;
        bit must;
        beat_ecc(a, l, rmin, crw_log::now, may, must);
        if (must || (may && b.rresp[n] === CRW_AXI_SLVERR)) begin
          expected = CRW_AXI_SLVERR;
          ue_beats++;
        end
      end
      crw_log::checks++;
      if (b.rresp[n] !== expected)
        crw_log::fail("DMA read response", CRW_DMA, b.id, "axi-read", a,
                      $sformatf("rresp %0d", expected), $sformatf("rresp %0d", b.rresp[n]));
      else if (expected != CRW_AXI_OKAY) begin
        if (b.data[n] !== 0)
          crw_log::fail("DMA error beat data", CRW_DMA, b.id, "axi-read", a, "0", $sformatf("0x%016h", b.data[n]));
      end else begin
        beats_checked++;
        if (!model.dma_read_check(a, l, b.data[n], rmin, crw_log::now, s))
          crw_log::fail("DMA read data", CRW_DMA, b.id, "axi-read", a, s, $sformatf("0x%016h", b.data[n]));
      end
    end
  endfunction

  // A read beat answers SLVERR when a word holding one of its lanes is
  // uncorrectable. The other half of the 64-bit word is not read.
  function void beat_ecc(bit [31:0] addr, bit [7:0] lanes, longint rmin, longint rmax, output bit may,
                         output bit must);
    bit [31:0] base = {addr[31:3], 3'b000};
    may  = 0;
    must = 0;
    for (int h = 0; h < 2; h++) begin
      bit [31:0] w = base + 4 * h;
      crw_synset set;
      bit        exact;
      if (lanes[4*h +: 4] == 0 || w >= CRW_TCM_BASE + CRW_TCM_SIZE || !model.ecc.dirty(w)) continue;
      set = model.ecc.state(w, rmin, rmax, exact);
      if (crw_ecc_model::has_kind(set, CRW_ECC_UE)) may = 1;
      if (crw_ecc_model::only_kind(set, CRW_ECC_UE)) must = 1;
      if (set != crw_synset'(1)) void'(model.ecc.add_find(CRW_DMA, w, set, rmin, rmax, 1));
    end
  endfunction

  // ------------------------------------------------------------- traffic
  // Beat data with fresh bytes from the model in the lanes the beat covers,
  // so every DMA write carries a value of its own
  function bit [63:0] fresh_beat(bit [31:0] addr, int len, int size, bit [1:0] kind, int n);
    crw_axi_burst shape = new();
    bit [31:0]    a;
    bit [7:0]     l;
    bit [63:0]    v = {$urandom(), $urandom()};
    shape.addr  = addr;
    shape.len   = len;
    shape.size  = size;
    shape.burst = kind;
    beat_lanes(shape, n, a, l);
    for (int i = 0; i < 8; i++) if (l[i]) v[8*i +: 8] = model.fresh_byte({a[31:3], 3'b000} + i);
    return v;
  endfunction

  task automatic write_words(bit [31:0] addr, int beats, int size = 3);
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    for (int n = 0; n < beats; n++) begin
      data.push_back(fresh_beat(addr, beats - 1, size, CRW_AXI_INCR, n));
      strb.push_back(8'hff);
    end
    master.start_write(addr, beats - 1, size, CRW_AXI_INCR, data, strb);
  endtask

  // One narrow 32-bit write, which touches a single bank
  task automatic write_word(bit [31:0] addr, bit [31:0] value);
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    data.push_back({value, value});
    strb.push_back(addr[2] ? 8'hf0 : 8'h0f);
    master.start_write({addr[31:2], 2'b00}, 0, 2, CRW_AXI_INCR, data, strb);
  endtask

  task automatic random_burst(bit [31:0] base, int span, bit allow_errors);
    int        size  = $urandom_range(0, 3);
    int        len;
    bit [1:0]  kind  = ($urandom_range(0, 3) == 0) ? CRW_AXI_WRAP : CRW_AXI_INCR;
    bit [31:0] addr;
    bit [63:0] data[$];
    bit [7:0]  strb[$];
    if (kind == CRW_AXI_WRAP) len = (1 << $urandom_range(1, 4)) - 1;
    else len = $urandom_range(0, 15);
    if (allow_errors && $urandom_range(0, 19) == 0) kind = CRW_AXI_FIXED;
    addr = base + ($urandom_range(0, span - 1 - 16 * 8) & ~((1 << size) - 1));
    if (kind == CRW_AXI_INCR && $urandom_range(0, 3) == 0) addr = addr + $urandom_range(0, (1 << size) - 1);
    if ($urandom_range(0, 1)) begin
      for (int n = 0; n <= len; n++) begin
        data.push_back(fresh_beat(addr, len, size, kind, n));
        strb.push_back(($urandom_range(0, 4) == 0) ? 8'($urandom()) : 8'hff);
      end
      master.start_write(addr, len, size, kind, data, strb);
    end else begin
      master.start_read(addr, len, size, kind);
    end
  endtask

  // 1 while a read burst accepted before cycle t has not returned, so the
  // errors its reads found are not yet known to the model
  function bit reads_before(longint t);
    foreach (read_start[k]) if (read_start[k] < t) return 1;
    return 0;
  endfunction

  function int pending();
    return master.aw_queue.size() + master.ar_queue.size() + master.b_queue.size() + master.r_queue.size();
  endfunction
endclass
