// ============================================================================
// tb_fll_timing_fll.sv : FLL corrections and history rows
// ============================================================================
`include "mtk_defs.vh"

module tb_fll_timing_fll #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam CASES = 14;
  localparam SAMPLES = 256;
  localparam FLL_W = `MTK_FLL_ERR_W;

  // Shifts of 4 Im(A conj(B)): FLL_SCALE, gain and decimation. TRACK holds
  // the correction at zero.
  localparam SCALE = 13;
  localparam GAIN_ACQ = 3;

  integer seed;
  integer collide_pct;
  integer clear_pct;
  integer reset_every;
  integer est_pct;
  integer resets = 0;
  reg     force_clear  [NUM_CHANNELS];

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                         s_valid = 1'b0;
  reg  [      `MTK_TAG_W-1:0] s_tag = '0;
  reg  [     `MTK_SIDE_W-1:0] s_side = '0;
  reg  [     `MTK_FILT_W-1:0] s_a_i = '0;
  reg  [     `MTK_FILT_W-1:0] s_a_q = '0;
  reg  [     `MTK_FILT_W-1:0] s_b_i = '0;
  reg  [     `MTK_FILT_W-1:0] s_b_q = '0;
  reg                         s_est_valid = 1'b0;
  reg  [      `MTK_EST_W-1:0] s_est_freq = '0;
  reg  [`MTK_EST_THETA_W-1:0] s_est_theta = '0;
  reg                         s_est_busy = 1'b0;
  reg                         s_est_settle = 1'b0;
  reg                         fll_rd_en = 1'b0;
  reg  [       `MTK_CH_W-1:0] fll_rd_channel = '0;
  wire [     `MTK_FLLH_W-1:0] fll_rd_data;
  wire                        m_valid;
  wire [      `MTK_TAG_W-1:0] m_tag;
  wire [     `MTK_SIDE_W-1:0] m_side;
  wire [      `MTK_SYM_W-1:0] m_i;
  wire [      `MTK_SYM_W-1:0] m_q;

  mtk_fll_timing #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_tag         (s_tag),
      .s_side        (s_side),
      .s_mf_i        (s_a_i),
      .s_mf_q        (s_a_q),
      .s_narrow_a_i  (s_a_i),
      .s_narrow_a_q  (s_a_q),
      .s_narrow_b_i  (s_b_i),
      .s_narrow_b_q  (s_b_q),
      .s_sq          (1'b0),
      .s_rssi        ({`MTK_RSSI_W{1'b0}}),
      .s_est_valid   (s_est_valid),
      .s_est_freq    (s_est_freq),
      .s_est_theta   (s_est_theta),
      .s_est_busy    (s_est_busy),
      .s_est_settle  (s_est_settle),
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
  // Vectors
  // ==========================================================================
  reg     [63:0] vectors    [CASES*SAMPLES];
  integer        case_rate  [        CASES];
  integer        case_offset[        CASES];
  real           case_mean  [        CASES];

  integer        cycle = 0;
  integer        errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 2_000_000) $fatal(1, "tb_fll_timing_fll: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Expected history rows
  // ==========================================================================
  reg     [`MTK_FLLH_W-1:0] shadow      [NUM_CHANNELS];
  reg                       shadow_valid[NUM_CHANNELS];
  integer                   busy_until  [NUM_CHANNELS];
  integer                   settle_left [NUM_CHANNELS];
  integer                   sidx        [NUM_CHANNELS];
  reg     [ `MTK_GEN_W-1:0] gen         [NUM_CHANNELS];

  function automatic [FLL_W-1:0] correction(input [63:0] word, input integer shift);
    longint error;
    longint scaled;
    error = 4 *
        ($signed(word[31:16]) * $signed(word[47:32]) - $signed(word[15:0]) * $signed(word[63:48]));
    scaled = (error + (longint'(1) << (shift - 1))) >>> shift;
    if (scaled > 2047) scaled = 2047;
    if (scaled < -2048) scaled = -2048;
    return scaled[FLL_W-1:0];
  endfunction

  // The carrier estimate replaces the correction, saturated to the entry
  function automatic [FLL_W-1:0] estimate_entry(input [`MTK_EST_W-1:0] freq);
    integer value;
    value = $signed(freq);
    if (value > (1 << (FLL_W - 1)) - 1) value = (1 << (FLL_W - 1)) - 1;
    if (value < -(1 << (FLL_W - 1))) value = -(1 << (FLL_W - 1));
    return value[FLL_W-1:0];
  endfunction

  // A read whose row is not being rewritten must return the shadow row
  reg                     read_pending = 1'b0;
  reg     [`MTK_CH_W-1:0] read_channel;
  reg                     read_checked;
  reg                     capture = 1'b0;
  reg                     read_capture;
  real                    dut_sum;
  integer                 reads_checked = 0;

  always @(posedge clk) begin
    read_pending <= fll_rd_en;
    read_channel <= fll_rd_channel;
    read_capture <= capture;
    read_checked <= fll_rd_en && shadow_valid[fll_rd_channel] && (cycle >= busy_until[fll_rd_channel]);
    if (read_pending && read_checked) begin
      reads_checked = reads_checked + 1;
      if (fll_rd_data !== shadow[read_channel]) begin
        errors = errors + 1;
        $error("seed %0d ch %0d cycle %0d: history row expected %h, seen %h", seed, read_channel,
               cycle, shadow[read_channel], fll_rd_data);
      end
    end
    if (read_pending && read_capture) dut_sum = dut_sum + $signed(fll_rd_data[`MTK_FLLH_ERR0]);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    integer                   file;
    integer                   k;
    integer                   c;
    integer                   n;
    integer                   ch;
    integer                   pass;
    integer                   shift;
    integer                   rate;
    integer                   track;
    integer                   gap;
    integer                   collide_at;
    integer                   reset_k;
    reg                       reset_now;
    integer                   other;
    integer                   est_draw;
    reg                       est_here;
    reg                       est_valid;
    reg                       est_settle;
    reg     [ `MTK_EST_W-1:0] est_freq;
    reg     [ `MTK_TAG_W-1:0] tag;
    reg     [      FLL_W-1:0] value;
    reg     [`MTK_FLLH_W-1:0] old_row;
    real                      sum        [CASES*2];
    real                      mean;
    real                      ratio;
    real                      ratio_avg;

    seed = $urandom;
    if (!$value$plusargs("collide_pct=%d", collide_pct)) collide_pct = 20;
    if (!$value$plusargs("clear_pct=%d", clear_pct)) clear_pct = 2;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("est_pct=%d", est_pct)) est_pct = 0;
    $readmemh("dv/tests/cases/fll_timing/fll_vectors.hex", vectors);
    if ($isunknown(vectors[CASES*SAMPLES-1])) $fatal(1, "FLL vectors not read");
    file = $fopen("dv/tests/cases/fll_timing/fll_expected.txt", "r");
    if (file == 0) $fatal(1, "FLL expectations not read");
    for (c = 0; c < CASES; c = c + 1) begin
      if ($fscanf(file, "%d %d %f", case_rate[c], case_offset[c], case_mean[c]) != 3)
        $fatal(1, "FLL expectations short");
    end
    $fclose(file);

    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin
      shadow_valid[ch] = 1'b0;
      force_clear[ch] = 1'b0;
      busy_until[ch] = 0;
      settle_left[ch] = 0;
      sidx[ch] = 0;
      gen[ch] = ch;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Pass 0 runs without TRACK, pass 1 with it. Each case runs on its own
    // channel, with a clear at its start.
    for (pass = 0; pass < 2; pass = pass + 1) begin
      for (c = 0; c < CASES; c = c + 1) begin
        ch = c % NUM_CHANNELS;
        track = pass;
        rate = case_rate[c];
        shift = SCALE + GAIN_ACQ + (rate == `MTK_RATE_4K8 ? 1 : rate == `MTK_RATE_2K4 ? 2 : 0);
        dut_sum = 0.0;
        gen[ch] = gen[ch] + 1;
        sidx[ch] = 0;
        for (n = 0; n < SAMPLES; n = n + 1) begin
          tag = '0;
          tag[`MTK_TAG_CH] = ch;
          tag[`MTK_TAG_SIDX] = sidx[ch];
          tag[`MTK_TAG_GEN] = gen[ch];
          tag[`MTK_TAG_RATE] = rate;
          tag[`MTK_TAG_TRACK] = track;
          tag[`MTK_TAG_DSTROBE] = 1'b1;
          tag[`MTK_TAG_CLR] = (n == 0) || ($urandom % 100 < clear_pct) || force_clear[ch];
          force_clear[ch] = 1'b0;
          if (tag[`MTK_TAG_CLR] && n != 0) begin
            gen[ch] = gen[ch] + 1;
            sidx[ch] = 0;
            tag[`MTK_TAG_GEN] = gen[ch];
            tag[`MTK_TAG_SIDX] = 0;
          end
          {s_b_q, s_b_i, s_a_q, s_a_i} <= vectors[c*SAMPLES+n];
          s_tag <= tag;
          s_side <= $urandom;
          s_valid <= 1'b1;
          busy_until[ch] = cycle + 13;

          // Estimates and busy samples of the carrier estimator, with a
          // quarter of the estimates beyond the 18-bit entry. SETTLE
          // follows every estimate.
          if (tag[`MTK_TAG_CLR]) settle_left[ch] = 0;
          est_draw   = track ? 100 : $urandom % 100;
          est_valid  = (settle_left[ch] == 0) && (est_draw < est_pct / 8) && !tag[`MTK_TAG_CLR];
          est_settle = (settle_left[ch] > 0);
          est_here   = est_valid || est_settle || (est_draw < est_pct);
          est_freq   = '0;
          if (est_valid) begin
            est_freq = ($urandom % 4 == 0) ? $urandom :
                $signed($urandom % (1 << FLL_W)) - (1 << (FLL_W - 1));
            settle_left[ch] = (rate == `MTK_RATE_4K8) ? `MTK_EST_SETTLE_4K8 :
                (rate == `MTK_RATE_2K4) ? `MTK_EST_SETTLE_2K4 : `MTK_EST_SETTLE_9K6;
          end else if (est_settle) begin
            settle_left[ch] = settle_left[ch] - 1;
          end
          s_est_valid  <= est_valid;
          s_est_busy   <= est_here && !est_valid;
          s_est_settle <= est_settle;
          s_est_freq   <= est_freq;
          s_est_theta  <= $urandom;

          // Expected row
          value = correction(vectors[c*SAMPLES+n], shift);
          if (est_valid) value = estimate_entry(est_freq);
          else if (est_here || track) value = '0;
          old_row = shadow[ch];
          if (tag[`MTK_TAG_CLR]) old_row = '0;
          shadow[ch] <= {
            gen[ch],
            sidx[ch][`MTK_SIDX_W-1:0],
            old_row[`MTK_FLLH_ERR1],
            old_row[`MTK_FLLH_ERR0],
            value
          };
          shadow_valid[ch] <= 1'b1;
          sidx[ch] = sidx[ch] + 1;

          @(posedge clk);
          s_valid <= 1'b0;
          s_est_valid <= 1'b0;
          s_est_busy <= 1'b0;
          s_est_settle <= 1'b0;
          s_est_freq <= '0;
          collide_at = 7 + $urandom % 3;

          // Reads: random channels, and at times the row being written on
          // the cycle of its write
          gap = 15 + ($urandom % 4);
          reset_now = (reset_every > 0) && (n % reset_every == reset_every / 2);
          reset_k = $urandom % 12;
          for (k = 0; k < gap; k = k + 1) begin
            // Reset in mid-slot, then the next sample in the first cycle
            // after it, with a clear of every channel
            if (reset_now && k == reset_k) begin
              fll_rd_en <= 1'b0;
              capture   <= 1'b0;
              rst_n     <= 1'b0;
              repeat (2 + $urandom % 3) @(posedge clk);
              rst_n <= 1'b1;
              resets = resets + 1;
              for (other = 0; other < NUM_CHANNELS; other = other + 1) begin
                force_clear[other]  = 1'b1;
                shadow_valid[other] = 1'b0;
              end
              break;
            end
            capture <= (k == 12) && !est_here;
            if (k == 12 || (k == collide_at && ($urandom % 100) < collide_pct)) begin
              fll_rd_en <= 1'b1;
              fll_rd_channel <= ch;
            end else begin
              // Like the derotator, one read per slot at most meets the write
              other = (ch + 1 + $urandom % (NUM_CHANNELS - 1)) % NUM_CHANNELS;
              fll_rd_en <= ($urandom % 4) == 0;
              fll_rd_channel <= (k > 12) ? $urandom % NUM_CHANNELS : other;
            end
            @(posedge clk);
          end
          fll_rd_en <= 1'b0;
          capture   <= 1'b0;
        end
        repeat (2) @(posedge clk);
        sum[pass*CASES+c] = dut_sum;
      end
    end

    // Final read of every row
    repeat (20) @(posedge clk);
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin
      fll_rd_en <= 1'b1;
      fll_rd_channel <= ch;
      @(posedge clk);
    end
    fll_rd_en <= 1'b0;
    repeat (4) @(posedge clk);

    // Sign and rough linearity against the carrier offset, on runs without
    // estimates, which leave too few corrections per case. The slope is
    // taken times D, because the gain falls with the decimation. In
    // tracking every correction is zero.
    for (c = 0; c < CASES; c = c + 1) begin
      if (sum[CASES+c] != 0.0) begin
        errors = errors + 1;
        $error("seed %0d case %0d: correction sum %0.1f in tracking", seed, c, sum[CASES+c]);
      end
    end
    for (pass = 0; pass < (est_pct == 0 ? 1 : 0); pass = pass + 1) begin
      ratio_avg = 0.0;
      n = 0;
      for (c = 0; c < CASES; c = c + 1) begin
        if (case_offset[c] != 0) begin
          ratio_avg = ratio_avg + sum[pass*CASES+c] / SAMPLES * (1 << case_rate[c]) / case_offset[c];
          n = n + 1;
        end
      end
      ratio_avg = ratio_avg / n;
      for (c = 0; c < CASES; c = c + 1) begin
        mean = sum[pass*CASES+c] / SAMPLES;
        $display("pass %0d rate %0d offset %0d/1000 symbol rate: mean correction %0.2f", pass,
                 case_rate[c], case_offset[c], mean);
        if (case_offset[c] == 0) continue;
        if ((mean > 0.0) != (case_offset[c] > 0) || mean == 0.0) begin
          errors = errors + 1;
          $error("seed %0d pass %0d case %0d: correction %0.2f has the wrong sign", seed, pass, c,
                 mean);
        end
        ratio = mean * (1 << case_rate[c]) / case_offset[c];
        if (ratio > 2.0 * ratio_avg || ratio < 0.5 * ratio_avg) begin
          errors = errors + 1;
          $error("seed %0d pass %0d case %0d: slope %0.3f, mean slope %0.3f", seed, pass, c, ratio,
                 ratio_avg);
        end
      end
    end

    $display("%0d history reads checked, %0d resets", reads_checked, resets);
    if (reset_every > 0 && resets == 0) begin
      errors = errors + 1;
      $error("seed %0d: no reset applied", seed);
    end
    if (reads_checked < CASES * SAMPLES - 4 * resets) begin
      errors = errors + 1;
      $error("seed %0d: only %0d history reads checked", seed, reads_checked);
    end
    if (errors != 0) $fatal(1, "tb_fll_timing_fll: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
