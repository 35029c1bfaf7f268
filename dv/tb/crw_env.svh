// ============================================================================
// crw_env.svh : clock loop tying harts, DMA and model together
// ============================================================================

class crw_env;
  crw_ref_model       model;
  crw_hart_agent      hart[2];
  crw_dma_agent       dma;
  crw_axi_master      axi;
  virtual crw_hart_if vif[2];
  bit                 in_reset;
  longint             reset_leave;
  longint             resets;
  longint             reset_cycle = -1;

  function new(virtual crw_hart_if vif0, virtual crw_hart_if vif1, virtual crw_axi_if axi_vif);
    model   = new();
    vif[0]  = vif0;
    vif[1]  = vif1;
    hart[0] = new(0, vif0, model);
    hart[1] = new(1, vif1, model);
    axi     = new(axi_vif);
    dma     = new(axi, model);
  endfunction

  // Every edge: sample both harts, then drive the next cycle one time unit
  // later, then add same-cycle store data once ready has settled.
  task run();
    fork
      forever begin
        bit rst;
        @(vif[0].cb);
        crw_log::now++;
        rst = (vif[0].cb.rst_ni !== 1'b1);
        if (rst && !in_reset) begin
          resets++;
          reset_cycle = crw_log::now;
          if (crw_log::trace) $display("crw_tb: trace %0d reset seen at this edge", crw_log::now);
          for (int h = 0; h < 2; h++) hart[h].enter_reset(crw_log::now);
          model.on_reset(crw_log::now);
        end
        in_reset = rst;
        for (int h = 0; h < 2; h++) hart[h].sample(crw_log::now);
        #1;
        for (int h = 0; h < 2; h++) hart[h].drive(crw_log::now);
        #1;
        for (int h = 0; h < 2; h++) hart[h].drive_late();
      end
    join_none
  endtask

  task automatic cycles(int n);
    repeat (n) @(vif[0].cb);
  endtask

  function bit quiet();
    return hart[0].quiet() && hart[1].quiet() && !axi.busy();
  endfunction

  task automatic wait_quiet();
    while (!quiet()) @(vif[0].cb);
  endtask
endclass
