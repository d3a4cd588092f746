// ============================================================================
// mtk_reg_tests.svh : counters and interrupts under traffic
// ============================================================================

// ============================================================================
// Register model
// ============================================================================
// One expected change of a field, somewhere between two input beats
class mtk_reg_event;

  string  field;
  int     channel;
  longint first;
  longint last;
  int     delta;
  bit     applied;

  function new(string field, int channel, longint first, longint last, int delta);
    this.field   = field;
    this.channel = channel;
    this.first   = first;
    this.last    = last;
    this.delta   = delta;
  endfunction

endclass

// Counters, pending bits and frame counts as software sees them. A field
// whose next change may fall inside a checkpoint is open there and is
// neither compared nor cleared.
class mtk_reg_model;

  localparam longint COUNT_MAX = 64'hFFFF;
  localparam longint ABORT_MAX = 64'hFF;

  int           num_channels;
  longint       value[string][int];
  bit           open[string][int];
  mtk_reg_event events[$];
  bit [2:0]     irq_enable;
  int           compared;
  int           nonzero;
  int           cleared;
  int           checkpoints;

  function new(int num_channels);
    this.num_channels = num_channels;
  endfunction

  static function bit is_pending(string field);
    return field == "FRAME_PEND" || field == "CRC_PEND" || field == "OVR_PEND";
  endfunction

  static function bit is_counter(string field);
    return field == "CRC_CNT" || field == "OVR_CNT";
  endfunction

  static function bit is_abort(string field);
    return field.len() > 4 && field.substr(0, 3) == "ABT_";
  endfunction

  function longint get(string field, int channel);
    if (value.exists(field) && value[field].exists(channel)) begin
      return value[field][channel];
    end
    return 0;
  endfunction

  function void set(string field, int channel, longint data);
    value[field][channel] = data;
  endfunction

  // Saturating counters, wrapping frame counts, set-only pending bits
  function void change(string field, int channel, int delta);
    longint next;
    if (is_pending(field)) begin
      set(field, channel, 1);
      return;
    end
    next = get(field, channel) + delta;
    if (is_counter(field) && next > COUNT_MAX) begin
      next = COUNT_MAX;
    end else if (is_abort(field) && next > ABORT_MAX) begin
      next = ABORT_MAX;
    end else if (field == "FRAMES_OUT" || field == "FRAMES_LOST") begin
      next &= 64'hFFFF_FFFF;
    end
    set(field, channel, next);
  endfunction

  function void add(string field, int channel, longint first, longint last, int delta = 1);
    mtk_reg_event item;
    item = new(field, channel, first, last, delta);
    events.push_back(item);
  endfunction

  // Applies every change that is certain to have happened before beat FIRST
  // and marks the fields that may change between FIRST and LAST.
  function void advance(longint first, longint last);
    open.delete();
    foreach (events[k]) begin
      if (events[k].applied) begin
        continue;
      end
      if (events[k].last < first) begin
        change(events[k].field, events[k].channel, events[k].delta);
        events[k].applied = 1'b1;
      end else if (events[k].first <= last) begin
        open[events[k].field][events[k].channel] = 1'b1;
      end
    end
  endfunction

  function bit is_open(string field, int channel);
    return open.exists(field) && open[field].exists(channel);
  endfunction

  function bit any_open(string field);
    return open.exists(field) && open[field].num() != 0;
  endfunction

  function bit all_applied();
    foreach (events[k]) begin
      if (!events[k].applied) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function bit [31:0] pending_word(string field, int word);
    bit [31:0] bits;
    bits = 0;
    for (int k = 0; k < 32; k++) begin
      if (32 * word + k < num_channels) begin
        bits[k] = get(field, 32 * word + k) != 0;
      end
    end
    return bits;
  endfunction

  function bit [31:0] open_mask(string field, int word);
    bit [31:0] bits;
    bits = 0;
    for (int k = 0; k < 32; k++) begin
      bits[k] = is_open(field, 32 * word + k);
    end
    return bits;
  endfunction

  function bit [2:0] status();
    bit [2:0] bits;
    bits = 0;
    for (int w = 0; w < 4; w++) begin
      bits[0] |= pending_word("FRAME_PEND", w) != 0;
      bits[1] |= pending_word("CRC_PEND", w) != 0;
      bits[2] |= pending_word("OVR_PEND", w) != 0;
    end
    return bits;
  endfunction

  function bit status_open();
    return any_open("FRAME_PEND") || any_open("CRC_PEND") || any_open("OVR_PEND");
  endfunction

endclass

