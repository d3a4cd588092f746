// ============================================================================
// tb_fll_timing_pullin.sv : FLL pull-in through derotator and filters
// ============================================================================
`include "mtk_defs.vh"

module tb_fll_timing_pullin #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam MAX_ACTIVE = 4;
  localparam MAX_BEATS = 1024;
  localparam SPS = 4;
  localparam PREAMBLE = 32;

  // Stated bounds: the word has the sign of the offset after SIGN_SYMS. On
  // a clean input it stays within END_BOUND of the offset from the end of
  // the preamble on and within FINAL_BOUND over the last FINAL_SYMS symbols.
  // With noise its rms error from the end of the preamble on is at most
  // NOISY_RMS_BOUND header units.
  localparam SIGN_SYMS = 8;
  localparam real END_BOUND = 0.25;
  localparam real FINAL_BOUND = 0.0625;
  localparam FINAL_SYMS = 40;
  localparam real NOISY_RMS_BOUND = 600.0;

  string  path;
  integer seed;
  integer noisy;
  integer active;
  integer beats;
  integer target       [          MAX_ACTIVE];
  integer beat_ch      [MAX_ACTIVE*MAX_BEATS];
  integer beat_i       [MAX_ACTIVE*MAX_BEATS];
  integer beat_q       [MAX_ACTIVE*MAX_BEATS];
  integer freq_seen    [          MAX_ACTIVE] [MAX_BEATS];

  // ==========================================================================
  // Clock, reset and chain
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                    s_valid = 1'b0;
  reg  [ `MTK_TAG_W-1:0] s_tag = '0;
  reg  [`MTK_SIDE_W-1:0] s_side = '0;
  reg  [ `MTK_AGC_W-1:0] s_i = '0;
  reg  [ `MTK_AGC_W-1:0] s_q = '0;
  wire                   fll_rd_en;
  wire [  `MTK_CH_W-1:0] fll_rd_channel;
  wire [`MTK_FLLH_W-1:0] fll_rd_data;
  wire                   r_valid;
  wire [ `MTK_TAG_W-1:0] r_tag;
  wire [`MTK_SIDE_W-1:0] r_side;
  wire [ `MTK_ROT_W-1:0] r_i;
  wire [ `MTK_ROT_W-1:0] r_q;
  wire                   d_valid;
  wire [ `MTK_TAG_W-1:0] d_tag;
  wire [`MTK_SIDE_W-1:0] d_side;
  wire [`MTK_LINE_W-1:0] d_i;
  wire [`MTK_LINE_W-1:0] d_q;
  wire                   f_valid;
  wire [ `MTK_TAG_W-1:0] f_tag;
  wire [`MTK_SIDE_W-1:0] f_side;
  wire [`MTK_FILT_W-1:0] f_out          [10];
  wire                   m_valid;
  wire [ `MTK_TAG_W-1:0] m_tag;
  wire [`MTK_SIDE_W-1:0] m_side;
  wire [ `MTK_SYM_W-1:0] m_i;
  wire [ `MTK_SYM_W-1:0] m_q;

  mtk_derotator #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_derotator (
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
      .m_valid       (r_valid),
      .m_tag         (r_tag),
      .m_side        (r_side),
      .m_i           (r_i),
      .m_q           (r_q)
  );

  mtk_decimator #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_decimator (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r_valid),
      .s_tag  (r_tag),
      .s_side (r_side),
      .s_i    (r_i),
      .s_q    (r_q),
      .m_valid(d_valid),
      .m_tag  (d_tag),
      .m_side (d_side),
      .m_i    (d_i),
      .m_q    (d_q)
  );

  mtk_filter_array #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_filter_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (d_valid),
      .s_tag       (d_tag),
      .s_side      (d_side),
      .s_i         (d_i),
      .s_q         (d_q),
      .m_valid     (f_valid),
      .m_tag       (f_tag),
      .m_side      (f_side),
      .m_mf_i      (f_out[0]),
      .m_mf_q      (f_out[1]),
      .m_narrow_a_i(f_out[2]),
      .m_narrow_a_q(f_out[3]),
      .m_narrow_b_i(f_out[4]),
      .m_narrow_b_q(f_out[5]),
      .m_wide_a_i  (f_out[6]),
      .m_wide_a_q  (f_out[7]),
      .m_wide_b_i  (f_out[8]),
      .m_wide_b_q  (f_out[9])
  );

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
      .s_wide_a_i    (f_out[6]),
      .s_wide_a_q    (f_out[7]),
      .s_wide_b_i    (f_out[8]),
      .s_wide_b_q    (f_out[9]),
      .s_est_valid   (1'b0),
      .s_est_freq    ({`MTK_EST_W{1'b0}}),
      .s_est_busy    (1'b0),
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

  integer cycle = 0;
  integer errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 2_000_000) $fatal(1, "tb_fll_timing_pullin: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Frequency word after each beat's correction, header units
  // ==========================================================================
  always @(posedge clk) begin
    integer ch;
    integer n;
    if (r_valid) begin
      ch = r_tag[`MTK_TAG_CH];
      n  = r_tag[`MTK_TAG_SIDX];
      if (ch < active && n < MAX_BEATS) freq_seen[ch][n] = $signed(r_side[`MTK_SIDE_FREQ]);
    end
  end

  function automatic integer abs_int(input integer value);
    return (value < 0) ? -value : value;
  endfunction

  // ==========================================================================
  // Sequence and checks
  // ==========================================================================
  initial begin
    integer                  file;
    integer                  ch;
    integer                  k;
    integer                  n;
    integer                  last;
    integer                  error;
    integer                  worst;
    real                     sum;
    reg     [`MTK_TAG_W-1:0] tag;

    seed = $urandom;
    if (!$value$plusargs("beats=%s", path)) $fatal(1, "no beat file");
    if (!$value$plusargs("noisy=%d", noisy)) noisy = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "beat file %s not read", path);
    if ($fscanf(file, "%d", active) != 1 || active > MAX_ACTIVE || active > NUM_CHANNELS)
      $fatal(1, "bad channel count");
    for (ch = 0; ch < active; ch = ch + 1) begin
      if ($fscanf(file, "%d", target[ch]) != 1) $fatal(1, "bad offset line");
      for (n = 0; n < MAX_BEATS; n = n + 1) freq_seen[ch][n] = 0;
    end
    beats = 0;
    while (beats < MAX_ACTIVE * MAX_BEATS && $fscanf(
        file, "%d %d %d", beat_ch[beats], beat_i[beats], beat_q[beats]
    ) == 3)
    beats = beats + 1;
    $fclose(file);
    last = beats / active;
    if (last < SPS * (PREAMBLE + FINAL_SYMS + 8)) $fatal(1, "beat file short");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // One beat per 16-clock slot; at 9.6 kbaud a beat is a 4-sps sample
    for (k = 0; k < beats; k = k + 1) begin
      ch = beat_ch[k];
      n = k / active;
      tag = '0;
      tag[`MTK_TAG_CH] = ch;
      tag[`MTK_TAG_IDX] = n;
      tag[`MTK_TAG_SIDX] = n;
      tag[`MTK_TAG_GEN] = 4'd3;
      tag[`MTK_TAG_RATE] = `MTK_RATE_9K6;
      tag[`MTK_TAG_DSTROBE] = 1'b1;
      tag[`MTK_TAG_CLR] = (n == 0);
      s_tag <= tag;
      s_side <= $urandom;
      s_i <= beat_i[k];
      s_q <= beat_q[k];
      s_valid <= 1'b1;
      @(posedge clk);
      s_valid <= 1'b0;
      repeat (`MTK_SLOT_CYCLES - 1) @(posedge clk);
    end
    repeat (80) @(posedge clk);

    for (ch = 0; ch < active; ch = ch + 1) begin
      $display(
          "ch %0d: offset %0d, word at symbol 8, 16, 24, 32, 48, 64, last: %0d %0d %0d %0d %0d %0d %0d",
          ch, target[ch], freq_seen[ch][SPS*8], freq_seen[ch][SPS*16], freq_seen[ch][SPS*24],
          freq_seen[ch][SPS*32], freq_seen[ch][SPS*48], freq_seen[ch][SPS*64],
          freq_seen[ch][last-1]);

      // Sign of the first corrections, on the preamble alone
      if ((freq_seen[ch][SPS*SIGN_SYMS] > 0) != (target[ch] > 0) || freq_seen[ch][SPS*SIGN_SYMS] == 0) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: word %0d at symbol %0d for offset %0d", seed, ch,
               freq_seen[ch][SPS*SIGN_SYMS], SIGN_SYMS, target[ch]);
      end

      // Within a quarter of the offset from the end of the preamble on
      worst = 0;
      sum   = 0.0;
      for (n = SPS * PREAMBLE; n < last; n = n + 1) begin
        error = freq_seen[ch][n] - target[ch];
        sum   = sum + error * error;
        if (error < 0) error = -error;
        if (error > worst) worst = error;
      end
      sum = $sqrt(sum / (last - SPS * PREAMBLE));
      $display("ch %0d: from symbol %0d, rms error %0.1f, worst %0d", ch, PREAMBLE, sum, worst);
      if (noisy ? sum > NOISY_RMS_BOUND : worst > END_BOUND * abs_int(target[ch])) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: word off the offset %0d after the preamble", seed, ch, target[ch]);
      end

      // Settled at the end of a clean input
      worst = 0;
      for (n = last - SPS * FINAL_SYMS; n < last; n = n + 1) begin
        error = abs_int(freq_seen[ch][n] - target[ch]);
        if (error > worst) worst = error;
      end
      if (!noisy && worst > FINAL_BOUND * abs_int(target[ch])) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: word %0d off the offset %0d over the last %0d symbols", seed, ch,
               worst, target[ch], FINAL_SYMS);
      end
    end
    if (errors != 0) $fatal(1, "tb_fll_timing_pullin: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
