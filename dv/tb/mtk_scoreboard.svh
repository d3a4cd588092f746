// ============================================================================
// mtk_scoreboard.svh : delivered frames against the frames sent
// ============================================================================
class mtk_scoreboard;

  localparam int MAX_CHANNELS = 128;

  int          num_channels;
  string       criterion = "exact";

  // Frames sent, in file order, and per channel
  mtk_frame    sent[$];
  int          channel_frames[MAX_CHANNELS][$];
  int          next_frame[MAX_CHANNELS];

  // Frames delivered
  mtk_frame    delivered[$];
  int          delivered_count[MAX_CHANNELS];
  longint      delivered_since_reset;
  int          unexpected;

  // Register state the stimulus wrote
  bit          crc_drop[MAX_CHANNELS];
  bit [2:0]    irq_enable;
  bit          status_written;
  int          epoch;
  bit          sink_throttled;

  // Receiver delay from the last sync symbol to TIMESTAMP, in symbols
  real         window_low  = 3.5;
  real         window_high = 5.5;

  // The polarity a frame is received with depends on the carrier phase at
  // lock as well as on the polarity sent, so INVERTED is compared only for
  // the frames whose phase the scenario fixes.
  int          inverted_expected[string];
  int          inverted_seen[2];

  // Frames listed as producing no output
  bit          absent[int];

  int          clip_expected[string];

  // Bounds of the measured header fields, keyed by frame and field
  real         limit_expected[string];
  real         limit_low[string];
  real         limit_high[string];

  // Worst case of each header field over the test
  int          field_checked[string];
  int          field_outside[string];
  int          field_unbounded[string];
  real         worst_excess[string];
  string       worst_case[string];
  int          frames_compared;

  // Counters read at the end
  bit [31:0]   crc_cnt[MAX_CHANNELS];
  bit [31:0]   ovr_cnt[MAX_CHANNELS];
  bit [31:0]   abt_cnt[MAX_CHANNELS];

  localparam real FREQ_LSB_HZ = 38400.0 / 65536.0;
  localparam real SNR_LSB_DB  = 0.25;

  // SNR bounds by the payload length as delivered (interface datasheet,
  // section 6.4). The expectations carry the bound of the length sent.
  localparam int  SNR_LONG_BYTES          = 16;
  localparam real SNR_SHORT_WIDEN_LOW_DB  = 3.0;
  localparam real SNR_SHORT_WIDEN_HIGH_DB = 1.0;

  function new(int num_channels);
    this.num_channels = num_channels;
  endfunction

  static function string frame_key(int channel, longint start_beat);
    return $sformatf("%0d:%0d", channel, start_beat);
  endfunction

  function bit exact();
    return criterion == "exact";
  endfunction

  // ==========================================================================
  // Frames sent
  // ==========================================================================
  function void load_frames(string path);
    int       fd;
    int       count;
    int       channel;
    int       rate;
    longint   start_beat;
    int       length;
    string    crc_text;
    int       inverted;
    longint   sync_end_beat;
    string    payload_text;
    mtk_frame frame;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      mtk_report::fail(-1, {"frames file ", path}, "readable", "missing");
      return;
    end
    while (1) begin
      count = $fscanf(fd, "%d %d %d %d %s %d %d %s", channel, rate, start_beat, length, crc_text,
                      inverted, sync_end_beat, payload_text);
      if (count != 8) begin
        break;
      end
      frame               = new();
      frame.channel       = channel;
      frame.rate          = rate;
      frame.start_beat    = start_beat;
      frame.length        = length;
      frame.inverted      = inverted[0];
      frame.sync_end_beat = sync_end_beat;
      frame.crc_code      = (crc_text == "L") ? LENGTH_BAD : (crc_text == "0") ? CRC_BAD : CRC_GOOD;
      frame.set_payload_hex(payload_text);
      frame.epoch         = 0;
      if (channel < 0 || channel >= num_channels) begin
        mtk_report::fail(channel, "frames file channel", "in range", $sformatf("%0d", channel));
        continue;
      end
      // A channel count that restarts marks the frames after a reset
      if (channel_frames[channel].size() != 0) begin
        mtk_frame previous;
        previous    = sent[channel_frames[channel][$]];
        frame.epoch = previous.epoch + ((start_beat < previous.start_beat) ? 1 : 0);
      end
      channel_frames[channel].push_back(sent.size());
      sent.push_back(frame);
    end
    $fclose(fd);
    mtk_report::note($sformatf("scoreboard: %0d frames sent", sent.size()));
  endfunction

  // Frames that the specification expects to produce no output
  function void load_expect(mtk_expect scenario);
    string words[$];
    int    channel;
    longint start_beat;
    bit    found;

    criterion   = scenario.get("criterion", "exact");
    mtk_expect::split(scenario.get("timestamp_window_symbols", "3.5 5.5"), words);
    if (words.size() == 2) begin
      window_low  = words[0].atoreal();
      window_high = words[1].atoreal();
    end

    for (int k = 0; k < scenario.count("absent"); k++) begin
      mtk_expect::split(scenario.line("absent", k), words);
      if (words.size() < 2) begin
        continue;
      end
      channel    = words[0].atoi();
      start_beat = words[1].atoi();
      found      = 1'b0;
      if (channel >= 0 && channel < num_channels) begin
        for (int i = 0; i < channel_frames[channel].size(); i++) begin
          if (sent[channel_frames[channel][i]].start_beat == start_beat && !found) begin
            absent_mark(channel_frames[channel][i]);
            found = 1'b1;
          end
        end
      end
      if (!found) begin
        mtk_report::fail(channel, $sformatf("absent frame at beat %0d in the frames file",
                                            start_beat), "listed", "not listed");
      end
    end

    for (int k = 0; k < scenario.count("limit"); k++) begin
      string id;
      mtk_expect::split(scenario.line("limit", k), words);
      if (words.size() < 6) begin
        mtk_report::fail(-1, "limit line of the expectations", "CH START FIELD EXP LOW HIGH",
                         scenario.line("limit", k));
        continue;
      end
      id                 = {frame_key(words[0].atoi(), words[1].atoi()), ":", words[2]};
      limit_expected[id] = words[3].atoreal();
      limit_low[id]      = words[4].atoreal();
      limit_high[id]     = words[5].atoreal();
    end
    for (int k = 0; k < scenario.count("inv"); k++) begin
      mtk_expect::split(scenario.line("inv", k), words);
      if (words.size() >= 3) begin
        inverted_expected[frame_key(words[0].atoi(), words[1].atoi())] = words[2].atoi();
      end
    end
    for (int k = 0; k < scenario.count("clip"); k++) begin
      mtk_expect::split(scenario.line("clip", k), words);
      if (words.size() >= 3) begin
        clip_expected[frame_key(words[0].atoi(), words[1].atoi())] = words[2].atoi();
      end
    end
  endfunction

  function void absent_mark(int index);
    absent[index] = 1'b1;
  endfunction

  function bit is_absent(int index);
    if (absent.exists(index)) begin
      return 1'b1;
    end
    if (sent[index].crc_code == LENGTH_BAD) begin
      return 1'b1;
    end
    return sent[index].crc_code == CRC_BAD && crc_drop[sent[index].channel];
  endfunction

  // ==========================================================================
  // Register writes of the stimulus
  // ==========================================================================
  virtual function void note_config(bit [15:0] addr, bit [31:0] data);
    int channel;
    if (addr == `MTK_REG_IRQ_ENABLE) begin
      irq_enable = data[2:0];
    end else if (addr >= `MTK_REG_FRAME_PEND && addr < `MTK_REG_OVR_PEND + 16) begin
      status_written = 1'b1;
    end else if (addr >= `MTK_REG_CH_BASE) begin
      channel = (addr - `MTK_REG_CH_BASE) / `MTK_REG_CH_STRIDE;
      if (channel < num_channels) begin
        case (addr[4:0])
          `MTK_REG_CH_CFG:     crc_drop[channel] = data[`MTK_CFG_CRC_DROP];
          `MTK_REG_CH_CRC_CNT: status_written = 1'b1;
          `MTK_REG_CH_OVR_CNT: status_written = 1'b1;
          `MTK_REG_CH_ABT_CNT: status_written = 1'b1;
          default: ;
        endcase
      end
    end
  endfunction

  virtual function void note_reset();
    epoch++;
    delivered_since_reset = 0;
    irq_enable            = 3'b000;
    foreach (crc_drop[c]) begin
      crc_drop[c] = 1'b0;
    end
    foreach (delivered_count[c]) begin
      delivered_count[c] = 0;
    end
    // Frames of the earlier epoch must have left before the reset, the
    // others are lost to it and listed as absent.
    foreach (channel_frames[c]) begin
      while (next_frame[c] < channel_frames[c].size() &&
             sent[channel_frames[c][next_frame[c]]].epoch < epoch) begin
        if (exact() && !is_absent(channel_frames[c][next_frame[c]]) &&
            !sent[channel_frames[c][next_frame[c]]].matched) begin
          mtk_report::fail(c, $sformatf("frame sent at beat %0d", sent[channel_frames[c][
                           next_frame[c]]].start_beat), "delivered before reset", "lost");
        end
        next_frame[c]++;
      end
    end
  endfunction

  // ==========================================================================
  // Frames delivered
  // ==========================================================================
  function bit in_window(mtk_frame expected, longint unsigned timestamp);
    longint beats_per_symbol;
    longint low;
    longint high;
    beats_per_symbol = 4 << expected.rate;
    low  = expected.sync_end_beat + longint'($ceil(window_low * beats_per_symbol));
    high = expected.sync_end_beat + longint'($floor(window_high * beats_per_symbol));
    return longint'(timestamp) >= low && longint'(timestamp) <= high;
  endfunction

  function string window_text(mtk_frame expected);
    longint beats_per_symbol;
    beats_per_symbol = 4 << expected.rate;
    return $sformatf("%0d..%0d", expected.sync_end_beat +
                     longint'($ceil(window_low * beats_per_symbol)), expected.sync_end_beat +
                     longint'($floor(window_high * beats_per_symbol)));
  endfunction

  function void observe(mtk_frame frame);
    int c;
    int found;
    c = frame.channel;
    delivered.push_back(frame);
    delivered_since_reset++;
    inverted_seen[frame.inverted]++;
    if (c >= num_channels) begin
      return;
    end
    delivered_count[c]++;

    // Match by timestamp among the frames of this channel and epoch
    found = -1;
    for (int i = 0; i < channel_frames[c].size(); i++) begin
      if (found < 0 && sent[channel_frames[c][i]].epoch == epoch &&
          in_window(sent[channel_frames[c][i]], frame.timestamp)) begin
        found = i;
      end
    end

    if (found < 0) begin
      if (exact()) begin
        // Take the next frame in order so that its fields are still compared
        while (next_frame[c] < channel_frames[c].size() &&
               is_absent(channel_frames[c][next_frame[c]])) begin
          next_frame[c]++;
        end
        if (next_frame[c] < channel_frames[c].size()) begin
          mtk_frame expected;
          expected = sent[channel_frames[c][next_frame[c]]];
          mtk_report::fail(c, $sformatf("TIMESTAMP of frame sent at beat %0d",
                                        expected.start_beat), window_text(expected),
                           $sformatf("%0d", frame.timestamp));
          found = next_frame[c];
        end else begin
          unexpected++;
          mtk_report::fail(c, "frame", "none", frame.describe());
          return;
        end
      end else begin
        unexpected++;
        return;
      end
    end

    if (found < next_frame[c]) begin
      mtk_report::fail(c, $sformatf("frame sent at beat %0d", sent[channel_frames[c][found]]
                                    .start_beat),
                       "delivered once, in order", sent[channel_frames[c][found]].matched ?
                                                     "again" : "out of order");
      return;
    end
    if (exact()) begin
      for (int i = next_frame[c]; i < found; i++) begin
        if (!is_absent(channel_frames[c][i]) && !sink_throttled) begin
          mtk_report::fail(c, $sformatf("frame sent at beat %0d", sent[channel_frames[c][i]]
                                        .start_beat), "delivered", "lost");
        end
      end
    end
    next_frame[c] = found + 1;
    compare(sent[channel_frames[c][found]], channel_frames[c][found], frame);
  endfunction

  // ==========================================================================
  // Header fields
  // ==========================================================================
  // Keeps the case furthest beyond its bound, or closest to it, per field
  function void tally(string field, real excess, string text);
    field_checked[field] = field_checked.exists(field) ? field_checked[field] + 1 : 1;
    if (excess > 0.0) begin
      field_outside[field] = field_outside.exists(field) ? field_outside[field] + 1 : 1;
    end
    if (!worst_excess.exists(field) || excess > worst_excess[field]) begin
      worst_excess[field] = excess;
      worst_case[field]   = text;
    end
  endfunction

  function void check_flag(int channel, string where, string field, int expected, int seen);
    tally(field, (expected == seen) ? 0.0 : 1.0, $sformatf(
          "channel %0d %s: expected %0d seen %0d", channel, where, expected, seen));
    mtk_report::check_value(channel, {where, " ", field}, expected, seen);
  endfunction

  // A measured field against the bounds of the expectations
  function void check_bound(int channel, string where, string key, string field, string unit,
                            real seen, real scale, real widen_low = 0.0,
                            real widen_high = 0.0);
    string id;
    real   excess;
    real   error;
    real   low;
    real   high;
    string bound;
    id = {key, ":", field};
    if (!limit_expected.exists(id)) begin
      field_unbounded[field] = field_unbounded.exists(field) ? field_unbounded[field] + 1 : 1;
      return;
    end
    low    = limit_low[id] - widen_low;
    high   = limit_high[id] + widen_high;
    error  = seen - limit_expected[id];
    excess = low - seen;
    if (seen - high > excess) begin
      excess = seen - high;
    end
    bound = $sformatf("%.2f to %.2f %s", low, high, unit);
    tally(field, excess / scale, $sformatf(
          "channel %0d %s: expected %.2f, bound %s, seen %.2f, error %.2f %s", channel, where,
          limit_expected[id], bound, seen, error, unit));
    if (excess > 0.0) begin
      mtk_report::fail(channel, $sformatf("%s %s (input %.2f %s)", where, field,
                                          limit_expected[id], unit), bound,
                       $sformatf("%.2f %s", seen, unit));
    end
  endfunction

  function void compare(mtk_frame expected, int index, mtk_frame frame);
    int    c;
    string where;
    string key;
    bit    clean;
    bit    payload_ok;
    real   symbols;
    real   centre;
    real   excess;
    c               = frame.channel;
    expected.matched = 1'b1;
    where           = $sformatf("frame sent at beat %0d", expected.start_beat);
    key             = frame_key(c, expected.start_beat);

    if (is_absent(index)) begin
      mtk_report::fail(c, where, "no output", frame.describe());
      return;
    end
    frames_compared++;
    check_flag(c, where, "RATE", expected.rate, frame.rate);

    // Without channel noise every bit must arrive. With noise a frame that
    // passed its CRC must still match exactly, and one that differs from
    // the frame sent must be flagged.
    clean      = exact() || !frame.crc_err;
    payload_ok = expected.length == frame.length &&
        expected.payload_hex() == frame.payload_hex();
    if (exact()) begin
      check_flag(c, where, "CRC_ERR", expected.crc_code == CRC_BAD, frame.crc_err);
    end else if (expected.crc_code == CRC_BAD || !payload_ok) begin
      check_flag(c, where, "CRC_ERR", 1, frame.crc_err);
    end
    if (clean) begin
      check_flag(c, where, "LENGTH", expected.length, frame.length);
      if (inverted_expected.exists(key)) begin
        check_flag(c, where, "INVERTED", inverted_expected[key], frame.inverted);
      end
      if (expected.payload_hex() != frame.payload_hex()) begin
        mtk_report::fail(c, {where, " payload"}, expected.payload_hex(), frame.payload_hex());
      end
    end
    if (clip_expected.exists(key)) begin
      check_flag(c, where, "CLIP", clip_expected[key], frame.clip);
    end

    // Measured fields, each error in the field's own unit
    check_bound(c, where, key, "RSSI", "dBFS", real'(frame.rssi), 1.0);
    check_bound(c, where, key, "FREQ", "Hz", frame.freq * FREQ_LSB_HZ,
                9600.0 / (1 << expected.rate));
    // A long frame whose length byte arrived short is bounded as delivered
    if (expected.length >= SNR_LONG_BYTES && frame.length < SNR_LONG_BYTES && frame.crc_err) begin
      check_bound(c, where, key, "SNR", "dB", frame.snr * SNR_LSB_DB, 1.0,
                  SNR_SHORT_WIDEN_LOW_DB, SNR_SHORT_WIDEN_HIGH_DB);
    end else begin
      check_bound(c, where, key, "SNR", "dB", frame.snr * SNR_LSB_DB, 1.0);
    end

    // TIMESTAMP, in symbols after the last sync symbol. A stamp outside the
    // window was reported when the frame was matched.
    symbols = real'(longint'(frame.timestamp) - expected.sync_end_beat) / (4 << expected.rate);
    centre  = (window_low + window_high) / 2.0;
    excess  = (symbols - centre < 0.0 ? centre - symbols : symbols - centre) -
        (window_high - window_low) / 2.0;
    tally("TIMESTAMP", excess, $sformatf("channel %0d %s: %.2f symbols after the last sync symbol, bound %.1f to %.1f",
                                         c, where, symbols, window_low, window_high));
  endfunction

  function void report_fields();
    string fields[$] = '{"RSSI", "FREQ", "SNR", "TIMESTAMP", "RATE", "LENGTH", "CRC_ERR",
                         "INVERTED", "CLIP"};
    foreach (fields[k]) begin
      string field;
      field = fields[k];
      if (!field_checked.exists(field)) begin
        mtk_report::note($sformatf("header %s not checked%s", field,
                                   field_unbounded.exists(field) ? $sformatf(
                                       ", %0d frames outside the specified conditions",
                                       field_unbounded[field]) : ""));
        continue;
      end
      mtk_report::note($sformatf("header %s %0d checked, %0d outside, worst %s", field,
                                 field_checked[field], field_outside.exists(field) ?
                                     field_outside[field] : 0, worst_case[field]));
    end
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  // Frames of the last epoch that never came out. Behind a stalling sink a
  // frame may be dropped for a page overrun, which OVR_CNT then counts.
  function void check_missing();
    for (int c = 0; c < num_channels; c++) begin
      int lost;
      lost = 0;
      for (int i = 0; i < channel_frames[c].size(); i++) begin
        if (!sent[channel_frames[c][i]].matched && !is_absent(channel_frames[c][i]) &&
            sent[channel_frames[c][i]].epoch == epoch) begin
          lost++;
          if (exact() && !sink_throttled && i >= next_frame[c]) begin
            mtk_report::fail(c, $sformatf("frame sent at beat %0d", sent[channel_frames[c][i]]
                                          .start_beat), "delivered", "lost");
          end
        end
      end
      if (exact() && sink_throttled && lost > ovr_cnt[c]) begin
        mtk_report::fail(c, "frames lost behind a stalling sink", $sformatf("<= OVR_CNT %0d",
                                                                           ovr_cnt[c]),
                         $sformatf("%0d", lost));
      end
    end
  endfunction

  // Header bounds that are missing cannot be checked, and a header scenario
  // needs one delivered frame per channel that sent any
  function void check_header_run();
    report_fields();
    if (frames_compared > 0 && criterion != "false_start" && limit_expected.size() == 0) begin
      mtk_report::fail(-1, "header bounds (limit lines) in the expectations", "present",
                       "none");
    end
    if (criterion == "header") begin
      for (int c = 0; c < num_channels; c++) begin
        bit wanted;
        wanted = 1'b0;
        for (int i = 0; i < channel_frames[c].size(); i++) begin
          wanted |= !is_absent(channel_frames[c][i]);
        end
        if (wanted && delivered_count[c] == 0) begin
          mtk_report::fail(c, "frames delivered for the header checks", ">= 1", "0");
        end
      end
    end
  endfunction

  // ABT_CNT holds one 8-bit count per abort reason
  static function int abt_total(bit [31:0] word);
    return int'(word[7:0]) + int'(word[15:8]) + int'(word[23:16]) + int'(word[31:24]);
  endfunction

  task read_counters(mtk_apb_driver apb);
    for (int c = 0; c < num_channels; c++) begin
      bit [15:0] base;
      base = `MTK_REG_CH_BASE + c * `MTK_REG_CH_STRIDE;
      apb.read_ok(base + `MTK_REG_CH_CRC_CNT, crc_cnt[c]);
      apb.read_ok(base + `MTK_REG_CH_OVR_CNT, ovr_cnt[c]);
      apb.read_ok(base + `MTK_REG_CH_ABT_CNT, abt_cnt[c]);
    end
  endtask

  task finish(mtk_apb_driver apb, mtk_expect scenario, string stim_dir, bit irq_level);
    bit [31:0] frames_out;
    bit [31:0] frames_lost;
    bit [31:0] irq_status;
    bit [31:0] levels;
    bit [31:0] pend[3][4];
    longint    lost_expected;
    bit [2:0]  status_expected;
    string     words[$];
    int        fd;

    read_counters(apb);
    apb.read_ok(`MTK_REG_FRAMES_OUT, frames_out);
    apb.read_ok(`MTK_REG_FRAMES_LOST, frames_lost);
    apb.read_ok(`MTK_REG_IRQ_STATUS, irq_status);
    apb.read_ok(`MTK_REG_LEVELS, levels);
    for (int w = 0; w < 4; w++) begin
      apb.read_ok(`MTK_REG_FRAME_PEND + 4 * w, pend[0][w]);
      apb.read_ok(`MTK_REG_CRC_PEND + 4 * w, pend[1][w]);
      apb.read_ok(`MTK_REG_OVR_PEND + 4 * w, pend[2][w]);
    end

    check_missing();

    // Counts of the whole run, valid while nothing cleared them
    mtk_report::check_value(-1, "FRAMES_OUT", 32'(delivered_since_reset), frames_out);
    mtk_report::check_value(-1, "LEVELS after drain", 0, levels);
    if (!status_written) begin
      lost_expected   = 0;
      status_expected = 3'b000;
      for (int c = 0; c < num_channels; c++) begin
        bit [2:0] bits;
        lost_expected += abt_total(abt_cnt[c]) + (crc_drop[c] ? crc_cnt[c] : 0);
        bits = {pend[2][c/32][c%32], pend[1][c/32][c%32], pend[0][c/32][c%32]};
        mtk_report::check_value(c, "FRAME_PEND bit", delivered_count[c] != 0, bits[0]);
        mtk_report::check_value(c, "CRC_PEND bit", crc_cnt[c] != 0, bits[1]);
        mtk_report::check_value(c, "OVR_PEND bit", ovr_cnt[c] != 0, bits[2]);
        status_expected |= bits;
      end
      // Page overruns are also lost frames, but OVR_CNT mixes them with input overruns
      if (!sink_throttled) begin
        mtk_report::check_value(-1, "FRAMES_LOST", 32'(lost_expected), frames_lost);
      end
      mtk_report::check_value(-1, "IRQ_STATUS", status_expected, irq_status);
      mtk_report::check_value(-1, "irq", |(status_expected & irq_enable), irq_level);
    end

    // Per-scenario counter values
    for (int k = 0; k < scenario.count("counter"); k++) begin
      int        c;
      bit [31:0] seen;
      mtk_expect::split(scenario.line("counter", k), words);
      if (words.size() < 3) begin
        continue;
      end
      c = words[1].atoi();
      if (c < 0 || c >= num_channels) begin
        continue;
      end
      seen = (words[0] == "CRC_CNT") ? crc_cnt[c] : (words[0] == "OVR_CNT") ? ovr_cnt[c] :
          abt_total(abt_cnt[c]);
      mtk_report::check_value(c, words[0], words[2].atoi(), seen);
    end
    if (exact() && !sink_throttled) begin
      for (int c = 0; c < num_channels; c++) begin
        mtk_report::check_value(c, "OVR_CNT", 0, ovr_cnt[c]);
      end
    end

    // Delivered frames and counters for the checker
    fd = $fopen({stim_dir, "/received.txt"}, "w");
    if (fd == 0) begin
      mtk_report::fail(-1, {"results file in ", stim_dir}, "writable", "not writable");
      return;
    end
    foreach (delivered[k]) begin
      mtk_frame f;
      f = delivered[k];
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %s", f.channel, f.length, f.crc_err,
                f.inverted, f.clip, f.rate, f.freq, f.rssi, f.snr, f.timestamp, f.payload_hex());
    end
    for (int c = 0; c < num_channels; c++) begin
      $fdisplay(fd, "COUNTER CRC_CNT %0d %0d", c, crc_cnt[c]);
      $fdisplay(fd, "COUNTER OVR_CNT %0d %0d", c, ovr_cnt[c]);
      $fdisplay(fd, "COUNTER ABT_CNT %0d %0d", c, abt_cnt[c]);
    end
    $fdisplay(fd, "COUNTER FRAMES_OUT -1 %0d", frames_out);
    $fdisplay(fd, "COUNTER FRAMES_LOST -1 %0d", frames_lost);
    $fdisplay(fd, "COUNTER IRQ_STATUS -1 %0d", irq_status);
    $fdisplay(fd, "COUNTER LEVELS -1 %0d", levels);
    $fclose(fd);
    mtk_report::note($sformatf("scoreboard: %0d delivered (%0d inverted), %0d matched nothing, %0d lost counted",
                               delivered.size(), inverted_seen[1], unexpected, frames_lost));
    check_header_run();
  endtask

endclass
