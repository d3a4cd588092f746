// ============================================================================
// tb_fll_timing_lock.sv : timing loop lock, eye and symbol count
// ============================================================================
`include "mtk_defs.vh"

module tb_fll_timing_lock #(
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
  integer reacq_preamble;
  real    reacq_jump;
  integer relock_syms;
  integer seed;
  real    ppm            [ACTIVE];
  real    tau0           [ACTIVE];
  real    carrier        [ACTIVE];
  real    jump           [ACTIVE];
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
  reg  [`MTK_FILT_W-1:0] s_mf_i = '0;
  reg  [`MTK_FILT_W-1:0] s_mf_q = '0;
  reg  [`MTK_FILT_W-1:0] s_na_i = '0;
  reg  [`MTK_FILT_W-1:0] s_na_q = '0;
  reg  [`MTK_FILT_W-1:0] s_nb_i = '0;
  reg  [`MTK_FILT_W-1:0] s_nb_q = '0;
  reg                    s_est_busy = 1'b0;
  wire                   m_valid;
  wire [ `MTK_TAG_W-1:0] m_tag;
  wire [`MTK_SIDE_W-1:0] m_side;
  wire [ `MTK_SYM_W-1:0] m_i;
  wire [ `MTK_SYM_W-1:0] m_q;
  wire [`MTK_FLLH_W-1:0] fll_rd_data;

  mtk_fll_timing #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_tag         (s_tag),
      .s_side        (s_side),
      .s_mf_i        (s_mf_i),
      .s_mf_q        (s_mf_q),
      .s_narrow_a_i  (s_na_i),
      .s_narrow_a_q  (s_na_q),
      .s_narrow_b_i  (s_nb_i),
      .s_narrow_b_q  (s_nb_q),
      .s_sq          (1'b0),
      .s_rssi        ({`MTK_RSSI_W{1'b0}}),
      .s_est_valid   (1'b0),
      .s_est_freq    ({`MTK_EST_W{1'b0}}),
      .s_est_theta   ({`MTK_EST_THETA_W{1'b0}}),
      .s_est_busy    (s_est_busy),
      .s_est_settle  (1'b0),
      .fll_rd_en     (1'b0),
      .fll_rd_channel('0),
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
  reg [23:0] pulse_mf[ TABLE];
  reg [23:0] pulse_na[ TABLE];
  reg [23:0] pulse_nb[ TABLE];
  reg        symbols [ACTIVE] [MAX_SYMS];

  function automatic real pulse_at(input integer which, input real tau);
    real    position;
    integer index;
    real    frac;
    real    v0;
    real    v1;
    position = (tau + SPAN) * RESOLUTION;
    if (position < 0.0 || position >= TABLE - 1) return 0.0;
    index = $rtoi(position);
    frac  = position - index;
    case (which)
      0: begin
        v0 = $signed(pulse_mf[index]);
        v1 = $signed(pulse_mf[index+1]);
      end
      1: begin
        v0 = $signed(pulse_na[index]);
        v1 = $signed(pulse_na[index+1]);
      end
      default: begin
        v0 = $signed(pulse_nb[index]);
        v1 = $signed(pulse_nb[index+1]);
      end
    endcase
    return (v0 + frac * (v1 - v0)) / (1 << PULSE_FRAC);
  endfunction

  // Time of sample n of a channel, in transmitter symbols. A new burst after
  // the reacquire starts with a timing jump.
  function automatic real sample_time(input integer ch, input integer n);
    real t;
    t = n / 4.0 * (1.0 + ppm[ch] * 1.0e-6) + tau0[ch];
    if (reacq_at > 0 && n >= 4 * reacq_at) t = t + jump[ch];
    return t;
  endfunction

  function automatic real filter_out(input integer ch, input integer which, input real t);
    integer first;
    integer k;
    real    sum;
    sum   = 0.0;
    first = $floor(t) - SPAN + 1;
    for (k = first; k < first + 2 * SPAN; k = k + 1) begin
      if (k >= 0 && k < nsym) sum = sum + (symbols[ch][k] ? 1.0 : -1.0) * pulse_at(which, t - k);
    end
    return sum;
  endfunction

  function automatic [`MTK_FILT_W-1:0] to_word(input real v);
    integer r;
    r = $rtoi(v < 0.0 ? v - 0.5 : v + 0.5);
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return r[`MTK_FILT_W-1:0];
  endfunction


  // ==========================================================================
  // Stimulus
  // ==========================================================================
  integer sidx[ACTIVE];
  integer cycle = 0;
  integer errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 40_000_000) $fatal(1, "tb_fll_timing_lock: watchdog at cycle %0d", cycle);
  end

  task automatic drive(input integer ch);
    real    t;
    real    mf;
    real    na;
    real    nb;
    real    c;
    real    s;
    integer n;
    reg [`MTK_TAG_W-1:0] tag;
    n = sidx[ch];
    t = sample_time(ch, n);
    mf = filter_out(ch, 0, t);
    na = filter_out(ch, 1, t);
    nb = filter_out(ch, 2, t);
    c = $cos(carrier[ch]);
    s = $sin(carrier[ch]);
    tag = '0;
    tag[`MTK_TAG_CH] = ch;
    tag[`MTK_TAG_SIDX] = n;
    tag[`MTK_TAG_GEN] = 4'd1;
    tag[`MTK_TAG_RATE] = `MTK_RATE_9K6;
    tag[`MTK_TAG_DSTROBE] = 1'b1;
    tag[`MTK_TAG_CLR] = (n == 0);
    tag[`MTK_TAG_TRACK] = (n >= 4 * track_at) && !(reacq_at > 0 && n >= 4 * reacq_at && n < 4 * (reacq_at + 64));
    tag[`MTK_TAG_REACQ] = (reacq_at > 0) && (n == 4 * reacq_at);
    s_tag <= tag;
    s_mf_i <= to_word(mf * c);
    s_mf_q <= to_word(mf * s);
    s_na_i <= to_word(na * c);
    s_na_q <= to_word(na * s);
    s_nb_i <= to_word(nb * c);
    s_nb_q <= to_word(nb * s);
    s_side <= $urandom;
    s_valid <= 1'b1;

    // Carrier estimator as the unit sees it: in WAIT from the clear up to
    // IDLE_AT symbols, where an estimate that keeps the loop's own timing and
    // carrier is taken to land, and from a reacquire up to TRACK
    s_est_busy <= !tag[`MTK_TAG_TRACK] && (n < 4 * idle_at || (reacq_at > 0 && n >= 4 * reacq_at));
    if (dump_file != 0)
      $fwrite(
          dump_file,
          "in %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
          ch,
          n,
          tag[`MTK_TAG_CLR],
          tag[`MTK_TAG_REACQ],
          tag[`MTK_TAG_TRACK],
          $signed(
              to_word(mf * c)
          ),
          $signed(
              to_word(mf * s)
          ),
          $signed(
              to_word(na * c)
          ),
          $signed(
              to_word(na * s)
          ),
          $signed(
              to_word(nb * c)
          ),
          $signed(
              to_word(nb * s)
          )
      );
    sidx[ch] = n + 1;
  endtask

  // ==========================================================================
  // Output capture
  // ==========================================================================
  integer strobes      [ACTIVE];
  integer last_symbol  [ACTIVE];
  integer count_start  [ACTIVE];
  integer count_first_n[ACTIVE];
  integer count_last_n [ACTIVE];
  real    amplitude_sum[ACTIVE];
  integer amplitude_cnt[ACTIVE];
  real    eye_min      [ACTIVE];
  integer reacq_strobe [ACTIVE];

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
      value = $signed(m_i) * $cos(carrier[ch]) + $signed(m_q) * $sin(carrier[ch]);
      // The interpolated instant is 1 to 2 samples before the newest one
      t = sample_time(ch, n) - 1.5 / 4.0;
      k = $rtoi($floor(t + 0.5));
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
    integer first;
    real    expected;
    real    mean;
    if (!$value$plusargs("nsym=%d", nsym)) nsym = 600;
    if (!$value$plusargs("preamble=%d", preamble)) preamble = 32;
    if (!$value$plusargs("track_at=%d", track_at)) track_at = 48;
    if (!$value$plusargs("idle_at=%d", idle_at)) idle_at = 32;
    if (!$value$plusargs("reacq_at=%d", reacq_at)) reacq_at = 0;
    if (!$value$plusargs("relock=%d", relock_syms)) relock_syms = LOCK_SYMS;
    // New burst after the reacquire: preamble length, and timing jump in
    // symbols (negative for a random jump per channel)
    if (!$value$plusargs("reacq_preamble=%d", reacq_preamble)) reacq_preamble = 0;
    if (!$value$plusargs("reacq_jump=%f", reacq_jump)) reacq_jump = 0.0;
    if (!$value$plusargs("ppm0=%f", ppm[0])) ppm[0] = 100.0;
    if (!$value$plusargs("ppm1=%f", ppm[1])) ppm[1] = -100.0;
    if (!$value$plusargs("eye=%f", eye_bound)) eye_bound = EYE_BOUND;
    seed = $urandom;
    // Optional trace of inputs and symbols for comparison with a model
    if ($value$plusargs("dump=%s", dump_path)) dump_file = $fopen(dump_path, "w");
    if (nsym > MAX_SYMS) $fatal(1, "nsym above %0d", MAX_SYMS);
    $readmemh("dv/tests/cases/fll_timing/pulse_mf.hex", pulse_mf);
    $readmemh("dv/tests/cases/fll_timing/pulse_narrow_a.hex", pulse_na);
    $readmemh("dv/tests/cases/fll_timing/pulse_narrow_b.hex", pulse_nb);
    if ($isunknown(pulse_mf[TABLE-1]) || $isunknown(pulse_nb[TABLE-1]))
      $fatal(1, "pulse tables not read");

    for (ch = 0; ch < ACTIVE; ch = ch + 1) begin
      tau0[ch] = ($urandom % 1000) / 1000.0;
      carrier[ch] = ($urandom % 6283) / 1000.0;
      jump[ch] = (reacq_jump < 0.0) ? ($urandom % 1000) / 1000.0 : reacq_jump;
      for (k = 0; k < nsym; k = k + 1)
      symbols[ch][k] = (k < preamble) ? (k % 2 == 0) : $urandom % 2;
      if (reacq_preamble > 0) begin
        first = $rtoi($floor(sample_time(ch, 4 * reacq_at))) + 1;
        for (k = first; k < first + reacq_preamble && k < nsym; k = k + 1)
        symbols[ch][k] = ((k - first) % 2 == 0);
      end
      sidx[ch] = 0;
      strobes[ch] = 0;
      last_symbol[ch] = -1;
      count_start[ch] = -1;
      amplitude_sum[ch] = 0.0;
      amplitude_cnt[ch] = 0;
      eye_min[ch] = 1.0e9;
      reacq_strobe[ch] = -1;
      $display("ch %0d: ppm %0.1f, initial timing %0.3f symbol, carrier phase %0.3f rad", ch,
               ppm[ch], tau0[ch], carrier[ch]);
      if (reacq_at > 0) $display("ch %0d: timing jump %0.3f symbol at the reacquire", ch, jump[ch]);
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
      repeat (15) @(posedge clk);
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
    if (errors != 0) $fatal(1, "tb_fll_timing_lock: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
