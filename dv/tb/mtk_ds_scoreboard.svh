// ============================================================================
// mtk_ds_scoreboard.svh : delivered frames and end counts of Mintaka-DS
// ============================================================================
// Frames are compared with the bursts sent by check_ds_results.py, which reads
// the frames and registers that this class writes at the end of a test.
class mtk_ds_scoreboard extends mtk_scoreboard;

  mtk_ds_frame received[$];
  bit [3:0]    code[MAX_CHANNELS];

  function new(int num_channels);
    super.new(num_channels);
  endfunction

  static function bit [15:0] channel_addr(int channel, bit [4:0] offset);
    return 16'(`MTK_REG_CH_BASE + channel * `MTK_REG_CH_STRIDE + offset);
  endfunction

  // ==========================================================================
  // Register writes and resets of the stimulus
  // ==========================================================================
  virtual function void note_config(bit [15:0] addr, bit [31:0] data);
    int channel;
    if (addr == `MTK_REG_IRQ_ENABLE) begin
      irq_enable = data[2:0];
    end else if (addr >= `MTK_REG_CH_BASE) begin
      channel = (addr - `MTK_REG_CH_BASE) / `MTK_REG_CH_STRIDE;
      if (channel < num_channels && addr[4:0] == `MTK_REG_CH_CFG) begin
        crc_drop[channel] = data[`MTK_DS_CFG_CRC_DROP];
        code[channel]     = data[`MTK_DS_CFG_CODE];
      end
    end
  endfunction

  virtual function void note_reset();
    epoch++;
    delivered_since_reset = 0;
    irq_enable            = 3'b000;
    foreach (crc_drop[c]) begin
      crc_drop[c] = 1'b0;
      code[c]     = 4'd0;
    end
    foreach (delivered_count[c]) begin
      delivered_count[c] = 0;
    end
  endfunction

  // ==========================================================================
  // Frames delivered
  // ==========================================================================
  function void record(mtk_ds_frame frame);
    frame.epoch = epoch;
    received.push_back(frame);
    delivered_since_reset++;
    if (frame.channel < num_channels) begin
      delivered_count[frame.channel]++;
    end
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  task finish_ds(mtk_apb_driver apb, string stim_dir, bit irq_level);
    bit [31:0] value;
    bit [31:0] globals[string];
    int        fd;
    string     names[$] = '{"CRC_CNT", "OVR_CNT", "ABT_CNT", "NOSYNC_CNT", "CFG", "STATUS"};
    bit [4:0]  offsets[$] = '{`MTK_REG_CH_CRC_CNT, `MTK_REG_CH_OVR_CNT, `MTK_REG_CH_ABT_CNT,
                              `MTK_DS_REG_CH_NOSYNC, `MTK_REG_CH_CFG, `MTK_REG_CH_STATUS};

    fd = $fopen({stim_dir, "/received.txt"}, "w");
    if (fd == 0) begin
      mtk_report::fail(-1, {"results file in ", stim_dir}, "writable", "not writable");
      return;
    end
    foreach (received[k]) begin
      $fdisplay(fd, "%s", received[k].line());
    end

    // Channel registers
    for (int c = 0; c < num_channels; c++) begin
      foreach (names[k]) begin
        apb.read_ok(channel_addr(c, offsets[k]), value);
        $fdisplay(fd, "COUNTER %s %0d %0d", names[k], c, value);
        if (names[k] == "CRC_CNT") crc_cnt[c] = value;
        if (names[k] == "OVR_CNT") ovr_cnt[c] = value;
        if (names[k] == "ABT_CNT") abt_cnt[c] = value;
      end
    end

    // Global registers
    apb.read_ok(`MTK_REG_FRAMES_OUT, globals["FRAMES_OUT"]);
    apb.read_ok(`MTK_REG_FRAMES_LOST, globals["FRAMES_LOST"]);
    apb.read_ok(`MTK_REG_IRQ_ENABLE, globals["IRQ_ENABLE"]);
    apb.read_ok(`MTK_REG_IRQ_STATUS, globals["IRQ_STATUS"]);
    apb.read_ok(`MTK_REG_LEVELS, globals["LEVELS"]);
    for (int w = 0; w < 4; w++) begin
      apb.read_ok(16'(`MTK_REG_FRAME_PEND + 4 * w), globals[$sformatf("FRAME_PEND%0d", w)]);
      apb.read_ok(16'(`MTK_REG_CRC_PEND + 4 * w), globals[$sformatf("CRC_PEND%0d", w)]);
      apb.read_ok(16'(`MTK_REG_OVR_PEND + 4 * w), globals[$sformatf("OVR_PEND%0d", w)]);
    end
    globals["IRQ"] = 32'(irq_level);
    foreach (globals[name]) begin
      $fdisplay(fd, "COUNTER %s -1 %0d", name, globals[name]);
    end
    $fclose(fd);

    // Invariants that need no knowledge of the bursts
    mtk_report::check_value(-1, "FRAMES_OUT", 32'(delivered_since_reset), globals["FRAMES_OUT"]);
    mtk_report::check_value(-1, "LEVELS after drain", 0, globals["LEVELS"]);
    mtk_report::check_value(-1, "IRQ_ENABLE", 32'(irq_enable), globals["IRQ_ENABLE"]);
    mtk_report::note($sformatf("scoreboard: %0d frames delivered, %0d since the last reset",
                               received.size(), delivered_since_reset));
  endtask

endclass
