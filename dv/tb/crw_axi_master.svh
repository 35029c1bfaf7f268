// ============================================================================
// crw_axi_master.svh : AXI4 master agent for the DMA port
// ============================================================================

// Testbench arithmetic mixes widths freely.
/* verilator lint_off WIDTH */

// ---------------------------------------------------------------- burst record
// One burst as it travels through the master. len is the AXI length field
// (beats minus one). Data and strobes are whole 64-bit bus beats with every
// byte on its own lane, exactly as they appear on WDATA, WSTRB and RDATA.
// A wlast queue with one entry per beat replaces the normal WLAST.
class crw_axi_burst;
  int unsigned serial;
  bit          is_write;
  bit [7:0]    id;
  bit [31:0]   addr;
  int          len;
  int          size;
  bit [1:0]    burst;
  bit          lock;
  bit [3:0]    cache;
  bit [2:0]    prot;
  bit [63:0]   data[$];
  bit [7:0]    strb[$];
  bit          wlast[$];
  int          w_taken;
  bit [1:0]    resp;
  bit [1:0]    rresp[$];
  bit          addr_done;
  bit          data_done;
  bit          done;
  bit          aborted;
  longint      queue_cycle;
  longint      addr_cycle;
  longint      done_cycle;
  longint      w_cycle[$];

  function int beats();
    return len + 1;
  endfunction

  function string describe();
    return $sformatf("%s #%0d id=%0d addr=%h len=%0d size=%0d burst=%0d",
                     is_write ? "write" : "read", serial, id, addr, len, size, burst);
  endfunction
endclass

// ---------------------------------------------------------------- observer
// A model extends this class and registers with add_observer(). The master
// calls it in the cycle of each event, so it must not consume time.
class crw_axi_observer;
  virtual function void write_issued(crw_axi_burst b);
  endfunction
  virtual function void write_done(crw_axi_burst b);
  endfunction
  virtual function void read_issued(crw_axi_burst b);
  endfunction
  virtual function void read_done(crw_axi_burst b);
  endfunction
  // Returns 1 when the observer has reported the fault itself
  virtual function bit protocol_error(string expected, string seen);
    return 0;
  endfunction
endclass

