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
    return field == "CRC_CNT" || field == "OVR_CNT" || field == "ABT_CNT";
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
  localparam int CNT_FIELDS  = 3;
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

  static function string cnt_name(int index);
    case (index)
      0:       return "CRC_CNT";
      1:       return "OVR_CNT";
      default: return "ABT_CNT";
    endcase
  endfunction

  static function bit [4:0] cnt_offset(string field);
    case (field)
      "CRC_CNT": return `MTK_REG_CH_CRC_CNT;
      "OVR_CNT": return `MTK_REG_CH_OVR_CNT;
      default:   return `MTK_REG_CH_ABT_CNT;
    endcase
  endfunction

  // Counter that an abort of the given reason raises
  static function string abort_field(string reason);
    return "ABT_CNT";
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
  function void plan_frames(int dropped_frame, longint release_beat);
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

      if (cut_first.exists(c) && cut_first[c] > found_last && cut_first[c] < end_first) begin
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
    bit [31:0] counts[int][CNT_FIELDS];
    bit [31:0] pend[PEND_FIELDS][4];
    bit [31:0] irq_status;
    bit [31:0] frames_out;
    bit [31:0] frames_lost;
    bit [31:0] levels;
    bit [31:0] mask;
    bit [2:0]  status;

    first = source.beats_sent;
    foreach (channels[k]) begin
      for (int f = 0; f < CNT_FIELDS; f++) begin
        read_field(channel_addr(channels[k], cnt_offset(cnt_name(f))), counts[channels[k]][f]);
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
          compare(channels[k], {cnt_name(f), " ", where},
                                  model.get(cnt_name(f), channels[k]), counts[channels[k]][f]);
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
      if (!model.is_open(cnt_name(f), c)) begin
        data    = $urandom;
        data[0] = 1'b1;
        expect_write(channel_addr(c, cnt_offset(cnt_name(f))), data, 0,
                     {cnt_name(f), " clear ", where}, c, 4'h1 | 4'($urandom));
        model.set(cnt_name(f), c, 0);
        model.cleared++;
        expect_read(channel_addr(c, cnt_offset(cnt_name(f))), 0, 0,
                    {cnt_name(f), " after clear ", where}, c);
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
  // second frame of channels 0 and 2 (squelch lost, abort by timeout), or a
  // stalled sink with channel 1 off (frame 2 of channel 0 finds both pages
  // taken).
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
    plan_frames(dropped_frame, release_beat);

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
      mtk_report::note($sformatf("channel %0d at the end: CRC_CNT %0d OVR_CNT %0d ABT_CNT %0d",
                                 channels[k], model.get("CRC_CNT", channels[k]),
                                 model.get("OVR_CNT", channels[k]),
                                 model.get("ABT_CNT", channels[k])));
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
      for (int f = 0; f < CNT_FIELDS; f++) begin
        expect_read(channel_addr(c, cnt_offset(cnt_name(f))), 0, 0,
                    {cnt_name(f), " of a channel without traffic"}, c);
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
    longint    previous_setup;
    int        previous_level;
    longint    drops[$];
    previous_level = -1;
    previous_setup = -1;
    repeat (24) begin
      read_field(`MTK_REG_LEVELS, levels);
      setup = reset_ctl.cycle() - 1;
      if (previous_level >= 0 && levels[8:0] < previous_level) begin
        drops.push_back(setup);
      end
      if (previous_level >= 0 && (levels[8:0] + 1 < previous_level || levels[8:0] >
                                  previous_level)) begin
        mtk_report::fail(-1, "LEVELS change between reads 2 clocks apart", "0 or -1",
                         $sformatf("%0d", int'(levels[8:0]) - previous_level));
      end
      previous_level = levels[8:0];
      previous_setup = setup;
    end
    if (drops.size() < 2) begin
      mtk_report::fail(-1, "FIFO departures seen in 48 clocks", ">= 2",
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
  // two periods top the FIFO up with filler beats.
  task run_pattern();
    longint base;
    int     next_channel;
    base         = period_start(reset_ctl.cycle()) + 2 * `MTK_SLOT_CYCLES;
    next_channel = 0;
    while (!pattern_stop) begin
      if (pattern_periods < 2) begin
        for (int t = FILL_AT; t <= OVERRUN_LAST; t++) begin
          send_at(base + t, filler);
        end
      end else begin
        send_at(base + FILL_AT, filler);
      end
      if (pattern_periods >= 2 && !quiet_period(base)) begin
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
      if (pattern_periods >= 3 && quiet_period(base) && reset_ctl.cycle() == base + ACCESS_AT - 1)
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
    read_field(`MTK_REG_LEVELS, data);
    mtk_report::check_value(-1, {"input FIFO level ", where}, level, data[8:0]);
    pattern_quiet = 1'b0;
  endtask

  task overrun_phase(int accesses, string where);
    repeat (accesses) begin
      overrun_access();
    end
    overrun_bulk_check(where);
  endtask

  task input_overrun(longint saturate_periods);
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
      "cnt_input_overrun": input_overrun(0);
      default:             known = 1'b0;
    endcase
  endtask

endclass
