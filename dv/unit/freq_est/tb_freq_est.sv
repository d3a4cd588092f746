// ============================================================================
// tb_freq_est.sv : carrier estimate on interleaved bursts
// ============================================================================
`include "mtk_defs.vh"

module tb_freq_est #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam LATENCY = 18;
  localparam SQ_SAMPLE = 10;
  localparam DELAY = 8;
  localparam WINDOW = 64;
  localparam SETTLE = 24;
  localparam EST_SAMPLE = SQ_SAMPLE + DELAY + WINDOW + 2;
  localparam EST_W = 21;
  localparam MAX_BURSTS = 512;
  localparam MAX_SAMPLES = 128;

  string  vector_path;
  integer channels;
  integer restart_kind;
  integer abort_pct;
  integer track_pct;
  integer idle_pct;
  integer noisy;
  integer reset_every;
  integer seed;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                    s_valid = 1'b0;
  reg  [ `MTK_TAG_W-1:0] s_tag = '0;
  reg  [`MTK_SIDE_W-1:0] s_side = '0;
  reg  [`MTK_LINE_W-1:0] s_line_i = '0;
  reg  [`MTK_LINE_W-1:0] s_line_q = '0;
  wire                   m_valid;
  wire                   m_est_valid;
  wire [      EST_W-1:0] m_est_freq;
  wire                   m_est_busy;
  wire                   m_est_settle;

  mtk_freq_est #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .DELAY       (DELAY),
      .WINDOW      (WINDOW),
      .SETTLE      (SETTLE)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_tag       (s_tag),
      .s_side      (s_side),
      .s_line_i    (s_line_i),
      .s_line_q    (s_line_q),
      .m_valid     (m_valid),
      .m_est_valid (m_est_valid),
      .m_est_freq  (m_est_freq),
      .m_est_busy  (m_est_busy),
      .m_est_settle(m_est_settle)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================
  integer burst_count;
  integer samples;
  integer burst_rate  [            MAX_BURSTS];
  integer burst_truth [            MAX_BURSTS];
  integer burst_bound [            MAX_BURSTS];
  integer burst_edge  [            MAX_BURSTS];
  integer sample_i    [MAX_BURSTS*MAX_SAMPLES];
  integer sample_q    [MAX_BURSTS*MAX_SAMPLES];
  integer sample_sq   [MAX_BURSTS*MAX_SAMPLES];

  task automatic read_vectors;
    integer file;
    integer b;
    integer k;
    integer got;
    string  comment;
    file = $fopen(vector_path, "r");
    if (file == 0) $fatal(1, "tb_freq_est: cannot open %s", vector_path);
    got = $fgets(comment, file);
    got = $fscanf(file, "%d %d\n", burst_count, samples);
    if (got != 2 || burst_count > MAX_BURSTS || samples > MAX_SAMPLES || samples <= EST_SAMPLE)
      $fatal(1, "tb_freq_est: bad header in %s", vector_path);
    for (b = 0; b < burst_count; b++) begin
      got = $fscanf(file, "%d %d %d %d\n", burst_rate[b], burst_truth[b], burst_bound[b],
                    burst_edge[b]);
      if (got != 4) $fatal(1, "tb_freq_est: short burst header %0d", b);
      for (k = 0; k < samples; k++) begin
        got = $fscanf(
            file,
            "%d %d %d\n",
            sample_i[b*MAX_SAMPLES+k],
            sample_q[b*MAX_SAMPLES+k],
            sample_sq[b*MAX_SAMPLES+k]
        );
        if (got != 3) $fatal(1, "tb_freq_est: short burst %0d", b);
      end
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Channel play state
  // ==========================================================================
  integer play_burst     [NUM_CHANNELS];
  integer play_sample    [NUM_CHANNELS];
  integer play_track_from[NUM_CHANNELS];
  integer play_cut_at    [NUM_CHANNELS];
  integer play_estimates [NUM_CHANNELS];
  integer play_sidx      [NUM_CHANNELS];
  reg     play_cleared   [NUM_CHANNELS];
  integer next_burst;

  // Expected output of every sample in flight
  typedef struct {
    integer         channel;
    integer         burst;
    integer sample;
    bit             expect_estimate;
    bit             expect_busy;
    bit             expect_settle;
  } expect_t;
  expect_t expected        [$];

  integer  cycle = 0;
  integer  errors = 0;
  integer  estimates = 0;
  integer  judged = 0;
  integer  outside = 0;
  integer  bursts_done = 0;
  integer  resets = 0;
  real     square_sum      [3];
  integer  rate_count      [3];
  real     worst           [3];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 5_000_000) $fatal(1, "tb_freq_est: watchdog at cycle %0d", cycle);
  end

  function automatic void start_burst(input integer c);
    play_burst[c]      = next_burst;
    play_sample[c]     = 0;
    play_estimates[c]  = 0;
    play_track_from[c] = MAX_SAMPLES;
    play_cut_at[c]     = MAX_SAMPLES;
    next_burst         = next_burst + 1;
    if ($urandom_range(99) < track_pct) play_track_from[c] = $urandom_range(EST_SAMPLE, 0);
    else if ($urandom_range(99) < abort_pct) play_cut_at[c] = $urandom_range(EST_SAMPLE, 1);
  endfunction

  // ==========================================================================
  // Output check
  // ==========================================================================
  function automatic integer symbol_units(input integer rate);
    return (1 << 18) >> rate;
  endfunction

  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      expect_t e;
      integer  error;
      integer  rs;
      if (expected.size() == 0) begin
        $error("tb_freq_est: output without a sample at cycle %0d", cycle);
        errors++;
      end else begin
        e = expected.pop_front();
        if (m_est_settle !== e.expect_settle) begin
          $error("tb_freq_est: settle %b, expected %b, channel %0d burst %0d sample %0d",
                 m_est_settle, e.expect_settle, e.channel, e.burst, e.sample);
          errors++;
        end
        if (m_est_busy !== e.expect_busy) begin
          $error("tb_freq_est: busy %b, expected %b, channel %0d burst %0d sample %0d", m_est_busy,
                 e.expect_busy, e.channel, e.burst, e.sample);
          errors++;
        end
        if (m_est_valid !== e.expect_estimate) begin
          $error("tb_freq_est: estimate %b, expected %b, channel %0d burst %0d sample %0d",
                 m_est_valid, e.expect_estimate, e.channel, e.burst, e.sample);
          errors++;
        end
        if (!m_est_valid && m_est_freq !== '0) begin
          $error("tb_freq_est: nonzero frequency without an estimate, channel %0d", e.channel);
          errors++;
        end
        if (m_est_valid && e.expect_estimate) begin
          estimates++;
          rs    = symbol_units(burst_rate[e.burst]);
          error = $signed(m_est_freq) - burst_truth[e.burst];
          if (burst_edge[e.burst]) begin
            while (error > rs) error -= 2 * rs;
            while (error < -rs) error += 2 * rs;
          end
          judged++;
          square_sum[burst_rate[e.burst]] += (real'(error) / rs) ** 2;
          rate_count[burst_rate[e.burst]]++;
          if ((error < 0 ? -error : error) > worst[burst_rate[e.burst]] * rs)
            worst[burst_rate[e.burst]] = real'(error < 0 ? -error : error) / rs;
          if (error > burst_bound[e.burst] || error < -burst_bound[e.burst]) begin
            outside++;
            if (!noisy) begin
              $error("tb_freq_est: burst %0d rate %0d estimate %0d, truth %0d, bound %0d", e.burst,
                     burst_rate[e.burst], $signed(m_est_freq), burst_truth[e.burst],
                     burst_bound[e.burst]);
              errors++;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic send(input integer c);
    integer                    b;
    integer                    k;
    reg                        restart;
    reg      [ `MTK_TAG_W-1:0] tag;
    reg      [`MTK_SIDE_W-1:0] side;
    expect_t                   e;
    b                     = play_burst[c];
    k                     = play_sample[c];
    restart               = (k == 0);
    tag                   = '0;
    side                  = '0;
    tag[`MTK_TAG_CH]      = c;
    tag[`MTK_TAG_SIDX]    = play_sidx[c];
    tag[`MTK_TAG_RATE]    = burst_rate[b];
    tag[`MTK_TAG_DSTROBE] = 1'b1;
    tag[`MTK_TAG_TRACK]   = (k >= play_track_from[c]);
    if (restart) begin
      if (!play_cleared[c] || restart_kind == 0 || (restart_kind == 2 && $urandom_range(1) == 0))
        tag[`MTK_TAG_CLR] = 1'b1;
      else tag[`MTK_TAG_REACQ] = 1'b1;
      play_cleared[c] = 1'b1;
    end
    side[`MTK_SIDE_SQ] = sample_sq[b*MAX_SAMPLES+k][0];
    s_tag    <= tag;
    s_side   <= side;
    s_line_i <= sample_i[b*MAX_SAMPLES+k];
    s_line_q <= sample_q[b*MAX_SAMPLES+k];
    s_valid  <= 1'b1;
    e.channel = c;
    e.burst = b;
    e.sample = k;
    e.expect_estimate = (k == EST_SAMPLE) && (play_track_from[c] > k);
    e.expect_settle = (k > EST_SAMPLE && k <= EST_SAMPLE + SETTLE) && (play_track_from[c] > k);
    e.expect_busy = (k < EST_SAMPLE || (k > EST_SAMPLE && k <= EST_SAMPLE + SETTLE)) &&
        (play_track_from[c] > k);
    expected.push_back(e);
    play_sidx[c]++;
    play_sample[c]++;
  endtask

  function automatic void finish_burst(input integer c);
    bursts_done++;
  endfunction

  integer c;
  integer slot;
  integer active;

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path))
      $fatal(1, "tb_freq_est: +vectors=FILE is required");
    if (!$value$plusargs("channels=%d", channels)) channels = NUM_CHANNELS;
    if (!$value$plusargs("restart=%d", restart_kind)) restart_kind = 2;
    if (!$value$plusargs("abort_pct=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("track_pct=%d", track_pct)) track_pct = 0;
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 0;
    if (!$value$plusargs("noisy=%d", noisy)) noisy = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (channels > NUM_CHANNELS || channels < 1) $fatal(1, "tb_freq_est: bad channel count");
    read_vectors();
    for (int r = 0; r < 3; r++) begin
      square_sum[r] = 0.0;
      rate_count[r] = 0;
      worst[r] = 0.0;
    end

    next_burst = 0;
    for (c = 0; c < channels; c++) begin
      play_cleared[c] = 1'b0;
      play_sidx[c] = 0;
      play_burst[c] = -1;
      if (next_burst < burst_count) start_burst(c);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    c = 0;
    slot = 0;
    forever begin
      active = 0;
      for (int j = 0; j < channels; j++) if (play_burst[j] >= 0) active++;
      if (active == 0) break;
      while (play_burst[c] < 0) c = (c + 1) % channels;

      // Reset under traffic: every channel starts its next burst with a clear
      if (reset_every > 0 && slot > 0 && slot % reset_every == 0) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        expected.delete();
        resets++;
        for (int j = 0; j < channels; j++) begin
          play_cleared[j] = 1'b0;
          if (play_burst[j] >= 0) begin
            bursts_done++;
            play_burst[j] = -1;
            if (next_burst < burst_count) start_burst(j);
          end
        end
        slot++;
        continue;
      end

      if ($urandom_range(99) >= idle_pct) begin
        send(c);
        if (play_sample[c] >= samples || play_sample[c] > play_cut_at[c]) begin
          finish_burst(c);
          play_burst[c] = -1;
          if (next_burst < burst_count) start_burst(c);
        end
        c = (c + 1) % channels;
      end
      @(posedge clk);
      s_valid <= 1'b0;
      repeat (15) @(posedge clk);
      slot++;
    end

    repeat (2 * LATENCY) @(posedge clk);
    if (expected.size() != 0) begin
      $error("tb_freq_est: %0d outputs missing", expected.size());
      errors++;
    end

    for (int r = 0; r < 3; r++) begin
      if (rate_count[r] > 0)
        $display(
            "tb_freq_est: rate %0d, %0d estimates, rms error %.4f, worst %.4f of Rs",
            r,
            rate_count[r],
            $sqrt(
                square_sum[r] / rate_count[r]
            ),
            worst[r]
        );
    end
    $display("tb_freq_est: %0d bursts, %0d estimates, %0d outside the bound, %0d resets",
             bursts_done, estimates, outside, resets);
    if (noisy && outside * 100 > judged) begin
      $error("tb_freq_est: %0d of %0d estimates outside the bound, more than 1 %%", outside,
             judged);
      errors++;
    end
    if (judged == 0) begin
      $error("tb_freq_est: no estimate judged");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_freq_est: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
