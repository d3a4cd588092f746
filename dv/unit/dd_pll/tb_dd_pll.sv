// ============================================================================
// tb_dd_pll.sv : unit testbench of the decision PLL
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_defs.vh"

module tb_dd_pll #(
    parameter FREQ_SHIFT = 10
);

  localparam N = 4;
  localparam SLOT = 16;
  localparam real TWO_PI = 6.283185307179586;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycles = 0;
  int     outputs_seen = 0;
  int     symbols_sent = 0;
  always @(posedge clk) if (m_valid) outputs_seen <= outputs_seen + 1;
  longint watchdog_limit = 200_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  reg                    s_valid = 1'b0;
  reg  [ `MTK_TAG_W-1:0] s_tag = '0;
  reg  [`MTK_SIDE_W-1:0] s_side = '0;
  reg  [ `MTK_SYM_W-1:0] s_i = '0;
  reg  [ `MTK_SYM_W-1:0] s_q = '0;
  wire                   m_valid;
  wire [ `MTK_TAG_W-1:0] m_tag;
  wire [`MTK_SIDE_W-1:0] m_side;
  wire                   m_bit;
  wire [`MTK_SOFT_W-1:0] m_soft;
  wire                   m_lock;
  wire                   m_slip;
  wire [ `MTK_SNR_W-1:0] m_snr;
  wire [`MTK_FREQ_W-1:0] m_freq;

  mtk_dd_pll #(
      .NUM_CHANNELS(N),
      .FREQ_SHIFT  (FREQ_SHIFT)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_tag  (s_tag),
      .s_side (s_side),
      .s_i    (s_i),
      .s_q    (s_q),
      .m_valid(m_valid),
      .m_tag  (m_tag),
      .m_side (m_side),
      .m_bit  (m_bit),
      .m_soft (m_soft),
      .m_lock (m_lock),
      .m_slip (m_slip),
      .m_snr  (m_snr),
      .m_freq (m_freq)
  );

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  int seed;
  int errors = 0;
  string mode;

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(TWO_PI * uniform());
  endfunction

  function automatic logic [`MTK_SYM_W-1:0] quantize(real value);
    real rounded;
    rounded = (value >= 0.0) ? value + 0.5 : value - 0.5;
    if (rounded > 32767.0) rounded = 32767.0;
    if (rounded < -32768.0) rounded = -32768.0;
    return `MTK_SYM_W'($rtoi(rounded));
  endfunction

  // Per-channel scenario
  real         amp                       [N];
  real         phase0                    [N];
  real         freq                      [N];
  real         sigma                     [N];
  int          rate                      [N];
  int          side_freq                 [N];
  int          symbol                    [N];
  logic        tx_bit                    [N];
  logic [31:0] idx                       [N];
  logic [ 3:0] gen                       [N];
  logic [ 3:0] model_gen                 [N];

  // Results of the last symbol
  logic        out_bit;
  logic        out_lock;
  logic        out_slip;
  int          out_snr;
  int          out_freq;
  int          out_soft;

  // Forced jump of the loop phase on the next symbol
  bit          force_jump = 1'b0;
  logic [23:0] jump_phase;
  logic [23:0] jump_amount = 24'h80_0000;
  bit          jump_now;

  // Amplitudes are drawn uniform between amp_min and amp_max, or
  // log-uniform with +amp_log
  real         amp_min = 2048.0;
  real         amp_max = 4096.0;
  bit          amp_log = 1'b0;

  task automatic new_scenario(input int ch, input real snr_db, input real freq_max);
    amp[ch]       = amp_log ? amp_min * ((amp_max / amp_min) ** uniform()) :
                              amp_min + (amp_max - amp_min) * uniform();
    phase0[ch] = uniform();
    freq[ch] = freq_max * (2.0 * uniform() - 1.0);
    sigma[ch] = amp[ch] / $sqrt(2.0 * (10.0 ** (snr_db / 10.0)));
    rate[ch] = ch % 3;
    side_freq[ch] = int'($urandom % 8192) - 4096;
    symbol[ch] = 0;
  endtask

  // ==========================================================================
  // Reference model, bit-exact, from the demodulator specification
  // ==========================================================================
  longint model_phase       [N];
  longint model_integ       [N];
  longint model_amp         [N];
  longint model_mag         [N];
  longint model_metric      [N];
  bit     model_lock        [N];
  longint model_evm         [N];
  longint model_ref         [N];
  bit     model_hold        [N];
  int     model_count       [N];
  longint model_slip_ref    [N];
  longint model_turn_re     [N];
  longint model_turn_im     [N];

  int     error_limited = 0;
  bit     exp_bit;
  int     exp_soft;
  bit     exp_lock;
  bit     exp_slip;
  int     exp_snr;
  int     exp_freq;

  function automatic longint round_half_away(longint value, int shift);
    if (value >= 0) return (value + (longint'(1) << (shift - 1))) >>> shift;
    return -((-value + (longint'(1) << (shift - 1))) >>> shift);
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic longint table_value(int p, bit cosine);
    real angle;
    angle = TWO_PI * (p + 0.5) / 1024.0;
    return cosine ? longint'($floor(
        2047.0 * $cos(angle) + 0.5
    )) : longint'($floor(
        2047.0 * $sin(angle) + 0.5
    ));
  endfunction

  // Position of the leading one, 0 for 0 and 1
  function automatic int leading_one(longint x);
    int k;
    k = 0;
    for (int b = 0; b < 48; b++) if (x[b]) k = b;
    return k;
  endfunction

  // R(r) = round(256 / (1 + (r + 0.5) / 8))
  function automatic longint recip_value(int r);
    return longint'($floor(256.0 / (1.0 + (r + 0.5) / 8.0) + 0.5));
  endfunction

  function automatic longint log_value(longint x);
    int k;
    int m;
    k = 0;
    for (int b = 0; b < 40; b++) if (x[b]) k = b;
    m = (k >= 6) ? int'((x >> (k - 6)) & 63) : int'((x << (6 - k)) & 63);
    return 128 * k + longint'($floor(128.0 * $ln(1.0 + (m + 0.5) / 64.0) / $ln(2.0) + 0.5));
  endfunction

  // Start phase: half the angle of x^2 by twelve vectoring steps
  function automatic longint start_phase(longint x_re, longint x_im);
    longint x;
    longint y;
    longint z;
    longint x_old;
    longint angle;
    if ((x_re == 0) && (x_im == 0)) return 0;
    x = x_re;
    y = x_im;
    if ((x_re < 0) || ((x_re == 0) && (x_im < 0))) begin
      x = -x_re;
      y = -x_im;
    end
    z = 0;
    for (int i = 0; i < 12; i++) begin
      angle = longint'($floor(16777216.0 * $atan(2.0 ** (-i)) / (2.0 * 3.14159265358979323846) + 0.5));
      x_old = x;
      if (y >= 0) begin
        x = x + (y >>> i);
        y = y - (x_old >>> i);
        z = z + angle;
      end else begin
        x = x - (y >>> i);
        y = y + (x_old >>> i);
        z = z - angle;
      end
    end
    return z & 24'hFF_FFFF;
  endfunction

  task automatic model_symbol(input int ch, input longint x_re, input longint x_im,
                              input bit restart, input bit track, input bit settle,
                              input longint jump);
    longint c;
    longint s;
    longint y_re;
    longint y_im;
    longint error;
    longint abs_re;
    longint abs_im;
    longint dev;
    longint square;
    bit     outlier;
    bit     held;
    longint step;
    int     gear;
    longint log_amp;
    longint log_evm;
    longint snr;
    longint predict;
    longint offset;
    longint turn_re_old;
    longint turn_im_old;
    longint fold;
    bit     turn;
    longint magnitude;
    longint mag_int;
    longint scaled;
    int     mag_gear;
    int     q;
    int     r;
    int     p;
    bit     start;
    if (restart || settle) begin
      model_phase[ch] = 0;
      model_integ[ch] = 0;
      model_amp[ch] = 0;
      model_mag[ch] = 0;
      model_metric[ch] = 0;
      model_lock[ch] = 0;
      model_evm[ch] = 0;
      model_ref[ch] = 0;
      model_hold[ch] = 0;
      model_count[ch] = 0;
      model_slip_ref[ch] = 0;
      model_turn_re[ch] = 0;
      model_turn_im[ch] = 0;
    end
    if (settle) begin
      x_re = 0;
      x_im = 0;
    end
    model_phase[ch] = (model_phase[ch] + jump) & 24'hFF_FFFF;

    p = int'(model_phase[ch] >> 14);
    c = table_value(p, 1'b1);
    s = table_value(p, 1'b0);
    y_re = clamp(round_half_away(x_re * c + x_im * s, 11), -32768, 32767);
    y_im = clamp(round_half_away(x_im * c - x_re * s, 11), -32768, 32767);

    exp_bit = (y_re > 0);
    exp_soft = int'(clamp((y_re >= 0) ? (y_re >>> 5) : -((-y_re) >>> 5), -127, 127));

    start = (model_count[ch] == 0);
    gear = 0;
    for (int b = 1; b <= 8; b++) if (model_count[ch] >= (1 << b)) gear = b;
    mag_gear = 0;
    for (int b = 1; b <= 4; b++) if (model_count[ch] + 1 >= (1 << b)) mag_gear = b;
    abs_re = (y_re < 0) ? -y_re : y_re;
    abs_im = (y_im < 0) ? -y_im : y_im;

    // Magnitude average N, then the error scaled by R(r) 2^(4 - q)
    magnitude = ((abs_re > abs_im) ? abs_re : abs_im) + (((abs_re > abs_im) ? abs_im : abs_re) >>> 1);
    model_mag[ch] = model_mag[ch] + (((magnitude <<< 4) - model_mag[ch]) >>> mag_gear);
    mag_int = model_mag[ch] >>> 4;
    if (mag_int == 0) begin
      error = 0;
    end else begin
      q = leading_one(mag_int);
      r = (q >= 3) ? int'((mag_int >> (q - 3)) & 7) : int'((mag_int << (3 - q)) & 7);
      scaled = (exp_bit ? y_im : -y_im) * recip_value(r);
      scaled = (q <= 4) ? (scaled <<< (4 - q)) : (scaled >>> (q - 4));
      error = clamp(scaled, -32768, 32767);
      if (error != scaled) error_limited++;
    end

    if (start) begin
      model_integ[ch] = 0;
      model_phase[ch] = start_phase(x_re, x_im);
    end else begin
      model_integ[ch] =
          clamp(model_integ[ch] + (error <<< (track ? 1 : 4)), -(1 << 21), (1 << 21) - 1);
      model_phase[ch] = (model_phase[ch] + (error <<< (track ? 6 : 8)) +
                         model_integ[ch]) & 24'hFF_FFFF;

      // EVM sample against the reference R. Above 6 V it is an outlier,
      // which holds R and V, and so does the symbol after it. A held symbol
      // holds A as well when abs(Re y) is not above R.
      dev = (gear == 0) ? 0 : clamp(abs_re - (model_ref[ch] >>> 3), -65535, 65535);
      square = clamp(dev * dev + y_im * y_im, 0, 64'hFFFF_FFFF);
      outlier = (gear >= 3) && (square > 6 * model_evm[ch]);
      held = outlier || model_hold[ch];
      model_hold[ch] = outlier;
      // A in 2^-2 LSB and V in LSB^2, steps rounded to nearest, halves up
      if (!held || abs_re > (model_ref[ch] >>> 3)) begin
        step = (abs_re <<< 2) - model_amp[ch];
        model_amp[ch] = model_amp[ch] + ((step + ((64'sd1 <<< gear) >>> 1)) >>> gear);
      end
      if (!held) begin
        step = square - model_evm[ch];
        model_evm[ch] = model_evm[ch] + ((step + ((64'sd1 <<< gear) >>> 1)) >>> gear);
        model_ref[ch] = model_ref[ch] + (((abs_re <<< 3) - model_ref[ch]) >>> ((gear > 3) ? 3 : gear));
      end
      model_metric[ch] = model_metric[ch] + ((((abs_re - abs_im) <<< 4) - model_metric[ch]) >>> 4);
    end

    // Turn of the folded square, averaged with weight 1/4 in 2^-2 of 8 LSB
    turn_re_old = model_turn_re[ch];
    turn_im_old = model_turn_im[ch];
    if (!start) begin
      fold = (abs_re < abs_im) ? abs_re : abs_im;
      if ((y_re < 0) != (y_im < 0)) fold = -fold;
      model_turn_re[ch] = turn_re_old + (((((abs_re - abs_im) >>> 3) <<< 2) - turn_re_old) >>> 2);
      model_turn_im[ch] = turn_im_old + ((((fold >>> 3) <<< 2) - turn_im_old) >>> 2);
    end
    turn = (turn_re_old < 0) && (model_turn_re[ch] < 0) &&
           ((turn_im_old < 0) != (model_turn_im[ch] < 0));
    // Before sync found the count stops at 31
    if (track) begin
      if (model_count[ch] < 511) model_count[ch]++;
    end else begin
      model_count[ch] = (model_count[ch] >= 31) ? 31 : model_count[ch] + 1;
    end

    // M in 2^-4 LSB against A in 2^-2 LSB
    if (!model_lock[ch]) model_lock[ch] = (model_metric[ch] > 2 * model_amp[ch]);
    else model_lock[ch] = !(model_metric[ch] < model_amp[ch]);
    exp_lock = model_lock[ch];

    if ((model_amp[ch] >>> 2) == 0) exp_snr = 0;
    else if (model_evm[ch] == 0) exp_snr = 255;
    else begin
      log_amp = log_value(model_amp[ch] >>> 2);
      log_evm = log_value(model_evm[ch]);
      snr = ((2 * log_amp - log_evm) * 1541 + 8192) >>> 14;
      exp_snr = int'(clamp(snr, 0, 255));
    end

    if (track) begin
      predict = (model_slip_ref[ch] + (model_integ[ch] >>> 8)) & 16'hFFFF;
      offset  = ((model_phase[ch] >> 8) - predict) & 16'hFFFF;
      if (offset >= 32768) offset = offset - 65536;
      exp_slip = (offset > 16384) || (offset < -16384) || turn;
      model_slip_ref[ch] = exp_slip ? (model_phase[ch] >> 8) :
          ((predict + (offset >>> 5)) & 16'hFFFF);
    end else begin
      exp_slip = 1'b0;
      model_slip_ref[ch] = model_phase[ch] >> 8;
    end

    exp_freq = int'(16'(side_freq[ch] + (model_integ[ch] >>> (FREQ_SHIFT + rate[ch]))));
    if (exp_freq >= 32768) exp_freq -= 65536;

    // A settling symbol leaves every field at zero
    if (settle) begin
      model_phase[ch] = 0;
      model_integ[ch] = 0;
      model_amp[ch] = 0;
      model_mag[ch] = 0;
      model_metric[ch] = 0;
      model_lock[ch] = 0;
      model_evm[ch] = 0;
      model_ref[ch] = 0;
      model_hold[ch] = 0;
      model_count[ch] = 0;
      model_slip_ref[ch] = 0;
      model_turn_re[ch] = 0;
      model_turn_im[ch] = 0;
    end
  endtask

  // Sends one symbol and waits for its result, 16 clocks later
  task automatic send(input int ch, input real re, input real im, input bit clr, input bit track,
                      input bit reacq, input bit settle = 1'b0);
    @(negedge clk);
    s_valid                  = 1'b1;
    s_tag                    = '0;
    s_tag[`MTK_TAG_CH]       = ch[`MTK_CH_W-1:0];
    s_tag[`MTK_TAG_IDX]      = idx[ch];
    s_tag[`MTK_TAG_GEN]      = gen[ch];
    s_tag[`MTK_TAG_RATE]     = rate[ch][1:0];
    s_tag[`MTK_TAG_DPHASE]   = 2'd0;
    s_tag[`MTK_TAG_CLR]      = clr;
    s_tag[`MTK_TAG_TRACK]    = track;
    s_tag[`MTK_TAG_REACQ]    = reacq;
    s_tag[`MTK_TAG_DSTROBE]  = 1'b1;
    s_side                   = '0;
    s_side[`MTK_SIDE_FREQ]   = side_freq[ch][`MTK_FREQ_W-1:0];
    s_side[`MTK_SIDE_RSSI]   = 8'(ch);
    s_side[`MTK_SIDE_SETTLE] = settle;
    s_i                      = quantize(re);
    s_q                      = quantize(im);
    idx[ch]                  = idx[ch] + 1;
    symbols_sent++;
    @(negedge clk);
    s_valid  = 1'b0;
    jump_now = force_jump;
    if (force_jump) begin
      @(negedge clk);
      jump_phase = dut.phase_reg + jump_amount;
      force dut.phase_reg = jump_phase;
      repeat (12) @(negedge clk);
      release dut.phase_reg;
      repeat (2) @(negedge clk);
      force_jump = 1'b0;
    end else begin
      repeat (15) @(negedge clk);
    end
    if (m_valid !== 1'b1) begin
      $error("seed %0d ch %0d cycle %0d: m_valid expected 16 clocks after s_valid", seed, ch,
             cycles);
      errors++;
    end
    if (m_tag[`MTK_TAG_CH] != ch) begin
      $error("seed %0d ch %0d cycle %0d: m_tag channel %0d", seed, ch, cycles, m_tag[`MTK_TAG_CH]);
      errors++;
    end
    out_bit  = m_bit;
    out_lock = m_lock;
    out_slip = m_slip;
    out_snr  = m_snr;
    out_freq = $signed(m_freq);
    out_soft = $signed(m_soft);

    model_symbol(ch, $signed(quantize(re)), $signed(quantize(im)),
                 clr || reacq || (model_gen[ch] != gen[ch]), track, settle,
                 jump_now ? longint'(jump_amount) : 0);
    model_gen[ch] = gen[ch];
    if (out_bit !== exp_bit || out_soft != exp_soft || out_lock !== exp_lock ||
        out_slip !== exp_slip || out_snr != exp_snr || out_freq != exp_freq) begin
      $error(
          "seed %0d ch %0d cycle %0d: bit %0d soft %0d lock %0d slip %0d snr %0d freq %0d, model %0d %0d %0d %0d %0d %0d",
          seed, ch, cycles, out_bit, out_soft, out_lock, out_slip, out_snr, out_freq, exp_bit,
          exp_soft, exp_lock, exp_slip, exp_snr, exp_freq);
      errors++;
    end
  endtask

  // Next symbol of a channel: random bit, carrier rotation, noise
  task automatic next_symbol(input int ch, input bit invert, output real re, output real im);
    real angle;
    real value;
    tx_bit[ch] = $urandom % 2;
    value      = tx_bit[ch] ? amp[ch] : -amp[ch];
    if (invert) value = -value;
    angle      = TWO_PI * (phase0[ch] + freq[ch] * symbol[ch]);
    re         = value * $cos(angle) + sigma[ch] * gauss();
    im         = value * $sin(angle) + sigma[ch] * gauss();
    symbol[ch] = symbol[ch] + 1;
  endtask

  // ==========================================================================
  // Lock from a random phase and frequency
  // ==========================================================================
  task automatic run_lock(input int trials, input int length, input int lock_bound,
                          input real snr_db, input real freq_max, input int freq_tol);
    int  lock_at        [  N];
    int  polarity       [  N];
    int  bit_errors = 0;
    int  worst = 0;
    real freq_sum = 0.0;
    real freq_sq = 0.0;
    int  histogram      [0:7];
    real re;
    real im;
    int  expected;
    for (int b = 0; b < 8; b++) histogram[b] = 0;
    for (int trial = 0; trial < trials; trial++) begin
      for (int ch = 0; ch < N; ch++) begin
        new_scenario(ch, snr_db, freq_max);
        lock_at[ch]  = -1;
        polarity[ch] = 0;
      end
      for (int k = 0; k < length; k++) begin
        for (int ch = 0; ch < N; ch++) begin
          next_symbol(ch, 1'b0, re, im);
          // a zero symbol first: Re y = 0 decides 0
          if (k == 0) begin
            re = 0.0;
            im = 0.0;
          end
          send(ch, re, im, k == 0, 1'b0, 1'b0);
          if (lock_at[ch] < 0 && out_lock) lock_at[ch] = k;
          if (lock_at[ch] >= 0 && k >= lock_at[ch] + 16) begin
            if (!out_lock) begin
              $error("seed %0d ch %0d trial %0d symbol %0d: lock lost at %0.1f dB", seed, ch,
                     trial, k, snr_db);
              errors++;
            end
            if (polarity[ch] == 0) polarity[ch] = (out_bit == tx_bit[ch]) ? 1 : -1;
            else if ((out_bit == tx_bit[ch]) != (polarity[ch] > 0)) bit_errors++;
          end
          if (k == length - 1) begin
            expected = side_freq[ch] +
                $rtoi(freq[ch] * 16384.0 / (1 << rate[ch]) / (1 << (FREQ_SHIFT - 10)));
            freq_sum += out_freq - expected;
            freq_sq += (out_freq - expected) * (out_freq - expected);
            if (out_freq - expected > freq_tol || expected - out_freq > freq_tol) begin
              $error("seed %0d ch %0d trial %0d: m_freq expected %0d seen %0d", seed, ch, trial,
                     expected, out_freq);
              errors++;
            end
          end
        end
      end
      for (int ch = 0; ch < N; ch++) begin
        if (lock_at[ch] < 0 || lock_at[ch] > lock_bound) begin
          $error(
              "seed %0d ch %0d trial %0d: lock at symbol %0d, bound %0d (phase %0.3f freq %0.4f)",
              seed, ch, trial, lock_at[ch], lock_bound, phase0[ch], freq[ch]);
          errors++;
        end
        if (lock_at[ch] > worst) worst = lock_at[ch];
        if (lock_at[ch] >= 0) histogram[(lock_at[ch]/8>7)?7 : lock_at[ch]/8]++;
      end
    end
    $display("lock: %0d trials x %0d channels, worst lock symbol %0d, bit errors %0d", trials, N,
             worst, bit_errors);
    $display("freq error mean %0.2f rms %0.2f", freq_sum / (trials * N),
             $sqrt(freq_sq / (trials * N)));
    // The integrator is not averaged, so only its bias is checked tightly
    if (freq_sum / (trials * N) > 4.0 || freq_sum / (trials * N) < -4.0) begin
      $error("seed %0d: m_freq bias %0.2f", seed, freq_sum / (trials * N));
      errors++;
    end
    for (int b = 0; b < 8; b++) $display("  lock at %0d..%0d: %0d", 8 * b, 8 * b + 7, histogram[b]);
    // Expected 0.5 errors at 10 dB over the symbols checked
    if (bit_errors > 5) begin
      $error("seed %0d: %0d decision errors after lock", seed, bit_errors);
      errors++;
    end
  endtask

  // ==========================================================================
  // Forced half-cycle jump of the loop phase in tracking mode
  // ==========================================================================
  task automatic run_slip(input int length, input int jump_at);
    int  polarity  [N];
    int  slips = 0;
    real re;
    real im;
    bit  same;
    for (int ch = 0; ch < N; ch++) begin
      new_scenario(ch, 10.0, 0.002);
      polarity[ch] = 0;
    end
    for (int k = 0; k < length; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        next_symbol(ch, 1'b0, re, im);
        // even channels: half a turn at once; channel 1: a sixth of a turn
        // on two symbols in a row; channel 3: a sixth of a turn once
        force_jump  = (k == jump_at) && (ch % 2 == 0) ||
                      (k == jump_at + 100 || k == jump_at + 101) && (ch == 1) ||
                      (k == jump_at + 100) && (ch == 3);
        jump_amount = (ch % 2 == 0) ? 24'h80_0000 : 24'h2A_AAAB;
        send(ch, re, im, k == 0, k >= 64, 1'b0);
        same = (out_bit == tx_bit[ch]);
        if (out_slip) slips++;
        if (k == jump_at + 101 && ch == 1) begin
          if (!out_slip) begin
            $error("seed %0d ch %0d symbol %0d: loop phase moved a third of a turn, no slip", seed,
                   ch, k);
            errors++;
          end
        end else if (k == jump_at && ch % 2 == 0) begin
          if (!out_slip) begin
            $error("seed %0d ch %0d symbol %0d: forced jump not flagged as a slip", seed, ch, k);
            errors++;
          end
        end else if (out_slip) begin
          $error("seed %0d ch %0d symbol %0d: unexpected slip", seed, ch, k);
          errors++;
        end
        if (k == 48) polarity[ch] = same ? 1 : -1;
        if (k > 48 && k != jump_at && (ch % 2 == 0 || k < jump_at + 100)) begin
          // the forced channels decide inverted after the jump
          if ((same == (polarity[ch] > 0)) == (k > jump_at && ch % 2 == 0)) begin
            $error("seed %0d ch %0d symbol %0d: decision polarity wrong", seed, ch, k);
            errors++;
          end
        end
      end
    end
    $display("slip: %0d slips flagged", slips);
  endtask

  // ==========================================================================
  // Carrier frequency step in tracking mode
  // ==========================================================================
  // A step of 0.04 turn per symbol is far beyond what the tracking loop
  // holds, so every channel slips within a few symbols of it.
  task automatic run_freq_step(input int length, input int step_at, input real step,
                               input int slip_bound);
    int  first_slip [N];
    int  slips = 0;
    real re;
    real im;
    for (int ch = 0; ch < N; ch++) begin
      new_scenario(ch, 10.0, 0.002);
      first_slip[ch] = -1;
    end
    for (int k = 0; k < length; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        if (k == step_at) begin
          phase0[ch] = phase0[ch] - ((ch % 2 == 0) ? step : -step) * k;
          freq[ch]   = freq[ch] + ((ch % 2 == 0) ? step : -step);
        end
        next_symbol(ch, 1'b0, re, im);
        send(ch, re, im, k == 0, k >= 64, 1'b0);
        if (out_slip) begin
          slips++;
          if (k < step_at) begin
            $error("seed %0d ch %0d symbol %0d: slip before the step", seed, ch, k);
            errors++;
          end else if (first_slip[ch] < 0) begin
            first_slip[ch] = k;
          end
        end
      end
    end
    for (int ch = 0; ch < N; ch++) begin
      if (first_slip[ch] < 0 || first_slip[ch] > step_at + slip_bound) begin
        $error("seed %0d ch %0d: first slip at symbol %0d, step at %0d, bound %0d", seed, ch,
               first_slip[ch], step_at, slip_bound);
        errors++;
      end
    end
    $display("freq step: %0d slips flagged", slips);
  endtask

  // ==========================================================================
  // Inverted input on odd channels gives inverted decisions
  // ==========================================================================
  task automatic run_invert(input int length);
    real  re;
    real  im;
    logic bit_even;
    int   lock_even;
    int   snr_even;
    int   freq_even;
    int   slip_even;
    int   soft_even;
    int   checked = 0;
    bit   track;
    bit   reacq;
    for (int ch = 0; ch < N; ch += 2) begin
      new_scenario(ch, 8.0, 0.004);
    end
    for (int k = 0; k < length; k++) begin
      for (int ch = 0; ch < N; ch += 2) begin
        next_symbol(ch, 1'b0, re, im);
        track = (k >= 100) && (k < length / 2 + 300);
        reacq = (k == length / 2);
        // a clear whose own symbol was lost: only GEN advances
        if (k == length / 2 + 700) begin
          gen[ch]++;
          gen[ch+1]++;
        end
        rate[ch+1] = rate[ch];
        side_freq[ch+1] = side_freq[ch];
        send(ch, re, im, k == 0, track, reacq);
        bit_even  = out_bit;
        lock_even = out_lock;
        snr_even  = out_snr;
        freq_even = out_freq;
        slip_even = out_slip;
        soft_even = out_soft;
        send(ch + 1, -re, -im, k == 0, track, reacq);
        if (soft_even != 0) begin
          checked++;
          if (out_bit != !bit_even) begin
            $error("seed %0d ch %0d symbol %0d: decision %0d, inverted channel %0d", seed, ch, k,
                   bit_even, out_bit);
            errors++;
          end
        end
        if (out_lock != lock_even || out_snr != snr_even || out_freq != freq_even ||
            out_slip != slip_even || out_soft != -soft_even) begin
          $error("seed %0d ch %0d symbol %0d: loop state differs for inverted input", seed, ch, k);
          errors++;
        end
      end
    end
    $display("invert: %0d decision pairs checked", checked);
  endtask

  // ==========================================================================
  // SNR estimate in tracking mode
  // ==========================================================================
  task automatic run_snr(input real snr_db, input int settle, input int length);
    real re;
    real im;
    int  expected;
    int  low = 255;
    int  high = 0;
    expected = $rtoi(4.0 * snr_db + 0.5);
    for (int ch = 0; ch < N; ch++) new_scenario(ch, snr_db, 0.002);
    for (int k = 0; k < settle + length; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        next_symbol(ch, 1'b0, re, im);
        send(ch, re, im, k == 0, k >= 150, 1'b0);
        if (k >= settle) begin
          if (out_snr < low) low = out_snr;
          if (out_snr > high) high = out_snr;
          if (out_snr > expected + 4 || out_snr < expected - 4) begin
            $error("seed %0d ch %0d symbol %0d: SNR %0d quarter dB, expected %0d +- 4", seed, ch,
                   k, out_snr, expected);
            errors++;
          end
        end
      end
    end
    $display("snr: %0.1f dB, readings %0d..%0d quarter dB, expected %0d", snr_db, low, high,
             expected);
  endtask

  // ==========================================================================
  // Short frames with blanked symbols, a level step and a noise lead
  // ==========================================================================
  // Each frame restarts the loop and lasts 64 symbols after a lead of noise
  // alone at lead_level times the symbol amplitude, which brings no restart.
  // A frame carries blanked stretches of blank_run zero symbols, the symbol
  // after each scaled by edge, like the edge of a stretch that the matched
  // filter spreads. With one stretch it falls between symbols 8 and 40,
  // otherwise the stretches are spread over symbols 8 to 56. The level rises
  // by the given factor at symbol 40, where tracking starts. The SNR of the
  // last symbol must be within bound quarter dB of Es/N0.
  task automatic run_short(input real snr_db, input int frames, input real step,
                           input int blanks, input int blank_run, input real edge_scale, input int lead,
                           input real lead_level, input int bound);
    real re;
    real im;
    int  expected;
    int  blank       [4];
    int  low = 255;
    int  high = 0;
    int  k;
    bit  zero;
    bit  after;
    real scale;
    expected = $rtoi(4.0 * snr_db + 0.5);
    for (int f = 0; f < frames; f++) begin
      if (blanks == 1) blank[0] = 8 + int'($urandom % 33);
      else for (int b = 0; b < blanks; b++) blank[b] = 8 + b * (48 / blanks) + int'($urandom % 5);
      for (int ch = 0; ch < N; ch++) new_scenario(ch, snr_db, 0.002);
      for (int j = 0; j < lead + 64; j++) begin
        k = j - lead;
        zero  = 1'b0;
        after = 1'b0;
        for (int b = 0; b < blanks; b++) begin
          if (k >= blank[b] && k < blank[b] + blank_run) zero = 1'b1;
          if (k == blank[b] + blank_run) after = 1'b1;
        end
        for (int ch = 0; ch < N; ch++) begin
          if (k == 40) amp[ch] = amp[ch] * step;
          scale = after ? edge_scale : 1.0;
          next_symbol(ch, 1'b0, re, im);
          if (k < 0) begin
            re = lead_level * amp[ch] * gauss();
            im = lead_level * amp[ch] * gauss();
          end else if (zero) begin
            re = 0.0;
            im = 0.0;
          end else if (after) begin
            re = scale * re;
            im = scale * im;
          end
          send(ch, re, im, j == 0, k >= 40, 1'b0);
          if (k == 63) begin
            if (out_snr < low) low = out_snr;
            if (out_snr > high) high = out_snr;
            if (out_snr > expected + bound || out_snr < expected - bound) begin
              $error("seed %0d ch %0d frame %0d: SNR %0d quarter dB, expected %0d +- %0d", seed,
                     ch, f, out_snr, expected, bound);
              errors++;
            end
          end
        end
      end
    end
    $display("short frames: %0.1f dB, readings %0d..%0d quarter dB, expected %0d", snr_db, low,
             high, expected);
  endtask

  // ==========================================================================
  // Settling symbols restart the loop in any mode
  // ==========================================================================
  task automatic run_settle(input int length);
    real re;
    real im;
    bit settle;
    bit track;
    int settled = 0;
    int relocked = 0;
    int since[N];
    for (int ch = 0; ch < N; ch++) begin
      new_scenario(ch, 10.0, 0.004);
      since[ch] = -1;
    end
    for (int k = 0; k < length; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        next_symbol(ch, 1'b0, re, im);
        // runs of five settling symbols, zero as the timing unit sends them
        // or, on odd channels, with the symbol left in
        settle = (k % 150 >= 100) && (k % 150 < 105) && (k % 300 < 150 || ch % 2 == 0);
        track  = (k % 600 >= 300);
        if (settle && ch % 2 == 0) begin
          re = 0.0;
          im = 0.0;
        end
        send(ch, re, im, k == 0, track, 1'b0, settle);
        if (settle) begin
          settled++;
          since[ch] = 0;
          if (out_bit !== 1'b0 || out_soft != 0 || out_lock !== 1'b0 || out_slip !== 1'b0) begin
            $error(
                "seed %0d ch %0d symbol %0d: settling symbol left bit %0d soft %0d lock %0d slip %0d",
                seed, ch, k, out_bit, out_soft, out_lock, out_slip);
            errors++;
          end
        end else if (since[ch] >= 0) begin
          since[ch]++;
          if (out_lock) begin
            relocked++;
            since[ch] = -1;
          end else if (since[ch] > 40) begin
            $error("seed %0d ch %0d symbol %0d: no lock within 40 symbols of a restart", seed, ch,
                   k);
            errors++;
            since[ch] = -1;
          end
        end
      end
    end
    $display("settle: %0d settling symbols, %0d relocks", settled, relocked);
  endtask

  // ==========================================================================
  // Level steps of 30 dB with a phase step, which the error limit absorbs
  // ==========================================================================
  task automatic run_level_step(input int length);
    real re;
    real im;
    for (int ch = 0; ch < N; ch++) new_scenario(ch, 20.0, 0.002);
    for (int k = 0; k < length; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        if (k == length / 2) begin
          amp[ch]    = (ch % 2 == 0) ? amp[ch] * 32.0 : amp[ch] / 32.0;
          sigma[ch]  = sigma[ch] * ((ch % 2 == 0) ? 32.0 : 1.0 / 32.0);
          phase0[ch] = phase0[ch] + ((ch < 2) ? 0.2 : -0.2);
        end
        next_symbol(ch, 1'b0, re, im);
        send(ch, re, im, k == 0, k >= 100, 1'b0);
        // After a step down, LOCK waits for the slow amplitude average
        if (ch % 2 == 0 && k >= length / 2 + 64 && !out_lock) begin
          $error("seed %0d ch %0d symbol %0d: no lock 64 symbols after a level step", seed, ch, k);
          errors++;
        end
      end
    end
    $display("level step: scaled error limited on %0d symbols", error_limited);
    if (error_limited == 0) begin
      $error("seed %0d: the level step never reached the error limit", seed);
      errors++;
    end
  endtask

  // ==========================================================================
  // Reset in the middle of a symbol, then a clear in the first cycle after
  // ==========================================================================
  task automatic run_reset();
    real re;
    real im;
    for (int ch = 0; ch < N; ch++) new_scenario(ch, 10.0, 0.002);
    for (int k = 0; k < 100; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        next_symbol(ch, 1'b0, re, im);
        send(ch, re, im, k == 0, 1'b0, 1'b0);
      end
    end
    @(negedge clk);
    s_valid = 1'b1;
    s_tag[`MTK_TAG_CH] = 1;
    @(negedge clk);
    s_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // the cut symbol never appears; the next one comes in the first cycle
    // after reset and carries a clear
    @(posedge clk);
    if (m_valid) begin
      $error("seed %0d cycle %0d: output in the first cycle after reset", seed, cycles);
      errors++;
    end
    for (int k = 0; k < 200; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        next_symbol(ch, 1'b0, re, im);
        send(ch, re, im, k == 0, 1'b0, 1'b0);
        if (k == 199 && !out_lock) begin
          $error("seed %0d ch %0d: no lock after reset and clear", seed, ch);
          errors++;
        end
      end
    end
    @(negedge clk);
    if (outputs_seen != symbols_sent) begin
      $error("seed %0d: %0d outputs for %0d symbols sent through a reset", seed, outputs_seen,
             symbols_sent);
      errors++;
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    real snr_db;
    real level_step;
    int  lock_bound;
    int  frames;
    int  blanks;
    int  blank_run;
    real edge_scale;
    int  lead;
    real lead_level;
    int  bound;
    // The simulator seeds the generator; the first draw names the stream
    seed = $urandom;
    if (!$value$plusargs("mode=%s", mode)) mode = "lock";
    if (!$value$plusargs("snr_db=%f", snr_db)) snr_db = 10.0;
    if (!$value$plusargs("lock_bound=%d", lock_bound)) lock_bound = 40;
    if (!$value$plusargs("frames=%d", frames)) frames = 50;
    if (!$value$plusargs("level_step=%f", level_step)) level_step = 1.0;
    if (!$value$plusargs("blanks=%d", blanks)) blanks = 1;
    if (!$value$plusargs("blank_run=%d", blank_run)) blank_run = 1;
    if (!$value$plusargs("edge=%f", edge_scale)) edge_scale = 1.0;
    if (!$value$plusargs("lead=%d", lead)) lead = 0;
    if (!$value$plusargs("lead_level=%f", lead_level)) lead_level = 0.7;
    if (!$value$plusargs("bound=%d", bound)) bound = 12;
    if (!$value$plusargs("amp_min=%f", amp_min)) amp_min = 2048.0;
    if (!$value$plusargs("amp_max=%f", amp_max)) amp_max = 4096.0;
    amp_log = $test$plusargs("amp_log");
    for (int ch = 0; ch < N; ch++) begin
      idx[ch] = 0;
      gen[ch] = 0;
      model_gen[ch] = 0;
      new_scenario(ch, snr_db, 0.0);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // The m_freq bound is about ten times the rms error of the integrator at
    // 9.6 kbaud and the acquisition gains, 17 header units at 10 dB, at any
    // amplitude
    case (mode)
      "lock":   run_lock(100, 160, lock_bound, snr_db, 0.004, 180);
      "slip":   run_slip(600, 300);
      "step":   run_freq_step(400, 200, 0.04, 24);
      "invert": run_invert(3000);
      "snr":    run_snr(snr_db, 1200, 2000);
      "short":
      run_short(snr_db, frames, level_step, blanks, blank_run, edge_scale, lead, lead_level, bound);
      "reset":  run_reset();
      "settle": run_settle(1800);
      "level":  run_level_step(600);
      default: begin
        $error("unknown mode %s", mode);
        errors++;
      end
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
