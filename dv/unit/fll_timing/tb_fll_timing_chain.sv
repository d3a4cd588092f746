// ============================================================================
// tb_fll_timing_chain.sv : filter array and FLL timing unit together
// ============================================================================
`include "mtk_defs.vh"

module tb_fll_timing_chain #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam ACTIVE = 2;
  localparam RESOLUTION = 64;
  localparam SPAN = 12;
  localparam TABLE = 2 * SPAN * RESOLUTION;
  localparam PULSE_FRAC = 4;
  localparam MAX_SYMS = 20000;

  // Stated bounds: lock within LOCK_SYMS strobes, then every symbol has the
  // right sign and at least EYE_BOUND of the mean amplitude.
  localparam LOCK_SYMS = 24;
  localparam real EYE_BOUND = 0.5;
  real    eye_bound;

  integer nsym;
  integer preamble;
  integer track_at;
  integer idle_at;
  integer reacq_at;
  integer rate;
  integer relock_syms;
  integer seed;
  integer noise_seed;
  real    ppm           [ACTIVE];
  real    tau0          [ACTIVE];
  real    carrier       [ACTIVE];
  real    offset        [ACTIVE];
  real    noise_rms;
  integer dump_file = 0;
  string  dump_path;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                    s_valid = 1'b0;
  reg  [ `MTK_TAG_W-1:0] s_tag = '0;
  reg  [`MTK_SIDE_W-1:0] s_side = '0;
  reg  [`MTK_LINE_W-1:0] s_i = '0;
  reg  [`MTK_LINE_W-1:0] s_q = '0;
  reg                    fll_rd_en = 1'b0;
  reg  [  `MTK_CH_W-1:0] fll_rd_channel = '0;
  wire                   f_valid;
  wire [ `MTK_TAG_W-1:0] f_tag;
  wire [`MTK_SIDE_W-1:0] f_side;
  wire [`MTK_FILT_W-1:0] f_out               [6];
  wire                   m_valid;
  wire [ `MTK_TAG_W-1:0] m_tag;
  wire [`MTK_SIDE_W-1:0] m_side;
  wire [ `MTK_SYM_W-1:0] m_i;
  wire [ `MTK_SYM_W-1:0] m_q;
  wire [`MTK_FLLH_W-1:0] fll_rd_data;

  mtk_filter_array #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_filter_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_tag       (s_tag),
      .s_side      (s_side),
      .s_i         (s_i),
      .s_q         (s_q),
      .m_valid     (f_valid),
      .m_tag       (f_tag),
      .m_side      (f_side),
      .m_mf_i      (f_out[0]),
      .m_mf_q      (f_out[1]),
      .m_narrow_a_i(f_out[2]),
      .m_narrow_a_q(f_out[3]),
      .m_narrow_b_i(f_out[4]),
      .m_narrow_b_q(f_out[5])
  );

  // Carrier estimator as the unit sees it: in WAIT from the clear up to
  // IDLE_AT symbols, where an estimate that keeps the loop's own timing and
  // carrier is taken to land, and from a reacquire up to TRACK.
  wire [`MTK_SIDX_W-1:0] f_sidx = f_tag[`MTK_TAG_SIDX];
  wire est_busy = !f_tag[`MTK_TAG_TRACK] &&
      (f_sidx < 4 * idle_at || (reacq_at > 0 && f_sidx >= 4 * reacq_at));

  mtk_fll_timing #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (f_valid),
      .s_tag         (f_tag),
      .s_side        (f_side),
      .s_mf_i        (f_out[0]),
      .s_mf_q        (f_out[1]),
      .s_narrow_a_i  (f_out[2]),
      .s_narrow_a_q  (f_out[3]),
      .s_narrow_b_i  (f_out[4]),
      .s_narrow_b_q  (f_out[5]),
      .s_sq          (1'b0),
      .s_rssi        ({`MTK_RSSI_W{1'b0}}),
      .s_est_valid   (1'b0),
      .s_est_freq    ({`MTK_EST_W{1'b0}}),
      .s_est_theta   ({`MTK_EST_THETA_W{1'b0}}),
      .s_est_busy    (est_busy),
      .s_est_settle  (1'b0),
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
  // Signal synthesis from the filter pulse responses
  // ==========================================================================
  reg [23:0] pulse_rrc[ TABLE];
  reg        symbols  [ACTIVE] [MAX_SYMS];

  function automatic real pulse_at(input real tau);
    real    position;
    integer index;
    real    frac;
    real    v0;
    real    v1;
    position = (tau + SPAN) * RESOLUTION;
    if (position < 0.0 || position >= TABLE - 1) return 0.0;
    index = $rtoi(position);
    frac = position - index;
    v0 = $signed(pulse_rrc[index]);
    v1 = $signed(pulse_rrc[index+1]);
    return (v0 + frac * (v1 - v0)) / (1 << PULSE_FRAC);
  endfunction

  // Time of sample n of a channel, in transmitter symbols
  function automatic real sample_time(input integer ch, input integer n);
    return n / 4.0 * (1.0 + ppm[ch] * 1.0e-6) + tau0[ch];
  endfunction

  function automatic real baseband(input integer ch, input real t);
    integer first;
    integer k;
    real    sum;
    sum   = 0.0;
    first = $floor(t) - SPAN + 1;
    for (k = first; k < first + 2 * SPAN; k = k + 1) begin
      if (k >= 0 && k < nsym) sum = sum + (symbols[ch][k] ? 1.0 : -1.0) * pulse_at(t - k);
    end
    return sum;
  endfunction

  function automatic [`MTK_LINE_W-1:0] to_word(input real v);
    integer r;
    r = $rtoi(v < 0.0 ? v - 0.5 : v + 0.5);
    if (r > 511) r = 511;
    if (r < -511) r = -511;
    return r[`MTK_LINE_W-1:0];
  endfunction

  // Carrier phase at symbol time t, in radians
  function automatic real carrier_at(input integer ch, input real t);
    return carrier[ch] + 2.0 * 3.14159265358979 * offset[ch] * t;
  endfunction

  function automatic real gauss();
    return $dist_normal(noise_seed, 0, 1000000) / 1000000.0;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  integer sidx[ACTIVE];
  integer cycle = 0;
  integer errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 40_000_000) $fatal(1, "tb_fll_timing_chain: watchdog at cycle %0d", cycle);
  end

  task automatic drive(input integer ch);
    real    t;
    real    x;
    integer n;
    reg [`MTK_TAG_W-1:0] tag;
    n = sidx[ch];
    t = sample_time(ch, n);
    x = baseband(ch, t);
    tag = '0;
    tag[`MTK_TAG_CH] = ch;
    tag[`MTK_TAG_SIDX] = n;
    tag[`MTK_TAG_GEN] = 4'd1;
    tag[`MTK_TAG_RATE] = rate;
    tag[`MTK_TAG_DSTROBE] = 1'b1;
    tag[`MTK_TAG_CLR] = (n == 0);
    tag[`MTK_TAG_TRACK] = (n >= 4 * track_at) && !(reacq_at > 0 && n >= 4 * reacq_at && n < 4 * (reacq_at + 64));
    tag[`MTK_TAG_REACQ] = (reacq_at > 0) && (n == 4 * reacq_at);
    s_tag <= tag;
    s_i <= to_word(x * $cos(carrier_at(ch, t)) + noise_rms * gauss());
    s_q <= to_word(x * $sin(carrier_at(ch, t)) + noise_rms * gauss());
    s_side <= $urandom;
    s_valid <= 1'b1;
    sidx[ch] = n + 1;
  endtask

  // ==========================================================================
  // Output capture
  // ==========================================================================
  integer                 strobes             [ACTIVE];
  integer                 last_symbol         [ACTIVE];
  integer                 count_start         [ACTIVE];
  integer                 count_first_n       [ACTIVE];
  integer                 count_last_n        [ACTIVE];
  real                    amplitude_sum       [ACTIVE];
  integer                 amplitude_cnt       [ACTIVE];
  real                    eye_min             [ACTIVE];
  integer                 reacq_strobe        [ACTIVE];
  real                    fll_sum             [ACTIVE];
  integer                 fll_count           [ACTIVE];
  reg                     read_pending = 1'b0;
  reg     [`MTK_CH_W-1:0] read_channel;

  // FLL corrections after the first 50 symbols and ahead of TRACK, which
  // holds them at zero, read like the derotator
  always @(posedge clk) begin
    read_pending <= fll_rd_en;
    read_channel <= fll_rd_channel;
    if (read_pending && fll_rd_data[`MTK_FLLH_SIDX] >= 200 &&
        fll_rd_data[`MTK_FLLH_SIDX] >= 4 * idle_at &&
        fll_rd_data[`MTK_FLLH_SIDX] < 4 * track_at) begin
      fll_sum[read_channel]   = fll_sum[read_channel] + $signed(fll_rd_data[`MTK_FLLH_ERR0]);
      fll_count[read_channel] = fll_count[read_channel] + 1;
    end
  end

  always @(posedge clk) begin
    integer ch;
    integer n;
    integer k;
    real    value;
    real    t;
    reg     settled;
    if (m_valid) begin
      ch = m_tag[`MTK_TAG_CH];
      n  = m_tag[`MTK_TAG_SIDX];
      if (dump_file != 0)
        $fwrite(dump_file, "out %0d %0d %0d %0d\n", ch, n, $signed(m_i), $signed(m_q));
      // The matched filter lags its input by 16 samples, and the
      // interpolated instant is 1 to 2 samples before the newest one
      t = sample_time(ch, n - 16) - 1.5 / 4.0;
      k = $rtoi($floor(t + 0.5));
      value = $signed(m_i) * $cos(carrier_at(ch, k)) + $signed(m_q) * $sin(carrier_at(ch, k));
      `include "symbol_check.svh"
    end
  end

  // ==========================================================================
  // Sequence and final checks
  // ==========================================================================
  initial begin
    integer ch;
    integer k;
    integer total;
    integer slot;
    real    expected;
    real    mean;
    if (!$value$plusargs("nsym=%d", nsym)) nsym = 600;
    if (!$value$plusargs("preamble=%d", preamble)) preamble = 32;
    if (!$value$plusargs("track_at=%d", track_at)) track_at = 48;
    if (!$value$plusargs("idle_at=%d", idle_at)) idle_at = 32;
    if (!$value$plusargs("reacq_at=%d", reacq_at)) reacq_at = 0;
    if (!$value$plusargs("relock=%d", relock_syms)) relock_syms = LOCK_SYMS;
    if (!$value$plusargs("ppm0=%f", ppm[0])) ppm[0] = 100.0;
    if (!$value$plusargs("ppm1=%f", ppm[1])) ppm[1] = -100.0;
    if (!$value$plusargs("noise=%f", noise_rms)) noise_rms = 0.0;
    // With noise the eye bound gives way to the sign of every symbol
    if (!$value$plusargs("eye=%f", eye_bound)) eye_bound = EYE_BOUND;
    if (!$value$plusargs("offset=%f", offset[0])) offset[0] = 0.01;
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    offset[1] = -offset[0];
    seed = $urandom;
    // Optional trace of inputs and symbols for comparison with a model
    if ($value$plusargs("dump=%s", dump_path)) dump_file = $fopen(dump_path, "w");
    noise_seed = seed;
    if (nsym > MAX_SYMS) $fatal(1, "nsym above %0d", MAX_SYMS);
    $readmemh("dv/tests/cases/fll_timing/pulse_rrc.hex", pulse_rrc);
    if ($isunknown(pulse_rrc[TABLE-1])) $fatal(1, "pulse table not read");

    for (ch = 0; ch < ACTIVE; ch = ch + 1) begin
      tau0[ch] = ($urandom % 1000) / 1000.0;
      carrier[ch] = ($urandom % 6283) / 1000.0;
      for (k = 0; k < nsym; k = k + 1)
      symbols[ch][k] = (k < preamble) ? (k % 2 == 0) : $urandom % 2;
      sidx[ch] = 0;
      strobes[ch] = 0;
      last_symbol[ch] = -1;
      count_start[ch] = -1;
      amplitude_sum[ch] = 0.0;
      amplitude_cnt[ch] = 0;
      eye_min[ch] = 1.0e9;
      reacq_strobe[ch] = -1;
      fll_sum[ch] = 0.0;
      fll_count[ch] = 0;
      $display("ch %0d: offset %0.3f of the symbol rate", ch, offset[ch]);
      $display("ch %0d: ppm %0.1f, initial timing %0.3f symbol, carrier phase %0.3f rad", ch,
               ppm[ch], tau0[ch], carrier[ch]);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Channels alternate slots, 16 cycles each
    total = 4 * nsym - 4 * SPAN;
    for (slot = 0; slot < ACTIVE * total; slot = slot + 1) begin
      drive(slot % ACTIVE);
      @(posedge clk);
      s_valid <= 1'b0;
      repeat (13) @(posedge clk);
      // Row of the sample issued two slots earlier, written 27 clocks after it
      if (slot >= 2) begin
        fll_rd_en <= 1'b1;
        fll_rd_channel <= slot % ACTIVE;
      end
      @(posedge clk);
      fll_rd_en <= 1'b0;
      @(posedge clk);
    end
    repeat (40) @(posedge clk);

    for (ch = 0; ch < ACTIVE; ch = ch + 1) begin
      mean = amplitude_sum[ch] / (amplitude_cnt[ch] > 0 ? amplitude_cnt[ch] : 1);
      expected = sample_time(ch, count_last_n[ch]) - sample_time(ch, count_first_n[ch]);
      $display("ch %0d: %0d strobes, eye %0.3f of mean %0.1f, counted %0d symbols over %0.2f", ch,
               strobes[ch], eye_min[ch] / mean, mean, strobes[ch] - 1 - count_start[ch], expected);
      if (amplitude_cnt[ch] < nsym / 2) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: only %0d symbols checked", seed, ch, amplitude_cnt[ch]);
      end
      if (eye_min[ch] < eye_bound * mean) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: eye %0.3f below %0.2f", seed, ch, eye_min[ch] / mean, eye_bound);
      end
      if (count_start[ch] < 0) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: no symbols counted", seed, ch);
      end else if ((strobes[ch] - 1 - count_start[ch]) > expected + 1.0 ||
          (strobes[ch] - 1 - count_start[ch]) < expected - 1.0) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: %0d strobes, expected %0.2f within 1", seed, ch,
               strobes[ch] - 1 - count_start[ch], expected);
      end
    end
    for (ch = 0; ch < ACTIVE; ch = ch + 1) begin
      mean = fll_sum[ch] / (fll_count[ch] > 0 ? fll_count[ch] : 1);
      $display("ch %0d: mean FLL correction %0.2f over %0d samples", ch, mean, fll_count[ch]);
      if (fll_count[ch] < 100 || (mean > 0.0) != (offset[ch] > 0.0) || mean == 0.0) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: FLL correction %0.2f for offset %0.3f", seed, ch, mean,
               offset[ch]);
      end
    end
    if (errors != 0) $fatal(1, "tb_fll_timing_chain: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
