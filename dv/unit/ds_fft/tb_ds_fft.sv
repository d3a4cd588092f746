// ============================================================================
// tb_ds_fft.sv : testbench of the search line and FFT
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_ds_defs.vh"

module tb_ds_fft #(
    parameter NUM_CHANNELS = 4
);

  localparam BINS = 2 * `MTK_DS_BIN_MAX + 1;
  localparam LANES = `MTK_DS_LANES;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam POWER_W = `MTK_DS_POWER_W;
  localparam WINDOW_W = `MTK_DS_LINE_LEN * 2 * `MTK_DS_Q_W;
  localparam MAX_BEATS = 8192;
  localparam WATCHDOG_CYCLES = 2000000;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                           rst_n;
  reg                           s_valid;
  reg  [     `MTK_DS_TAG_W-1:0] s_tag;
  reg  [       `MTK_FILT_W-1:0] s_mf_i;
  reg  [       `MTK_FILT_W-1:0] s_mf_q;
  wire                          line_valid;
  wire [     `MTK_DS_TAG_W-1:0] line_tag;
  wire [          WINDOW_W-1:0] line_window;
  wire [`MTK_DS_CODE_SEL_W-1:0] code_rd_sel;
  wire [     `MTK_DS_CHIPS-1:0] code_rd_chips;
  wire                          m_start;
  wire [     `MTK_DS_TAG_W-1:0] m_tag;
  wire [  `MTK_DS_ENERGY_W-1:0] m_energy;
  wire [             LANES-1:0] m_bin_valid;
  wire [       LANES*BIN_W-1:0] m_bin_index;
  wire [     LANES*POWER_W-1:0] m_bin_power;

  reg  [     `MTK_DS_CHIPS-1:0] codes         [0:`MTK_DS_CODES-1];

  assign code_rd_chips = codes[code_rd_sel];

  mtk_ds_line #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_tag   (s_tag),
      .s_mf_i  (s_mf_i),
      .s_mf_q  (s_mf_q),
      .m_valid (line_valid),
      .m_tag   (line_tag),
      .m_window(line_window)
  );

  mtk_ds_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (line_valid),
      .s_tag        (line_tag),
      .s_window     (line_window),
      .code_rd_sel  (code_rd_sel),
      .code_rd_chips(code_rd_chips),
      .m_start      (m_start),
      .m_tag        (m_tag),
      .m_energy     (m_energy),
      .m_bin_valid  (m_bin_valid),
      .m_bin_index  (m_bin_index),
      .m_bin_power  (m_bin_power)
  );

  // ==========================================================================
  // Stimulus and expected values
  // ==========================================================================
  string stim_dir;
  int    errors = 0;
  int    beats = 0;
  int    beat_gap     [0:MAX_BEATS-1];
  int    beat_channel [0:MAX_BEATS-1];
  int    beat_sidx    [0:MAX_BEATS-1];
  int    beat_mf_i    [0:MAX_BEATS-1];
  int    beat_mf_q    [0:MAX_BEATS-1];
  int    beat_code    [0:MAX_BEATS-1];
  int    beat_reset   [0:MAX_BEATS-1];
  int    expect_check [0:MAX_BEATS-1];
  int    expect_odd   [0:MAX_BEATS-1];
  int    expect_energy[0:MAX_BEATS-1];
  int    expect_power [0:MAX_BEATS-1] [0:BINS-1];

  task automatic fail(input string message);
    errors++;
    if (errors <= 40) $error("tb_ds_fft: %s at %0t", message, $time);
  endtask

  task automatic load;
    int handle;
    int count;
    int bin;
    handle = $fopen({stim_dir, "/codes.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_fft: no codes.txt in %s", stim_dir);
    for (int code = 0; code < `MTK_DS_CODES; code++) begin
      count = $fscanf(handle, "%h", codes[code]);
    end
    $fclose(handle);

    handle = $fopen({stim_dir, "/beats.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_fft: no beats.txt in %s", stim_dir);
    while (beats < MAX_BEATS && $fscanf(
        handle,
        "%d %d %d %d %d %d %d",
        beat_gap[beats],
        beat_channel[beats],
        beat_sidx[beats],
        beat_mf_i[beats],
        beat_mf_q[beats],
        beat_code[beats],
        beat_reset[beats]
    ) == 7) begin
      beats++;
    end
    $fclose(handle);

    handle = $fopen({stim_dir, "/expected.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_fft: no expected.txt in %s", stim_dir);
    for (int beat = 0; beat < beats; beat++) begin
      count =
          $fscanf(handle, "%d %d %d", expect_check[beat], expect_odd[beat], expect_energy[beat]);
      for (bin = 0; bin < BINS; bin++) begin
        count = $fscanf(handle, "%d", expect_power[beat][bin]);
      end
      if (count != 1) $fatal(1, "tb_ds_fft: expected.txt ends early at beat %0d", beat);
    end
    $fclose(handle);
  endtask

  // ==========================================================================
  // Output scoreboard
  // ==========================================================================
  int issued = 0;
  int resets = 0;
  int out_beat = 0;
  int window_left = 0;
  int seen_power[0:BINS-1];
  int seen_count;
  int compared = 0;

  task automatic close_beat;
    int beat;
    int expected_count;
    beat = out_beat;
    expected_count = expect_odd[beat] ? 2 * ((`MTK_DS_BIN_MAX + 1) / 2) :
        2 * (`MTK_DS_BIN_MAX / 2) + 1;
    if (seen_count != expected_count) begin
      fail($sformatf("beat %0d: %0d bins, expected %0d", beat, seen_count, expected_count));
    end
    if (expect_check[beat] != 0) begin
      compared++;
      for (int bin = 0; bin < BINS; bin++) begin
        if (seen_power[bin] != expect_power[beat][bin]) begin
          fail($sformatf(
               "beat %0d bin %0d: power %0d, expected %0d",
               beat,
               bin - `MTK_DS_BIN_MAX,
               seen_power[bin],
               expect_power[beat][bin]
               ));
        end
      end
    end
    out_beat++;
  endtask

  // A reset drops every beat that has not finished its bins
  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat    = issued;
      window_left = 0;
    end else begin
      if (window_left > 0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (m_bin_valid[lane]) begin
            int bin;
            bin = $signed(m_bin_index[lane*BIN_W+:BIN_W]) + `MTK_DS_BIN_MAX;
            if (bin < 0 || bin >= BINS) begin
              fail($sformatf("bin index %0d out of range", bin - `MTK_DS_BIN_MAX));
            end else if (seen_power[bin] >= 0) begin
              fail($sformatf("beat %0d: bin %0d twice", out_beat, bin - `MTK_DS_BIN_MAX));
            end else begin
              seen_power[bin] = m_bin_power[lane*POWER_W+:POWER_W];
              seen_count++;
            end
          end
        end
        window_left--;
        if (window_left == 0) close_beat();
      end else if (m_bin_valid != '0) begin
        fail("bin outside the window of a beat");
      end

      if (m_start) begin
        if (out_beat >= beats) begin
          fail("m_start without a beat");
        end else begin
          if (m_tag[`MTK_TAG_CH] != beat_channel[out_beat] ||
              m_tag[`MTK_TAG_SIDX] != beat_sidx[out_beat]) begin
            fail($sformatf(
                 "beat %0d: tag of channel %0d index %0d",
                 out_beat,
                 m_tag[`MTK_TAG_CH],
                 m_tag[`MTK_TAG_SIDX]
                 ));
          end
          if (expect_check[out_beat] != 0 && m_energy != expect_energy[out_beat]) begin
            fail($sformatf(
                 "beat %0d: energy %0d, expected %0d", out_beat, m_energy, expect_energy[out_beat]
                 ));
          end
        end
        for (int bin = 0; bin < BINS; bin++) seen_power[bin] = -1;
        seen_count  = 0;
        window_left = LANES * LANES;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("stim_dir=%s", stim_dir)) stim_dir = ".";
    load();
    rst_n   = 1'b0;
    s_valid = 1'b0;
    s_tag   = '0;
    s_mf_i  = '0;
    s_mf_q  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // A reset starts five cycles after the previous beat, when its line
    // sample is written, and the beat after it comes in the first cycle out
    // of reset.
    for (int beat = 0; beat < beats; beat++) begin
      if (beat_reset[beat] != 0) begin
        repeat (4) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        resets++;
      end else begin
        repeat (beat_gap[beat] - 1) @(posedge clk);
      end
      s_valid                   <= 1'b1;
      s_tag                     <= '0;
      s_tag[`MTK_TAG_CH]        <= beat_channel[beat];
      s_tag[`MTK_TAG_SIDX]      <= beat_sidx[beat];
      s_tag[`MTK_DS_TAG_CODE]   <= beat_code[beat];
      s_tag[`MTK_DS_TAG_THRESH] <= `MTK_DS_THRESH_RESET;
      s_mf_i                    <= beat_mf_i[beat];
      s_mf_q                    <= beat_mf_q[beat];
      @(posedge clk);
      issued = beat + 1;
      s_valid <= 1'b0;
      s_mf_i  <= 'x;
      s_mf_q  <= 'x;
    end

    fork
      wait (out_beat == beats);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        fail("watchdog");
      end
    join_any
    repeat (8) @(posedge clk);

    if (compared == 0) fail("no beat with a complete window");
    $display("tb_ds_fft: %0d beats, %0d compared bin for bin, %0d resets", beats, compared, resets);
    if (errors != 0) begin
      $fatal(1, "tb_ds_fft: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
