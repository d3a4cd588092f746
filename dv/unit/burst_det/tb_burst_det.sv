// ============================================================================
// tb_burst_det.sv : testbench of the burst detector
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_defs.vh"
`include "slot_source.svh"

module tb_burst_det #(
    parameter NUM_CHANNELS    = 8,
    parameter OFFSET_9K6      = 19444,
    parameter OFFSET_BAND     = 19102,
    parameter OFFSET_BAND_4K8 = 19049,
    parameter OFFSET_BAND_2K4 = 19036,
    parameter LEAK_SHIFT      = 6,
    parameter GAIN_SHIFT      = 5,
    parameter GAIN_LEAK_SHIFT = 6,
    parameter GAIN_JUMP       = 3072,
    parameter LAG             = 1,
    parameter BAND            = 1
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam LATENCY = 18;
  localparam WATCHDOG_CYCLES = 20000000;
  localparam real FULL_SCALE = 2047.0;
  localparam real PI = 3.141592653589793;
  localparam real AGC_TARGET = 256.0;
  localparam real CIC_GAIN = 0.25;
  localparam int BAND_GAIN_LOG = 179;
  localparam int LAG_GAIN_LOG = 1357;
  localparam int LAG_WEIGHT = 3;
  localparam int AVG_W = ((LAG != 0) ? 21 : 20) + LEAK_SHIFT;
  localparam int GAIN_AVG_W = 11 + GAIN_SHIFT;
  localparam int FRACTION_LOG = 771 * (LEAK_SHIFT - 6);
  localparam int BAND_SHIFT = 6;
  localparam int BAND_AVG_W = 13 + LEAK_SHIFT;
  localparam int LINE_MAX = 511;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                    rst_n;
  reg                    s_valid;
  reg  [ `MTK_TAG_W-1:0] s_tag;
  reg  [`MTK_SIDE_W-1:0] s_side;
  reg                    s_lag_valid;
  reg  [           19:0] s_lag0;
  reg  [           19:0] s_lag1;
  reg                    s_burst_valid;
  reg  [           19:0] s_burst;
  wire                   m_valid;
  wire                   m_sq;
  wire [`MTK_RSSI_W-1:0] m_rssi;

  mtk_burst_det #(
      .NUM_CHANNELS   (NUM_CHANNELS),
      .OFFSET_9K6     (OFFSET_9K6),
      .OFFSET_BAND    (OFFSET_BAND),
      .OFFSET_BAND_4K8(OFFSET_BAND_4K8),
      .OFFSET_BAND_2K4(OFFSET_BAND_2K4),
      .LEAK_SHIFT     (LEAK_SHIFT),
      .GAIN_SHIFT     (GAIN_SHIFT),
      .GAIN_LEAK_SHIFT(GAIN_LEAK_SHIFT),
      .GAIN_JUMP      (GAIN_JUMP),
      .LAG            (LAG),
      .BAND           (BAND)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_tag        (s_tag),
      .s_side       (s_side),
      .s_lag_valid  (s_lag_valid),
      .s_lag0       (s_lag0),
      .s_lag1       (s_lag1),
      .s_burst_valid(s_burst_valid),
      .s_burst      (s_burst),
      .m_valid      (m_valid),
      .m_sq         (m_sq),
      .m_rssi       (m_rssi)
  );

  // ==========================================================================
  // Settings and counters
  // ==========================================================================
  int unsigned seed;
  int channels;
  int run_length;
  int clear_pct;
  int reset_pmil;
  int samples;
  int errors = 0;
  int checked = 0;
  int resets = 0;
  int opens = 0;
  int closes = 0;
  int zero_averages = 0;
  int repeats = 0;
  int gain_jumps = 0;
  int open_clears = 0;
  longint cycle = 0;

  // RSSI results of the DUT summed as powers while measure_on is set, with
  // the RSSI of B that the squelch follows, read inside the unit
  bit measure_on = 1'b0;
  real measured_sum[NUM_CHANNELS];
  real squelch_sum[NUM_CHANNELS];
  int measured_count[NUM_CHANNELS];
  int dut_rssi[NUM_CHANNELS];

  function automatic void fail(int ch, string what);
    errors++;
    if (errors <= 40) begin
      $error("seed %0d channel %0d cycle %0d: %s", seed, ch, cycle, what);
    end
  endfunction

  // ==========================================================================
  // Model tables from the formulas of the algorithm
  // ==========================================================================
  int gain_mant[2][8];
  int gain_log[2][8];
  int mant_log[16];
  int rssi_offset;
  int rssi_offset_9k6;
  real band_gain;
  real offset_gain_band[3];
  real offset_gain_9k6;
  real lag_gain;

  function automatic int round_real(real value);
    return $rtoi($floor(value + 0.5));
  endfunction

  function automatic void model_tables();
    real centre;
    for (int bin = 0; bin < 8; bin++) begin
      centre = 1.0 + ($itor(bin) + 0.5) / 8.0;
      gain_mant[0][bin] = round_real(4.0 * AGC_TARGET * $sqrt(2.0) / $sqrt(centre));
      gain_mant[1][bin] = round_real(4.0 * AGC_TARGET * $sqrt(2.0) / $sqrt(2.0 * centre));
      for (int odd = 0; odd < 2; odd++) begin
        gain_log[odd][bin] = round_real(5120.0 * $log10($itor(gain_mant[odd][bin])));
      end
    end
    for (int k = 0; k < 16; k++) begin
      mant_log[k] = round_real(2560.0 * $log10(1.0 + ($itor(k) + 0.5) / 16.0));
    end
    rssi_offset = round_real(2560.0 * $log10(4.0 * 2.0 * FULL_SCALE * FULL_SCALE));
    rssi_offset_9k6 = OFFSET_9K6;
    band_gain = $pow(10.0, $itor(BAND_GAIN_LOG) / 2560.0);
    offset_gain_9k6 = $pow(10.0, $itor(OFFSET_9K6 - rssi_offset) / 2560.0);
    for (int rate = 0; rate < 3; rate++) begin
      offset_gain_band[rate] = $pow(10.0, $itor(band_offset(rate) - rssi_offset) / 2560.0);
    end
    lag_gain = $pow(10.0, $itor(LAG_GAIN_LOG) / 2560.0);
  endfunction

  function automatic bit narrow_rate(bit [`MTK_RATE_W-1:0] rate);
    return rate == `MTK_RATE_9K6;
  endfunction

  // Index of the rate, RATE 3 acting as 2.4 kbaud
  function automatic int rate_index(bit [`MTK_RATE_W-1:0] rate);
    return (rate == `MTK_RATE_9K6) ? 0 : (rate == `MTK_RATE_4K8) ? 1 : 2;
  endfunction

  // C of B2 at the rate, before the 6 x 771 of its division by 64
  function automatic int band_offset(bit [`MTK_RATE_W-1:0] rate);
    case (rate_index(
        rate
    ))
      0: return OFFSET_BAND;
      1: return OFFSET_BAND_4K8;
      default: return OFFSET_BAND_2K4;
    endcase
  endfunction

  // Gain of the AGC for a code G
  function automatic real code_gain(int code);
    int exponent;
    exponent = code >> 3;
    return $itor(gain_mant[exponent%2][code%8]) / $pow(2.0, $itor(exponent / 2 + 2));
  endfunction

  // Code G of the AGC for a power estimate P with 8 fraction bits
  function automatic int power_code(longint power);
    int e;
    e = 0;
    for (int b = 0; b < 40; b++) if (power[b]) e = b;
    if (e < 8) return 0;
    if (e > 31) e = 31;
    return 8 * (e - 8) + int'((power >> (e - 3)) & 7);
  endfunction

  // ==========================================================================
  // Exact model of the average, RSSI and squelch
  // ==========================================================================
  longint model_avg       [NUM_CHANNELS];
  longint model_band_avg  [NUM_CHANNELS];
  bit     model_sq        [NUM_CHANNELS];
  int     model_previous_i[NUM_CHANNELS];
  int     model_previous_q[NUM_CHANNELS];
  int     model_gain_avg  [NUM_CHANNELS];

  // Model results of the last sample sent
  int     last_rssi;
  bit     last_sq;
  real    exact_db;

  // Gain of the AGC in 1/16 dB, rounded
  function automatic int gain_sixteenth(int code);
    int exponent;
    int gain;
    exponent = code >> 3;
    gain = 1541 * (exponent / 2 + 2) - gain_log[exponent%2][code%8];
    return (gain + 8) >>> 4;
  endfunction

  // The gain term is the average of gain_sixteenth() with GAIN_SHIFT fraction
  // bits, in 1/256 dB
  function automatic int model_rssi(longint average, int gain_avg, bit [`MTK_RATE_W-1:0] rate);
    return log_rssi(average, gain_avg,
                    narrow_rate(rate) ? rssi_offset_9k6 : rssi_offset + LAG_GAIN_LOG);
  endfunction

  // RSSI of B2 behind the band limit, which holds p / 64
  function automatic int model_band_rssi(longint average, int gain_avg, bit [`MTK_RATE_W-1:0] rate);
    return log_rssi(average, gain_avg, band_offset(rate) - 771 * BAND_SHIFT);
  endfunction

  function automatic int log_rssi(longint average, int gain_avg, int offset);
    int e;
    int k;
    int sum;
    if (average == 0) return -128;
    e = 0;
    for (int b = 0; b < AVG_W; b++) if (average[b]) e = b;
    k   = int'(((average << 4) >> e) & 15);
    sum = 771 * e + mant_log[k] + (gain_avg >>> (GAIN_SHIFT - 4)) - FRACTION_LOG - offset;
    sum = int'($floor(($itor(sum) + 128.0) / 256.0));
    if (sum > 127) sum = 127;
    if (sum < -128) sum = -128;
    return sum;
  endfunction

  typedef struct {
    int     ch;
    longint cycle;
    int     rssi;
    bit     sq;
  } expect_t;

  expect_t expected[$];

  // The squelch follows B of z at every rate. With BAND, RSSI is that of B2,
  // the average of the band-limited sample b, at every rate.
  function automatic void model_sample(int ch, bit [`MTK_TAG_W-1:0] tag, int code, int i, int q,
                                       int band_i, int band_q);
    longint average;
    longint band_average;
    longint power;
    int band_rssi;
    bit use_band;
    int rssi;
    int open_level;
    bit sq;
    bit [`MTK_RATE_W-1:0] rate;
    real band;
    real referred;
    int gain_now;
    int gain_avg;
    expect_t entry;
    open_level = -int'(tag[`MTK_TAG_SQ_LEVEL]);
    rate = tag[`MTK_TAG_RATE];
    band = narrow_rate(rate) ? offset_gain_9k6 : lag_gain;
    gain_now = gain_sixteenth(code);
    if (tag[`MTK_TAG_CLR]) begin
      model_previous_i[ch] = 0;
      model_previous_q[ch] = 0;
    end
    power = longint'(i) * i + longint'(q) * q;
    if (LAG != 0 && !narrow_rate(rate)) begin
      power += LAG_WEIGHT * (longint'(i) * model_previous_i[ch] + longint'(q) * model_previous_q[ch]);
    end
    if (tag[`MTK_TAG_CLR]) begin
      rssi = model_rssi((power > 0) ? power : 0, gain_now << GAIN_SHIFT, rate);
      if (model_sq[ch] && rssi > open_level - 3 && rssi < open_level) open_clears++;
      model_avg[ch] = 0;
      model_band_avg[ch] = 0;
      model_sq[ch] = 1'b0;
      gain_avg = gain_now << GAIN_SHIFT;
    end else if (model_avg[ch] == 0) begin
      // A restarts on a sample whose B is zero
      gain_avg = gain_now << GAIN_SHIFT;
    end else if (GAIN_JUMP != 0 && (gain_now << GAIN_SHIFT) - model_gain_avg[ch] > GAIN_JUMP) begin
      // and on a drop of the gain (g16 rises)
      gain_avg = gain_now << GAIN_SHIFT;
      gain_jumps++;
    end else if (GAIN_LEAK_SHIFT == GAIN_SHIFT) begin
      gain_avg = model_gain_avg[ch] + gain_now - (model_gain_avg[ch] >>> GAIN_SHIFT);
    end else begin
      // A leak longer than the fraction bits takes a rounded step
      gain_avg = model_gain_avg[ch] + (((gain_now << GAIN_SHIFT) - model_gain_avg[ch] +
                                        (1 << (GAIN_LEAK_SHIFT - 1))) >>> GAIN_LEAK_SHIFT);
    end
    average = model_avg[ch] + power - (model_avg[ch] >> LEAK_SHIFT);
    if (average < 0) average = 0;
    if (average >= (longint'(1) << AVG_W)) begin
      fail(ch, $sformatf("average %0d past %0d bits", average, AVG_W));
    end
    if (gain_avg >= (1 << (GAIN_AVG_W - 1)) || gain_avg < -(1 << (GAIN_AVG_W - 1))) begin
      fail(ch, $sformatf("gain average %0d past %0d bits", gain_avg, GAIN_AVG_W));
    end
    band_average = model_band_avg[ch] +
        ((longint'(band_i) * band_i + longint'(band_q) * band_q + (1 << (BAND_SHIFT - 1))) >>
         BAND_SHIFT) - (model_band_avg[ch] >> LEAK_SHIFT);
    if (band_average >= (longint'(1) << BAND_AVG_W)) begin
      fail(ch, $sformatf("band average %0d past %0d bits", band_average, BAND_AVG_W));
    end
    rssi = model_rssi(average, gain_avg, rate);
    band_rssi = model_band_rssi(band_average, gain_avg, rate);
    use_band = (BAND != 0);
    sq = model_sq[ch] ? (rssi > open_level - 3) : (rssi >= open_level);
    if (sq && !model_sq[ch]) opens++;
    if (!sq && model_sq[ch]) closes++;
    if (average == 0) zero_averages++;
    exact_db = -200.0;
    if (use_band && band_average != 0) begin
      referred = $itor(band_average) * $pow(2.0, BAND_SHIFT - LEAK_SHIFT) / (CIC_GAIN * CIC_GAIN);
      referred /= code_gain(code) * code_gain(code) * offset_gain_band[rate_index(rate)];
      exact_db = 10.0 * $log10(referred / (2.0 * FULL_SCALE * FULL_SCALE));
    end else if (!use_band && average != 0) begin
      referred = $itor(average) / $pow(2.0, LEAK_SHIFT) / (CIC_GAIN * CIC_GAIN);
      referred /= code_gain(code) * code_gain(code) * band;
      exact_db = 10.0 * $log10(referred / (2.0 * FULL_SCALE * FULL_SCALE));
    end
    if (use_band) rssi = band_rssi;
    model_avg[ch] = average;
    model_band_avg[ch] = band_average;
    model_sq[ch] = sq;
    model_gain_avg[ch] = gain_avg;
    model_previous_i[ch] = i;
    model_previous_q[ch] = q;
    last_rssi = rssi;
    last_sq = sq;
    entry.ch = ch;
    entry.cycle = cycle;
    entry.rssi = rssi;
    entry.sq = sq;
    expected.push_back(entry);
  endfunction

  // ==========================================================================
  // Result monitor
  // ==========================================================================
  bit reset_seen = 1'b1;

  always @(posedge clk) begin
    expect_t entry;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_burst_det seed %0d: watchdog", seed);
    reset_seen <= !rst_n;
    if (reset_seen && m_valid) fail(0, "m_valid in the first cycle after reset");
    if (rst_n && m_valid) begin
      if (expected.size() == 0) begin
        fail(0, "result without a sample");
      end else begin
        entry = expected.pop_front();
        checked++;
        dut_rssi[entry.ch] = $signed(m_rssi);
        // The entry is made at the edge before the one that takes s_valid
        if (cycle != entry.cycle + LATENCY + 1) begin
          fail(entry.ch, $sformatf("result %0d cycles after its sample", cycle - entry.cycle));
        end
        if ($signed(m_rssi) != entry.rssi || m_sq != entry.sq) begin
          fail(entry.ch, $sformatf(
               "RSSI %0d SQ %0d, model %0d %0d", $signed(m_rssi), m_sq, entry.rssi, entry.sq));
        end
        if (measure_on) begin
          measured_sum[entry.ch] += $pow(10.0, $itor($signed(m_rssi)) / 10.0);
          squelch_sum[entry.ch] += $pow(10.0, $itor($signed(dut.rssi_reg)) / 10.0);
          measured_count[entry.ch]++;
        end
      end
    end
  end

  // ==========================================================================
  // Sample source
  // ==========================================================================
  slot_source source;
  int last_channel = -1;
  bit [7:0] sq_level[NUM_CHANNELS];

  // Tag of the channel's next 4-sps sample, that of its last beat
  function automatic bit [`MTK_TAG_W-1:0] next_sample(int ch, bit clear, int rate, bit track,
                                                      bit reacq);
    bit [`MTK_TAG_W-1:0] tag;
    if (clear || !source.started[ch]) begin
      tag = source.clear_beat(ch, rate);
    end else begin
      do tag = source.next_beat(ch, track, reacq); while (!tag[`MTK_TAG_DSTROBE]);
    end
    tag[`MTK_TAG_SQ_LEVEL] = sq_level[ch];
    return tag;
  endfunction

  // The band-limited sample follows its tag by two cycles and the previous
  // sample of the line by three, as from the filter array. At 9.6 kbaud the
  // filter array sends z1 there, which the detector must ignore.
  task automatic send(int ch, bit [`MTK_TAG_W-1:0] tag, int code, int i, int q);
    send_band(ch, tag, code, i, q, i, q);
  endtask

  // The sample of the RSSI band limit follows the tag by four cycles
  task automatic send_band(int ch, bit [`MTK_TAG_W-1:0] tag, int code, int i, int q, int band_i,
                           int band_q);
    bit [`MTK_SIDE_W-1:0] side;
    bit [19:0] previous;
    previous = tag[`MTK_TAG_CLR] ? 20'd0 :
        {model_previous_q[ch][`MTK_LINE_W-1:0], model_previous_i[ch][`MTK_LINE_W-1:0]};
    if (narrow_rate(tag[`MTK_TAG_RATE])) previous = $urandom;
    side = {$urandom, $urandom};
    side[`MTK_SIDE_RSSI] = code;
    side[`MTK_SIDE_SQ] = 1'b0;
    if (ch == last_channel && !tag[`MTK_TAG_CLR]) repeats++;
    last_channel = ch;
    model_sample(ch, tag, code, i, q, band_i, band_q);
    s_valid <= 1'b1;
    s_tag   <= tag;
    s_side  <= side;
    @(posedge clk);
    s_valid <= 1'b0;
    s_tag   <= {$urandom, $urandom, $urandom};
    s_side  <= {$urandom, $urandom};
    @(posedge clk);
    s_lag_valid <= 1'b1;
    s_lag0      <= {q[`MTK_LINE_W-1:0], i[`MTK_LINE_W-1:0]};
    @(posedge clk);
    s_lag_valid <= 1'b0;
    s_lag0      <= $urandom;
    s_lag1      <= previous;
    @(posedge clk);
    s_lag1        <= $urandom;
    s_burst_valid <= 1'b1;
    s_burst       <= {band_q[`MTK_LINE_W-1:0], band_i[`MTK_LINE_W-1:0]};
    @(posedge clk);
    s_burst_valid <= 1'b0;
    s_burst       <= $urandom;
    if ($urandom_range(999) < reset_pmil) begin
      // Reset with results in flight, next sample in the first cycle after
      repeat ($urandom_range(22)) @(posedge clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(4, 1)) @(posedge clk);
      expected.delete();
      for (int k = 0; k < NUM_CHANNELS; k++) source.started[k] = 1'b0;
      last_channel = -1;
      resets++;
      rst_n <= 1'b1;
      return;
    end
    repeat (SLOT - 5) @(posedge clk);
    if ($urandom_range(9) == 0) repeat ($urandom_range(5)) @(posedge clk);
  endtask

  // Without the lag-one term only 9.6 kbaud is built
  function automatic int pick_rate();
    return (LAG != 0) ? $urandom_range(2) : 0;
  endfunction

  // Tone in z0 for an input tone at level_db dBFS
  real level_db[NUM_CHANNELS];
  real phase[NUM_CHANNELS];
  real step[NUM_CHANNELS];
  int code_of[NUM_CHANNELS];

  function automatic int clamp_line(real value);
    int result;
    result = round_real(value);
    if (result > LINE_MAX) result = LINE_MAX;
    if (result < -LINE_MAX) result = -LINE_MAX;
    return result;
  endfunction

  // Gain code of a settled AGC on a constant envelope at the channel's level
  function automatic void set_level(int ch, real db);
    real amplitude;
    amplitude = FULL_SCALE * $sqrt(2.0) * $pow(10.0, db / 20.0);
    level_db[ch] = db;
    code_of[ch] = power_code(longint'(amplitude * amplitude * 256.0));
  endfunction

  // At 9.6 kbaud the tone leaves each band limit with its nominal gain on the
  // preamble tail and sync word
  function automatic void tone(int ch, output int i, output int q, output int band_i,
                               output int band_q);
    real amplitude;
    real band_amplitude;
    amplitude = FULL_SCALE * $sqrt(2.0) * $pow(10.0, level_db[ch] / 20.0) * code_gain(code_of[ch]) *
        CIC_GAIN;
    band_amplitude = amplitude * $sqrt(offset_gain_band[rate_index(source.rate[ch])]);
    if (narrow_rate(source.rate[ch])) amplitude *= $sqrt(band_gain);
    else amplitude *= $sqrt(lag_gain / (1.0 + LAG_WEIGHT * $cos(step[ch])));
    i = clamp_line(amplitude * $cos(phase[ch]));
    q = clamp_line(amplitude * $sin(phase[ch]));
    band_i = clamp_line(band_amplitude * $cos(phase[ch]));
    band_q = clamp_line(band_amplitude * $sin(phase[ch]));
    phase[ch] += step[ch];
    if (phase[ch] > 2.0 * PI) phase[ch] -= 2.0 * PI;
  endfunction

  task automatic tone_sample(int ch);
    bit [`MTK_TAG_W-1:0] tag;
    int i;
    int q;
    int band_i;
    int band_q;
    tag = next_sample(ch, 1'b0, pick_rate(), $urandom_range(1), 1'b0);
    tone(ch, i, q, band_i, band_q);
    send_band(ch, tag, code_of[ch], i, q, band_i, band_q);
  endtask

  // ==========================================================================
  // Scenario: RSSI of tones against the input level
  // ==========================================================================
  task automatic run_level();
    real worst = 0.0;
    for (int round = 0; round < 12; round++) begin
      for (int ch = 0; ch < channels; ch++) begin
        set_level(ch, -62.0 + 60.0 * $itor($urandom_range(1000)) / 1000.0);
      end
      repeat (400) begin
        for (int ch = 0; ch < channels; ch++) tone_sample(ch);
      end
      for (int ch = 0; ch < channels; ch++) begin
        real error_db;
        tone_sample(ch);
        error_db = $itor(last_rssi) - level_db[ch];
        if (error_db * error_db > worst * worst) worst = error_db;
        if (error_db > 1.0 || error_db < -1.0) begin
          fail(ch, $sformatf(
               "RSSI %0d for a tone at %.2f dBFS (code %0d)", last_rssi, level_db[ch], code_of[ch]
               ));
        end
        if ($itor(last_rssi) - exact_db > 0.8 || $itor(last_rssi) - exact_db < -0.8) begin
          fail(ch, $sformatf("RSSI %0d for an exact %.2f dBFS", last_rssi, exact_db));
        end
      end
    end
    $display("worst RSSI error on tones %.2f dB", worst);
  endtask

  // ==========================================================================
  // Scenario: RSSI at two fixed levels, exact to the dB
  // ==========================================================================
  task automatic run_directed(real first_db, real second_db);
    for (int ch = 0; ch < channels; ch++) set_level(ch, (ch % 2 == 0) ? first_db : second_db);
    repeat (400) begin
      for (int ch = 0; ch < channels; ch++) tone_sample(ch);
    end
    for (int ch = 0; ch < channels; ch++) begin
      tone_sample(ch);
      $display("channel %0d: RSSI %0d for a tone at %.1f dBFS", ch, last_rssi, level_db[ch]);
      if ($itor(last_rssi) != level_db[ch]) begin
        fail(ch, $sformatf("RSSI %0d for a tone at %.1f dBFS", last_rssi, level_db[ch]));
      end
    end
  endtask

  // ==========================================================================
  // Scenario: squelch hysteresis
  // ==========================================================================
  task automatic run_squelch();
    real offsets[$] = '{-10.0, 1.5, -1.5, -4.5, -1.5, 1.5, -8.0};
    bit expect_open[$] = '{0, 1, 1, 0, 0, 1, 0};
    for (int ch = 0; ch < channels; ch++) sq_level[ch] = $urandom_range(58, 20);
    foreach (offsets[k]) begin
      for (int ch = 0; ch < channels; ch++) set_level(ch, -$itor(sq_level[ch]) + offsets[k]);
      repeat (600) begin
        for (int ch = 0; ch < channels; ch++) tone_sample(ch);
      end
      for (int ch = 0; ch < channels; ch++) begin
        tone_sample(ch);
        if (last_sq != expect_open[k]) begin
          fail(ch, $sformatf(
               "squelch %0d at %.1f dBFS, level %0d, expected %0d",
               last_sq,
               level_db[ch],
               sq_level[ch],
               expect_open[k]
               ));
        end
      end
    end
  endtask

  // ==========================================================================
  // Scenario: white input noise
  // ==========================================================================
  // The input noise of each channel runs through the decimator's weights, so
  // z carries the noise outside the occupied band as in the receiver, and b
  // is the band limit of the algorithm document over z. RSSI must read the
  // input noise within 1.25 Rs, averaged over the samples. So must the RSSI
  // of B at 4.8 and 2.4 kbaud, through its lag-one term.
  localparam real NOISE_TOLERANCE_DB = 0.75;
  localparam int NOISE_SETTLE = 400;
  localparam int NOISE_SAMPLES = 12000;
  localparam int BURST_TAPS = 33;
  localparam int BURST_SHIFT = 8;

  real noise_i[NUM_CHANNELS][$];
  real noise_q[NUM_CHANNELS][$];
  int line_i[NUM_CHANNELS][$];
  int line_q[NUM_CHANNELS][$];

  // Taps g(0) to g(16) of b, g(32 - i) = g(i)
  int burst_half[17] = '{1, 1, 1, -2, -3, -3, 1, 6, 7, 2, -8, -15, -10, 9, 38, 65, 76};

  function automatic int burst_limit(int line[$]);
    int total;
    total = 0;
    foreach (line[k]) total += burst_half[(k<=16)?k : 32-k] * line[k];
    total = (total + (1 << (BURST_SHIFT - 1))) >>> BURST_SHIFT;
    return (total > LINE_MAX) ? LINE_MAX : (total < -LINE_MAX) ? -LINE_MAX : total;
  endfunction

  // Every rate with B2, otherwise 4.8 and 2.4 kbaud
  function automatic int noise_rate(int ch);
    return (BAND != 0) ? ch % 3 : 1 + ch % 2;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = ($itor($urandom_range(1000000)) + 1.0) / 1000002.0;
    u2 = $itor($urandom_range(1000000)) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  task automatic noise_sample(int ch, real sigma, bit clear);
    bit [`MTK_TAG_W-1:0] tag;
    int decimation;
    real weight;
    real sum_i;
    real sum_q;
    real scale;
    int i;
    int q;
    tag = next_sample(ch, clear, noise_rate(ch), 1'b0, 1'b0);
    decimation = slot_source::decimation(source.rate[ch]);
    repeat (decimation) begin
      noise_i[ch].push_front(sigma * gaussian());
      noise_q[ch].push_front(sigma * gaussian());
    end
    while (noise_i[ch].size() > 2 * decimation - 1) begin
      void'(noise_i[ch].pop_back());
      void'(noise_q[ch].pop_back());
    end
    sum_i = 0.0;
    sum_q = 0.0;
    foreach (noise_i[ch][k]) begin
      weight = $itor((k < decimation) ? k + 1 : 2 * decimation - 1 - k) /
          $itor(decimation * decimation);
      sum_i += weight * noise_i[ch][k];
      sum_q += weight * noise_q[ch][k];
    end
    scale = code_gain(code_of[ch]) * CIC_GAIN;
    i = clamp_line(sum_i * scale);
    q = clamp_line(sum_q * scale);
    if (clear) begin
      line_i[ch].delete();
      line_q[ch].delete();
      repeat (BURST_TAPS - 1) begin
        line_i[ch].push_front(0);
        line_q[ch].push_front(0);
      end
    end
    line_i[ch].push_front(i);
    line_q[ch].push_front(q);
    while (line_i[ch].size() > BURST_TAPS) begin
      void'(line_i[ch].pop_back());
      void'(line_q[ch].pop_back());
    end
    send_band(ch, tag, code_of[ch], i, q, burst_limit(line_i[ch]), burst_limit(line_q[ch]));
  endtask

  task automatic run_noise();
    real total_db[NUM_CHANNELS];
    real band_db;
    int decimation;
    real seen_db;
    for (int ch = 0; ch < channels; ch++) begin
      total_db[ch] = -60.0 + 50.0 * $itor($urandom_range(1000)) / 1000.0;
      set_level(ch, total_db[ch]);
      measured_sum[ch]   = 0.0;
      squelch_sum[ch]    = 0.0;
      measured_count[ch] = 0;
    end
    for (int n = 0; n < NOISE_SETTLE + NOISE_SAMPLES; n++) begin
      measure_on = (n >= NOISE_SETTLE);
      for (int ch = 0; ch < channels; ch++) begin
        noise_sample(ch, FULL_SCALE * $pow(10.0, total_db[ch] / 20.0), n == 0);
      end
    end
    repeat (LATENCY + 2) @(posedge clk);
    measure_on = 1'b0;
    for (int ch = 0; ch < channels; ch++) begin
      decimation = slot_source::decimation(source.rate[ch]);
      band_db = total_db[ch] + 10.0 * $log10(1.25 / (4.0 * $itor(decimation)));
      seen_db = 10.0 * $log10(measured_sum[ch] / $itor(measured_count[ch]));
      $display("channel %0d: rate %0d, noise %.2f dBFS in band, RSSI %.2f dBFS on average", ch,
               source.rate[ch], band_db, seen_db);
      if (seen_db - band_db > NOISE_TOLERANCE_DB || seen_db - band_db < -NOISE_TOLERANCE_DB) begin
        fail(ch, $sformatf("RSSI %.2f dBFS on noise of %.2f dBFS in band", seen_db, band_db));
      end
      if (LAG == 0 || narrow_rate(source.rate[ch])) continue;
      seen_db = 10.0 * $log10(squelch_sum[ch] / $itor(measured_count[ch]));
      $display("channel %0d: RSSI of B %.2f dBFS on average", ch, seen_db);
      if (seen_db - band_db > NOISE_TOLERANCE_DB || seen_db - band_db < -NOISE_TOLERANCE_DB) begin
        fail(ch, $sformatf("RSSI of B %.2f dBFS on noise of %.2f dBFS in band", seen_db, band_db));
      end
    end
  endtask

  // ==========================================================================
  // Scenario: a step after a clear
  // ==========================================================================
  // After a clear P is zero and input above -51 dBFS is taken as a step, so
  // its first 9 beats leave the AGC as zero with the gain code of P = 0. RSSI
  // must then follow B alone, as if the tone had started at the settled gain.
  localparam int STEP_BEATS = 9;
  localparam int STEP_FIRST_CHECK = 16;
  localparam real STEP_TOLERANCE_DB = 1.0;

  task automatic run_clear_step();
    int blanked[NUM_CHANNELS];
    bit [`MTK_TAG_W-1:0] tag;
    int i;
    int q;
    int band_i;
    int band_q;
    int held;
    real expect_db;
    real error_db;
    real worst;
    worst = 0.0;
    for (int round = 0; round < 4; round++) begin
      for (int ch = 0; ch < channels; ch++) begin
        set_level(ch, -45.0 + 40.0 * $itor($urandom_range(1000)) / 1000.0);
      end
      for (int n = 0; n < (3 << LEAK_SHIFT); n++) begin
        for (int ch = 0; ch < channels; ch++) begin
          if (n == 0) begin
            tag = next_sample(ch, 1'b1, pick_rate(), 1'b0, 1'b0);
            blanked[ch] = 1 + (STEP_BEATS - 1) / slot_source::decimation(source.rate[ch]);
          end else begin
            tag = next_sample(ch, 1'b0, 0, 1'b0, 1'b0);
          end
          if (n < blanked[ch]) begin
            send(ch, tag, 0, 0, 0);
            continue;
          end
          tone(ch, i, q, band_i, band_q);
          send_band(ch, tag, code_of[ch], i, q, band_i, band_q);

          // B alone after the tone's first held samples
          held = n - blanked[ch] + 1;
          if (held < STEP_FIRST_CHECK) continue;
          expect_db = level_db[ch] + 10.0 * $log10(1.0 - $pow(1.0 - $pow(2.0, -LEAK_SHIFT), held));
          if (narrow_rate(source.rate[ch]) && BAND == 0) begin
            expect_db += $itor(BAND_GAIN_LOG - (OFFSET_9K6 - rssi_offset)) / 256.0;
          end

          // Result of the DUT for this sample
          wait (expected.size() == 0);
          @(posedge clk);
          error_db = $itor(dut_rssi[ch]) - expect_db;
          if (error_db * error_db > worst * worst) worst = error_db;
          if (error_db > STEP_TOLERANCE_DB || error_db < -STEP_TOLERANCE_DB) begin
            fail(ch, $sformatf(
                 "RSSI %0d for %.2f dBFS in B, %0d samples after a step at rate %0d",
                 dut_rssi[ch],
                 expect_db,
                 held,
                 source.rate[ch]
                 ));
          end
        end
      end
    end
    $display("worst RSSI error after a step %.2f dB", worst);
  endtask

  // ==========================================================================
  // Scenario: tones at the extremes of the gain code
  // ==========================================================================
  // Codes 0 and 191 put A at the ends of its range, and a full-scale sample
  // at code 0 puts B and A at their ends together.
  localparam real EXTREME_TOLERANCE_DB = 1.0;

  task automatic run_extremes();
    real levels[4] = '{-75.0, -40.0, 1.0, -75.0};
    real expect_db;
    real error_db;
    bit [`MTK_TAG_W-1:0] tag;
    for (int ch = 0; ch < channels; ch++) begin
      set_level(ch, levels[ch%4]);
      if (ch % 4 == 2) code_of[ch] = 191;
    end
    for (int n = 0; n < (6 << LEAK_SHIFT); n++) begin
      for (int ch = 0; ch < channels; ch++) begin
        if (ch % 4 == 3) begin
          tag = next_sample(ch, n == 0, 0, 1'b1, 1'b0);
          send(ch, tag, 0, LINE_MAX, -LINE_MAX);
        end else begin
          tone_sample(ch);
        end
      end
    end
    for (int ch = 0; ch < channels; ch++) begin
      if (ch % 4 == 3) continue;
      tone_sample(ch);
      expect_db = level_db[ch];
      if (narrow_rate(source.rate[ch]) && BAND == 0) begin
        expect_db += $itor(BAND_GAIN_LOG - (OFFSET_9K6 - rssi_offset)) / 256.0;
      end
      error_db = $itor(last_rssi) - expect_db;
      $display("channel %0d: RSSI %0d for a tone at %.1f dBFS, code %0d", ch, last_rssi,
               level_db[ch], code_of[ch]);
      if (error_db > EXTREME_TOLERANCE_DB || error_db < -EXTREME_TOLERANCE_DB) begin
        fail(ch, $sformatf(
             "RSSI %0d for a tone at %.1f dBFS, code %0d", last_rssi, level_db[ch], code_of[ch]));
      end
    end
  endtask

  // ==========================================================================
  // Scenario: random samples, codes, levels and clears
  // ==========================================================================
  typedef enum {
    SEG_ZERO,
    SEG_SMALL,
    SEG_TONE,
    SEG_FULL,
    SEG_NOISE
  } segment_e;

  segment_e segment[NUM_CHANNELS];
  int segment_left[NUM_CHANNELS];
  int noise_amplitude[NUM_CHANNELS];

  task automatic random_sample(int ch);
    bit [`MTK_TAG_W-1:0] tag;
    bit clear;
    int i;
    int q;
    int code;
    int level;
    int band_i;
    int band_q;
    if (segment_left[ch] == 0) begin
      segment[ch] = segment_e'($urandom_range(4));
      segment_left[ch] = $urandom_range(300, 1);
      set_level(ch, -70.0 + 68.0 * $itor($urandom_range(1000)) / 1000.0);
      noise_amplitude[ch] = 1 << $urandom_range(9);
      // Squelch level near the reading of the channel, or anywhere
      if ($urandom_range(3) == 0) begin
        sq_level[ch] = $urandom;
      end else begin
        sq_level[ch] = 8'(-$rtoi(level_db[ch]) + $signed($urandom_range(8)) - 4);
      end
    end
    segment_left[ch]--;
    clear = ($urandom_range(99) < clear_pct);
    tag   = next_sample(ch, clear, pick_rate(), $urandom_range(1), $urandom_range(7) == 0);
    code  = code_of[ch];
    if ($urandom_range(15) == 0) code = 8 * $urandom_range(23) + $urandom_range(7);
    case (segment[ch])
      SEG_ZERO: begin
        i = 0;
        q = 0;
      end
      SEG_SMALL: begin
        i = $signed($urandom_range(4)) - 2;
        q = $signed($urandom_range(4)) - 2;
      end
      SEG_TONE: tone(ch, i, q, band_i, band_q);
      SEG_FULL: begin
        i = ($urandom_range(1) == 1) ? LINE_MAX : -LINE_MAX;
        q = ($urandom_range(1) == 1) ? LINE_MAX : -LINE_MAX;
      end
      default: begin
        i = $signed($urandom_range(2 * noise_amplitude[ch])) - noise_amplitude[ch];
        q = $signed($urandom_range(2 * noise_amplitude[ch])) - noise_amplitude[ch];
        if (i > LINE_MAX) i = LINE_MAX;
        if (q > LINE_MAX) q = LINE_MAX;
        if (i < -LINE_MAX) i = -LINE_MAX;
        if (q < -LINE_MAX) q = -LINE_MAX;
      end
    endcase
    // The band sample differs from z but for tones
    if (segment[ch] != SEG_TONE) begin
      band_i = ($urandom_range(3) == 0) ? $signed($urandom_range(2 * LINE_MAX)) - LINE_MAX : i;
      band_q = ($urandom_range(3) == 0) ? $signed($urandom_range(2 * LINE_MAX)) - LINE_MAX : q;
    end
    // A clear whose first reading falls inside the hysteresis of the level
    if (clear && $urandom_range(1) == 1) begin
      level = -model_rssi(longint'(i) * i + longint'(q) * q, gain_sixteenth(code) << GAIN_SHIFT,
                          tag[`MTK_TAG_RATE]) - 1 - $urandom_range(1);
      if (level >= 0 && level <= 255) begin
        sq_level[ch] = level;
        tag[`MTK_TAG_SQ_LEVEL] = level;
      end
    end
    send_band(ch, tag, code, i, q, band_i, band_q);
  endtask

  task automatic run_model();
    int ch;
    int run;
    ch  = 0;
    run = 0;
    for (int n = 0; n < samples; n++) begin
      // Runs of one channel in consecutive slots read through the bank buffer
      if (run == 0) begin
        ch  = $urandom_range(channels - 1);
        run = $urandom_range(run_length, 1);
      end
      run--;
      random_sample(ch);
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string scenario;
    real   first_db;
    real   second_db;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "model";
    if (!$value$plusargs("channels=%d", channels)) channels = 4;
    if (!$value$plusargs("run=%d", run_length)) run_length = 1;
    if (!$value$plusargs("clear_pct=%d", clear_pct)) clear_pct = 2;
    if (!$value$plusargs("reset_pmil=%d", reset_pmil)) reset_pmil = 0;
    if (!$value$plusargs("samples=%d", samples)) samples = 4000;
    if (!$value$plusargs("first_db=%f", first_db)) first_db = -60.0;
    if (!$value$plusargs("second_db=%f", second_db)) second_db = -20.0;
    void'($urandom(seed));
    if (channels > NUM_CHANNELS) channels = NUM_CHANNELS;
    $display("tb_burst_det: %0d channels in the bank, %0d used, seed %0d", NUM_CHANNELS, channels,
             seed);

    model_tables();
    source = new(NUM_CHANNELS);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      phase[ch] = 2.0 * PI * $itor($urandom_range(999)) / 1000.0;
      step[ch] = 2.0 * PI * ($itor($urandom_range(2000)) - 1000.0) / 8000.0;
      sq_level[ch] = 8'd60;
      segment_left[ch] = 0;
      set_level(ch, -30.0);
    end

    rst_n = 1'b0;
    s_valid = 1'b0;
    s_tag = '0;
    s_side = '0;
    s_lag_valid = 1'b0;
    s_lag0 = '0;
    s_lag1 = '0;
    s_burst_valid = 1'b0;
    s_burst = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (scenario)
      "level":    run_level();
      "directed": run_directed(first_db, second_db);
      "squelch": run_squelch();
      "model":   run_model();
      "noise":   run_noise();
      "clear_step": run_clear_step();
      "extremes": run_extremes();
      default:   $fatal(1, "unknown scenario %s", scenario);
    endcase
    repeat (LATENCY + 2) @(posedge clk);

    $display("%0d results checked, %0d opens, %0d closes, %0d zero averages, %0d repeats", checked,
             opens, closes, zero_averages, repeats);
    $display("%0d clears of an open channel inside the hysteresis", open_clears);
    $display("%0d restarts of A on a step of the gain", gain_jumps);
    if (reset_pmil != 0) $display("%0d resets in traffic", resets);
    if (expected.size() != 0) fail(0, $sformatf("%0d results missing", expected.size()));
    if (checked == 0) fail(0, "no result checked");
    if (scenario == "model" && (opens == 0 || closes == 0 || zero_averages == 0 ||
                                open_clears == 0)) begin
      fail(0, "squelch never opened, closed or cleared open, or the average never read zero");
    end
    if (scenario == "model" && GAIN_JUMP != 0 && gain_jumps == 0) begin
      fail(0, "A never restarted on a step of the gain");
    end
    if (errors != 0) $fatal(1, "tb_burst_det %s seed %0d: %0d errors", scenario, seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
