// ============================================================================
// mtk_env.svh : testbench components and the stimulus test
// ============================================================================
class mtk_env;

  int                num_channels;
  mtk_reset_ctl      reset_ctl;
  mtk_apb_driver     apb;
  mtk_scoreboard     scoreboard;
  mtk_axis_source    source;
  mtk_axis_sink      sink;
  mtk_expect         scenario;
  virtual mtk_apb_if apb_vif;

  function new(virtual mtk_reset_if reset_vif, virtual mtk_axis_in_if #(32, 7) in_vif,
               virtual mtk_axis_out_if #(32) out_vif, virtual mtk_apb_if apb_vif,
               int num_channels);
    this.num_channels = num_channels;
    this.apb_vif      = apb_vif;
    reset_ctl         = new(reset_vif);
    apb               = new(apb_vif);
    scoreboard        = new(num_channels);
    source            = new(in_vif, apb, reset_ctl, scoreboard);
    sink              = new(out_vif, scoreboard, num_channels);
    scenario          = new();
  endfunction

  // Backpressure and reset options shared by every test
  function void read_plusargs();
    real    prob;
    longint value;
    if ($value$plusargs("ready_prob=%f", prob)) begin
      sink.ready_prob = prob;
    end
    if ($value$plusargs("stall_at=%d", value)) begin
      sink.stall_at = value;
    end
    if ($value$plusargs("stall_len=%d", value)) begin
      sink.stall_len = value;
    end
    if ($value$plusargs("reset_at=%d", value)) begin
      source.reset_at = value;
    end
    scoreboard.sink_throttled = sink.ready_prob < 1.0 || sink.stall_len > 0;
  endfunction

  // Drives for the first edge, with reset asserted
  function void idle_buses();
    reset_ctl.vif.cb.rst_n      <= 1'b0;
    source.vif.source_cb.tvalid <= 1'b0;
    source.vif.source_cb.tdata  <= '0;
    source.vif.source_cb.tuser  <= '0;
    sink.vif.sink_cb.tready     <= 1'b0;
    apb_vif.cb.psel             <= 1'b0;
    apb_vif.cb.penable          <= 1'b0;
    apb_vif.cb.pwrite           <= 1'b0;
    apb_vif.cb.paddr            <= '0;
    apb_vif.cb.pwdata           <= '0;
    apb_vif.cb.pstrb            <= '0;
    apb_vif.cb.pprot            <= '0;
  endfunction

  function bit irq_level();
    return apb_vif.cb.irq;
  endfunction

  // Waits until the input FIFO is empty and no frame word has left for a while
  task drain(longint quiet_cycles);
    bit [31:0] levels;
    longint    start;
    start = mtk_report::now();
    forever begin
      reset_ctl.wait_cycles(256);
      if (sink.stall_at >= 0 && mtk_report::now() < sink.stall_at + sink.stall_len) begin
        continue;
      end
      apb.read_ok(`MTK_REG_LEVELS, levels);
      if (levels == 0 && mtk_report::now() - sink.last_word_cycle > quiet_cycles &&
          mtk_report::now() - start > quiet_cycles) begin
        break;
      end
    end
  endtask

  // Cycle limit of the test: plusarg, then the scenario, then a default
  function longint watchdog_limit(longint fallback);
    longint limit;
    if ($value$plusargs("watchdog=%d", limit)) begin
      return limit;
    end
    return scenario.get_int("timeout_cycles", fallback);
  endfunction

  task watchdog(longint limit);
    reset_ctl.wait_cycles(limit);
    $fatal(1, "%s seed %0d: watchdog expired after %0d cycles, %0d beats sent, %0d frames out",
           mtk_report::test_name, mtk_report::seed, limit, source.beats_sent, sink.frames_seen);
  endtask

  function void prepare_stimulus(string stim_dir);
    scenario.load({stim_dir, "/expect.txt"});
    if (!scenario.loaded) begin
      mtk_report::fail(-1, {"expectations file in ", stim_dir}, "readable", "missing");
    end
    scoreboard.load_frames({stim_dir, "/frames.txt"});
    scoreboard.load_expect(scenario);
    if (scenario.has("reset_before_beat") && source.reset_at < 0) begin
      source.reset_at = scenario.get_int("reset_before_beat", -1);
    end
    if (scenario.has("sink_stall_cycles") && sink.stall_len == 0) begin
      sink.stall_len = scenario.get_int("sink_stall_cycles", 0);
    end
    scoreboard.sink_throttled = sink.ready_prob < 1.0 || sink.stall_len > 0;
    mtk_report::note($sformatf("criterion %s, ready %.2f, stall %0d at %0d, reset at beat %0d",
                               scoreboard.criterion, sink.ready_prob, sink.stall_len,
                               sink.stall_at, source.reset_at));
  endfunction

  // Prints STATUS of the first channels now and then, to follow a run
  task monitor_status(longint period, int channels);
    bit [31:0] status;
    forever begin
      reset_ctl.wait_cycles(period);
      for (int c = 0; c < channels && c < num_channels; c++) begin
        apb.read_ok(16'(`MTK_REG_CH_BASE + c * `MTK_REG_CH_STRIDE + `MTK_REG_CH_STATUS), status);
        mtk_report::note($sformatf("channel %0d STATUS 0x%08h: busy %0d lock %0d sq %0d rssi %0d freq %0d",
                                   c, status, status[0], status[1], status[2],
                                   $signed(status[15:8]), $signed(status[31:16])));
      end
    end
  endtask

  task run_stimulus(string stim_dir);
    longint    quiet;
    longint    period;
    bit [31:0] mask;
    if ($value$plusargs("irq_enable=%h", mask)) begin
      apb.write_ok(`MTK_REG_IRQ_ENABLE, mask);
      scoreboard.note_config(`MTK_REG_IRQ_ENABLE, mask);
    end
    if ($value$plusargs("status_every=%d", period)) begin
      fork
        monitor_status(period, 4);
      join_none
    end
    source.play(stim_dir);
    quiet = scenario.get_int("drain_cycles", 4096);
    drain(quiet);
    scoreboard.finish(apb, scenario, stim_dir, irq_level());
  endtask

endclass
