// ============================================================================
// tb_freq_est.sv : carrier and timing estimate against the integer model
// ============================================================================
`include "mtk_defs.vh"

module tb_freq_est #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam LATENCY = 18;
  localparam LAG_DELAY = 2;
  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam EST_W = `MTK_EST_W;
  localparam THETA_W = `MTK_EST_THETA_W;
  localparam FIELDS = 16;
  localparam MAX_STREAMS = 16;
  localparam MAX_LINES = 40000;
  localparam WATCHDOG_CYCLES = 5_000_000;

  // Line fields of the vector file
  localparam F_FLAGS = 0;
  localparam F_SIDX = 1;
  localparam F_RATE = 2;
  localparam F_LAG0 = 3;
  localparam F_LAG1 = 5;
  localparam F_LAG4 = 7;
  localparam F_LAG16 = 9;
  localparam F_EXPECT = 11;
  localparam F_FREQ = 12;
  localparam F_THETA = 13;
  localparam F_TRUTH = 14;
  localparam F_BOUND = 15;

  string  vector_path;
  integer channels;
  integer idle_pct;
  integer reset_every;
  integer random_order;
  integer judge;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                      s_valid = 1'b0;
  reg  [   `MTK_TAG_W-1:0] s_tag = '0;
  reg                      s_lag_valid = 1'b0;
  reg  [2*`MTK_LINE_W-1:0] s_lag0 = '0;
  reg  [2*`MTK_LINE_W-1:0] s_lag1 = '0;
  reg  [2*`MTK_LINE_W-1:0] s_lag4 = '0;
  reg  [2*`MTK_LINE_W-1:0] s_lag16 = '0;
  wire                     m_valid;
  wire                     m_est_valid;
  wire [        EST_W-1:0] m_est_freq;
  wire [      THETA_W-1:0] m_est_theta;
  wire                     m_est_busy;
  wire                     m_est_settle;

  mtk_freq_est #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_tag       (s_tag),
      .s_lag_valid (s_lag_valid),
      .s_lag0      (s_lag0),
      .s_lag1      (s_lag1),
      .s_lag4      (s_lag4),
      .s_lag16     (s_lag16),
      .m_valid     (m_valid),
      .m_est_valid (m_est_valid),
      .m_est_freq  (m_est_freq),
      .m_est_theta (m_est_theta),
      .m_est_busy  (m_est_busy),
      .m_est_settle(m_est_settle)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================
  integer stream_count;
  integer stream_first[MAX_STREAMS];
  integer stream_lines[MAX_STREAMS];
  integer line_count = 0;
  integer field[MAX_LINES][FIELDS];

  task automatic read_vectors;
    integer file;
    integer got;
    integer lines;
    string  text;
    file = $fopen(vector_path, "r");
    if (file == 0) $fatal(1, "tb_freq_est: cannot open %s", vector_path);
    got = $fgets(text, file);
    got = $fscanf(file, "streams %d\n", stream_count);
    if (got != 1 || stream_count < 1 || stream_count > MAX_STREAMS)
      $fatal(1, "tb_freq_est: bad header in %s", vector_path);
    for (int s = 0; s < stream_count; s++) begin
      got = $fscanf(file, " stream %d", lines);
      if (got != 1 || line_count + lines > MAX_LINES)
        $fatal(1, "tb_freq_est: bad stream header %0d", s);
      stream_first[s] = line_count;
      stream_lines[s] = lines;
      for (int k = 0; k < lines; k++) begin
        for (int f = 0; f < FIELDS; f++) begin
          got = $fscanf(file, "%d", field[line_count][f]);
          if (got != 1) $fatal(1, "tb_freq_est: short line %0d of stream %0d", k, s);
        end
        line_count++;
      end
    end
    $fclose(file);
  endtask

  // ==========================================================================
  // Channel play state
  // ==========================================================================
  // The streams of a channel are played one after another, each from a clear
  integer play_stream[NUM_CHANNELS];
  integer play_line  [NUM_CHANNELS];
  integer channel_of [NUM_CHANNELS];

  function automatic bit active(input integer c);
    return play_stream[c] < stream_count;
  endfunction

  function automatic void advance(input integer c);
    play_line[c]++;
    while (active(
        c
    ) && play_line[c] >= stream_lines[play_stream[c]]) begin
      play_stream[c] += channels;
      play_line[c] = 0;
    end
  endfunction

  // After a reset every channel skips to its next clear
  function automatic void skip_to_clear(input integer c);
    while (active(c) &&
           !(field[stream_first[play_stream[c]]+play_line[c]][F_FLAGS] & 1)) begin advance(c);
        end
  endfunction

  // ==========================================================================
  // Output check
  // ==========================================================================
  typedef struct {
    integer line;
    integer channel;
    integer due;
  } expect_t;
  expect_t expected      [$];

  integer  cycle = 0;
  integer  errors = 0;
  integer  samples = 0;
  integer  estimates = 0;
  integer  judged = 0;
  integer  outside = 0;
  integer  resets = 0;
  real     square_sum    [3] = '{0.0, 0.0, 0.0};
  integer  rate_count    [3] = '{0, 0, 0};
  real     worst         [3] = '{0.0, 0.0, 0.0};

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_freq_est: watchdog at cycle %0d", cycle);
  end

  task automatic fail(input string text);
    $error("tb_freq_est: cycle %0d: %s", cycle, text);
    errors++;
    if (errors > 20) $fatal(1, "tb_freq_est: too many errors");
  endtask

  task automatic check_result(input expect_t e);
    integer line;
    integer expect_bits;
    integer error;
    integer rate;
    real    rs;
    line = e.line;
    expect_bits = field[line][F_EXPECT];
    if ({m_est_settle, m_est_busy, m_est_valid} !== expect_bits[2:0])
      fail($sformatf(
           "line %0d channel %0d: settle, busy, valid %b%b%b, expected %03b",
           line,
           e.channel,
           m_est_settle,
           m_est_busy,
           m_est_valid,
           expect_bits[2:0]
           ));
    if ($signed(m_est_freq) !== field[line][F_FREQ])
      fail($sformatf(
           "line %0d channel %0d: frequency %0d, expected %0d",
           line,
           e.channel,
           $signed(
               m_est_freq
           ),
           field[line][F_FREQ]
           ));
    if (m_est_theta !== field[line][F_THETA][THETA_W-1:0])
      fail($sformatf(
           "line %0d channel %0d: theta %0d, expected %0d",
           line,
           e.channel,
           m_est_theta,
           field[line][F_THETA]
           ));
    if (!m_est_valid) return;
    estimates++;
    if (field[line][F_BOUND] == 0) return;
    rate  = field[line][F_RATE];
    rs    = real'((1 << 18) >> rate);
    error = $signed(m_est_freq) - field[line][F_TRUTH];
    judged++;
    rate_count[rate]++;
    square_sum[rate] += (real'(error) / rs) ** 2;
    if ((error < 0 ? -error : error) > worst[rate] * rs)
      worst[rate] = real'(error < 0 ? -error : error) / rs;
    if (error > field[line][F_BOUND] || error < -field[line][F_BOUND]) begin
      outside++;
      if (judge == 2)
        fail($sformatf(
             "line %0d: estimate %0d, truth %0d, bound %0d",
             line,
             $signed(
                 m_est_freq
             ),
             field[line][F_TRUTH],
             field[line][F_BOUND]
             ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t e;
        e = expected.pop_front();
        if (m_valid !== 1'b1) fail($sformatf("no result for line %0d", e.line));
        else check_result(e);
      end else if (m_valid !== 1'b0 || m_est_valid !== 1'b0 || m_est_busy !== 1'b0 ||
                   m_est_settle !== 1'b0 || m_est_freq !== '0 || m_est_theta !== '0) begin
        fail("output between results");
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic [2*`MTK_LINE_W-1:0] sample_word(input integer line, input integer f);
    return {field[line][f+1][`MTK_LINE_W-1:0], field[line][f][`MTK_LINE_W-1:0]};
  endfunction

  task automatic send(input integer c);
    integer                   line;
    reg      [`MTK_TAG_W-1:0] tag;
    expect_t                  e;
    line = stream_first[play_stream[c]] + play_line[c];
    tag = {$urandom, $urandom, $urandom};
    tag[`MTK_TAG_CH] = channel_of[c];
    tag[`MTK_TAG_SIDX] = field[line][F_SIDX];
    tag[`MTK_TAG_RATE] = field[line][F_RATE];
    tag[`MTK_TAG_CLR] = field[line][F_FLAGS] & 1;
    tag[`MTK_TAG_REACQ] = (field[line][F_FLAGS] >> 1) & 1;
    tag[`MTK_TAG_TRACK] = (field[line][F_FLAGS] >> 2) & 1;
    tag[`MTK_TAG_DSTROBE] = 1'b1;
    s_valid <= 1'b1;
    s_tag   <= tag;
    e.line    = line;
    e.channel = channel_of[c];
    e.due     = cycle + LATENCY + 1;
    expected.push_back(e);
    samples++;
    advance(c);
    @(posedge clk);
    s_valid <= 1'b0;
    s_tag   <= 'x;
    repeat (LAG_DELAY - 1) @(posedge clk);
    s_lag_valid <= 1'b1;
    s_lag0      <= sample_word(line, F_LAG0);
    @(posedge clk);
    s_lag_valid <= 1'b0;
    s_lag0      <= 'x;
    s_lag1      <= sample_word(line, F_LAG1);
    s_lag4      <= sample_word(line, F_LAG4);
    s_lag16     <= sample_word(line, F_LAG16);
    @(posedge clk);
    s_lag1  <= 'x;
    s_lag4  <= 'x;
    s_lag16 <= 'x;
  endtask

  // Reset with the last sample in flight; the next sample enters in the
  // first cycle after it
  task automatic reset_in_traffic;
    repeat ($urandom_range(SLOT - LAG_DELAY - 3, 0)) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    rst_n <= 1'b1;
    expected.delete();
    resets++;
    for (int j = 0; j < channels; j++) skip_to_clear(j);
  endtask

  integer c;
  integer slot;
  integer remaining;

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path))
      $fatal(1, "tb_freq_est: +vectors=FILE is required");
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("random_order=%d", random_order)) random_order = 1;
    if (!$value$plusargs("judge=%d", judge)) judge = 1;
    read_vectors();
    if (!$value$plusargs("channels=%d", channels)) channels = stream_count;
    if (channels > NUM_CHANNELS) channels = NUM_CHANNELS;
    if (channels > stream_count) channels = stream_count;
    for (c = 0; c < channels; c++) begin
      play_stream[c] = c;
      play_line[c]   = 0;
      channel_of[c]  = (NUM_CHANNELS > 8) ? (c * 37 + 5) % NUM_CHANNELS : c;
    end
    $display("tb_freq_est: %0d streams, %0d lines from %s on %0d of %0d channels", stream_count,
             line_count, vector_path, channels, NUM_CHANNELS);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    c    = 0;
    slot = 0;
    forever begin
      remaining = 0;
      for (int j = 0; j < channels; j++) if (active(j)) remaining++;
      if (remaining == 0) break;
      if (random_order) c = $urandom_range(channels - 1);
      while (!active(c)) c = (c + 1) % channels;

      if ($urandom_range(99) < idle_pct) begin
        repeat (SLOT) @(posedge clk);
      end else begin
        send(c);
        if (reset_every > 0 && slot % reset_every == reset_every - 1) begin
          reset_in_traffic();
        end else begin
          repeat (SLOT - LAG_DELAY - 2) @(posedge clk);
        end
        if (!random_order) c = (c + 1) % channels;
      end
      slot++;
    end

    repeat (2 * LATENCY) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d results missing", expected.size()));

    for (int r = 0; r < 3; r++) begin
      if (rate_count[r] > 0)
        $display(
            "tb_freq_est: rate %0d, %0d judged estimates, rms error %.4f, worst %.4f of Rs",
            r,
            rate_count[r],
            $sqrt(
                square_sum[r] / rate_count[r]
            ),
            worst[r]
        );
    end
    $display(
        "tb_freq_est: %0d samples, %0d estimates, %0d judged, %0d outside the bound, %0d resets",
        samples, estimates, judged, outside, resets);
    if (judge == 1 && outside * 100 > judged)
      fail($sformatf("%0d of %0d estimates outside the bound, more than 1 %%", outside, judged));
    if (estimates == 0) fail("no estimate seen");
    if (errors != 0) $fatal(1, "tb_freq_est: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
