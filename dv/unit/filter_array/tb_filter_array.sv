// ============================================================================
// tb_filter_array.sv : bit-exact test of the filter array
// ============================================================================
`include "mtk_defs.vh"

module tb_filter_array #(
    parameter NUM_CHANNELS = 8,
    parameter TAG_W        = `MTK_TAG_W,
    parameter BAND_EDGE    = 1,
    parameter BURST_BAND   = 1
);

  localparam LATENCY = 18;
  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam OUTPUTS = 10;
  localparam LAGS = 4;
  localparam LAG_DELAY = 2;
  localparam BURST_DELAY = 4;
  localparam MAX_VECTORS = 4096;
  localparam WATCHDOG_CYCLES = 200000;
  localparam RESET_GAP = 'hFF;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                      s_valid = 1'b0;
  reg  [        TAG_W-1:0] s_tag = '0;
  reg  [  `MTK_SIDE_W-1:0] s_side = '0;
  reg  [  `MTK_LINE_W-1:0] s_i = '0;
  reg  [  `MTK_LINE_W-1:0] s_q = '0;

  wire                     m_valid;
  wire [        TAG_W-1:0] m_tag;
  wire [  `MTK_SIDE_W-1:0] m_side;
  wire [  `MTK_FILT_W-1:0] m_out          [OUTPUTS];
  wire                     m_lag_valid;
  wire [2*`MTK_LINE_W-1:0] m_lag          [   LAGS];
  wire                     m_burst_valid;
  wire [2*`MTK_LINE_W-1:0] m_burst;

  mtk_filter_array #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TAG_W       (TAG_W),
      .BAND_EDGE   (BAND_EDGE),
      .BURST_BAND  (BURST_BAND)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_tag        (s_tag),
      .s_side       (s_side),
      .s_i          (s_i),
      .s_q          (s_q),
      .m_valid      (m_valid),
      .m_tag        (m_tag),
      .m_side       (m_side),
      .m_mf_i       (m_out[0]),
      .m_mf_q       (m_out[1]),
      .m_narrow_a_i (m_out[2]),
      .m_narrow_a_q (m_out[3]),
      .m_narrow_b_i (m_out[4]),
      .m_narrow_b_q (m_out[5]),
      .m_wide_a_i   (m_out[6]),
      .m_wide_a_q   (m_out[7]),
      .m_wide_b_i   (m_out[8]),
      .m_wide_b_q   (m_out[9]),
      .m_lag_valid  (m_lag_valid),
      .m_lag0       (m_lag[0]),
      .m_lag1       (m_lag[1]),
      .m_lag4       (m_lag[2]),
      .m_lag16      (m_lag[3]),
      .m_burst_valid(m_burst_valid),
      .m_burst      (m_burst)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================
  string names[OUTPUTS] = '{
      "mf_i",
      "mf_q",
      "narrow_a_i",
      "narrow_a_q",
      "narrow_b_i",
      "narrow_b_q",
      "wide_a_i",
      "wide_a_q",
      "wide_b_i",
      "wide_b_q"
  };
  int vector_count = 0;
  int vec_gap[MAX_VECTORS];
  logic [`MTK_TAG_W-1:0] vec_tag[MAX_VECTORS];
  logic [TAG_W-1:0] vec_wide_tag[MAX_VECTORS];
  logic [`MTK_SIDE_W-1:0] vec_side[MAX_VECTORS];
  logic [`MTK_LINE_W-1:0] vec_i[MAX_VECTORS];
  logic [`MTK_LINE_W-1:0] vec_q[MAX_VECTORS];
  logic [`MTK_FILT_W-1:0] vec_out[MAX_VECTORS][OUTPUTS];
  logic [2*`MTK_LINE_W-1:0] vec_lag[MAX_VECTORS][LAGS];
  logic [2*`MTK_LINE_W-1:0] vec_burst[MAX_VECTORS];
  int lag_names[LAGS] = '{0, 1, 4, 16};

  // The file order of outputs is mf, narrow a, narrow b, wide a, wide b,
  // then z0, z1, z4 and z16, then the band limit of the RSSI
  task automatic load_vectors(input string path);
    int fd;
    int got;
    logic [15:0] value[OUTPUTS];
    logic [19:0] lag[LAGS];
    logic [19:0] burst;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          vec_gap[vector_count],
          vec_tag[vector_count],
          vec_side[vector_count],
          vec_i[vector_count],
          vec_q[vector_count],
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          lag[0],
          lag[1],
          lag[2],
          lag[3],
          burst
      );
      if (got == 20) begin
        // Bits above the Mintaka-RX tag are random and handed on
        vec_wide_tag[vector_count] = '0;
        if (TAG_W > `MTK_TAG_W)
          vec_wide_tag[vector_count] = {$urandom, $urandom, $urandom, $urandom};
        vec_wide_tag[vector_count][`MTK_TAG_W-1:0] = vec_tag[vector_count];
        // Without the band-edge filters their outputs are zero
        if (BAND_EDGE == 0) for (int k = 2; k < OUTPUTS; k++) value[k] = '0;
        for (int k = 0; k < OUTPUTS; k++) vec_out[vector_count][k] = value[k];
        for (int k = 0; k < LAGS; k++) vec_lag[vector_count][k] = lag[k];
        // Without the band limit of the RSSI its output is zero
        vec_burst[vector_count] = (BURST_BAND != 0) ? burst : '0;
        vector_count++;
        if (vector_count == MAX_VECTORS) break;
      end else if (got > 0) begin
        $fatal(1, "bad vector line %0d in %s", vector_count + 1, path);
      end
    end
    $fclose(fd);
    if (vector_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned seed;
  int cycle = 0;
  int sent = 0;
  int checked = 0;
  int discarded = 0;
  int errors = 0;
  int issue_cycle[$];
  int lag_sample[$];
  int lag_cycle[$];
  int lags_checked = 0;
  int burst_sample[$];
  int burst_cycle[$];
  int bursts_checked = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    string path;
    int gap;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=FILE");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);
    $display("%0d vectors from %s, %0d channels", vector_count, path, NUM_CHANNELS);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < vector_count; n++) begin
      gap = vec_gap[n];
      if (gap == RESET_GAP) begin
        // Reset with the previous sample in flight, then present this one in
        // the first cycle after the reset ends
        repeat ($urandom % LATENCY) @(posedge clk);
        rst_n <= 1'b0;
        repeat (1 + $urandom % 3) @(posedge clk);
        rst_n <= 1'b1;
        gap = 1;
      end else if (gap == 0) begin
        gap = SLOT + (($urandom % 4 == 0) ? $urandom % 24 : 0);
      end else if (gap < SLOT) begin
        $fatal(1, "vector %0d: gap %0d below one slot", n, gap);
      end
      if (n > 0) repeat (gap - 1) @(posedge clk);
      s_valid <= 1'b1;
      s_tag   <= vec_wide_tag[n];
      s_side  <= vec_side[n];
      s_i     <= vec_i[n];
      s_q     <= vec_q[n];
      @(posedge clk);
      s_valid <= 1'b0;
      s_tag   <= 'x;
      s_side  <= 'x;
      s_i     <= 'x;
      s_q     <= 'x;
    end

    repeat (LATENCY + 4) @(posedge clk);
    if (lags_checked != checked - discarded + discarded_lags) begin
      $error("seed %0d: %0d lagged sample sets for %0d samples", seed, lags_checked,
             checked - discarded + discarded_lags);
      errors++;
    end
    if (bursts_checked + burst_sample.size() == 0) begin
      $error("seed %0d: no band-limited sample checked", seed);
      errors++;
    end
    if (checked != vector_count) begin
      $error("seed %0d: %0d of %0d outputs seen or dropped by reset", seed, checked, vector_count);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d samples checked, %0d dropped by reset", checked - discarded, discarded);
    $display("TEST PASSED");
    $finish;
  end

  // ==========================================================================
  // Checking
  // ==========================================================================
  // Samples in flight at a reset produce no output. A sample whose lagged
  // samples left before the reset counts them only once.
  int discarded_lags = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      discarded <= discarded + (sent - checked);
      discarded_lags <= discarded_lags + (sent - checked) - lag_sample.size();
      checked <= sent;
      issue_cycle.delete();
      lag_sample.delete();
      lag_cycle.delete();
      burst_sample.delete();
      burst_cycle.delete();
    end else begin
      if (s_valid) begin
        issue_cycle.push_back(cycle);
        lag_sample.push_back(sent);
        lag_cycle.push_back(cycle + LAG_DELAY);
        burst_sample.push_back(sent);
        burst_cycle.push_back(cycle + BURST_DELAY);
        sent <= sent + 1;
      end
      if (m_burst_valid) begin
        check_burst();
      end else if (burst_cycle.size() > 0 && burst_cycle[0] == cycle) begin
        $error("seed %0d cycle %0d: no band-limited sample for sample %0d", seed, cycle,
               burst_sample[0]);
        errors++;
        void'(burst_sample.pop_front());
        void'(burst_cycle.pop_front());
      end
      if (m_lag_valid) begin
        check_lags();
      end else if (lag_cycle.size() > 0 && lag_cycle[0] == cycle) begin
        $error("seed %0d cycle %0d: no lagged samples for sample %0d", seed, cycle, lag_sample[0]);
        errors++;
        void'(lag_sample.pop_front());
        void'(lag_cycle.pop_front());
      end
      if (m_valid) begin
        check_output(checked);
        checked <= checked + 1;
      end
    end
  end

  // z0 is checked with m_lag_valid and z1, z4 and z16 in the next cycle
  int late_sample = -1;

  task automatic compare_lag(input int n, input int k);
    if (m_lag[k] !== vec_lag[n][k]) begin
      $error("seed %0d cycle %0d: sample %0d channel %0d z%0d = %h, expected %h", seed, cycle, n,
             vec_tag[n][`MTK_TAG_CH], lag_names[k], m_lag[k], vec_lag[n][k]);
      errors++;
    end
  endtask

  task automatic check_lags;
    int n;
    if (lag_sample.size() == 0 || lag_cycle[0] != cycle) begin
      $error("seed %0d cycle %0d: lagged samples out of place", seed, cycle);
      errors++;
      return;
    end
    n = lag_sample.pop_front();
    void'(lag_cycle.pop_front());
    lags_checked <= lags_checked + 1;
    compare_lag(n, 0);
    late_sample = n;
  endtask

  always @(posedge clk) begin
    if (late_sample >= 0 && !m_lag_valid) begin
      if (rst_n) for (int k = 1; k < LAGS; k++) compare_lag(late_sample, k);
      late_sample = -1;
    end
  end

  // The band limit of the RSSI comes with m_burst_valid
  task automatic check_burst;
    int n;
    if (burst_sample.size() == 0 || burst_cycle[0] != cycle) begin
      $error("seed %0d cycle %0d: band-limited sample out of place", seed, cycle);
      errors++;
      return;
    end
    n = burst_sample.pop_front();
    void'(burst_cycle.pop_front());
    bursts_checked++;
    if (m_burst !== vec_burst[n]) begin
      $error("seed %0d cycle %0d: sample %0d channel %0d band limit = %h, expected %h", seed,
             cycle, n, vec_tag[n][`MTK_TAG_CH], m_burst, vec_burst[n]);
      errors++;
    end
  endtask

  task automatic check_output(input int n);
    int start;
    if (n >= sent) begin
      $error("seed %0d cycle %0d: output without input", seed, cycle);
      errors++;
      return;
    end
    start = issue_cycle.pop_front();
    if (cycle - start != LATENCY) begin
      $error("seed %0d cycle %0d: sample %0d latency %0d, expected %0d", seed, cycle, n,
             cycle - start, LATENCY);
      errors++;
    end
    if (m_tag !== vec_wide_tag[n] || m_side !== vec_side[n]) begin
      $error("seed %0d cycle %0d: sample %0d tag %h side %h, expected %h %h", seed, cycle, n,
             m_tag, m_side, vec_wide_tag[n], vec_side[n]);
      errors++;
    end
    for (int k = 0; k < OUTPUTS; k++) begin
      if (m_out[k] !== vec_out[n][k]) begin
        $error("seed %0d cycle %0d: sample %0d channel %0d %s = %0d, expected %0d", seed, cycle, n,
               vec_tag[n][`MTK_TAG_CH], names[k], $signed(m_out[k]), $signed(vec_out[n][k]));
        errors++;
      end
    end
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: seed %0d, %0d cycles", seed, cycle);
  end

endmodule
