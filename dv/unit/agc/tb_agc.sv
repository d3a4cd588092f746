// ============================================================================
// tb_agc.sv : testbench of the AGC
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_defs.vh"
`include "slot_source.svh"

module tb_agc #(
    parameter NUM_CHANNELS = 8
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam LATENCY = 8;
  localparam WATCHDOG_CYCLES = 20000000;
  localparam real TARGET_AMPLITUDE = 256.0 * 1.4142135623730951;
  localparam real FULL_SCALE = 2047.0;
  localparam real PI = 3.141592653589793;
  localparam SETTLE_SYMBOLS = 8;
  localparam BLANK_HOLD = 2;
  localparam STEP_RUN = 8;
  localparam longint STRETCH_MAX = (longint'(1) << 23) - 1;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                       rst_n;
  reg                       s_valid;
  reg  [    `MTK_TAG_W-1:0] s_tag;
  reg  [     `MTK_IN_W-1:0] s_i;
  reg  [     `MTK_IN_W-1:0] s_q;
  wire                      m_valid;
  wire [    `MTK_TAG_W-1:0] m_tag;
  wire [   `MTK_SIDE_W-1:0] m_side;
  wire [    `MTK_AGC_W-1:0] m_i;
  wire [    `MTK_AGC_W-1:0] m_q;

  mtk_agc #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_tag       (s_tag),
      .s_i         (s_i),
      .s_q         (s_q),
      .m_valid     (m_valid),
      .m_tag       (m_tag),
      .m_side      (m_side),
      .m_i         (m_i),
      .m_q         (m_q)
  );

  // ==========================================================================
  // Output capture and watchdog
  // ==========================================================================
  typedef struct {
    bit [`MTK_TAG_W-1:0]  tag;
    bit [`MTK_SIDE_W-1:0] side;
    int                   i;
    int                   q;
  } result_t;

  result_t results[$];
  longint cycle = 0;
  bit reset_seen = 1'b1;
  int reset_pmil;
  int resets = 0;
  int unsigned seed;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_agc seed %0d: watchdog at cycle %0d", seed, cycle);
    end
    reset_seen <= !rst_n;
    if (reset_seen && m_valid) fail(0, "m_valid after a reset edge");
    if (rst_n && m_valid) begin
      results.push_back('{m_tag, m_side, $signed(m_i), $signed(m_q)});
    end
  end

  // ==========================================================================
  // Channel state of the testbench
  // ==========================================================================
  slot_source source;
  real level_db[NUM_CHANNELS];
  real phase[NUM_CHANNELS];
  real step[NUM_CHANNELS];
  int beats_at_level[NUM_CHANNELS];
  int blank_left[NUM_CHANNELS];

  // Per-beat record of the last beat sent
  int last_i;
  int last_q;
  result_t last;

  function automatic real amplitude(real db);
    return FULL_SCALE * $sqrt(2.0) * $pow(10.0, db / 20.0);
  endfunction

  function automatic int quantize(real value);
    int result;
    result = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (result > 2047) result = 2047;
    if (result < -2048) result = -2048;
    return result;
  endfunction

  function automatic real magnitude(int i, int q);
    return $sqrt($itor(i) * $itor(i) + $itor(q) * $itor(q));
  endfunction

  function automatic real to_db(real ratio);
    return 20.0 * $log10(ratio);
  endfunction

  function automatic void fail(int ch, string what);
    errors++;
    if (errors <= 40) begin
      $error("seed %0d channel %0d cycle %0d: %s", seed, ch, cycle, what);
    end
  endfunction

  // One slot: drive the beat, collect its result 8 cycles later
  task automatic send(input int ch, input bit [`MTK_TAG_W-1:0] beat_tag, input int i,
                      input int q);
    bit [`MTK_TAG_W-1:0] tag;
    // The squelch level of the tag is not the AGC's
    tag = beat_tag;
    tag[`MTK_TAG_SQ_LEVEL] = 8'(tag[`MTK_TAG_IDX] * 7 + ch);
    s_valid <= 1'b1;
    s_tag   <= tag;
    s_i     <= i[`MTK_IN_W-1:0];
    s_q     <= q[`MTK_IN_W-1:0];
    @(posedge clk);
    s_valid <= 1'b0;
    s_tag   <= {$urandom, $urandom, $urandom};
    s_i     <= $urandom;
    s_q     <= $urandom;
    if ($urandom_range(999) < reset_pmil) begin
      // Reset with the beat in flight, next beat in the first cycle after
      repeat ($urandom_range(6)) @(posedge clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(4, 1)) @(posedge clk);
      results.delete();
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        source.started[k] = 1'b0;
        beats_at_level[k] = 0;
        blank_left[k] = 0;
      end
      resets++;
      rst_n <= 1'b1;
      @(posedge clk);
      return;
    end
    repeat (SLOT - 1) @(posedge clk);
    if (results.size() != 1) begin
      fail(ch, $sformatf("%0d results for one beat", results.size()));
      results.delete();
      return;
    end
    last   = results.pop_front();
    last_i = i;
    last_q = q;
    if (last.tag != tag) fail(ch, $sformatf("tag %h, expected %h", last.tag, tag));
    check_common(ch, tag, i, q);
  endtask

  // Checks on every beat: clip flag, blanking pattern, gain code, no squelch
  function automatic void check_common(int ch, bit [`MTK_TAG_W-1:0] tag, int i, int q);
    bit clip;
    clip = (i == 2047) || (i == -2048) || (q == 2047) || (q == -2048);
    if (last.side[`MTK_SIDE_CLIP] != clip) begin
      fail(ch, $sformatf("CLIP %0d for i %0d q %0d", last.side[`MTK_SIDE_CLIP], i, q));
    end
    if (blank_left[ch] > 0) begin
      if (last.i != 0 || last.q != 0) begin
        fail(ch, $sformatf(
             "impulse or hold not blanked, %0d beats before its end: %0d %0d",
             blank_left[ch] - 1,
             last.i,
             last.q
             ));
      end
      blank_left[ch]--;
    end
    if (last.side[`MTK_SIDE_RSSI] > 8'd191) begin
      fail(ch, $sformatf("gain code %0d past E = 23", last.side[`MTK_SIDE_RSSI]));
    end
    if (last.side[`MTK_SIDE_SQ] != 1'b0) fail(ch, "SQ set in the AGC's side band");
  endfunction

  // Next sample of the channel's tone
  function automatic void tone(int ch, output int i, output int q);
    real a;
    a = amplitude(level_db[ch]);
    i = quantize(a * $cos(phase[ch]));
    q = quantize(a * $sin(phase[ch]));
    phase[ch] += step[ch];
    if (phase[ch] > 2.0 * PI) phase[ch] -= 2.0 * PI;
  endfunction

  // Gain of the last beat as an output amplitude for the nominal input level
  function automatic real gain_error_db(int ch);
    real in_mag;
    in_mag = magnitude(last_i, last_q);
    if (in_mag == 0.0) return 0.0;
    return to_db(magnitude(last.i, last.q) / in_mag * amplitude(level_db[ch]) / TARGET_AMPLITUDE);
  endfunction

  task automatic tone_beat(input int ch, input bit set_track, input bit reacq);
    bit [`MTK_TAG_W-1:0] tag;
    int i;
    int q;
    if (!source.started[ch]) begin
      tag = source.clear_beat(ch, source.rate[ch]);
    end else begin
      tag = source.next_beat(ch, set_track, reacq);
    end
    tone(ch, i, q);
    send(ch, tag, i, q);
    beats_at_level[ch]++;
  endtask

  function automatic void set_level(int ch, real db);
    level_db[ch] = db;
    beats_at_level[ch] = 0;
  endfunction

  // ==========================================================================
  // Scenario: 40 dB steps, gain settled within 8 symbols
  // ==========================================================================
  task automatic run_settle(int channels, int rate, int bursts);
    real low_db;
    real high_db;
    real worst;
    int  d;
    int  settle;
    d = slot_source::decimation(rate);
    settle = SETTLE_SYMBOLS * 4 * d;
    for (int ch = 0; ch < channels; ch++) begin
      source.rate[ch] = rate;
      set_level(ch, -45.0 + 40.0 * $itor($urandom_range(1000)) / 1000.0);
    end
    for (int burst = 0; burst < 2 * bursts; burst++) begin
      // Levels alternate between the bottom and the top of the range
      for (int ch = 0; ch < channels; ch++) begin
        low_db  = -45.0 + 3.0 * $itor($urandom_range(100)) / 100.0;
        high_db = low_db + 40.0;
        set_level(ch, (burst % 2 == 0) ? high_db : low_db);
      end
      worst = 0.0;
      for (int n = 0; n < settle + 200; n++) begin
        for (int ch = 0; ch < channels; ch++) begin
          tone_beat(ch, 1'b0, 1'b0);
          if (beats_at_level[ch] > settle) begin
            real error_db;
            error_db = gain_error_db(ch);
            if (error_db > 1.0 || error_db < -1.0) begin
              fail(ch, $sformatf(
                   "gain %.2f dB off %0d beats after a step to %.1f dBFS",
                   error_db,
                   beats_at_level[ch] - 1,
                   level_db[ch]
                   ));
            end
            if (error_db * error_db > worst * worst) worst = error_db;
          end
        end
      end
      $display("step %0d: worst settled gain error %.2f dB", burst, worst);
    end
  endtask

  // ==========================================================================
  // Scenario: impulses blanked whole and kept out of the power estimate
  // ==========================================================================
  task automatic run_impulse(int channels, int max_width, bit tracking);
    int i;
    int q;
    int width;
    int skipped_i;
    int skipped_q;
    int code_before;
    int code_after;
    real gain_before;
    real gain_after;
    bit [`MTK_TAG_W-1:0] tag;
    for (int ch = 0; ch < channels; ch++) begin
      source.rate[ch] = $urandom_range(2);
      set_level(ch, -40.0 + 18.0 * $itor($urandom_range(100)) / 100.0);
    end
    repeat (400) for (int ch = 0; ch < channels; ch++) tone_beat(ch, 1'b0, 1'b0);
    if (tracking) begin
      for (int ch = 0; ch < channels; ch++) begin
        while (!source.track[ch]) tone_beat(ch, 1'b1, 1'b0);
      end
    end
    for (int hit = 0; hit < 40; hit++) begin
      int ch;
      ch = $urandom_range(channels - 1);
      tone_beat(ch, 1'b0, 1'b0);
      gain_before = magnitude(last.i, last.q) / magnitude(last_i, last_q);
      code_before = last.side[`MTK_SIDE_RSSI];

      // Impulse of full scale or just under
      width = $urandom_range(max_width, 1);
      for (int k = 0; k < width; k++) begin
        tag = source.next_beat(ch, 1'b0, 1'b0);
        if ($urandom_range(1) == 1) begin
          i = ($urandom_range(1) == 1) ? 2047 : -2048;
          q = $signed($urandom_range(4000)) - 2000;
          if ($urandom_range(3) == 0) begin
            q = i;
            i = 1500;
          end
        end else begin
          i = 1900;
          q = -1900;
        end
        tone(ch, skipped_i, skipped_q);
        if (k == 0) blank_left[ch] = width + BLANK_HOLD;
        send(ch, tag, i, q);
        if (k == 0 && (last.i != 0 || last.q != 0)) begin
          fail(ch, $sformatf("impulse %0d %0d not blanked: %0d %0d", i, q, last.i, last.q));
        end
      end
      repeat (BLANK_HOLD) tone_beat(ch, 1'b0, 1'b0);

      // The beat after the hold is kept, at the gain of before
      tone_beat(ch, 1'b0, 1'b0);
      gain_after = magnitude(last.i, last.q) / magnitude(last_i, last_q);
      if (last.i == 0 && last.q == 0) fail(ch, "beat after the blanking hold is zero");
      if (to_db(gain_after / gain_before) > 0.2 || to_db(gain_after / gain_before) < -0.2) begin
        fail(ch, $sformatf(
             "gain moved by %.2f dB across an impulse", to_db(gain_after / gain_before)));
      end
      code_after = last.side[`MTK_SIDE_RSSI];
      if (code_after > code_before + 1 || code_after < code_before - 1) begin
        fail(ch, $sformatf("gain code %0d after an impulse, %0d before", code_after, code_before));
      end
      repeat ($urandom_range(20, 4)) for (int k = 0; k < channels; k++) tone_beat(k, 1'b0, 1'b0);
    end
  endtask

  // ==========================================================================
  // Scenario: gain frozen in tracking, released by a reacquire
  // ==========================================================================
  task automatic run_track(int channels);
    real frozen[NUM_CHANNELS];
    int frozen_code[NUM_CHANNELS];
    real gain;
    int settle;
    for (int ch = 0; ch < channels; ch++) begin
      source.rate[ch] = $urandom_range(2);
      set_level(ch, -35.0 + 20.0 * $itor($urandom_range(100)) / 100.0);
    end
    repeat (600) for (int ch = 0; ch < channels; ch++) tone_beat(ch, 1'b0, 1'b0);

    // Enter tracking at the next sample boundary
    for (int ch = 0; ch < channels; ch++) begin
      while (!source.track[ch]) tone_beat(ch, 1'b1, 1'b0);
      frozen[ch] = magnitude(last.i, last.q) / magnitude(last_i, last_q);
      frozen_code[ch] = last.side[`MTK_SIDE_RSSI];
    end

    // Level changes within the blanking threshold do not move the gain
    for (int round = 0; round < 4; round++) begin
      for (int ch = 0; ch < channels; ch++) begin
        set_level(ch, level_db[ch] + ((round % 2 == 0) ? 8.0 : -8.0));
      end
      repeat (300) begin
        for (int ch = 0; ch < channels; ch++) begin
          tone_beat(ch, 1'b0, 1'b0);
          gain = magnitude(last.i, last.q) / magnitude(last_i, last_q);
          if (last.side[`MTK_SIDE_RSSI] != frozen_code[ch]) begin
            fail(ch, $sformatf(
                 "gain code %0d in tracking, frozen at %0d",
                 last.side[`MTK_SIDE_RSSI],
                 frozen_code[ch]
                 ));
          end
          if ((last.i != 2047 && last.i != -2047 && last.q != 2047 && last.q != -2047) && (to_db(
                  gain / frozen[ch]
              ) > 0.1 || to_db(
                  gain / frozen[ch]
              ) < -0.1)) begin
            fail(ch, $sformatf("gain moved by %.2f dB in tracking", to_db(gain / frozen[ch])));
          end
        end
      end
    end

    // A reacquire releases the estimate, which settles again
    for (int ch = 0; ch < channels; ch++) begin
      set_level(ch, level_db[ch] + 8.0);
      while (source.track[ch]) tone_beat(ch, 1'b0, 1'b1);
      beats_at_level[ch] = 0;
    end
    for (int n = 0; n < 400; n++) begin
      for (int ch = 0; ch < channels; ch++) begin
        tone_beat(ch, 1'b0, 1'b0);
        settle = SETTLE_SYMBOLS * 4 * slot_source::decimation(source.rate[ch]);
        if (beats_at_level[ch] > settle && (gain_error_db(
                ch
            ) > 1.0 || gain_error_db(
                ch
            ) < -1.0)) begin
          fail(ch, $sformatf(
               "gain %.2f dB off %0d beats after a reacquire", gain_error_db(ch), beats_at_level[ch]
               ));
        end
      end
    end
  endtask

  // ==========================================================================
  // Scenario: a step far above P blanked for a full stretch, then taken
  // ==========================================================================
  function automatic void expect_zero(int ch, string what);
    if (last.i != 0 || last.q != 0) begin
      fail(ch, $sformatf("%s not blanked: %0d %0d", what, last.i, last.q));
    end
  endfunction

  // Beat at I = Q = -2048, the largest x of all
  task automatic corner_beat(input int ch, input bit reacq);
    int skipped_i;
    int skipped_q;
    tone(ch, skipped_i, skipped_q);
    send(ch, source.next_beat(ch, 1'b0, reacq), -2048, -2048);
    beats_at_level[ch]++;
  endtask

  task automatic step_beat(input int ch, input bit clipped, input bit reacq);
    if (clipped) corner_beat(ch, reacq);
    else tone_beat(ch, 1'b0, reacq);
  endtask

  task automatic run_step(int channels, bit tracking, bit clipped);
    real rise_db;
    real error_db;
    int  blanked;
    for (int ch = 0; ch < channels; ch++) begin
      source.rate[ch] = $urandom_range(2);
      set_level(ch, -55.0 + 5.0 * $itor($urandom_range(100)) / 100.0);
    end
    repeat (600) for (int ch = 0; ch < channels; ch++) tone_beat(ch, 1'b0, 1'b0);

    for (int round = 0; round < 6; round++) begin
      for (int ch = 0; ch < channels; ch++) begin
        rise_db = 25.0 + 10.0 * $itor($urandom_range(100)) / 100.0;
        blanked = STEP_RUN + 1;

        // In tracking the step is blanked until the reacquire, whose beat
        // opens the stretch
        if (tracking) begin
          while (!source.track[ch]) tone_beat(ch, 1'b1, 1'b0);
          set_level(ch, level_db[ch] + rise_db);
          repeat ($urandom_range(200, 20)) begin
            step_beat(ch, clipped, 1'b0);
            expect_zero(ch, "step in tracking");
          end
          while (source.track[ch]) begin
            step_beat(ch, clipped, 1'b1);
            expect_zero(ch, "step in tracking");
          end
          blanked--;
        end else begin
          set_level(ch, level_db[ch] + rise_db);
        end

        repeat (blanked) begin
          step_beat(ch, clipped, 1'b0);
          expect_zero(ch, "step");
        end
        step_beat(ch, clipped, 1'b0);
        if (clipped) begin
          error_db = to_db(magnitude(last.i, last.q) / TARGET_AMPLITUDE);
        end else begin
          error_db = gain_error_db(ch);
        end
        if (last.i == 0 && last.q == 0) begin
          fail(ch, $sformatf("step of %.1f dB still blanked after the stretch", rise_db));
        end else if (error_db > 1.0 || error_db < -1.0) begin
          fail(ch, $sformatf("gain %.2f dB off after a step of %.1f dB", error_db, rise_db));
        end

        // Back down through the low-beat reload
        set_level(ch, level_db[ch] - rise_db);
        repeat (300) tone_beat(ch, 1'b0, 1'b0);
      end
    end
  endtask

  // ==========================================================================
  // Scenario: every beat against an exact model of power, blanking and gain
  // ==========================================================================
  typedef enum {
    SEG_ZERO,
    SEG_SMALL,
    SEG_TONE,
    SEG_IMPULSE,
    SEG_NOISE
  } segment_e;

  longint   model_power[NUM_CHANNELS];
  longint   model_sum[NUM_CHANNELS];
  int       model_run[NUM_CHANNELS];
  int       model_hold[NUM_CHANNELS];
  bit       model_stretch[NUM_CHANNELS];
  segment_e segment[NUM_CHANNELS];
  int       segment_left[NUM_CHANNELS];
  int       noise_amplitude[NUM_CHANNELS];
  bit       corner[NUM_CHANNELS];
  int       gain_table[2][8];
  int       model_checks = 0;
  int       zero_power_beats = 0;
  int       clear_small_beats = 0;
  int       step_loads = 0;
  int       frozen_blanks = 0;

  function automatic void model_tables();
    real centre;
    for (int bin = 0; bin < 8; bin++) begin
      centre = 1.0 + ($itor(bin) + 0.5) / 8.0;
      gain_table[0][bin] = $rtoi(4.0 * 256.0 * $sqrt(2.0) / $sqrt(centre) + 0.5);
      gain_table[1][bin] = $rtoi(4.0 * 256.0 * $sqrt(2.0) / $sqrt(2.0 * centre) + 0.5);
    end
  endfunction

  function automatic int leading_one(longint value);
    int position;
    position = 0;
    for (int b = 0; b < 32; b++) if (value[b]) position = b;
    return position;
  endfunction

  // Gain of P applied to one component, rounded half up and saturated
  function automatic int model_scale(longint power, int component);
    int e;
    int exponent;
    int bin;
    longint product;
    longint scaled;
    int shift;
    e = leading_one(power);
    if (power == 0 || e < 8) begin
      exponent = 0;
      bin = 0;
    end else begin
      exponent = e - 8;
      bin = (power >> (e - 3)) & 7;
    end
    shift = exponent / 2 + 2;
    product = longint'(component) * gain_table[exponent%2][bin];
    scaled = (product + (longint'(1) << (shift - 1))) >>> shift;
    if (scaled > 2047) scaled = 2047;
    if (scaled < -2047) scaled = -2047;
    return int'(scaled);
  endfunction

  // Gain code G = 8 E + j of P, zero below 1
  function automatic int model_code(longint power);
    int e;
    e = leading_one(power);
    if (power == 0 || e < 8) return 0;
    return 8 * (e - 8) + int'((power >> (e - 3)) & 7);
  endfunction

  // One beat through the model: checks the last result, then updates
  function automatic void model_check(int ch, bit [`MTK_TAG_W-1:0] tag, int i, int q);
    longint x;
    longint x_fixed;
    longint power_ref;
    longint sum_base;
    int run_base;
    bit clear;
    bit freeze;
    bit over;
    bit blank;
    bit full;
    bit load;
    int expect_i;
    int expect_q;
    int expect_code;
    clear  = tag[`MTK_TAG_CLR];
    freeze = tag[`MTK_TAG_TRACK] && !tag[`MTK_TAG_REACQ] && !clear;
    if (clear) begin
      model_power[ch]   = 0;
      model_sum[ch]     = 0;
      model_run[ch]     = 0;
      model_hold[ch]    = 0;
      model_stretch[ch] = 1'b0;
    end
    x = longint'(i) * i + longint'(q) * q;
    x_fixed = x << 8;
    power_ref = (model_power[ch] < 1024) ? 1024 : model_power[ch];

    // Blanking: a stretch runs on through the hold, and in acquisition a
    // beat over the threshold after eight blanked beats is a step
    over  = 16 * x > power_ref;
    blank = over || model_hold[ch] != 0;
    full  = model_stretch[ch] && model_run[ch] == STEP_RUN - 1;
    load  = over && !freeze && full;

    // Output from P before the update
    expect_i = blank ? 0 : model_scale(model_power[ch], i);
    expect_q = blank ? 0 : model_scale(model_power[ch], q);
    expect_code = model_code(model_power[ch]);
    if (!blank && model_power[ch] == 0 && x != 0) zero_power_beats++;
    if (load) step_loads++;
    if (freeze && over) frozen_blanks++;
    model_checks++;
    if (last.i != expect_i || last.q != expect_q) begin
      fail(ch, $sformatf(
           "output %0d %0d, model %0d %0d (input %0d %0d, P %0d, blank %0d)",
           last.i,
           last.q,
           expect_i,
           expect_q,
           i,
           q,
           model_power[ch],
           blank
           ));
    end
    if (last.side[`MTK_SIDE_RSSI] != expect_code) begin
      fail(ch, $sformatf(
           "gain code %0d, model %0d (P %0d)", last.side[`MTK_SIDE_RSSI], expect_code,
           model_power[ch]));
    end

    // Hold
    if (load) model_hold[ch] = 0;
    else if (over) model_hold[ch] = BLANK_HOLD;
    else if (model_hold[ch] != 0) model_hold[ch]--;

    // Power update; a stretch sums x / 8 over its first eight beats
    sum_base = (model_stretch[ch] == blank) ? model_sum[ch] : 0;
    run_base = (model_stretch[ch] == blank) ? model_run[ch] : 0;
    if (freeze) begin
      model_sum[ch] = 0;
      model_run[ch] = 0;
      model_stretch[ch] = 1'b0;
    end else if (blank) begin
      if (load) begin
        model_power[ch] = model_sum[ch] << 8;
        model_sum[ch] = 0;
        model_run[ch] = 0;
        model_stretch[ch] = 1'b0;
      end else begin
        if (!full) begin
          model_sum[ch] = sum_base + (((x > STRETCH_MAX) ? STRETCH_MAX : x) >> 3);
          model_run[ch] = model_stretch[ch] ? model_run[ch] + 1 : 0;
        end
        model_stretch[ch] = 1'b1;
      end
    end else begin
      model_stretch[ch] = 1'b0;
      if (x_fixed > model_power[ch]) begin
        model_power[ch] += (x_fixed - model_power[ch]) >> 3;
        model_sum[ch] = 0;
        model_run[ch] = 0;
      end else if (16 * x_fixed < model_power[ch] && run_base == 7) begin
        model_power[ch] = (sum_base + x) << 5;
        model_sum[ch] = 0;
        model_run[ch] = 0;
      end else if (16 * x_fixed < model_power[ch]) begin
        model_power[ch] -= (model_power[ch] - x_fixed) >> 8;
        model_sum[ch] = sum_base + x;
        model_run[ch] = run_base + 1;
      end else begin
        model_power[ch] -= (model_power[ch] - x_fixed) >> 8;
        model_sum[ch] = 0;
        model_run[ch] = 0;
      end
    end
  endfunction

  task automatic model_beat(int ch);
    bit [`MTK_TAG_W-1:0] tag;
    bit clear;
    bit track_next;
    bit reacq_next;
    int i;
    int q;
    if (segment_left[ch] == 0) begin
      segment[ch] = segment_e'($urandom_range(4));
      case (segment[ch])
        SEG_ZERO:    segment_left[ch] = $urandom_range(40, 1);
        SEG_SMALL:   segment_left[ch] = $urandom_range(12, 1);
        SEG_TONE:    segment_left[ch] = $urandom_range(300, 10);
        SEG_IMPULSE: segment_left[ch] = $urandom_range(12, 1);
        default:     segment_left[ch] = $urandom_range(100, 10);
      endcase
      set_level(ch, -60.0 + 57.0 * $itor($urandom_range(1000)) / 1000.0);
      noise_amplitude[ch] = 1 << $urandom_range(11);
      corner[ch] = ($urandom_range(3) == 0);
    end
    clear = !source.started[ch] || ($urandom_range(99) < 3);
    track_next = $urandom_range(99) < 2;
    reacq_next = !track_next && ($urandom_range(99) < 2);
    tag = clear ? source.clear_beat(ch, $urandom_range(2)) :
        source.next_beat(ch, track_next, reacq_next);
    case (segment[ch])
      SEG_ZERO: begin
        i = 0;
        q = 0;
      end
      SEG_SMALL: begin
        i = $signed($urandom_range(20)) - 10;
        q = $signed($urandom_range(20)) - 10;
      end
      SEG_TONE: tone(ch, i, q);
      SEG_IMPULSE: begin
        i = ($urandom_range(1) == 1) ? 2047 : -2048;
        q = $signed($urandom_range(4000)) - 2000;
        if (corner[ch]) begin
          i = -2048;
          q = -2048;
        end
      end
      default: begin
        i = $signed($urandom_range(2 * noise_amplitude[ch])) - noise_amplitude[ch];
        q = $signed($urandom_range(2 * noise_amplitude[ch])) - noise_amplitude[ch];
        if (i > 2047) i = 2047;
        if (q > 2047) q = 2047;
      end
    endcase
    segment_left[ch]--;
    if (clear && i * i + q * q <= 64 && (i != 0 || q != 0)) clear_small_beats++;
    send(ch, tag, i, q);
    model_check(ch, tag, i, q);
  endtask

  task automatic run_model(int channels, int beats);
    model_tables();
    for (int ch = 0; ch < channels; ch++) begin
      segment_left[ch] = 0;
      source.rate[ch] = $urandom_range(2);
    end
    for (int n = 0; n < beats; n++) begin
      for (int ch = 0; ch < channels; ch++) model_beat(ch);
    end
    $display("%0d beats against the model, %0d unblanked at P = 0, %0d small beats on a clear",
             model_checks, zero_power_beats, clear_small_beats);
    $display("%0d steps taken, %0d beats over the threshold in tracking", step_loads,
             frozen_blanks);
    if (zero_power_beats == 0 || clear_small_beats == 0) begin
      fail(0, "no beat at P = 0 or no small beat on a clear");
    end
    if (step_loads == 0 || frozen_blanks == 0) begin
      fail(0, "no step or no beat over the threshold in tracking");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string scenario;
    int channels;
    int rate;
    int beats;
    int max_width;
    int tracking;
    int clipped;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "settle";
    if (!$value$plusargs("channels=%d", channels)) channels = 1;
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    if (!$value$plusargs("reset_pmil=%d", reset_pmil)) reset_pmil = 0;
    if (!$value$plusargs("beats=%d", beats)) beats = 2000;
    if (!$value$plusargs("max_width=%d", max_width)) max_width = STEP_RUN;
    if (!$value$plusargs("tracking=%d", tracking)) tracking = 0;
    if (!$value$plusargs("clipped=%d", clipped)) clipped = 0;
    void'($urandom(seed));
    $display("tb_agc: %0d channels in the bank, seed %0d", NUM_CHANNELS, seed);
    if (channels > NUM_CHANNELS) channels = NUM_CHANNELS;

    source = new(NUM_CHANNELS);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      phase[ch] = 2.0 * PI * $itor($urandom_range(999)) / 1000.0;
      step[ch] = 2.0 * PI * ($itor($urandom_range(2000)) - 1000.0) / 8000.0;
      level_db[ch] = -20.0;
      blank_left[ch] = 0;
    end

    rst_n   = 1'b0;
    s_valid = 1'b0;
    s_tag   = '0;
    s_i     = '0;
    s_q     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (scenario)
      "settle":  run_settle(channels, rate, 4);
      "impulse": run_impulse(channels, max_width, tracking);
      "step":    run_step(channels, tracking, clipped);
      "track":   run_track(channels);
      "model":   run_model(channels, beats);
      default:   $fatal(1, "unknown scenario %s", scenario);
    endcase

    if (reset_pmil != 0) $display("%0d resets in traffic", resets);
    if (errors != 0) begin
      $fatal(1, "tb_agc %s seed %0d: %0d errors", scenario, seed, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