// ============================================================================
// Tests
// ============================================================================
class mtk_reg_tests extends mtk_directed_tests;

  localparam int PEND_FIELDS = 3;
  localparam int CNT_FIELDS  = 6;
  localparam int CNT_REGS    = 3;
  localparam int CUT_SYMBOLS = 150;

  mtk_reg_model model;

  // Scenario channels and their order in the beat file
  int           channels[$];
  int           rank[int];
  bit           crc_drop[int];

  // Player state
  longint       config_beat[$];
  bit [15:0]    config_addr[$];
  bit [31:0]    config_data[$];
  bit           channel_off[int];
  longint       cut_first[int];
  longint       cut_last[int];

  // Input overrun pattern
  longint       period_base;
  int           filler;
  int           overrun_channels[$];
  longint       overrun_model[int];
  bit           overrun_pend[int];
  bit           pattern_quiet;
  bit           pattern_stop;
  longint       pattern_periods;
  longint       overrun_beats;
  bit           allow_clear = 1'b1;

  function new(mtk_env env);
    super.new(env);
    model = new(num_channels);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  static function string pend_name(int source_index);
    case (source_index)
      0:       return "FRAME_PEND";
      1:       return "CRC_PEND";
      default: return "OVR_PEND";
    endcase
  endfunction

  static function bit [15:0] pend_addr(int source_index, int word);
    return 16'(`MTK_REG_FRAME_PEND + 16 * source_index + 4 * word);
  endfunction

  // Counter fields, with ABT_CNT split by abort reason
  static function string cnt_name(int index);
    case (index)
      0:       return "CRC_CNT";
      1:       return "OVR_CNT";
      2:       return "ABT_LENGTH";
      3:       return "ABT_TIMEOUT";
      4:       return "ABT_SLIP";
      default: return "ABT_CLEAR";
    endcase
  endfunction

  static function int cnt_register(int index);
    return (index < 2) ? index : 2;
  endfunction

  static function bit [4:0] register_offset(int register_index);
    case (register_index)
      0:       return `MTK_REG_CH_CRC_CNT;
      1:       return `MTK_REG_CH_OVR_CNT;
      default: return `MTK_REG_CH_ABT_CNT;
    endcase
  endfunction

  static function bit [4:0] cnt_offset(string field);
    case (field)
      "CRC_CNT": return `MTK_REG_CH_CRC_CNT;
      "OVR_CNT": return `MTK_REG_CH_OVR_CNT;
      default:   return `MTK_REG_CH_ABT_CNT;
    endcase
  endfunction

  // Bits of a field in its register
  static function bit [31:0] cnt_value(int index, bit [31:0] data);
    if (index < 2) begin
      return data[15:0];
    end
    return (data >> (8 * (index - 2))) & 32'hFF;
  endfunction

  // Field of ABT_CNT that an abort of the given reason raises
  static function string abort_field(string reason);
    return {"ABT_", reason};
  endfunction

  function longint global_beat(int channel, longint channel_beat);
    return channel_beat * channels.size() + rank[channel];
  endfunction

  function int words_used();
    return (num_channels + 31) / 32;
  endfunction

  task wait_beat(longint beat);
    while (source.beats_sent < beat) begin
      reset_ctl.wait_cycles(1);
    end
  endtask

  // ==========================================================================
  // Stimulus folder with its own player
  // ==========================================================================
  // Writes to a channel listed in channel_off are not made, so its beats are
  // discarded. Beats of a channel inside its cut window are sent as zero.
  function void load_config(string path);
    int        fd;
    longint    beat;
    bit [31:0] addr;
    bit [31:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      mtk_report::fail(-1, {"configuration file ", path}, "readable", "missing");
      return;
    end
    while ($fscanf(fd, "%d %h %h", beat, addr, data) == 3) begin
      config_beat.push_back(beat);
      config_addr.push_back(addr[15:0]);
      config_data.push_back(data);
    end
    $fclose(fd);
  endfunction

  function int config_channel(int index);
    if (config_addr[index] < `MTK_REG_CH_BASE) begin
      return -1;
    end
    return (config_addr[index] - `MTK_REG_CH_BASE) / `MTK_REG_CH_STRIDE;
  endfunction

  task apply_config(int index);
    int c;
    c = config_channel(index);
    if (c >= 0 && channel_off.exists(c)) begin
      return;
    end
    apb.write_ok(config_addr[index], config_data[index]);
    env.scoreboard.note_config(config_addr[index], config_data[index]);
  endtask

  task play(string stim_dir);
    int        fd;
    longint    gap;
    bit [31:0] user;
    bit [31:0] data;
    longint    spent;
    int        next;
    int        c;

    fd = $fopen({stim_dir, "/beats.hex"}, "r");
    if (fd == 0) begin
      mtk_report::fail(-1, {"beats file in ", stim_dir}, "readable", "missing");
      return;
    end
    next = 0;
    while ($fscanf(fd, "%d %h %h", gap, user, data) == 3) begin
      spent = 0;
      while (next < config_beat.size() && config_beat[next] <= source.beats_sent) begin
        apply_config(next);
        next++;
        spent += 2;
      end
      if (gap > spent) begin
        source.idle(gap - spent);
      end
      c = user[6:0];
      if (cut_first.exists(c) && source.beats_sent >= cut_first[c] &&
          source.beats_sent <= cut_last[c]) begin
        data = 32'h0;
      end
      source.send(user[6:0], data);
    end
    $fclose(fd);
    while (next < config_beat.size()) begin
      apply_config(next);
      next++;
    end
    source.idle(1);
  endtask

  function void load_channels();
    string words[$];
    string list;
    int    start;
    list = env.scenario.get("channels", "");
    channels.delete();
    start = 0;
    for (int k = 0; k <= list.len(); k++) begin
      if (k == list.len() || list.getc(k) == ",") begin
        if (k > start) begin
          rank[list.substr(start, k - 1).atoi()] = channels.size();
          channels.push_back(list.substr(start, k - 1).atoi());
        end
        start = k + 1;
      end
    end
    foreach (config_addr[k]) begin
      if (config_channel(k) >= 0 && config_addr[k][4:0] == `MTK_REG_CH_CFG) begin
        crc_drop[config_channel(k)] = config_data[k][`MTK_CFG_CRC_DROP];
      end
    end
  endfunction

  // ==========================================================================
  // Expected outcome of every frame sent
  // ==========================================================================
  // Windows are in global input beats and hold the receiver delay of 4.5
  // symbols, one symbol either way, the slot pipeline and the 256 clocks to
  // the last output word.
  function void plan_frames(int dropped_frame, longint release_beat, int slipped_frame = -1);
    int     n;
    n = channels.size();
    foreach (env.scoreboard.sent[index]) begin
      mtk_frame frame;
      int       c;
      longint   spb;
      longint   sync_end;
      longint   found_first;
      longint   found_last;
      longint   end_first;
      longint   end_last;
      longint   out_first;
      longint   out_last;
      longint   clear_beat;
      int       order;

      frame    = env.scoreboard.sent[index];
      c        = frame.channel;
      spb      = 4 << frame.rate;
      sync_end = frame.sync_end_beat;
      found_first = global_beat(c, sync_end + 2 * spb);
      found_last  = global_beat(c, sync_end + 8 * spb);
      end_first   = global_beat(c, sync_end + (24 + 8 * frame.length + 2) * spb);
      end_last    = global_beat(c, sync_end + (24 + 8 * frame.length + 8) * spb) + 24;
      out_last    = (release_beat > end_last) ? release_beat + 64 : end_last + 16;
      out_first   = (release_beat > end_last) ? release_beat : end_first;

      order = 0;
      for (int k = 0; k < index; k++) begin
        order += env.scoreboard.sent[k].channel == c;
      end

      if (channel_off.exists(c)) begin
        env.scoreboard.absent_mark(index);
        continue;
      end

      // A clear between sync found and the end of the frame aborts it
      clear_beat = -1;
      foreach (config_addr[k]) begin
        if (config_channel(k) == c && config_addr[k][4:0] == `MTK_REG_CH_CMD &&
            config_data[k][0] && config_beat[k] > found_last && config_beat[k] < end_first) begin
          clear_beat = config_beat[k];
        end
      end

      if (order == slipped_frame) begin
        model.add(abort_field("SLIP"), c, found_last, end_last);
        model.add("FRAMES_LOST", -1, found_last, end_last);
      end else if (cut_first.exists(c) && cut_first[c] > found_last && cut_first[c] < end_first)
      begin
        env.scoreboard.absent_mark(index);
        model.add(abort_field("TIMEOUT"), c, cut_first[c],
                  cut_first[c] + global_beat(c, CUT_SYMBOLS * spb) - global_beat(c, 0));
        model.add("FRAMES_LOST", -1, cut_first[c],
                  cut_first[c] + global_beat(c, CUT_SYMBOLS * spb) - global_beat(c, 0));
      end else if (clear_beat >= 0) begin
        model.add(abort_field("CLEAR"), c, clear_beat, clear_beat + 2 * n + 32);
        model.add("FRAMES_LOST", -1, clear_beat, clear_beat + 2 * n + 32);
      end else if (frame.crc_code == LENGTH_BAD) begin
        model.add(abort_field("LENGTH"), c, global_beat(c, sync_end + 9 * spb),
                  global_beat(c, sync_end + 15 * spb) + 8);
        model.add("FRAMES_LOST", -1, global_beat(c, sync_end + 9 * spb),
                  global_beat(c, sync_end + 15 * spb) + 8);
      end else if (c == 0 && order == dropped_frame) begin
        env.scoreboard.absent_mark(index);
        model.add("OVR_CNT", c, found_first, found_last);
        model.add("OVR_PEND", c, found_first, found_last);
        model.add("FRAMES_LOST", -1, found_first, found_last);
      end else if (frame.crc_code == CRC_BAD && crc_drop[c]) begin
        model.add("CRC_CNT", c, end_first, end_last);
        model.add("CRC_PEND", c, end_first, end_last);
        model.add("FRAMES_LOST", -1, end_first, end_last);
      end else begin
        if (frame.crc_code == CRC_BAD) begin
          model.add("CRC_CNT", c, end_first, end_last);
          model.add("CRC_PEND", c, end_first, end_last);
        end
        model.add("FRAME_PEND", c, end_first, end_last);
        model.add("FRAMES_OUT", -1, end_first, out_last);
        model.add("QUEUE", -1, end_first, end_last);
        model.add("QUEUE", -1, out_first, out_last, -1);
      end
    end
  endfunction

  // ==========================================================================
  // Checkpoint: read, compare, then clear some fields under traffic
  // ==========================================================================
  function void compare(int channel, string what, longint expected, longint seen);
    model.compared++;
    model.nonzero += expected != 0;
    mtk_report::check_value(channel, what, expected, seen);
  endfunction

  task checkpoint(bit act, string where);
    longint    first;
    longint    last;
    bit [31:0] counts[int][CNT_REGS];
    bit [31:0] pend[PEND_FIELDS][4];
    bit [31:0] irq_status;
    bit [31:0] frames_out;
    bit [31:0] frames_lost;
    bit [31:0] levels;
    bit [31:0] mask;
    bit [2:0]  status;

    first = source.beats_sent;
    foreach (channels[k]) begin
      for (int r = 0; r < CNT_REGS; r++) begin
        read_field(channel_addr(channels[k], register_offset(r)), counts[channels[k]][r]);
      end
    end
    for (int s = 0; s < PEND_FIELDS; s++) begin
      for (int w = 0; w < words_used(); w++) begin
        read_field(pend_addr(s, w), pend[s][w]);
      end
    end
    read_field(`MTK_REG_IRQ_STATUS, irq_status);
    read_field(`MTK_REG_FRAMES_OUT, frames_out);
    read_field(`MTK_REG_FRAMES_LOST, frames_lost);
    read_field(`MTK_REG_LEVELS, levels);
    last = source.beats_sent;
    model.advance(first, last + 1);
    model.checkpoints++;

    foreach (channels[k]) begin
      for (int f = 0; f < CNT_FIELDS; f++) begin
        if (!model.is_open(cnt_name(f), channels[k])) begin
          compare(channels[k], {cnt_name(f), " ", where}, model.get(cnt_name(f), channels[k]),
                  cnt_value(f, counts[channels[k]][cnt_register(f)]));
        end
      end
    end
    for (int s = 0; s < PEND_FIELDS; s++) begin
      for (int w = 0; w < words_used(); w++) begin
        mask = ~model.open_mask(pend_name(s), w);
        compare(-1, $sformatf("%s%0d %s", pend_name(s), w, where),
                                model.pending_word(pend_name(s), w) & mask, pend[s][w] & mask);
      end
    end
    status = model.status();
    for (int s = 0; s < PEND_FIELDS; s++) begin
      if (!model.any_open(pend_name(s))) begin
        compare(-1, $sformatf("IRQ_STATUS bit %0d %s", s, where), status[s],
                                irq_status[s]);
      end
    end
    if (!model.any_open("FRAMES_OUT")) begin
      compare(-1, {"FRAMES_OUT ", where}, model.get("FRAMES_OUT", -1),
                              frames_out);
    end
    if (!model.any_open("FRAMES_LOST")) begin
      compare(-1, {"FRAMES_LOST ", where}, model.get("FRAMES_LOST", -1),
                              frames_lost);
    end
    if (!model.any_open("QUEUE")) begin
      compare(-1, {"LEVELS frame queue ", where}, model.get("QUEUE", -1),
                              levels[24:16]);
    end

    if (act) begin
      software_clears(where);
    end
    check_irq_model(where);
  endtask

  // Clears of closed fields only, so that no clear meets an event
  task software_clears(string where);
    int        c;
    int        f;
    int        s;
    bit [31:0] data;
    bit [31:0] mask;

    if ($urandom_range(2) != 0) begin
      c = channels[$urandom_range(channels.size() - 1)];
      f = $urandom_range(CNT_FIELDS - 1);
      model.advance(source.beats_sent, source.beats_sent + 4);
      if (f < 2 && !model.is_open(cnt_name(f), c)) begin
        data    = $urandom;
        data[0] = 1'b1;
        expect_write(channel_addr(c, cnt_offset(cnt_name(f))), data, 0,
                     {cnt_name(f), " clear ", where}, c, 4'h1 | 4'($urandom));
        model.set(cnt_name(f), c, 0);
        model.cleared++;
        expect_read(channel_addr(c, cnt_offset(cnt_name(f))), 0, 0,
                    {cnt_name(f), " after clear ", where}, c);
      end else if (f >= 2) begin
        abort_clear(c, where);
      end
    end
    if ($urandom_range(2) != 0) begin
      s = $urandom_range(PEND_FIELDS - 1);
      model.advance(source.beats_sent, source.beats_sent + 4);
      for (int w = 0; w < words_used(); w++) begin
        mask = $urandom & ~model.open_mask(pend_name(s), w);
        expect_write(pend_addr(s, w), mask, 0, {pend_name(s), " clear ", where});
        for (int k = 0; k < 32; k++) begin
          if (mask[k] && 32 * w + k < num_channels) begin
            model.set(pend_name(s), 32 * w + k, 0);
            model.cleared++;
          end
        end
      end
    end
    if ($urandom_range(3) == 0) begin
      model.irq_enable = 3'($urandom);
      expect_write(`MTK_REG_IRQ_ENABLE, 32'(model.irq_enable), 0, {"IRQ_ENABLE ", where});
    end
  endtask

  // Clears the fields of ABT_CNT whose bit 8k is set under strobe k
  task abort_clear(int c, string where);
    bit [31:0] data;
    bit [3:0]  strb;
    bit [31:0] expected;
    bit [31:0] mask;
    data = $urandom;
    strb = 4'($urandom);
    for (int k = 0; k < 4; k++) begin
      if (model.is_open(cnt_name(2 + k), c)) begin
        data[8*k] = 1'b0;
      end
    end
    expect_write(channel_addr(c, `MTK_REG_CH_ABT_CNT), data, 0, {"ABT_CNT clear ", where}, c,
                 strb);
    // Fields whose next abort may already have happened are not compared
    expected = 0;
    mask     = 0;
    for (int k = 0; k < 4; k++) begin
      if (data[8*k] && strb[k]) begin
        model.set(cnt_name(2 + k), c, 0);
        model.cleared++;
      end
      expected |= 32'(model.get(cnt_name(2 + k), c)) << (8 * k);
      if (!model.is_open(cnt_name(2 + k), c)) begin
        mask |= 32'hFF << (8 * k);
      end
    end
    expect_read(channel_addr(c, `MTK_REG_CH_ABT_CNT), expected, 0,
                {"ABT_CNT after clear ", where}, c, mask);
  endtask

  task check_irq_model(string where);
    reset_ctl.wait_cycles(3);
    model.advance(source.beats_sent, source.beats_sent + 1);
    if (!model.status_open()) begin
      mtk_report::check_value(-1, {"irq ", where}, |(model.status() & model.irq_enable),
                              env.irq_level());
    end
  endtask

  // ==========================================================================
  // Frame counters over a stimulus folder
  // ==========================================================================
  // VARIANT selects what the test adds to the folder: nothing, a cut of the
  // second frame of channels 0 and 2 (squelch lost, abort by timeout), a
  // stalled sink with channel 1 off (frame 2 of channel 0 finds both pages
  // taken), or the second frame of every channel taken as slipped, for a
  // folder that turns its carrier phase by two cycles.
  task frame_counters(string variant);
    string  stim_dir;
    longint spacing;
    longint release_beat;
    int     dropped_frame;
    longint next_check;
    bit     done;

    if (!$value$plusargs("stim_dir=%s", stim_dir)) begin
      mtk_report::fail(-1, "+stim_dir of a frame counter test", "given", "missing");
      return;
    end
    env.prepare_stimulus(stim_dir);
    load_config({stim_dir, "/config.txt"});
    load_channels();

    dropped_frame = -1;
    release_beat  = -1;
    if (variant == "timeout") begin
      foreach (channels[k]) begin
        int index;
        int order;
        if (channels[k] % 2 != 0) begin
          continue;
        end
        order = 0;
        foreach (env.scoreboard.sent[i]) begin
          mtk_frame frame;
          frame = env.scoreboard.sent[i];
          if (frame.channel != channels[k]) begin
            continue;
          end
          if (order == 1) begin
            cut_first[frame.channel] = global_beat(frame.channel, frame.sync_end_beat +
                                                   60 * (4 << frame.rate));
            cut_last[frame.channel] = global_beat(frame.channel, frame.sync_end_beat +
                                                  (34 + 8 * frame.length) * (4 << frame.rate));
          end
          order++;
        end
      end
    end else if (variant == "page") begin
      channel_off[1] = 1'b1;
      dropped_frame = 2;
      foreach (env.scoreboard.sent[i]) begin
        mtk_frame frame;
        int       order;
        frame = env.scoreboard.sent[i];
        order = 0;
        for (int k = 0; k < i; k++) begin
          order += env.scoreboard.sent[k].channel == frame.channel;
        end
        if (frame.channel == 0 && order == dropped_frame) begin
          release_beat = global_beat(0, frame.sync_end_beat + 24 * (4 << frame.rate));
        end
      end
      env.scoreboard.sink_throttled = 1'b1;
      env.sink.stall_at  = mtk_report::now();
      env.sink.stall_len = 64'h7FFF_FFFF_FFFF;
    end
    plan_frames(dropped_frame, release_beat, (variant == "slip") ? 1 : -1);

    model.irq_enable = 3'h7;
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE");
    spacing = 24 * 4 * channels.size();
    done    = 1'b0;
    fork
      begin
        play(stim_dir);
        done = 1'b1;
      end
      begin
        next_check = spacing;
        while (!done) begin
          reset_ctl.wait_cycles(1);
          if (release_beat >= 0 && source.beats_sent >= release_beat && env.sink.stall_len >
              64'h7FFF_0000_0000) begin
            env.sink.stall_len = mtk_report::now() - env.sink.stall_at;
            mtk_report::note($sformatf("sink released at beat %0d", source.beats_sent));
          end
          if (source.beats_sent >= next_check && !done) begin
            checkpoint(1'b1, $sformatf("at beat %0d", source.beats_sent));
            next_check += spacing;
          end
        end
      end
    join
    env.drain(4096);

    // Every change has happened
    model.advance(64'h7FFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF);
    checkpoint(1'b0, "at the end");
    mtk_report::note($sformatf({"%0d checkpoints, %0d fields compared (%0d not 0), %0d bits ",
                                "cleared, %0d events"}, model.checkpoints, model.compared,
                               model.nonzero, model.cleared, model.events.size()));
    foreach (channels[k]) begin
      mtk_report::note($sformatf({"channel %0d at the end: CRC_CNT %0d OVR_CNT %0d ABT_CNT ",
                                  "length %0d timeout %0d slip %0d clear %0d"}, channels[k],
                                 model.get("CRC_CNT", channels[k]),
                                 model.get("OVR_CNT", channels[k]),
                                 model.get("ABT_LENGTH", channels[k]),
                                 model.get("ABT_TIMEOUT", channels[k]),
                                 model.get("ABT_SLIP", channels[k]),
                                 model.get("ABT_CLEAR", channels[k])));
    end
    mtk_report::note($sformatf("FRAMES_OUT %0d FRAMES_LOST %0d", model.get("FRAMES_OUT", -1),
                               model.get("FRAMES_LOST", -1)));
    foreach (env.scoreboard.sent[i]) begin
      bit expected;
      expected = !env.scoreboard.is_absent(i);
      mtk_report::check_value(env.scoreboard.sent[i].channel,
                              $sformatf("frame sent at beat %0d delivered",
                                        env.scoreboard.sent[i].start_beat), expected,
                              env.scoreboard.sent[i].matched);
    end
    for (int c = 0; c < num_channels; c++) begin
      if (rank.exists(c)) begin
        continue;
      end
      for (int r = 0; r < CNT_REGS; r++) begin
        expect_read(channel_addr(c, register_offset(r)), 0, 0,
                    "counter of a channel without traffic", c);
      end
    end
  endtask

  // ==========================================================================
  // Input overrun on every beat of a channel
  // ==========================================================================
  // One beat leaves the full FIFO every 16 clocks. The testbench finds the
  // cycle at which LEVELS drops, then sends in each period a filler beat 3
  // clocks after it, which takes the freed place, and overrun beats from 5 to
  // 10 clocks after it, which all meet a full FIFO. Register accesses are made
  // only in quiet periods, from 5 clocks after the drop, so that no access
  // lands within 5 clocks of an overrun.
  localparam int FILL_AT       = 3;
  localparam int OVERRUN_FIRST = 5;
  localparam int OVERRUN_LAST  = 10;
  localparam int ACCESS_AT     = 5;
  localparam int ACCESS_LAST   = 18;

  function longint period_start(longint cycle);
    return period_base + ((cycle - period_base) / `MTK_SLOT_CYCLES) * `MTK_SLOT_CYCLES;
  endfunction

  // Sends one beat at the given cycle, which must not have passed
  task send_at(longint cycle, int channel);
    while (reset_ctl.cycle() < cycle - 1) begin
      source.idle(1);
    end
    source.send(7'(channel), 32'h0);
    if (reset_ctl.cycle() != cycle) begin
      mtk_report::fail(channel, "beat transfer cycle of the overrun pattern",
                       $sformatf("%0d", cycle), $sformatf("%0d", reset_ctl.cycle()));
    end
  endtask

  task find_period();
    bit [31:0] levels;
    longint    setup;
    int        previous_level;
    longint    drops[$];
    previous_level = -1;
    repeat (24) begin
      read_field(`MTK_REG_LEVELS, levels);
      setup = apb.complete_cycle - 2;
      if (previous_level >= 0 && levels[8:0] < previous_level) begin
        drops.push_back(setup);
      end
      if (previous_level >= 0 && (levels[8:0] + 1 < previous_level || levels[8:0] >
                                  previous_level)) begin
        mtk_report::fail(-1, "LEVELS change between back-to-back reads", "0 or -1",
                         $sformatf("%0d", int'(levels[8:0]) - previous_level));
      end
      previous_level = levels[8:0];
    end
    if (drops.size() < 2) begin
      mtk_report::fail(-1, "FIFO departures seen in 24 reads", ">= 2",
                       $sformatf("%0d", drops.size()));
      period_base = reset_ctl.cycle();
      return;
    end
    for (int k = 1; k < drops.size(); k++) begin
      if (drops[k] - drops[k-1] < 14 || drops[k] - drops[k-1] > 18) begin
        mtk_report::fail(-1, "clocks between FIFO departures", "16 +- 2",
                         $sformatf("%0d", drops[k] - drops[k-1]));
      end
    end
    period_base = drops[$];
    mtk_report::note($sformatf("FIFO departures seen at cycles %p, level %0d", drops,
                               previous_level));
  endtask

  function bit quiet_period(longint base);
    return pattern_quiet || ((base - period_base) / `MTK_SLOT_CYCLES) % 2 == 1;
  endfunction

  // Beats of the pattern until pattern_stop, one period at a time. The first
  // three periods top the FIFO up with filler beats.
  task run_pattern();
    longint base;
    int     next_channel;
    base         = period_start(reset_ctl.cycle()) + 2 * `MTK_SLOT_CYCLES;
    next_channel = 0;
    while (!pattern_stop) begin
      if (pattern_periods < 3) begin
        for (int t = FILL_AT; t <= OVERRUN_LAST; t++) begin
          send_at(base + t, filler);
        end
      end else begin
        send_at(base + FILL_AT, filler);
      end
      if (pattern_periods >= 3 && !quiet_period(base)) begin
        for (int t = OVERRUN_FIRST; t <= OVERRUN_LAST; t++) begin
          int c;
          next_channel = (next_channel + 1) % overrun_channels.size();
          c = overrun_channels[next_channel];
          send_at(base + t, c);
          overrun_beats++;
          if (overrun_model[c] < 64'hFFFF) begin
            overrun_model[c]++;
          end
          overrun_pend[c] = 1'b1;
        end
      end
      pattern_periods++;
      base += `MTK_SLOT_CYCLES;
    end
  endtask

  // Waits for the next quiet period and returns at its access cycle
  task wait_access_slot();
    longint base;
    forever begin
      base = period_start(reset_ctl.cycle());
      if (pattern_periods >= 4 && quiet_period(base) && reset_ctl.cycle() == base + ACCESS_AT - 1)
      begin
        return;
      end
      reset_ctl.wait_cycles(1);
    end
  endtask

  // Checks that an access stayed inside its quiet period
  function void check_access_slot(longint start, string what);
    longint base;
    base = period_start(start);
    if (reset_ctl.cycle() > base + ACCESS_LAST) begin
      mtk_report::fail(-1, {what, " completion cycle within the quiet period"},
                       $sformatf("<= %0d", base + ACCESS_LAST),
                       $sformatf("%0d", reset_ctl.cycle()));
    end
  endfunction

  task timed_read(bit [15:0] addr, output bit [31:0] data, input string what);
    longint start;
    wait_access_slot();
    start = reset_ctl.cycle();
    read_field(addr, data);
    check_access_slot(start, what);
  endtask

  task timed_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, string what);
    longint start;
    wait_access_slot();
    start = reset_ctl.cycle();
    expect_write(addr, data, 0, what, -1, strb);
    check_access_slot(start, what);
  endtask

  // One random access under traffic, checked against the model
  task overrun_access();
    int        choice;
    int        c;
    bit [31:0] data;
    bit [31:0] expected;
    c = overrun_channels[$urandom_range(overrun_channels.size() - 1)];
    choice = $urandom_range(5);
    if (!allow_clear && choice == 2) begin
      choice = 0;
    end
    case (choice)
      0, 1: begin
        timed_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), data, "OVR_CNT read");
        mtk_report::check_value(c, "OVR_CNT under overrun", overrun_model[c], data);
      end
      2: begin
        data    = $urandom;
        data[0] = 1'b1;
        timed_write(channel_addr(c, `MTK_REG_CH_OVR_CNT), data, 4'h1 | 4'($urandom),
                    "OVR_CNT clear under overrun");
        overrun_model[c] = 0;
      end
      3: begin
        timed_read(16'(`MTK_REG_OVR_PEND + 4 * (c / 32)), data, "OVR_PEND read");
        mtk_report::check_value(c, "OVR_PEND bit under overrun", overrun_pend[c], data[c%32]);
      end
      4: begin
        timed_write(16'(`MTK_REG_OVR_PEND + 4 * (c / 32)), 32'(1) << (c % 32), 4'hF,
                    "OVR_PEND clear under overrun");
        overrun_pend[c] = 1'b0;
      end
      default: begin
        timed_read(`MTK_REG_LEVELS, data, "LEVELS read");
        mtk_report::check_value(-1, "input FIFO level in a quiet period", `MTK_FIFO_DEPTH,
                                data[8:0]);
        timed_read(`MTK_REG_IRQ_STATUS, data, "IRQ_STATUS read");
        expected = 0;
        foreach (overrun_pend[k]) begin
          expected |= overrun_pend[k];
        end
        mtk_report::check_value(-1, "IRQ_STATUS overrun bit under overrun", expected, data[2]);
        mtk_report::check_value(-1, "irq under overrun", expected, env.irq_level());
      end
    endcase
  endtask

  // Every channel of the pattern, with the overrun beats paused
  task overrun_bulk_check(string where, int level = `MTK_FIFO_DEPTH);
    bit [31:0] data;
    bit [31:0] expected;
    pattern_quiet = 1'b1;
    reset_ctl.wait_cycles(3 * `MTK_SLOT_CYCLES);
    for (int c = 0; c < num_channels; c++) begin
      read_field(channel_addr(c, `MTK_REG_CH_OVR_CNT), data);
      mtk_report::check_value(c, {"OVR_CNT ", where}, overrun_model.exists(c) ?
                              overrun_model[c] : 0, data);
    end
    for (int w = 0; w < words_used(); w++) begin
      expected = 0;
      for (int k = 0; k < 32; k++) begin
        if (overrun_pend.exists(32 * w + k)) begin
          expected[k] = overrun_pend[32*w+k];
        end
      end
      read_field(16'(`MTK_REG_OVR_PEND + 4 * w), data);
      mtk_report::check_value(-1, $sformatf("OVR_PEND%0d %s", w, where), expected, data);
    end
    // Between the departure at phase 0 and the filler beat the level is one
    // below full, and this read is not placed in the period
    read_field(`MTK_REG_LEVELS, data);
    if (data[8:0] > level || data[8:0] + ((level != 0) ? 1 : 0) < level) begin
      mtk_report::fail(-1, {"input FIFO level ", where}, (level != 0) ? $sformatf(
                       "%0d or %0d", level - 1, level) : "0", $sformatf("%0d", data[8:0]));
    end
    pattern_quiet = 1'b0;
  endtask

  task overrun_phase(int accesses, string where);
    repeat (accesses) begin
      overrun_access();
    end
    overrun_bulk_check(where);
  endtask

  task input_overrun();
    bit [31:0] data;
    int        single;

    filler = random_channel();
    single = (filler + 1 + $urandom_range(num_channels - 2)) % num_channels;
    for (int c = 0; c < num_channels; c++) begin
      expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", c);
      overrun_model[c] = 0;
      overrun_pend[c]  = 1'b0;
    end
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h4, 0, "IRQ_ENABLE overrun");

    // Full FIFO, then the departure cycle. The filler overruns while it fills
    // the FIFO, so its count is read, checked loosely and cleared later.
    source.burst(7'(filler), 300);
    find_period();
    pattern_stop    = 1'b0;
    pattern_quiet   = 1'b0;
    pattern_periods = 0;
    overrun_channels.delete();
    overrun_channels.push_back(single);
    fork
      run_pattern();
    join_none

    // Filler count after the fill, then cleared under traffic
    timed_read(channel_addr(filler, `MTK_REG_CH_OVR_CNT), data, "filler OVR_CNT");
    if (data < 300 - `MTK_FIFO_DEPTH - 300 / `MTK_SLOT_CYCLES - 2 || data > 300 -
        `MTK_FIFO_DEPTH + 16) begin
      mtk_report::fail(filler, "OVR_CNT after the fill and top-up", "24 to 60",
                       $sformatf("%0d", data));
    end
    timed_write(channel_addr(filler, `MTK_REG_CH_OVR_CNT), 32'h1, 4'hF, "filler OVR_CNT clear");
    timed_write(16'(`MTK_REG_OVR_PEND + 4 * (filler / 32)), 32'(1) << (filler % 32), 4'hF,
                "filler OVR_PEND clear");

    // One channel
    overrun_phase(120, "after overruns of one channel");

    // Every other channel in turn
    overrun_channels.delete();
    for (int c = 0; c < num_channels; c++) begin
      if (c != filler) begin
        overrun_channels.push_back(c);
      end
    end
    overrun_phase(240, "after overruns of every channel");

    // One channel to saturation, then a clear under traffic
    overrun_channels.delete();
    overrun_channels.push_back(single);
    allow_clear = 1'b0;
    while (overrun_model[single] < 64'hFFFF) begin
      overrun_access();
    end
    repeat (40) begin
      overrun_access();
    end
    overrun_bulk_check("at saturation");
    allow_clear = 1'b1;
    timed_write(channel_addr(single, `MTK_REG_CH_OVR_CNT), 32'h1, 4'h1,
                "OVR_CNT clear at saturation");
    overrun_model[single] = 0;
    overrun_phase(40, "after a clear at saturation");

    pattern_stop = 1'b1;
    reset_ctl.wait_cycles(2 * `MTK_SLOT_CYCLES);
    wait_fifo_empty();
    overrun_bulk_check("after the traffic", 0);
    mtk_report::note($sformatf("input_overrun: %0d overrun beats in %0d periods", overrun_beats,
                               pattern_periods));

    // Pending bits cleared, the line falls
    for (int w = 0; w < words_used(); w++) begin
      expect_write(16'(`MTK_REG_OVR_PEND + 4 * w), 32'hFFFF_FFFF, 0, "OVR_PEND clear");
    end
    expect_read(`MTK_REG_IRQ_STATUS, 0, 0, "IRQ_STATUS after clears");
    check_irq(0, "after clears");
  endtask

  // ==========================================================================
  // Slot phase and access timing
  // ==========================================================================
  localparam int OP_FIRST       = 5;
  localparam int OP_SECOND      = 13;
  localparam int MAX_WAIT_STATE = 9;

  longint reset_end;
  int     accesses_timed;
  int     longest_wait;
  int     wait_count[int];

  // Reset pulse whose end starts the slot phase count
  task restart(int length = 2);
    reset_ctl.pulse(length);
    reset_end = mtk_report::now();
  endtask

  // Phase of the cycle that ends at the given edge
  function int phase_of(longint at);
    longint offset;
    offset = at - reset_end - 1;
    return int'(((offset % `MTK_SLOT_CYCLES) + `MTK_SLOT_CYCLES) % `MTK_SLOT_CYCLES);
  endfunction

  // Completion edge of an access whose access phase begins in the cycle that
  // ends at edge ACCESS
  function longint completion_of(longint access);
    longint op;
    op = access;
    while (phase_of(op) != OP_FIRST && phase_of(op) != OP_SECOND) begin
      op++;
    end
    return op + 2;
  endfunction

  function void check_timing(string what);
    longint expected;
    expected = completion_of(apb.setup_cycle + 1);
    accesses_timed++;
    wait_count[apb.wait_states]++;
    if (apb.wait_states > longest_wait) begin
      longest_wait = apb.wait_states;
    end
    if (apb.complete_cycle != expected) begin
      mtk_report::fail(-1, $sformatf("completion cycle of %s, access phase from phase %0d", what,
                                     phase_of(apb.setup_cycle + 1)),
                       $sformatf("%0d (phase %0d)", expected, phase_of(expected)),
                       $sformatf("%0d (phase %0d)", apb.complete_cycle,
                                 phase_of(apb.complete_cycle)));
    end
    if (apb.wait_states > MAX_WAIT_STATE) begin
      mtk_report::fail(-1, {"wait states of ", what}, "<= 9", $sformatf("%0d", apb.wait_states));
    end
  endfunction

  task timed_check_read(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask, string what,
                        int channel = -1, bit slverr_expected = 1'b0);
    bit [31:0] data;
    bit        slverr;
    apb.read(addr, data, slverr);
    check_timing(what);
    mtk_report::check_value(channel, $sformatf("%s read at 0x%04h", what, addr), expected & mask,
                            data & mask);
    mtk_report::check_value(channel, $sformatf("%s pslverr at 0x%04h", what, addr),
                            slverr_expected, slverr);
  endtask

  task timed_write_ok(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, string what,
                      bit slverr_expected = 1'b0);
    bit slverr;
    apb.write(addr, data, slverr, strb);
    check_timing(what);
    mtk_report::check_value(-1, $sformatf("%s pslverr at 0x%04h", what, addr), slverr_expected,
                            slverr);
  endtask

  // Waits until the edge before the given one, so that a drive made next is
  // sampled at that edge
  task wait_edge_before(longint at);
    while (mtk_report::now() < at - 1) begin
      reset_ctl.wait_cycles(1);
    end
  endtask

  // Next edge that ends a cycle of the given phase, at or after FROM
  function longint next_phase(longint from, int phase);
    longint at;
    at = from;
    while (phase_of(at) != phase) begin
      at++;
    end
    return at;
  endfunction

  // ==========================================================================
  // Overrun on every beat, counted to the cycle
  // ==========================================================================
  // Each slot carries a filler beat at phase 1, which takes the place that the
  // departure at phase 0 freed, and overrun beats at phases 2 to 15, which all
  // meet a full FIFO. A read or clear with completion cycle C covers the
  // overruns of beats transferred up to C - 4. Phase 0 carries no beat, because
  // the datasheet does not say whether a beat that arrives while another leaves
  // meets a full FIFO.
  localparam int RECENT_KEPT = 32;

  longint ovr_total[int];
  longint ovr_recent[int][$];
  longint ovr_base[int];
  longint pend_set_base[int];
  longint pend_clear_base[int];
  bit     every_active;
  bit     every_stop;
  longint every_slots;

  function void log_overrun(int c, longint at);
    ovr_total[c]++;
    ovr_recent[c].push_back(at);
    if (ovr_recent[c].size() > RECENT_KEPT) begin
      void'(ovr_recent[c].pop_front());
    end
  endfunction

  // Overruns of beats transferred up to the given edge, which must be recent
  function longint overruns_until(int c, longint at);
    longint count;
    count = ovr_total[c];
    foreach (ovr_recent[c][k]) begin
      if (ovr_recent[c][k] > at) begin
        count--;
      end
    end
    return count;
  endfunction

  function longint expected_count(int c, longint complete);
    longint count;
    count = overruns_until(c, complete - 4) - ovr_base[c];
    return (count > 64'hFFFF) ? 64'hFFFF : count;
  endfunction

  task every_beat_pattern();
    longint base;
    int     next_channel;
    int     slot;
    base         = next_phase(mtk_report::now() + 2, 0);
    next_channel = 0;
    slot         = 0;
    while (!every_stop) begin
      for (int p = 1; p < `MTK_SLOT_CYCLES; p++) begin
        int c;
        if (p == 1 || slot < 2) begin
          c = filler;
        end else if (every_active) begin
          next_channel = (next_channel + 1) % overrun_channels.size();
          c = overrun_channels[next_channel];
        end else begin
          continue;
        end
        wait_edge_before(base + p);
        source.send(7'(c), 32'h0);
        if (mtk_report::now() != base + p) begin
          mtk_report::fail(c, "transfer at of a pattern beat", $sformatf("%0d", base + p),
                           $sformatf("%0d", mtk_report::now()));
        end
        if (c != filler) begin
          log_overrun(c, base + p);
          overrun_beats++;
        end
      end
      source.idle(1);
      slot++;
      every_slots++;
      base += `MTK_SLOT_CYCLES;
    end
  endtask

  // A pending bit is certain where no overrun falls near the op cycles of its
  // last clear and of the read, which the datasheet does not time to the cycle
  function int pend_expected(int c, longint complete);
    longint op;
    op = complete - 2;
    if (overruns_until(c, op - 4) - pend_set_base[c] > 0) begin
      return 1;
    end
    if (overruns_until(c, op + 1) - pend_clear_base[c] == 0) begin
      return 0;
    end
    return -1;
  endfunction

  task every_access(bit allow_clears);
    int        c;
    int        choice;
    bit [31:0] data;
    bit        slverr;
    bit [31:0] expected;
    bit [31:0] mask;
    bit [3:0]  strb;

    c      = overrun_channels[$urandom_range(overrun_channels.size() - 1)];
    choice = $urandom_range(9);
    if (!allow_clears && (choice == 3 || choice == 7)) begin
      choice = 0;
    end
    case (choice)
      0, 1, 2: begin
        apb.read(channel_addr(c, `MTK_REG_CH_OVR_CNT), data, slverr);
        check_timing("OVR_CNT read");
        mtk_report::check_value(c, $sformatf("OVR_CNT read completing at %0d", apb.complete_cycle),
                                expected_count(c, apb.complete_cycle), data);
      end
      3: begin
        data    = $urandom;
        data[0] = 1'b1;
        strb    = 4'h1 | 4'($urandom);
        apb.write(channel_addr(c, `MTK_REG_CH_OVR_CNT), data, slverr, strb);
        check_timing("OVR_CNT clear");
        ovr_base[c] = overruns_until(c, apb.complete_cycle - 4);
      end
      4: begin
        data    = $urandom;
        strb    = 4'($urandom);
        if (strb[0]) begin
          data[0] = 1'b0;
        end
        apb.write(channel_addr(c, `MTK_REG_CH_OVR_CNT), data, slverr, strb);
        check_timing("OVR_CNT write without clear");
      end
      5: begin
        timed_check_read(`MTK_REG_LEVELS, `MTK_FIFO_DEPTH, 32'h0000_01FF,
                         "LEVELS with the FIFO full");
      end
      6: begin
        apb.read(16'(`MTK_REG_OVR_PEND + 4 * (c / 32)), data, slverr);
        check_timing("OVR_PEND read");
        expected = 0;
        mask     = 0;
        for (int k = 0; k < 32; k++) begin
          int state;
          if (32 * (c / 32) + k >= num_channels) begin
            mask[k] = 1'b1;
            continue;
          end
          state = pend_expected(32 * (c / 32) + k, apb.complete_cycle);
          if (state >= 0) begin
            mask[k]     = 1'b1;
            expected[k] = state[0];
          end
        end
        mtk_report::check_value(-1, $sformatf("OVR_PEND%0d under overrun", c / 32),
                                expected & mask, data & mask);
      end
      7: begin
        apb.write(16'(`MTK_REG_OVR_PEND + 4 * (c / 32)), 32'(1) << (c % 32), slverr);
        check_timing("OVR_PEND clear");
        pend_set_base[c]   = overruns_until(c, apb.complete_cycle - 2 - 1);
        pend_clear_base[c] = overruns_until(c, apb.complete_cycle - 2 - 4);
      end
      8: begin
        apb.read(channel_addr(filler, `MTK_REG_CH_OVR_CNT), data, slverr);
        check_timing("OVR_CNT read of the filler");
        mtk_report::check_value(filler, "OVR_CNT of the filler channel",
                                expected_count(filler, apb.complete_cycle), data);
      end
      default: begin
        int other;
        other = random_channel();
        apb.read(channel_addr(other, `MTK_REG_CH_OVR_CNT), data, slverr);
        check_timing("OVR_CNT read of any channel");
        mtk_report::check_value(other, "OVR_CNT of any channel",
                                expected_count(other, apb.complete_cycle), data);
      end
    endcase
    if (slverr) begin
      mtk_report::fail(c, "pslverr of an access under overrun", "0", "1");
    end
  endtask

  // Every channel, with no overrun beat in flight
  task every_bulk_check(string where);
    bit [31:0] data;
    bit [31:0] expected;
    bit        saved;
    saved        = every_active;
    every_active = 1'b0;
    reset_ctl.wait_cycles(2 * `MTK_SLOT_CYCLES);
    for (int c = 0; c < num_channels; c++) begin
      apb.read_ok(channel_addr(c, `MTK_REG_CH_OVR_CNT), data);
      check_timing("OVR_CNT read");
      mtk_report::check_value(c, {"OVR_CNT ", where}, expected_count(c, apb.complete_cycle), data);
    end
    for (int w = 0; w < words_used(); w++) begin
      apb.read_ok(16'(`MTK_REG_OVR_PEND + 4 * w), data);
      check_timing("OVR_PEND read");
      expected = 0;
      for (int k = 0; k < 32 && 32 * w + k < num_channels; k++) begin
        expected[k] = pend_expected(32 * w + k, apb.complete_cycle) == 1;
      end
      mtk_report::check_value(-1, $sformatf("OVR_PEND%0d %s", w, where), expected, data);
    end
    every_active = saved;
  endtask

  task overrun_every_beat();
    bit [31:0] data;
    int        single;
    int        previous;
    int        level;
    longint    op;

    restart();
    filler = random_channel();
    single = (filler + 1 + $urandom_range(num_channels - 2)) % num_channels;
    for (int c = 0; c < num_channels; c++) begin
      timed_write_ok(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 0), 4'hF, "CFG enable");
      ovr_total[c]       = 0;
      ovr_base[c]        = 0;
      pend_set_base[c]   = 0;
      pend_clear_base[c] = 0;
    end
    timed_write_ok(`MTK_REG_IRQ_ENABLE, 32'h4, 4'hF, "IRQ_ENABLE");

    // Full FIFO, then one departure per slot at phase 0, seen by reads whose
    // op cycles fall at phases 5 and 13
    source.burst(7'(filler), 300);
    previous = -1;
    repeat (12) begin
      apb.read_ok(`MTK_REG_LEVELS, data);
      check_timing("LEVELS read");
      op    = apb.complete_cycle - 2;
      level = data[8:0];
      if (previous >= 0) begin
        mtk_report::check_value(-1, $sformatf("FIFO level change up to the op cycle at phase %0d",
                                              phase_of(op)), (phase_of(op) == OP_FIRST) ? -1 : 0,
                                level - previous);
      end
      previous = level;
    end

    // The filler overruns while it fills and tops up. Its count is read
    // loosely and cleared, and it never overruns again.
    overrun_channels.delete();
    overrun_channels.push_back(single);
    every_active = 1'b0;
    every_stop   = 1'b0;
    fork
      every_beat_pattern();
    join_none
    reset_ctl.wait_cycles(4 * `MTK_SLOT_CYCLES);
    apb.read_ok(channel_addr(filler, `MTK_REG_CH_OVR_CNT), data);
    if (data < 20 || data > 80) begin
      mtk_report::fail(filler, "OVR_CNT of the filler after the fill", "20 to 80",
                       $sformatf("%0d", data));
    end
    apb.write_ok(channel_addr(filler, `MTK_REG_CH_OVR_CNT), 32'h1);
    apb.write_ok(16'(`MTK_REG_OVR_PEND + 4 * (filler / 32)), 32'(1) << (filler % 32));
    every_bulk_check("after the fill");

    // One channel, a long burst
    every_active = 1'b1;
    repeat (600) begin
      every_access(1'b1);
    end
    every_bulk_check("after overruns of one channel");

    // Every other channel in turn
    overrun_channels.delete();
    for (int c = 0; c < num_channels; c++) begin
      if (c != filler) begin
        overrun_channels.push_back(c);
      end
    end
    repeat (1500) begin
      every_access(1'b1);
    end
    every_bulk_check("after overruns of every channel");

    // One channel to saturation, read throughout, then cleared
    overrun_channels.delete();
    overrun_channels.push_back(single);
    while (expected_count(single, mtk_report::now()) < 64'hFFFF) begin
      every_access(1'b0);
    end
    repeat (200) begin
      every_access(1'b0);
    end
    every_bulk_check("at saturation");
    repeat (400) begin
      every_access(1'b1);
    end

    every_stop = 1'b1;
    reset_ctl.wait_cycles(2 * `MTK_SLOT_CYCLES);
    wait_fifo_empty();
    every_bulk_check("after the traffic");
    mtk_report::note($sformatf({"overrun_every_beat: %0d overrun beats in %0d slots, %0d ",
                                "accesses, longest wait %0d"}, overrun_beats, every_slots,
                               accesses_timed, longest_wait));
  endtask

  // ==========================================================================
  // Reset in mid-access
  // ==========================================================================
  // The reset falls at each cycle of an access, from its setup phase to its
  // completion. The access is carried out once after reset, completing at
  // phase 7, and an access set up in the first cycle after reset completes
  // at the same phase.
  task reset_mid_access();
    bit [31:0] data;
    bit        slverr;
    bit [31:0] value;
    longint    setup;
    longint    complete;
    int        span;

    restart();
    for (int trial = 0; trial < 48; trial++) begin
      int  offset;
      bit  is_write;
      int  length;
      int  c;
      c        = random_channel();
      is_write = trial % 2 == 0;
      length   = 1 + $urandom_range(4);
      value    = 32'($urandom_range(1, 7));

      // A known value before, so that the reset is seen
      timed_write_ok(`MTK_REG_IRQ_ENABLE, 32'(7 - value[2:0]) | 32'h1, 4'hF, "IRQ_ENABLE");
      if (trial % 4 < 2) begin
        timed_write_ok(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(0, 2), 4'hF, "CFG");
      end

      // Access started at a random phase, reset after OFFSET edges
      reset_ctl.wait_cycles($urandom_range(15));
      setup  = mtk_report::now() + 1;
      span   = int'(completion_of(setup + 1) - setup);
      offset = 1 + trial / 2 % span;
      fork
        begin
          if (trial % 4 < 2) begin
            if (is_write) begin
              apb.write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 1), slverr);
            end else begin
              apb.read(channel_addr(c, `MTK_REG_CH_CFG), data, slverr);
            end
          end else if (is_write) begin
            apb.write(`MTK_REG_IRQ_ENABLE, value, slverr);
          end else begin
            apb.read(`MTK_REG_IRQ_ENABLE, data, slverr);
          end
          complete = mtk_report::now();
        end
        begin
          reset_ctl.wait_cycles(offset - 1);
          restart(length);
        end
      join
      mtk_report::check_value(-1, "pslverr of an access held over reset", 0, slverr);

      // Carried out as if its access phase began in the first cycle after reset
      if (complete != reset_end + 8) begin
        mtk_report::fail(c, $sformatf("completion of an access reset %0d edges after setup",
                                      offset), $sformatf("%0d (phase 7)", reset_end + 8),
                         $sformatf("%0d", complete));
      end
      if (trial % 4 < 2) begin
        if (!is_write) begin
          mtk_report::check_value(c, "CFG read held over reset", `MTK_CFG_RESET, data);
        end
        timed_check_read(channel_addr(c, `MTK_REG_CH_CFG), is_write ? cfg_word(1, 1) :
                         `MTK_CFG_RESET, 32'hFFFF_FFFF, "CFG after reset", c);
        timed_check_read(channel_addr(c, `MTK_REG_CH_STATUS), is_write ? 32'h30 : 32'h00,
                         32'h0000_0078, "STATUS after reset", c);
      end else begin
        if (!is_write) begin
          mtk_report::check_value(-1, "IRQ_ENABLE read held over reset", 0, data);
        end
        timed_check_read(`MTK_REG_IRQ_ENABLE, is_write ? value : 32'h0, 32'hFFFF_FFFF,
                         "IRQ_ENABLE after reset");
      end

      // A new access in the first cycle after a reset
      restart(length);
      timed_check_read(`MTK_REG_IRQ_ENABLE, 0, 32'hFFFF_FFFF, "IRQ_ENABLE first after reset");
      if (apb.complete_cycle != reset_end + 8) begin
        mtk_report::fail(-1, "completion of an access set up in the first cycle after reset",
                         $sformatf("%0d", reset_end + 8), $sformatf("%0d", apb.complete_cycle));
      end
      restart(length);
      fork
        timed_write_ok(`MTK_REG_IRQ_ENABLE, value, 4'hF, "IRQ_ENABLE first after reset");
        source.send(7'(c), 32'h1);
      join
      timed_check_read(`MTK_REG_IRQ_ENABLE, value, 32'hFFFF_FFFF, "IRQ_ENABLE written first");
      timed_check_read(`MTK_REG_LEVELS, 0, 32'h0000_01FF,
                       "LEVELS after a beat of a disabled channel");
    end
    mtk_report::note($sformatf("reset_mid_access: %0d accesses timed, longest wait %0d",
                               accesses_timed, longest_wait));
  endtask

  // ==========================================================================
  // APB at full rate during traffic
  // ==========================================================================
  // Back-to-back accesses of every kind while a stimulus folder plays. Every
  // read is compared with the register model, except fields whose next change
  // may fall inside the access, and every access must complete in the cycle
  // that its start phase gives.
  bit [31:0] cfg_model[int];

  task full_rate_access();
    int        choice;
    int        c;
    int        s;
    int        w;
    longint    first;
    bit [31:0] data;
    bit        slverr;
    bit [31:0] mask;
    bit [31:0] expected;
    bit [2:0]  status;
    bit [15:0] addr;

    c      = (random_channel() % 4 == 0) ? random_channel() :
        channels[$urandom_range(channels.size() - 1)];
    if (!cfg_model.exists(c)) begin
      cfg_model[c] = `MTK_CFG_RESET;
    end
    choice = $urandom_range(11);
    first  = source.beats_sent;
    case (choice)
      0: begin
        case ($urandom_range(2))
          0:       timed_check_read(`MTK_REG_ID, `MTK_ID_VALUE, 32'hFFFF_FFFF, "ID");
          1:       timed_check_read(`MTK_REG_VERSION, `MTK_VERSION_VALUE, 32'hFFFF_FFFF, "VERSION");
          default: timed_check_read(`MTK_REG_PARAM, 32'(num_channels & 8'hFF), 32'hFF, "PARAM");
        endcase
      end
      1: begin
        data = $urandom;
        timed_write_ok(`MTK_REG_IRQ_ENABLE, data, 4'hF, "IRQ_ENABLE");
        model.irq_enable = data[2:0];
        timed_check_read(`MTK_REG_IRQ_ENABLE, 32'(model.irq_enable), 32'hFFFF_FFFF, "IRQ_ENABLE");
      end
      2: timed_check_read(channel_addr(c, `MTK_REG_CH_CFG), cfg_model[c], 32'hFFFF_FFFF, "CFG", c);
      3: begin
        // Only CRC_DROP changes on a channel with traffic, which no clean frame sees
        if (rank.exists(c)) begin
          data = cfg_model[c] ^ (32'($urandom_range(1)) << `MTK_CFG_CRC_DROP);
        end else begin
          data    = $urandom & CFG_MASK;
          data[0] = 1'b0;
          if (data[2:1] == 2'd3) begin
            data[2:1] = 2'd1;
          end
        end
        timed_write_ok(channel_addr(c, `MTK_REG_CH_CFG), data, 4'hF, "CFG");
        cfg_model[c] = data;
        crc_drop[c]  = data[`MTK_CFG_CRC_DROP];
      end
      4: begin
        expected = rank.exists(c) ? (32'(cfg_model[c][`MTK_CFG_RATE]) << 5) | 32'h10 : 32'h0;
        timed_check_read(channel_addr(c, `MTK_REG_CH_STATUS), expected, 32'h0000_0078, "STATUS",
                         c);
      end
      5: begin
        int r;
        r = $urandom_range(CNT_REGS - 1);
        apb.read(channel_addr(c, register_offset(r)), data, slverr);
        check_timing("counter read");
        model.advance(first, source.beats_sent + 1);
        for (int f = 0; f < CNT_FIELDS; f++) begin
          if (cnt_register(f) == r && !model.is_open(cnt_name(f), c)) begin
            compare(c, {cnt_name(f), " at full rate"}, model.get(cnt_name(f), c),
                    cnt_value(f, data));
          end
        end
      end
      6, 7: begin
        s = $urandom_range(PEND_FIELDS - 1);
        w = c / 32;
        apb.read(pend_addr(s, w), data, slverr);
        check_timing("pending word read");
        model.advance(first, source.beats_sent + 1);
        mask = ~model.open_mask(pend_name(s), w);
        compare(-1, $sformatf("%s%0d at full rate", pend_name(s), w),
                model.pending_word(pend_name(s), w) & mask, data & mask);
      end
      8: begin
        s = $urandom_range(PEND_FIELDS - 1);
        w = c / 32;
        model.advance(first, source.beats_sent + 8);
        mask = $urandom & ~model.open_mask(pend_name(s), w);
        timed_write_ok(pend_addr(s, w), mask, 4'hF, "pending word clear");
        for (int k = 0; k < 32; k++) begin
          if (mask[k] && 32 * w + k < num_channels) begin
            model.set(pend_name(s), 32 * w + k, 0);
          end
        end
      end
      9: begin
        apb.read(`MTK_REG_IRQ_STATUS, data, slverr);
        check_timing("IRQ_STATUS read");
        model.advance(first, source.beats_sent + 1);
        status = model.status();
        for (int k = 0; k < PEND_FIELDS; k++) begin
          if (!model.any_open(pend_name(k))) begin
            compare(-1, $sformatf("IRQ_STATUS bit %0d at full rate", k), status[k], data[k]);
          end
        end
      end
      10: begin
        case ($urandom_range(2))
          0: begin
            apb.read(`MTK_REG_FRAMES_OUT, data, slverr);
            check_timing("FRAMES_OUT read");
            model.advance(first, source.beats_sent + 1);
            if (!model.any_open("FRAMES_OUT")) begin
              compare(-1, "FRAMES_OUT at full rate", model.get("FRAMES_OUT", -1), data);
            end
          end
          1: begin
            apb.read(`MTK_REG_FRAMES_LOST, data, slverr);
            check_timing("FRAMES_LOST read");
            model.advance(first, source.beats_sent + 1);
            if (!model.any_open("FRAMES_LOST")) begin
              compare(-1, "FRAMES_LOST at full rate", model.get("FRAMES_LOST", -1), data);
            end
          end
          default: begin
            apb.read(`MTK_REG_LEVELS, data, slverr);
            check_timing("LEVELS read");
            model.advance(first, source.beats_sent + 1);
            if (!model.any_open("QUEUE")) begin
              compare(-1, "LEVELS frame queue at full rate", model.get("QUEUE", -1),
                      data[24:16]);
            end
          end
        endcase
      end
      default: begin
        // Unmapped, unaligned and read-only addresses
        case ($urandom_range(3))
          0:       addr = channel_addr(c, 5'h0C);
          1:       addr = 16'(channel_addr(c, `MTK_REG_CH_CFG) + $urandom_range(1, 3));
          2:       addr = 16'h0050 + 16'(4 * $urandom_range(16));
          default: addr = `MTK_REG_FRAMES_OUT;
        endcase
        if ($urandom_range(1) == 0 && addr != `MTK_REG_FRAMES_OUT) begin
          timed_check_read(addr, 0, 32'hFFFF_FFFF, "unmapped read", c, 1'b1);
        end else begin
          timed_write_ok(addr, $urandom, 4'hF, "refused write", 1'b1);
        end
      end
    endcase
  endtask

  task apb_full_rate();
    string  stim_dir;
    bit     done;

    if (!$value$plusargs("stim_dir=%s", stim_dir)) begin
      mtk_report::fail(-1, "+stim_dir of a full-rate test", "given", "missing");
      return;
    end
    restart();
    env.prepare_stimulus(stim_dir);
    load_config({stim_dir, "/config.txt"});
    load_channels();
    plan_frames(-1, -1);
    foreach (config_addr[k]) begin
      if (config_channel(k) >= 0 && config_addr[k][4:0] == `MTK_REG_CH_CFG) begin
        cfg_model[config_channel(k)] = config_data[k] & CFG_MASK;
      end
    end

    done = 1'b0;
    fork
      begin
        play(stim_dir);
        done = 1'b1;
      end
      begin
        wait_beat(1);
        while (!done) begin
          // A few gaps, so that accesses start at every phase
          if ($urandom_range(7) == 0) begin
            reset_ctl.wait_cycles($urandom_range(1, `MTK_SLOT_CYCLES));
          end
          full_rate_access();
        end
      end
    join
    env.drain(4096);

    model.advance(64'h7FFF_FFFF_FFFF, 64'h7FFF_FFFF_FFFF);
    checkpoint(1'b0, "at the end");
    foreach (env.scoreboard.sent[i]) begin
      mtk_report::check_value(env.scoreboard.sent[i].channel,
                              $sformatf("frame sent at beat %0d delivered",
                                        env.scoreboard.sent[i].start_beat),
                              !env.scoreboard.is_absent(i), env.scoreboard.sent[i].matched);
    end
    mtk_report::note($sformatf({"apb_full_rate: %0d accesses timed, longest wait %0d, %0d ",
                                "fields compared (%0d not 0), %0d frames delivered"},
                               accesses_timed, longest_wait, model.compared, model.nonzero,
                               env.sink.frames_seen));
    mtk_report::note($sformatf("apb_full_rate: accesses by wait states %p", wait_count));
    if (!wait_count.exists(MAX_WAIT_STATE)) begin
      mtk_report::fail(-1, "accesses with the longest wait of the datasheet", ">= 1", "0");
    end
  endtask

  // ==========================================================================
  // Configuration writes around the channel's slot
  // ==========================================================================
  // Enable: beats transferred in the completion cycle or later are accepted,
  // seen as overruns of a full FIFO.
  task enable_cycle(int c, int access_phase, int expected);
    longint access;
    longint complete;
    bit [31:0] data;

    // Full FIFO: a top-up of filler beats right after a departure
    access   = next_phase(mtk_report::now() + 24, access_phase);
    complete = completion_of(access);
    fork
      begin
        wait_edge_before(access - 1);
        timed_write_ok(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 0), 4'hF, "CFG enable");
        if (apb.complete_cycle != complete) begin
          mtk_report::fail(c, "completion of the enable", $sformatf("%0d", complete),
                           $sformatf("%0d", apb.complete_cycle));
        end
      end
      begin
        longint slot;
        slot = complete - phase_of(complete);
        for (int p = 1; p <= 4; p++) begin
          wait_edge_before(slot + p);
          source.send(7'(filler), 32'h0);
        end
        for (longint at = complete - 2; at <= complete + 1; at++) begin
          if (phase_of(at) == 0) begin
            continue;
          end
          wait_edge_before(at);
          source.send(7'(c), 32'h0);
        end
        source.idle(1);
      end
    join
    reset_ctl.wait_cycles(8);
    apb.read_ok(channel_addr(c, `MTK_REG_CH_OVR_CNT), data);
    mtk_report::check_value(c, $sformatf({"overruns of beats from 2 cycles before to 1 after ",
                                          "an enable completing at phase %0d"},
                                         phase_of(complete)), expected, data);
  endtask

  // CRC_DROP: the frame is dropped when the beat that completes its CRC uses
  // the write. Returns 1 for dropped, 0 for delivered flagged, -1 otherwise.
  bit [31:0] segment[$];

  task crc_drop_trial(int critical, int slot_offset, int access_phase, output int outcome);
    longint    base;
    bit [31:0] out_before;
    bit [31:0] lost_before;
    bit [31:0] crc_before;
    bit [31:0] out_after;
    bit [31:0] lost_after;
    bit [31:0] crc_after;
    bit [31:0] data;

    apb.write_ok(channel_addr(0, `MTK_REG_CH_CFG), cfg_word(1, 0));
    apb.write_ok(channel_addr(0, `MTK_REG_CH_CMD), 32'h1);
    base = next_phase(mtk_report::now() + 2, 0);
    for (int i = 0; i < 16; i++) begin
      wait_edge_before(base + 16 * i + 8);
      source.send(7'd0, 32'h0);
    end
    apb.read_ok(`MTK_REG_FRAMES_OUT, out_before);
    apb.read_ok(`MTK_REG_FRAMES_LOST, lost_before);
    apb.read_ok(channel_addr(0, `MTK_REG_CH_CRC_CNT), crc_before);

    // Beat i at phase 8 of slot i, so that it leaves at phase 0 of slot i + 1
    base = next_phase(mtk_report::now() + 2, 0);
    fork
      begin
        longint access;
        access = base + 16 * (critical + 1 + slot_offset) + access_phase;
        wait_edge_before(access - 1);
        apb.write_ok(channel_addr(0, `MTK_REG_CH_CFG), cfg_word(1, 0) | 32'h8);
        if (phase_of(apb.setup_cycle + 1) != access_phase) begin
          mtk_report::fail(0, "access phase start of the CRC_DROP write",
                           $sformatf("%0d", access_phase),
                           $sformatf("%0d", phase_of(apb.setup_cycle + 1)));
        end
      end
      begin
        foreach (segment[i]) begin
          wait_edge_before(base + 16 * i + 8);
          source.send(7'd0, segment[i]);
        end
        for (int i = 0; i < 64; i++) begin
          wait_edge_before(base + 16 * (segment.size() + i) + 8);
          source.send(7'd0, 32'h0);
        end
      end
    join
    reset_ctl.wait_cycles(600);
    apb.read_ok(`MTK_REG_FRAMES_OUT, out_after);
    apb.read_ok(`MTK_REG_FRAMES_LOST, lost_after);
    apb.read_ok(channel_addr(0, `MTK_REG_CH_CRC_CNT), crc_after);
    mtk_report::check_value(0, "CRC_CNT increment of a frame with a bad CRC", 1,
                            crc_after - crc_before);
    if (out_after - out_before == 1 && lost_after == lost_before) begin
      outcome = 0;
    end else if (lost_after - lost_before == 1 && out_after == out_before) begin
      outcome = 1;
    end else begin
      outcome = -1;
      mtk_report::fail(0, "outcome of a frame with a bad CRC", "delivered or dropped",
                       $sformatf("FRAMES_OUT +%0d, FRAMES_LOST +%0d", out_after - out_before,
                                 lost_after - lost_before));
    end
  endtask

  task cfg_write_slot();
    string     stim_dir;
    int        fd;
    longint    gap;
    bit [31:0] user;
    bit [31:0] data;
    longint    channel_beat;
    longint    first;
    longint    last;
    longint    estimate;
    int        outcome;
    int        critical;
    int        second;
    int        previous;
    mtk_scoreboard frames;

    restart();
    env.scoreboard.criterion = "none";

    // Enable against the beats around its completion
    filler = 0;
    second = 1 + $urandom_range(num_channels - 2);
    apb.write_ok(channel_addr(filler, `MTK_REG_CH_CFG), cfg_word(1, 0));
    source.burst(7'(filler), 300);
    enable_cycle(second, 2, 2);
    enable_cycle((second == num_channels - 1) ? 1 : second + 1, 10, 1);
    wait_fifo_empty();

    // Channel 0 beats of the second frame of the folder, which has a bad CRC
    if (!$value$plusargs("stim_dir=%s", stim_dir)) begin
      mtk_report::fail(-1, "+stim_dir of the slot test", "given", "missing");
      return;
    end
    frames = new(num_channels);
    frames.load_frames({stim_dir, "/frames.txt"});
    first = -1;
    foreach (frames.sent[i]) begin
      mtk_frame frame;
      frame = frames.sent[i];
      if (frame.channel == 0 && frame.crc_code == CRC_BAD && first < 0) begin
        first    = frame.start_beat - 40 * 4;
        last     = frame.sync_end_beat + (24 + 8 * frame.length + 12) * 4;
        estimate = frame.sync_end_beat + (24 + 8 * frame.length) * 4 + 18 - first;
      end
    end
    fd = $fopen({stim_dir, "/beats.hex"}, "r");
    channel_beat = 0;
    while (fd != 0 && $fscanf(fd, "%d %h %h", gap, user, data) == 3) begin
      if (user[6:0] != 0) begin
        continue;
      end
      if (channel_beat >= first && channel_beat <= last) begin
        segment.push_back(data);
      end
      channel_beat++;
    end
    if (fd != 0) begin
      $fclose(fd);
    end
    if (segment.size() == 0) begin
      mtk_report::fail(0, "beats of a frame with a bad CRC in the folder", "found", "none");
      return;
    end

    // A beat sent at phase 8 of an idle FIFO leaves at phase 0 of the next slot
    apb.write_ok(channel_addr(0, `MTK_REG_CH_CFG), cfg_word(1, 0));
    wait_edge_before(next_phase(mtk_report::now() + 2, 8));
    source.send(7'd0, 32'h0);
    timed_check_read(`MTK_REG_LEVELS, 1, 32'h1FF, "LEVELS before the beat leaves");
    timed_check_read(`MTK_REG_LEVELS, 0, 32'h1FF, "LEVELS after the beat leaves");

    // The beat that completes the CRC, from writes in the middle of slots
    critical = -1;
    previous = 1;
    for (int s = int'(estimate) - 12; s <= int'(estimate) + 12; s++) begin
      crc_drop_trial(s, -1, 8, outcome);
      if (outcome == 0 && previous == 1) begin
        if (critical >= 0) begin
          mtk_report::fail(0, "outcome against the beat of the CRC_DROP write",
                           "one change from dropped to delivered", "more than one");
        end
        critical = s - 1;
      end else if (outcome == 1 && previous == 0) begin
        mtk_report::fail(0, $sformatf("outcome with the write for beat %0d", s),
                         "delivered, as for the beat before", "dropped");
      end
      previous = outcome;
    end
    if (critical < int'(estimate) - 12) begin
      mtk_report::fail(0, "beat that completes the CRC within 12 beats of the estimate",
                       "found", "not found");
      return;
    end
    mtk_report::note($sformatf({"cfg_write_slot: the CRC completes at beat %0d of the segment, ",
                                "estimate %0d"},
                               critical, estimate));

    // Around the slot in which that beat leaves
    crc_drop_trial(critical, -1, 5, outcome);
    mtk_report::check_value(0, "frame dropped, write starting at phase 5 of the slot before", 1,
                            outcome);
    crc_drop_trial(critical, -1, 6, outcome);
    mtk_report::check_value(0, "frame dropped, write starting at phase 6 of the slot before", 1,
                            outcome);
    crc_drop_trial(critical, -1, 13, outcome);
    mtk_report::check_value(0, "frame dropped, write starting at phase 13 of the slot before", 1,
                            outcome);
    crc_drop_trial(critical, -1, 14, outcome);
    mtk_report::check_value(0, "frame dropped, write starting at phase 14 of the slot before", 0,
                            outcome);
    crc_drop_trial(critical, -1, 15, outcome);
    mtk_report::check_value(0, "frame dropped, write starting in the cycle before the slot", 0,
                            outcome);
    crc_drop_trial(critical, 0, 0, outcome);
    mtk_report::check_value(0, "frame dropped, write starting in the cycle the beat leaves", 0,
                            outcome);
    crc_drop_trial(critical, 0, 1, outcome);
    mtk_report::check_value(0, "frame dropped, write starting in the cycle after", 0, outcome);
  endtask


  // ==========================================================================
  // Input and page overrun of one channel in one cycle
  // ==========================================================================
  // Channel 0 of the folder plays at one beat a slot through a full FIFO: its
  // beat at phase 1 takes the place freed at phase 0, and a second beat of the
  // channel at phase 2 overruns, so that an input overrun count falls at phase
  // 3 of every slot. The sink stalls until the third frame has found both
  // pages taken, whose page overrun is counted at phase 3 of a slot too.
  task overrun_double();
    string     stim_dir;
    int        fd;
    longint    gap;
    bit [31:0] user;
    bit [31:0] data;
    bit [31:0] beats[$];
    longint    release_slot;
    longint    dummies;
    longint    base;
    bit [31:0] count;
    mtk_scoreboard frames;

    if (!$value$plusargs("stim_dir=%s", stim_dir)) begin
      mtk_report::fail(-1, "+stim_dir of the double overrun test", "given", "missing");
      return;
    end
    restart();
    env.scoreboard.criterion = "none";
    frames = new(num_channels);
    frames.load_frames({stim_dir, "/frames.txt"});
    release_slot = -1;
    foreach (frames.sent[i]) begin
      int order;
      order = 0;
      for (int k = 0; k < i; k++) begin
        order += frames.sent[k].channel == frames.sent[i].channel;
      end
      if (frames.sent[i].channel == 0 && order == 2) begin
        release_slot = frames.sent[i].sync_end_beat + 24 * 4 + `MTK_FIFO_DEPTH;
      end
    end
    fd = $fopen({stim_dir, "/beats.hex"}, "r");
    while (fd != 0 && $fscanf(fd, "%d %h %h", gap, user, data) == 3) begin
      if (user[6:0] == 0) begin
        beats.push_back(data);
      end
    end
    if (fd != 0) begin
      $fclose(fd);
    end
    if (beats.size() == 0 || release_slot < 0) begin
      mtk_report::fail(0, "channel 0 beats and third frame in the folder", "found", "missing");
      return;
    end

    filler = num_channels - 1;
    apb.write_ok(channel_addr(filler, `MTK_REG_CH_CFG), cfg_word(1, 0));
    apb.write_ok(channel_addr(0, `MTK_REG_CH_CFG), cfg_word(1, 0));
    env.sink.stall_at  = mtk_report::now();
    env.sink.stall_len = 64'h7FFF_FFFF_FFFF;
    source.burst(7'(filler), 300);
    apb.write_ok(channel_addr(filler, `MTK_REG_CH_OVR_CNT), 32'h1);
    apb.write_ok(channel_addr(0, `MTK_REG_CH_OVR_CNT), 32'h1);

    // Top-up, so that the FIFO is full whatever left during the writes
    base = next_phase(mtk_report::now() + 2, 0);
    for (int p = 1; p < `MTK_SLOT_CYCLES; p++) begin
      wait_edge_before(base + p);
      source.send(7'(filler), 32'h0);
    end
    base += `MTK_SLOT_CYCLES;

    dummies = 0;
    foreach (beats[i]) begin
      wait_edge_before(base + 1);
      source.send(7'd0, beats[i]);
      source.send(7'd0, 32'h0);
      if (mtk_report::now() != base + 2) begin
        mtk_report::fail(0, "transfer edge of the overrun beat", $sformatf("%0d", base + 2),
                         $sformatf("%0d", mtk_report::now()));
      end
      dummies++;
      if (i == release_slot) begin
        env.sink.stall_len = mtk_report::now() - env.sink.stall_at;
      end
      base += `MTK_SLOT_CYCLES;
    end
    source.idle(1);
    wait_fifo_empty();
    reset_ctl.wait_cycles(2000);

    apb.read_ok(channel_addr(0, `MTK_REG_CH_OVR_CNT), count);
    mtk_report::check_value(0, $sformatf("OVR_CNT after %0d input overruns and 1 page overrun",
                                         dummies), (dummies + 1 > 64'hFFFF) ? 64'hFFFF :
                            dummies + 1, count);
    apb.read_ok(channel_addr(filler, `MTK_REG_CH_OVR_CNT), count);
    if (count > `MTK_SLOT_CYCLES) begin
      mtk_report::fail(filler, "OVR_CNT of the filler after its top-up", "0 to 16",
                       $sformatf("%0d", count));
    end
    expect_read(`MTK_REG_FRAMES_OUT, 3, 0, "FRAMES_OUT, the third frame dropped");
    expect_read(`MTK_REG_FRAMES_LOST, 1, 0, "FRAMES_LOST, the third frame dropped");
    expect_read(channel_addr(0, `MTK_REG_CH_CRC_CNT), 2, 0, "CRC_CNT", 0);
    mtk_report::check_value(0, "frames delivered", 3, env.sink.frames_seen);
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run_named(string name, output bit known);
    known = 1'b1;
    case (name)
      "cnt_crc":           frame_counters("none");
      "cnt_abort_length":  frame_counters("none");
      "cnt_abort_clear":   frame_counters("none");
      "cnt_abort_timeout": frame_counters("timeout");
      "cnt_page_overrun":  frame_counters("page");
      "cnt_abort_slip":    frame_counters("slip");
      "cnt_input_overrun": input_overrun();
      "ovr_every_beat":    overrun_every_beat();
      "apb_full_rate":     apb_full_rate();
      "cfg_slot":          cfg_write_slot();
      "reset_mid_access":  reset_mid_access();
      "ovr_double":        overrun_double();
      default:             known = 1'b0;
    endcase
  endtask

endclass
