// ============================================================================
// mtk_ds_env.svh : testbench components and stimulus test of Mintaka-DS
// ============================================================================
class mtk_ds_env extends mtk_env;

  mtk_ds_scoreboard ds_scoreboard;
  mtk_ds_sink       ds_sink;

  function new(virtual mtk_reset_if reset_vif, virtual mtk_axis_in_if #(32, 7) in_vif,
               virtual mtk_axis_out_if #(32) out_vif, virtual mtk_apb_if apb_vif,
               int num_channels);
    super.new(reset_vif, in_vif, out_vif, apb_vif, num_channels);
    ds_scoreboard = new(num_channels);
    ds_sink       = new(out_vif, ds_scoreboard, num_channels);
    scoreboard    = ds_scoreboard;
    sink          = ds_sink;
    source        = new(in_vif, apb, reset_ctl, ds_scoreboard);
  endfunction

  function void prepare_stimulus(string stim_dir);
    scenario.load({stim_dir, "/expect.txt"});
    if (!scenario.loaded) begin
      mtk_report::fail(-1, {"expectations file in ", stim_dir}, "readable", "missing");
    end
    if (scenario.has("reset_before_beat") && source.reset_at < 0) begin
      source.reset_at = scenario.get_int("reset_before_beat", -1);
    end
    if (scenario.has("sink_stall_cycles") && sink.stall_len == 0) begin
      sink.stall_len = scenario.get_int("sink_stall_cycles", 0);
    end
    mtk_report::note($sformatf("scenario %s, ready %.2f, stall %0d at %0d, reset at beat %0d",
                               scenario.get("scenario", "?"), sink.ready_prob, sink.stall_len,
                               sink.stall_at, source.reset_at));
  endfunction

  task run_stimulus(string stim_dir);
    bit [31:0] mask;
    if ($value$plusargs("irq_enable=%h", mask)) begin
      apb.write_ok(`MTK_REG_IRQ_ENABLE, mask);
      ds_scoreboard.note_config(`MTK_REG_IRQ_ENABLE, mask);
    end
    source.play(stim_dir);
    drain(scenario.get_int("drain_cycles", 8192));
    ds_scoreboard.finish_ds(apb, stim_dir, irq_level());
  endtask

endclass
