// ============================================================================
// tb_fll_timing_events.sv : outputs of clear and reacquire samples
// ============================================================================
`include "mtk_defs.vh"

module tb_fll_timing_events #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam LATENCY = 16;
  localparam MIN_RESTARTS = 100;

  integer seed;
  integer noise_seed;
  integer num_samples;
  integer restart_pct;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                    s_valid = 1'b0;
  reg  [ `MTK_TAG_W-1:0] s_tag = '0;
  reg  [`MTK_SIDE_W-1:0] s_side = '0;
  reg  [`MTK_FILT_W-1:0] s_in           [6];
  reg                    s_sq = 1'b0;
  reg  [`MTK_RSSI_W-1:0] s_rssi = '0;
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
      .s_mf_i        (s_in[0]),
      .s_mf_q        (s_in[1]),
      .s_narrow_a_i  (s_in[2]),
      .s_narrow_a_q  (s_in[3]),
      .s_narrow_b_i  (s_in[4]),
      .s_narrow_b_q  (s_in[5]),
      .s_sq          (s_sq),
      .s_rssi        (s_rssi),
      .s_est_valid   (1'b0),
      .s_est_freq    ({`MTK_EST_W{1'b0}}),
      .s_est_theta   ({`MTK_EST_THETA_W{1'b0}}),
      .s_est_busy    (1'b0),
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

  integer cycle = 0;
  integer errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 2_000_000) $fatal(1, "tb_fll_timing_events: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Expected outputs, one entry per input sample
  // ==========================================================================
  typedef struct {
    integer               due;
    reg [`MTK_TAG_W-1:0]  tag;
    reg [`MTK_SIDE_W-1:0] side;
    reg                   restart;
  } sample_t;

  sample_t pending[$];
  reg clip_held[NUM_CHANNELS];
  integer restarts_in = 0;
  integer restarts_out = 0;
  integer plain_in = 0;
  integer plain_out = 0;
  integer clipped_out = 0;

  // CLIP of an output: every sample of the channel since its last output
  always @(posedge clk) begin
    sample_t head;
    reg      due_now;
    integer  channel;
    due_now = (pending.size() > 0) && (pending[0].due == cycle);
    if (due_now) begin
      head = pending.pop_front();
      channel = head.tag[`MTK_TAG_CH];
      if (head.tag[`MTK_TAG_CLR]) clip_held[channel] = 1'b0;
      head.side[`MTK_SIDE_CLIP] = head.side[`MTK_SIDE_CLIP] || clip_held[channel];
      clip_held[channel] = m_valid ? 1'b0 : head.side[`MTK_SIDE_CLIP];
      if (m_valid && head.side[`MTK_SIDE_CLIP]) clipped_out = clipped_out + 1;
    end
    if (m_valid && !due_now) begin
      errors = errors + 1;
      $error("seed %0d cycle %0d: output not %0d cycles after a sample", seed, cycle, LATENCY);
    end else if (due_now && head.restart && !m_valid) begin
      errors = errors + 1;
      $error("seed %0d cycle %0d: no output for ch %0d clear %0d reacquire %0d", seed, cycle,
             head.tag[`MTK_TAG_CH], head.tag[`MTK_TAG_CLR], head.tag[`MTK_TAG_REACQ]);
    end else if (m_valid) begin
      if (m_tag !== head.tag || m_side !== head.side) begin
        errors = errors + 1;
        $error("seed %0d cycle %0d: tag or side not handed on, side %h expected %h", seed, cycle,
               m_side, head.side);
      end
      if (head.restart) begin
        restarts_out = restarts_out + 1;
        if (m_i !== '0 || m_q !== '0) begin
          errors = errors + 1;
          $error("seed %0d cycle %0d: symbol %0d %0d on a clear or reacquire", seed, cycle,
                 $signed(m_i), $signed(m_q));
        end
      end else begin
        plain_out = plain_out + 1;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  function automatic [`MTK_FILT_W-1:0] level();
    return $dist_normal(noise_seed, 0, 1500);
  endfunction

  initial begin
    integer                    n;
    integer                    k;
    integer                    ch;
    integer                    gap;
    integer                    pick;
    reg      [`MTK_SIDX_W-1:0] sidx   [NUM_CHANNELS];
    reg      [ `MTK_GEN_W-1:0] gen    [NUM_CHANNELS];
    reg                        started[NUM_CHANNELS];
    reg                        track  [NUM_CHANNELS];
    reg      [ `MTK_TAG_W-1:0] tag;
    sample_t                   entry;

    seed = $urandom;
    noise_seed = seed;
    if (!$value$plusargs("samples=%d", num_samples)) num_samples = 4000;
    if (!$value$plusargs("restart_pct=%d", restart_pct)) restart_pct = 5;
    for (ch = 0; ch < NUM_CHANNELS; ch = ch + 1) begin
      sidx[ch]    = 0;
      gen[ch]     = $urandom;
      started[ch] = 1'b0;
      track[ch]   = 1'b0;
    end
    for (k = 0; k < 6; k = k + 1) s_in[k] = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (n = 0; n < num_samples; n = n + 1) begin
      ch = $urandom % NUM_CHANNELS;
      tag = '0;
      pick = $urandom % 100;
      tag[`MTK_TAG_CLR] = !started[ch] || (pick < restart_pct);
      tag[`MTK_TAG_REACQ] = (pick >= restart_pct / 2) && (pick < 2 * restart_pct);
      if (tag[`MTK_TAG_CLR]) begin
        gen[ch]  = gen[ch] + 1;
        sidx[ch] = 0;
      end
      if (tag[`MTK_TAG_CLR] || tag[`MTK_TAG_REACQ]) track[ch] = 1'b0;
      else if ($urandom % 200 == 0) track[ch] = 1'b1;
      started[ch] = 1'b1;
      tag[`MTK_TAG_CH] = ch;
      tag[`MTK_TAG_IDX] = $urandom;
      tag[`MTK_TAG_SIDX] = sidx[ch];
      tag[`MTK_TAG_GEN] = gen[ch];
      tag[`MTK_TAG_RATE] = $urandom % 3;
      tag[`MTK_TAG_DISCARD] = tag[`MTK_TAG_CLR] && ($urandom % 2);
      tag[`MTK_TAG_TRACK] = track[ch];
      tag[`MTK_TAG_CFGPEND] = $urandom % 2;
      tag[`MTK_TAG_DSTROBE] = 1'b1;
      sidx[ch] = sidx[ch] + 1;

      s_tag  <= tag;
      // CLIP on one sample in eight
      s_side <= $urandom;
      s_side[`MTK_SIDE_CLIP] <= ($urandom % 8 == 0);
      for (k = 0; k < 6; k = k + 1) s_in[k] <= level();
      s_sq <= $urandom;
      s_rssi <= $urandom;
      s_valid <= 1'b1;
      @(posedge clk);
      entry.due = cycle + LATENCY;
      entry.tag = s_tag;
      // SQ and RSSI come from the burst detector, SETTLE is low without
      // the carrier estimator
      entry.side = s_side;
      entry.side[`MTK_SIDE_SQ] = s_sq;
      entry.side[`MTK_SIDE_RSSI] = s_rssi;
      entry.side[`MTK_SIDE_SETTLE] = 1'b0;
      entry.restart = s_tag[`MTK_TAG_CLR] || s_tag[`MTK_TAG_REACQ];
      pending.push_back(entry);
      if (entry.restart) restarts_in = restarts_in + 1;
      else plain_in = plain_in + 1;
      s_valid <= 1'b0;

      // Back-to-back slots one time in three
      gap = ($urandom % 3 == 0) ? LATENCY - 1 : LATENCY - 1 + $urandom % 8;
      repeat (gap) @(posedge clk);
    end
    repeat (LATENCY + 4) @(posedge clk);

    $display("%0d clears or reacquires in, %0d out, %0d other samples, %0d strobes, %0d with CLIP",
             restarts_in, restarts_out, plain_in, plain_out, clipped_out);
    if (pending.size() != 0) begin
      errors = errors + 1;
      $error("seed %0d: %0d samples without a due cycle", seed, pending.size());
    end
    if (restarts_out != restarts_in || restarts_in < MIN_RESTARTS) begin
      errors = errors + 1;
      $error("seed %0d: %0d clears or reacquires in, %0d out", seed, restarts_in, restarts_out);
    end
    // The NCO advances between 0 and 1/2 cycle per sample, about 1/4 on
    // average, and restarts from zero at every clear or reacquire
    if (plain_out < plain_in / 16 || plain_out > plain_in / 2) begin
      errors = errors + 1;
      $error("seed %0d: %0d strobes in %0d samples", seed, plain_out, plain_in);
    end
    if (clipped_out == 0 || clipped_out == restarts_out + plain_out) begin
      errors = errors + 1;
      $error("seed %0d: CLIP on %0d of %0d outputs", seed, clipped_out, restarts_out + plain_out);
    end
    if (errors != 0) $fatal(1, "tb_fll_timing_events: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
