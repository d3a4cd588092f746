// ============================================================================
// tb_derotator.sv : testbench of the carrier NCO and derotator
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_defs.vh"
`include "slot_source.svh"

module tb_derotator #(
    parameter NUM_CHANNELS  = 8,
    parameter TAG_W         = `MTK_TAG_W,
    parameter HISTORY_COUNT = 0
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam WATCHDOG_CYCLES = 20000000;
  localparam PHASE_W = 20;
  localparam FREQ_FRAC = 4;
  localparam FREQ_LIMIT = 6144 * 16;
  localparam FLL_SKIP = 3;
  localparam real PI = 3.141592653589793;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                    rst_n;
  reg                    s_valid;
  reg  [      TAG_W-1:0] s_tag;
  reg  [`MTK_SIDE_W-1:0] s_side;
  reg  [ `MTK_AGC_W-1:0] s_i;
  reg  [ `MTK_AGC_W-1:0] s_q;
  wire                   fll_rd_en;
  wire [  `MTK_CH_W-1:0] fll_rd_channel;
  reg  [`MTK_FLLH_W-1:0] fll_rd_data;
  wire                   m_valid;
  wire [      TAG_W-1:0] m_tag;
  wire [`MTK_SIDE_W-1:0] m_side;
  wire [ `MTK_ROT_W-1:0] m_i;
  wire [ `MTK_ROT_W-1:0] m_q;

  mtk_derotator #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .TAG_W        (TAG_W),
      .HISTORY_COUNT(HISTORY_COUNT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_tag         (s_tag),
      .s_side        (s_side),
      .s_i           (s_i),
      .s_q           (s_q),
      .fll_rd_en     (fll_rd_en),
      .fll_rd_channel(fll_rd_channel),
      .fll_rd_data   (fll_rd_data),
      .m_valid       (m_valid),
      .m_tag         (m_tag),
      .m_side        (m_side),
      .m_i           (m_i),
      .m_q           (m_q)
  );

  // ==========================================================================
  // History row stub and output capture
  // ==========================================================================
  typedef struct {
    bit [TAG_W-1:0]       tag;
    bit [`MTK_SIDE_W-1:0] side;
    int                   i;
    int                   q;
  } result_t;

  result_t results[$];
  int last_seen_i;
  int last_seen_q;
  bit [`MTK_FLLH_W-1:0] row_pending;
  int channel_pending;
  int reads = 0;
  longint cycle = 0;
  bit reset_seen = 1'b1;
  int reset_pmil;
  int resets = 0;
  int unsigned seed;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_derotator seed %0d: watchdog at cycle %0d", seed, cycle);
    end
    if (rst_n && fll_rd_en) begin
      fll_rd_data <= row_pending;
      reads++;
      if (fll_rd_channel != channel_pending) begin
        fail(channel_pending, $sformatf("history read of channel %0d", fll_rd_channel));
      end
    end else begin
      fll_rd_data <= {$urandom, $urandom};
    end
    reset_seen <= !rst_n;
    if (reset_seen && m_valid) fail(channel_pending, "m_valid after a reset edge");
    if (rst_n && m_valid) begin
      results.push_back('{m_tag, m_side, $signed(m_i), $signed(m_q)});
    end
  end

  function automatic void fail(int ch, string what);
    errors++;
    if (errors <= 40) begin
      $error("seed %0d channel %0d cycle %0d: %s", seed, ch, cycle, what);
    end
  endfunction

  // ==========================================================================
  // Reference NCO
  // ==========================================================================
  slot_source source;
  int freq_word[NUM_CHANNELS];
  int phase_word[NUM_CHANNELS];
  int skip_left[NUM_CHANNELS];
  int correction_bias;
  int stale_pct;
  int reacq_pct;
  int clear_pct;
  int applied = 0;
  int at_limit = 0;
  int expect_limit;
  int skipped = 0;
  int uniform_pct;
  int exact_checks = 0;
  bit oldest_only = 1'b0;
  int wrap_applied = 0;
  int wrap_dropped = 0;

  // Correction that the FLL would have written for a sample
  function automatic int correction(int ch, int gen, int sample);
    int hash;
    hash = (sample * 7919 + ch * 613 + gen * 97) % 801;
    return correction_bias + hash - 400;
  endfunction

  // Sample index of a history entry, modulo 2^16 when the unit counts samples
  function automatic int entry_sample(int sample);
    return (HISTORY_COUNT != 0) ? (sample & 16'hFFFF) : sample;
  endfunction

  function automatic int clamp_error(int value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return value;
  endfunction

  // History row for the first beat of sample n: newest entry n-3 .. n-1
  function automatic bit [`MTK_FLLH_W-1:0] history_row(int ch, bit [`MTK_TAG_W-1:0] tag,
                                                       output bit gen_ok);
    bit [`MTK_FLLH_W-1:0] row;
    int n;
    int newest;
    int gen;
    n = tag[`MTK_TAG_SIDX];
    gen = tag[`MTK_TAG_GEN];
    gen_ok = ($urandom_range(99) >= stale_pct);
    if (!gen_ok) gen = (gen + $urandom_range(15, 1)) % 16;
    newest = n - 3 + (oldest_only ? 0 : $urandom_range(2));
    if (HISTORY_COUNT != 0) newest = entry_sample(newest);
    else if (newest < 0) newest = $urandom_range(2);
    row = '0;
    row[`MTK_FLLH_ERR0] = clamp_error(correction(ch, gen, newest));
    row[`MTK_FLLH_ERR1] = clamp_error(correction(ch, gen, entry_sample(newest - 1)));
    row[`MTK_FLLH_ERR2] = clamp_error(correction(ch, gen, entry_sample(newest - 2)));
    row[`MTK_FLLH_SIDX] = newest;
    row[`MTK_FLLH_GEN] = gen;
    return row;
  endfunction

  // Sine at the centre of phase bin k of 1024, quantized to 11 bits
  function automatic longint bin_sine(int k);
    real value;
    value = 2047.0 * $sin(2.0 * PI * ($itor(k % 1024) + 0.5) / 1024.0);
    return $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
  endfunction

  // Product sum rounded by 2^-11, half up, and saturated
  function automatic int round_product(longint sum);
    longint result;
    result = (sum + 1024) >>> 11;
    if (result > 2047) result = 2047;
    if (result < -2047) result = -2047;
    return int'(result);
  endfunction

  function automatic int saturate(real value);
    int result;
    result = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (result > 2047) result = 2047;
    if (result < -2047) result = -2047;
    return result;
  endfunction

  // One beat through the reference and the device
  task automatic beat(input int ch, input bit [`MTK_TAG_W-1:0] tag, input int i, input int q);
    bit gen_ok;
    bit [`MTK_SIDE_W-1:0] side;
    int n;
    int freq_field;
    real angle;
    real ideal_i;
    real ideal_q;
    real bound;
    real error_i;
    real error_q;
    int bin;
    longint cosine;
    longint sine;
    int exact_i;
    int exact_q;
    result_t seen;
    bit [TAG_W-1:0] wide_tag;

    // Bits above the Mintaka-RX tag are random and must be handed on
    wide_tag = '0;
    if (TAG_W > `MTK_TAG_W) wide_tag = {$urandom, $urandom, $urandom, $urandom};
    wide_tag[`MTK_TAG_W-1:0] = tag;
    n = tag[`MTK_TAG_SIDX];
    row_pending = history_row(ch, tag, gen_ok);
    channel_pending = ch;
    if (tag[`MTK_TAG_CLR] || tag[`MTK_TAG_REACQ]) begin
      freq_word[ch]  = 0;
      phase_word[ch] = 0;
      skip_left[ch]  = FLL_SKIP;
    end else if (tag[`MTK_TAG_DPHASE] == 0) begin
      if (skip_left[ch] > 0) begin
        skip_left[ch]--;
        skipped++;
      end else if (gen_ok && (HISTORY_COUNT != 0 || n >= 3)) begin
        if (n < 3) wrap_applied++;
        freq_word[ch] += clamp_error(correction(ch, tag[`MTK_TAG_GEN], entry_sample(n - 3)));
        if (freq_word[ch] > FREQ_LIMIT) freq_word[ch] = FREQ_LIMIT;
        if (freq_word[ch] < -FREQ_LIMIT) freq_word[ch] = -FREQ_LIMIT;
        if (freq_word[ch] == FREQ_LIMIT || freq_word[ch] == -FREQ_LIMIT) at_limit++;
        applied++;
      end else if (gen_ok && n < 3) begin
        wrap_dropped++;
      end
    end
    angle = 2.0 * PI * $itor(phase_word[ch]) / $itor(1 << PHASE_W);
    ideal_i = $itor(i) * $cos(angle) + $itor(q) * $sin(angle);
    ideal_q = $itor(q) * $cos(angle) - $itor(i) * $sin(angle);
    bin = phase_word[ch] >> (PHASE_W - 10);
    cosine = bin_sine(bin + 256);
    sine = bin_sine(bin);
    exact_i = round_product(longint'(i) * cosine + longint'(q) * sine);
    exact_q = round_product(longint'(q) * cosine - longint'(i) * sine);
    phase_word[ch] = (phase_word[ch] + freq_word[ch]) & ((1 << PHASE_W) - 1);

    side = {$urandom, $urandom};
    s_valid <= 1'b1;
    s_tag   <= wide_tag;
    s_side  <= side;
    s_i     <= i[`MTK_AGC_W-1:0];
    s_q     <= q[`MTK_AGC_W-1:0];
    @(posedge clk);
    s_valid <= 1'b0;
    s_tag   <= (TAG_W > `MTK_TAG_W) ? {$urandom, $urandom, $urandom, $urandom} :
                                      {$urandom, $urandom, $urandom};
    s_i     <= $urandom;
    s_q     <= $urandom;
    if ($urandom_range(999) < reset_pmil) begin
      // Reset with the beat in flight, next beat in the first cycle after
      repeat ($urandom_range(4)) @(posedge clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(4, 1)) @(posedge clk);
      results.delete();
      for (int k = 0; k < NUM_CHANNELS; k++) source.started[k] = 1'b0;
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
    seen = results.pop_front();
    last_seen_i = seen.i;
    last_seen_q = seen.q;
    if (seen.tag != wide_tag) fail(ch, $sformatf("tag %h, expected %h", seen.tag, wide_tag));
    if (seen.side[9:0] != side[9:0]) fail(ch, "RSSI, SQ or CLIP not handed on");
    freq_field = $signed(seen.side[`MTK_SIDE_FREQ]);
    if (freq_field != (freq_word[ch] >>> FREQ_FRAC)) begin
      fail(ch, $sformatf(
           "FREQ %0d, expected %0d (word %0d/16), sample %0d",
           freq_field,
           freq_word[ch] >>> FREQ_FRAC,
           freq_word[ch],
           n
           ));
    end
    // Table of 1024 phase steps and 11-bit values, rounding of the output
    bound = 0.0035 * $sqrt($itor(i) * $itor(i) + $itor(q) * $itor(q)) + 2.0;
    error_i = $itor(seen.i) - $itor(saturate(ideal_i));
    error_q = $itor(seen.q) - $itor(saturate(ideal_q));
    if (error_i > bound || -error_i > bound || error_q > bound || -error_q > bound) begin
      fail(ch, $sformatf(
           "rotated %0d %0d, expected %.1f %.1f (phase %0d)",
           seen.i,
           seen.q,
           ideal_i,
           ideal_q,
           phase_word[ch]
           ));
    end

    // Bit for bit against the table and rounding of the specification
    exact_checks++;
    if (seen.i != exact_i || seen.q != exact_q) begin
      fail(ch, $sformatf(
           "rotated %0d %0d, exact %0d %0d (input %0d %0d, bin %0d)",
           seen.i,
           seen.q,
           exact_i,
           exact_q,
           i,
           q,
           bin
           ));
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic void random_sample(output int i, output int q);
    real a;
    real angle;
    // Components uniform over the whole range, at the saturation bounds too
    if ($urandom_range(99) < uniform_pct) begin
      i = $signed($urandom_range(4094)) - 2047;
      q = $signed($urandom_range(4094)) - 2047;
      return;
    end
    a = 2047.0 * $itor($urandom_range(1000)) / 1000.0;
    angle = 2.0 * PI * $itor($urandom_range(999)) / 1000.0;
    i = saturate(a * $cos(angle));
    q = saturate(a * $sin(angle));
  endfunction

  task automatic run_random(int channels, int beats, int rate_mode);
    int ch;
    int i;
    int q;
    bit [`MTK_TAG_W-1:0] tag;
    bit [`MTK_RATE_W-1:0] rate;
    for (int k = 0; k < beats; k++) begin
      ch   = $urandom_range(channels - 1);
      rate = (rate_mode == 3) ? $urandom_range(2) : rate_mode;
      if (!source.started[ch] || $urandom_range(999) < clear_pct) begin
        tag = source.clear_beat(ch, rate);
      end else begin
        tag = source.next_beat(ch, 1'b0, $urandom_range(999) < reacq_pct);
      end
      random_sample(i, q);
      beat(ch, tag, i, q);
    end
  endtask

  // Samples across the SIDX wrap, each row holding sample n - 3 as its newest
  task automatic run_wrap(int channels, int rounds, int rate_mode);
    int i;
    int q;
    bit [`MTK_RATE_W-1:0] rate;
    oldest_only = 1'b1;
    stale_pct   = 0;
    for (int r = 0; r < rounds; r++) begin
      for (int ch = 0; ch < channels; ch++) begin
        rate = (rate_mode == 3) ? $urandom_range(2) : rate_mode;
        random_sample(i, q);
        beat(ch, source.clear_beat(ch, rate), i, q);
      end
      for (int k = 0; k < 6; k++) begin
        for (int ch = 0; ch < channels; ch++) begin
          random_sample(i, q);
          beat(ch, source.next_beat(ch, 1'b0, 1'b0), i, q);
        end
      end
      for (int ch = 0; ch < channels; ch++) source.sidx[ch] = 16'hFFF0 + $urandom_range(8);
      for (int k = 0; k < 120; k++) begin
        for (int ch = 0; ch < channels; ch++) begin
          random_sample(i, q);
          beat(ch, source.next_beat(ch, 1'b0, 1'b0), i, q);
        end
      end
    end
  endtask

  // Constant input, frequency measured from the output phase
  task automatic run_frequency(int channels);
    int i;
    int q;
    real previous[NUM_CHANNELS];
    real sum_k[NUM_CHANNELS];
    real sum_kk[NUM_CHANNELS];
    real sum_phase[NUM_CHANNELS];
    real sum_k_phase[NUM_CHANNELS];
    real slope;
    real angle;
    real delta;
    real unwrapped[NUM_CHANNELS];
    real measured;
    real expected;
    bit [`MTK_TAG_W-1:0] tag;
    int beats = 3000;
    for (int ch = 0; ch < channels; ch++) begin
      sum_k[ch] = 0.0;
      sum_kk[ch] = 0.0;
      sum_phase[ch] = 0.0;
      sum_k_phase[ch] = 0.0;
      tag = source.clear_beat(ch, $urandom_range(2));
      beat(ch, tag, 1000, 0);
    end
    // Steer each channel to its own word, then hold it
    for (int k = 0; k < 60; k++) begin
      for (int ch = 0; ch < channels; ch++) begin
        correction_bias = (ch % 2 == 0) ? 1200 + 300 * ch : -1500 - 200 * ch;
        beat(ch, source.next_beat(ch, 1'b0, 1'b0), 1000, 0);
      end
    end
    stale_pct = 100;
    for (int k = 0; k < beats; k++) begin
      for (int ch = 0; ch < channels; ch++) begin
        i = 1500;
        q = -300;
        beat(ch, source.next_beat(ch, 1'b0, 1'b0), i, q);
        angle = $atan2($itor(last_seen_q), $itor(last_seen_i));
        if (k == 0) begin
          unwrapped[ch] = angle;
        end else begin
          delta = angle - previous[ch];
          delta = delta - 2.0 * PI * $floor(delta / (2.0 * PI) + 0.5);
          unwrapped[ch] += delta;
        end
        previous[ch] = angle;
        sum_k[ch] += $itor(k);
        sum_kk[ch] += $itor(k) * $itor(k);
        sum_phase[ch] += unwrapped[ch];
        sum_k_phase[ch] += $itor(k) * unwrapped[ch];
      end
    end
    for (int ch = 0; ch < channels; ch++) begin
      // Least-squares slope of the output phase over the beats
      slope = ($itor(beats) * sum_k_phase[ch] - sum_k[ch] * sum_phase[ch]) /
          ($itor(beats) * sum_kk[ch] - sum_k[ch] * sum_k[ch]);
      measured = -slope / (2.0 * PI) * 38400.0;
      expected = $itor(freq_word[ch]) / $itor(1 << PHASE_W) * 38400.0;
      $display("channel %0d: word %0d/16, expected %.4f Hz, measured %.4f Hz", ch, freq_word[ch],
               expected, measured);
      if (measured - expected > 0.002 || expected - measured > 0.002) begin
        fail(ch, $sformatf("frequency %.4f Hz, expected %.4f Hz", measured, expected));
      end
    end
  endtask

  initial begin
    string scenario;
    int channels;
    int beats;
    int rate;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("channels=%d", channels)) channels = 4;
    if (!$value$plusargs("beats=%d", beats)) beats = 5000;
    if (!$value$plusargs("rate=%d", rate)) rate = 3;
    if (!$value$plusargs("bias=%d", correction_bias)) correction_bias = 0;
    if (!$value$plusargs("expect_limit=%d", expect_limit)) expect_limit = 0;
    if (!$value$plusargs("stale_pct=%d", stale_pct)) stale_pct = 10;
    if (!$value$plusargs("reacq_pmil=%d", reacq_pct)) reacq_pct = 5;
    if (!$value$plusargs("clear_pmil=%d", clear_pct)) clear_pct = 5;
    if (!$value$plusargs("reset_pmil=%d", reset_pmil)) reset_pmil = 0;
    if (!$value$plusargs("uniform_pct=%d", uniform_pct)) uniform_pct = 0;
    void'($urandom(seed));
    $display("tb_derotator: %0d channels in the bank, seed %0d", NUM_CHANNELS, seed);
    if (channels > NUM_CHANNELS) channels = NUM_CHANNELS;

    source  = new(NUM_CHANNELS);
    rst_n   = 1'b0;
    s_valid = 1'b0;
    s_tag   = '0;
    s_side  = '0;
    s_i     = '0;
    s_q     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (scenario)
      "random":    run_random(channels, beats, rate);
      "frequency": run_frequency(channels);
      "wrap":      run_wrap(channels, beats, rate);
      default:     $fatal(1, "unknown scenario %s", scenario);
    endcase

    $display("corrections applied %0d, skipped after a restart %0d, at the limit %0d", applied,
             skipped, at_limit);
    $display("%0d beats compared bit for bit", exact_checks);
    if (exact_checks == 0) fail(0, "no beat compared bit for bit");
    if (expect_limit != 0 && at_limit == 0) fail(0, "frequency limit never reached");
    if (reset_pmil != 0) $display("%0d resets in traffic", resets);
    if (scenario == "wrap") begin
      $display("entries of samples 0 to 2 after the wrap: %0d applied, %0d dropped",
               wrap_applied, wrap_dropped);
      if (HISTORY_COUNT != 0 && (wrap_applied == 0 || wrap_dropped != 0)) begin
        fail(0, "entries of the wrap not all taken");
      end
      if (HISTORY_COUNT == 0 && wrap_dropped == 0) fail(0, "no entry dropped at the wrap");
    end
    if (scenario == "random" && (applied == 0 || skipped == 0)) begin
      fail(0, "no correction applied or skipped");
    end
    if (errors != 0) begin
      $fatal(1, "tb_derotator %s seed %0d: %0d errors", scenario, seed, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