// ---------------------------------------------------------------- master
class crw_axi_master;
  virtual crw_axi_if vif;

  // random valid gaps, percent of bursts or beats and longest gap in cycles
  int          aw_gap_pct    = 0;
  int          aw_gap_max    = 3;
  int          w_gap_pct     = 0;
  int          w_gap_max     = 3;
  int          ar_gap_pct    = 0;
  int          ar_gap_max    = 3;

  // backpressure, percent of cycles with the ready high, or held low
  int          rready_pct    = 100;
  int          bready_pct    = 100;
  bit          rready_hold;
  bit          bready_hold;

  // limits and ordering
  int          max_reads     = 4;
  int          max_writes    = 8;
  bit          w_after_aw    = 0;
  bit          strict_read_order = 0;
  bit          strict_write_order = 0;
  bit          lock_next;
  int          reads_peak;
  int          id_min        = 0;
  int          id_max        = -1;

  // reports to a model
  mailbox #(crw_axi_burst) write_issue_mbx;
  mailbox #(crw_axi_burst) write_done_mbx;
  mailbox #(crw_axi_burst) read_issue_mbx;
  mailbox #(crw_axi_burst) read_done_mbx;
  crw_axi_observer         observers[$];

  int          errors;
  longint      cycle;
  bit          last_aborted;
  bit          in_reset;
  bit          offer_at_release;
  longint      reset_cycle = -1;
  longint      reset_first = -1;
  int          low_edges;
  int unsigned serial_next;
  bit          running;

  // ---------------------------------------------------------------- channel state
  crw_axi_burst aw_queue[$];
  crw_axi_burst w_queue[$];
  crw_axi_burst b_queue[$];
  crw_axi_burst ar_queue[$];
  crw_axi_burst r_queue[$];
  bit           aw_busy;
  bit           w_busy;
  bit           ar_busy;
  int           aw_gap;
  int           w_gap;
  int           ar_gap;
  int           w_beat;

  function new(virtual crw_axi_if vif);
    this.vif = vif;
    id_max   = (1 << $bits(vif.s_axi_awid)) - 1;
    drive_idle();
  endfunction

  function void add_observer(crw_axi_observer obs);
    observers.push_back(obs);
  endfunction

  // A protocol fault goes to the observers, and without one that reports it
  // the simulation error fails the run.
  function void error(string msg, string expected = "AXI protocol kept");
    bit reported = 0;
    errors++;
    foreach (observers[i]) if (observers[i].protocol_error(expected, msg)) reported = 1;
    if (!reported) $error("axi master: cycle %0d: expected %s, seen %s", cycle, expected, msg);
  endfunction

  function bit busy();
    return aw_queue.size() != 0 || w_queue.size() != 0 || b_queue.size() != 0 ||
           ar_queue.size() != 0 || r_queue.size() != 0;
  endfunction

  function int reads_outstanding();
    return r_queue.size();
  endfunction

  // ---------------------------------------------------------------- burst construction
  function crw_axi_burst make_burst(bit is_write, bit [31:0] addr, int len, int size,
                                    bit [1:0] burst);
    crw_axi_burst b = new();
    b.serial   = serial_next++;
    b.is_write = is_write;
    b.id       = 8'($urandom_range(id_max, id_min));
    b.addr     = addr;
    b.len      = len;
    b.size     = size;
    b.burst    = burst;
    b.lock     = lock_next;
    return b;
  endfunction

  task queue_burst(crw_axi_burst b);
    if (b.is_write && (b.data.size() != b.len + 1 || b.strb.size() != b.len + 1))
      error($sformatf("%s has %0d data and %0d strobe beats", b.describe(),
                      b.data.size(), b.strb.size()), "one data and strobe per beat");
    b.queue_cycle = cycle;
    if (b.is_write) begin
      aw_queue.push_back(b);
      w_queue.push_back(b);
    end else begin
      ar_queue.push_back(b);
    end
    if (!running) begin
      running = 1;
      fork
        run();
      join_none
    end
  endtask

  // ---------------------------------------------------------------- user calls
  crw_axi_burst last_burst;

  task start_write(input bit [31:0] addr, input int len, input int size,
                   input bit [1:0] burst, input bit [63:0] data[$], input bit [7:0] strb[$]);
    crw_axi_burst b = make_burst(1, addr, len, size, burst);
    b.data     = data;
    b.strb     = strb;
    last_burst = b;
    queue_burst(b);
  endtask

  task start_read(input bit [31:0] addr, input int len, input int size,
                  input bit [1:0] burst);
    crw_axi_burst b = make_burst(0, addr, len, size, burst);
    last_burst = b;
    queue_burst(b);
  endtask

  task wait_burst(crw_axi_burst b);
    while (!b.done) @(posedge vif.clk);
  endtask

  task wait_idle();
    while (busy()) @(posedge vif.clk);
  endtask

  // A burst cut by reset returns with last_aborted set and DECERR.
  task write_burst(input bit [31:0] addr, input int len, input int size,
                   input bit [1:0] burst, input bit [63:0] data[$], input bit [7:0] strb[$],
                   output bit [1:0] resp);
    crw_axi_burst b;
    start_write(addr, len, size, burst, data, strb);
    b = last_burst;
    wait_burst(b);
    last_aborted = b.aborted;
    resp         = b.aborted ? 2'b11 : b.resp;
  endtask

  task read_burst(input bit [31:0] addr, input int len, input int size,
                  input bit [1:0] burst, output bit [63:0] data[$], output bit [1:0] resp[$]);
    crw_axi_burst b;
    start_read(addr, len, size, burst);
    b = last_burst;
    wait_burst(b);
    last_aborted = b.aborted;
    data         = b.data;
    resp         = b.rresp;
    if (b.aborted) resp.push_back(2'b11);
  endtask

  // ---------------------------------------------------------------- reports
  function void report_write_issued(crw_axi_burst b);
    if (write_issue_mbx != null) void'(write_issue_mbx.try_put(b));
    foreach (observers[i]) observers[i].write_issued(b);
  endfunction

  function void report_write_done(crw_axi_burst b);
    if (write_done_mbx != null) void'(write_done_mbx.try_put(b));
    foreach (observers[i]) observers[i].write_done(b);
  endfunction

  function void report_read_issued(crw_axi_burst b);
    if (read_issue_mbx != null) void'(read_issue_mbx.try_put(b));
    foreach (observers[i]) observers[i].read_issued(b);
  endfunction

  function void report_read_done(crw_axi_burst b);
    if (read_done_mbx != null) void'(read_done_mbx.try_put(b));
    foreach (observers[i]) observers[i].read_done(b);
  endfunction

  // ---------------------------------------------------------------- pin level
  function void drive_idle();
    vif.s_axi_awvalid = 1'b0;
    vif.s_axi_awid    = '0;
    vif.s_axi_awaddr  = '0;
    vif.s_axi_awlen   = '0;
    vif.s_axi_awsize  = '0;
    vif.s_axi_awburst = '0;
    vif.s_axi_awlock  = '0;
    vif.s_axi_awcache = '0;
    vif.s_axi_awprot  = '0;
    vif.s_axi_wvalid  = 1'b0;
    vif.s_axi_wdata   = '0;
    vif.s_axi_wstrb   = '0;
    vif.s_axi_wlast   = 1'b0;
    vif.s_axi_bready  = 1'b0;
    vif.s_axi_arvalid = 1'b0;
    vif.s_axi_arid    = '0;
    vif.s_axi_araddr  = '0;
    vif.s_axi_arlen   = '0;
    vif.s_axi_arsize  = '0;
    vif.s_axi_arburst = '0;
    vif.s_axi_arlock  = '0;
    vif.s_axi_arcache = '0;
    vif.s_axi_arprot  = '0;
    vif.s_axi_rready  = 1'b0;
  endfunction

  function int draw_gap(int pct, int gap_max);
    if (pct > 0 && $urandom_range(99) < pct) return $urandom_range(gap_max, 1);
    return 0;
  endfunction

  function void abort_all();
    crw_axi_burst all[$];
    all = {b_queue, aw_queue, r_queue, ar_queue};
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    ar_queue.delete();
    r_queue.delete();
    aw_busy = 0;
    w_busy  = 0;
    ar_busy = 0;
    w_beat  = 0;
    foreach (all[i]) begin
      all[i].aborted    = 1;
      all[i].done       = 1;
      all[i].done_cycle = cycle;
      if (all[i].is_write) report_write_done(all[i]);
      else report_read_done(all[i]);
    end
  endfunction

  // ---------------------------------------------------------------- handshakes seen at the edge
  function void take_aw();
    crw_axi_burst b = aw_queue.pop_front();
    b.addr_done  = 1;
    b.addr_cycle = cycle;
    b_queue.push_back(b);
    aw_busy = 0;
    aw_gap  = draw_gap(aw_gap_pct, aw_gap_max);
    report_write_issued(b);
  endfunction

  function void take_w();
    crw_axi_burst b = w_queue[0];
    w_beat++;
    b.w_taken = w_beat;
    b.w_cycle.push_back(cycle);
    if (w_beat == b.len + 1) begin
      void'(w_queue.pop_front());
      b.data_done = 1;
      w_beat      = 0;
    end
    w_busy = 0;
    w_gap  = draw_gap(w_gap_pct, w_gap_max);
  endfunction

  function void take_b();
    int hit = -1;
    if ($isunknown({vif.cb.s_axi_bid, vif.cb.s_axi_bresp})) error("B with unknown bits", "known BID and BRESP");
    foreach (b_queue[i])
      if (hit < 0 && b_queue[i].id == 8'(vif.cb.s_axi_bid)) hit = i;
    if (hit < 0) begin
      error($sformatf("B id=%0d matches no outstanding write", vif.cb.s_axi_bid), "B of an outstanding write");
      return;
    end
    if (strict_write_order && hit != 0)
      error($sformatf("B id=%0d returned ahead of older %s", vif.cb.s_axi_bid,
                      b_queue[0].describe()), "B in write order");
    begin
      crw_axi_burst b = b_queue[hit];
      if (!b.data_done) error($sformatf("B before the last W beat of %s", b.describe()), "B after the last W beat");
      b_queue.delete(hit);
      b.resp       = vif.cb.s_axi_bresp;
      b.done       = 1;
      b.done_cycle = cycle;
      report_write_done(b);
    end
  endfunction

  function void take_ar();
    crw_axi_burst b = ar_queue.pop_front();
    b.addr_done  = 1;
    b.addr_cycle = cycle;
    r_queue.push_back(b);
    ar_busy = 0;
    ar_gap  = draw_gap(ar_gap_pct, ar_gap_max);
    report_read_issued(b);
  endfunction

  function void take_r();
    int hit = -1;
    crw_axi_burst b;
    if ($isunknown({vif.cb.s_axi_rid, vif.cb.s_axi_rresp, vif.cb.s_axi_rlast}))
      error("R with unknown control bits", "known RID, RRESP and RLAST");
    foreach (r_queue[i])
      if (hit < 0 && r_queue[i].id == 8'(vif.cb.s_axi_rid)) hit = i;
    if (hit < 0) begin
      error($sformatf("R id=%0d matches no outstanding read", vif.cb.s_axi_rid), "R of an outstanding read");
      return;
    end
    if (strict_read_order && hit != 0)
      error($sformatf("R id=%0d returned ahead of older %s", vif.cb.s_axi_rid,
                      r_queue[0].describe()), "R in read order");
    b = r_queue[hit];
    b.data.push_back(vif.cb.s_axi_rdata);
    b.rresp.push_back(vif.cb.s_axi_rresp);
    if (vif.cb.s_axi_rlast != (b.data.size() == b.len + 1))
      error($sformatf("RLAST=%0d on beat %0d of %s", vif.cb.s_axi_rlast, b.data.size() - 1,
                      b.describe()), "RLAST on the last beat only");
    if (vif.cb.s_axi_rlast || b.data.size() == b.len + 1) begin
      r_queue.delete(hit);
      b.done       = 1;
      b.done_cycle = cycle;
      report_read_done(b);
    end
  endfunction

  // ---------------------------------------------------------------- next-cycle drive
  function void drive_aw();
    if (aw_busy) return;
    if (aw_gap > 0) begin
      aw_gap--;
      vif.s_axi_awvalid <= 1'b0;
    end else if (aw_queue.size() != 0 && b_queue.size() < max_writes) begin
      crw_axi_burst b = aw_queue[0];
      vif.s_axi_awvalid <= 1'b1;
      vif.s_axi_awid    <= b.id;
      vif.s_axi_awaddr  <= b.addr;
      vif.s_axi_awlen   <= 8'(b.len);
      vif.s_axi_awsize  <= 3'(b.size);
      vif.s_axi_awburst <= b.burst;
      vif.s_axi_awlock  <= b.lock;
      vif.s_axi_awcache <= b.cache;
      vif.s_axi_awprot  <= b.prot;
      aw_busy = 1;
    end else begin
      vif.s_axi_awvalid <= 1'b0;
    end
  endfunction

  function void drive_w();
    if (w_busy) return;
    if (w_gap > 0) begin
      w_gap--;
      vif.s_axi_wvalid <= 1'b0;
    end else if (w_queue.size() != 0 && (!w_after_aw || w_queue[0].addr_done)) begin
      crw_axi_burst b = w_queue[0];
      vif.s_axi_wvalid <= 1'b1;
      vif.s_axi_wdata  <= b.data[w_beat];
      vif.s_axi_wstrb  <= b.strb[w_beat];
      vif.s_axi_wlast  <= (b.wlast.size() == b.len + 1) ? b.wlast[w_beat] : (w_beat == b.len);
      w_busy = 1;
    end else begin
      vif.s_axi_wvalid <= 1'b0;
    end
  endfunction

  function void drive_ar();
    if (ar_busy) return;
    if (ar_gap > 0) begin
      ar_gap--;
      vif.s_axi_arvalid <= 1'b0;
    end else if (ar_queue.size() != 0 && r_queue.size() < max_reads) begin
      crw_axi_burst b = ar_queue[0];
      vif.s_axi_arvalid <= 1'b1;
      vif.s_axi_arid    <= b.id;
      vif.s_axi_araddr  <= b.addr;
      vif.s_axi_arlen   <= 8'(b.len);
      vif.s_axi_arsize  <= 3'(b.size);
      vif.s_axi_arburst <= b.burst;
      vif.s_axi_arlock  <= b.lock;
      vif.s_axi_arcache <= b.cache;
      vif.s_axi_arprot  <= b.prot;
      ar_busy = 1;
    end else begin
      vif.s_axi_arvalid <= 1'b0;
    end
  endfunction

  // Any port of the block may present a request in the first cycle after
  // reset. AXI itself forbids that, so offering at the release is optional.
  task release_watch();
    forever begin
      @(posedge vif.rst_ni);
      if (offer_at_release) begin
        drive_aw();
        drive_w();
        drive_ar();
      end
    end
  endtask

  // ---------------------------------------------------------------- cycle loop
  // Every step samples the values of the cycle that just ended at the rising
  // edge, then drives the next cycle 1 ns later, as the hart agents do. An
  // input change that shares the instant of the edge would hide a path from
  // an input to an output from the output timing checks. The port
  // runs on through the first two reset cycles r and r + 1, and what is open
  // after the edge that ends r + 1 is aborted. Bursts queued while reset is
  // held wait for its release, so they are offered in the first cycle they
  // can be.
  task run();
    fork
      release_watch();
    join_none

    // A first burst queued while reset is held waits for the release. The
    // loop starts with that burst, so it cannot tell r or r + 1 from a later
    // reset cycle and takes the port as closed.
    if (vif.rst_ni !== 1'b1) begin
      low_edges = 2;
      in_reset  = 1;
    end
    forever begin
      @(vif.cb);
      cycle++;
      if (!vif.rst_ni) low_edges++;
      else low_edges = 0;
      if (low_edges == 1) reset_first = cycle;
      if (low_edges > 0 && low_edges <= 2) begin
        take_all();
        if (low_edges == 1) begin
          #1 drive_all();
          continue;
        end
      end
      if (low_edges > 0) begin
        if (!in_reset && busy()) abort_all();
        in_reset    = 1;
        reset_cycle = cycle;
        vif.s_axi_awvalid <= 1'b0;
        vif.s_axi_wvalid  <= 1'b0;
        vif.s_axi_arvalid <= 1'b0;
        vif.s_axi_bready  <= 1'b0;
        vif.s_axi_rready  <= 1'b0;
        aw_gap = 0;
        w_gap  = 0;
        ar_gap = 0;
        continue;
      end
      in_reset = 0;
      take_all();
      #1 drive_all();
    end
  endtask

  function void take_all();
    if (vif.s_axi_awvalid && vif.cb.s_axi_awready) take_aw();
    if (vif.s_axi_wvalid && vif.cb.s_axi_wready) take_w();
    if (vif.cb.s_axi_bvalid === 1'b1 && vif.s_axi_bready) take_b();
    if (vif.s_axi_arvalid && vif.cb.s_axi_arready) take_ar();
    if (vif.cb.s_axi_rvalid === 1'b1 && vif.s_axi_rready) take_r();
    if (r_queue.size() > reads_peak) reads_peak = r_queue.size();
  endfunction

  function void drive_all();
    drive_aw();
    drive_w();
    drive_ar();
    vif.s_axi_bready <= !bready_hold && ($urandom_range(99) < bready_pct);
    vif.s_axi_rready <= !rready_hold && ($urandom_range(99) < rready_pct);
  endfunction
endclass
