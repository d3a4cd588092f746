// ============================================================================
// mtk_reset_ctl.svh : reset pulses and cycle waits
// ============================================================================
class mtk_reset_ctl;

  virtual mtk_reset_if vif;

  function new(virtual mtk_reset_if vif);
    this.vif = vif;
  endfunction

  function longint cycle();
    return vif.cycle;
  endfunction

  task wait_cycles(longint count);
    repeat (count) @(vif.cb);
  endtask

  // Returns in the first cycle after reset ends, so a drive made next is
  // sampled at the first edge after the one that saw rst_n high.
  task pulse(int length);
    @(vif.cb);
    vif.cb.rst_n <= 1'b0;
    repeat (length) @(vif.cb);
    vif.cb.rst_n <= 1'b1;
    @(vif.cb);
  endtask

endclass
