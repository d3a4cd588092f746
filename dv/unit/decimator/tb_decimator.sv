// ============================================================================
// tb_decimator.sv : testbench of the CIC decimator
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_defs.vh"
`include "slot_source.svh"

module tb_decimator #(
    parameter NUM_CHANNELS = 128,
    parameter TAG_W        = `MTK_TAG_W,
    parameter USE_CIC      = 1
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam LATENCY = 4;
  localparam WATCHDOG_CYCLES = 2000000;
  localparam HISTORY = 7;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                    rst_n;
  reg                    s_valid;
  reg  [      TAG_W-1:0] s_tag;
  reg  [`MTK_SIDE_W-1:0] s_side;
  reg  [ `MTK_ROT_W-1:0] s_i;
  reg  [ `MTK_ROT_W-1:0] s_q;
  wire                   m_valid;
  wire [      TAG_W-1:0] m_tag;
  wire [`MTK_SIDE_W-1:0] m_side;
  wire [`MTK_LINE_W-1:0] m_i;
  wire [`MTK_LINE_W-1:0] m_q;

  mtk_decimator #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .TAG_W       (TAG_W),
      .USE_CIC     (USE_CIC)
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
      .m_i    (m_i),
      .m_q    (m_q)
  );

  // ==========================================================================
  // CIC twin on the same input
  // ==========================================================================
  // Without the CIC the unit must match the CIC at D = 1 bit for bit in every
  // cycle, so a second decimator with the CIC runs beside it.
  int twin_checks = 0;
  int twin_errors = 0;

  generate
    if (USE_CIC == 0) begin : g_twin
      wire                   twin_valid;
      wire [      TAG_W-1:0] twin_tag;
      wire [`MTK_SIDE_W-1:0] twin_side;
      wire [`MTK_LINE_W-1:0] twin_i;
      wire [`MTK_LINE_W-1:0] twin_q;

      mtk_decimator #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .TAG_W       (TAG_W),
          .USE_CIC     (1)
      ) u_twin (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_tag  (s_tag),
          .s_side (s_side),
          .s_i    (s_i),
          .s_q    (s_q),
          .m_valid(twin_valid),
          .m_tag  (twin_tag),
          .m_side (twin_side),
          .m_i    (twin_i),
          .m_q    (twin_q)
      );

      always @(posedge clk) begin
        if (rst_n && (twin_valid || m_valid)) begin
          twin_checks++;
          if ({twin_valid, twin_tag, twin_side, twin_i, twin_q} !=
              {m_valid, m_tag, m_side, m_i, m_q}) begin
            twin_errors++;
            $error("seed %0d cycle %0d: output %0d %0d, CIC at D = 1 gives %0d %0d", seed,
                   cycle, $signed(m_i), $signed(m_q), $signed(twin_i), $signed(twin_q));
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Settings
  // ==========================================================================
  int unsigned seed;
  int channels;
  int run_length;
  int rate_mode;
  int clear_pct;
  int reset_pmil;
  int resets = 0;
  int beats;
  int errors = 0;
  longint cycle = 0;
  bit reset_seen = 1'b1;

  // ==========================================================================
  // Reference decimator: triangular FIR of the beat history
  // ==========================================================================
  typedef struct {
    longint cycle;
    int channel;
    bit [TAG_W-1:0] tag;
    bit [`MTK_SIDE_W-1:0] side;
    int i;
    int q;
  } expect_t;

  expect_t expected[$];
  int history_i[][HISTORY];
  int history_q[][HISTORY];
  bit clip_acc[];

  function automatic int line_value(int sum, int d);
    int shift;
    int value;
    shift = (d == 1) ? 2 : (d == 2) ? 4 : 6;
    value = (sum + (1 << (shift - 1))) >>> shift;
    if (value > 511) value = 511;
    if (value < -511) value = -511;
    return value;
  endfunction

  function automatic void reference(int ch, bit [TAG_W-1:0] tag, bit [`MTK_SIDE_W-1:0] side,
                                    int i, int q);
    int d;
    int sum_i;
    int sum_q;
    int weight;
    expect_t item;
    d = slot_source::decimation(tag[`MTK_TAG_RATE]);
    if (tag[`MTK_TAG_CLR]) begin
      for (int k = 0; k < HISTORY; k++) begin
        history_i[ch][k] = 0;
        history_q[ch][k] = 0;
      end
      clip_acc[ch] = 1'b0;
    end
    for (int k = HISTORY - 1; k > 0; k--) begin
      history_i[ch][k] = history_i[ch][k-1];
      history_q[ch][k] = history_q[ch][k-1];
    end
    history_i[ch][0] = i;
    history_q[ch][0] = q;
    clip_acc[ch] = clip_acc[ch] | side[`MTK_SIDE_CLIP];
    if (tag[`MTK_TAG_DSTROBE]) begin
      sum_i = 0;
      sum_q = 0;
      for (int k = 0; k < 2 * d - 1; k++) begin
        weight = (k < d) ? k + 1 : 2 * d - 1 - k;
        sum_i += weight * history_i[ch][k];
        sum_q += weight * history_q[ch][k];
      end
      item.cycle = -1;
      item.channel = ch;
      item.tag = tag;
      item.side = side;
      item.side[`MTK_SIDE_CLIP] = clip_acc[ch];
      item.i = line_value(sum_i, d);
      item.q = line_value(sum_q, d);
      expected.push_back(item);
      clip_acc[ch] = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_decimator seed %0d: watchdog at cycle %0d", seed, cycle);
    end
    if (s_valid && s_tag[`MTK_TAG_DSTROBE] && expected.size() != 0) begin
      expected[expected.size()-1].cycle = cycle + LATENCY;
    end
    reset_seen <= !rst_n;
    if (reset_seen && m_valid) begin
      errors++;
      $error("seed %0d cycle %0d: m_valid in reset", seed, cycle);
    end
    if (rst_n && m_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $error("seed %0d cycle %0d: output with none expected, channel %0d", seed, cycle,
               m_tag[`MTK_TAG_CH]);
      end else begin
        expect_t item;
        item = expected.pop_front();
        if (item.cycle != cycle || item.tag != m_tag || item.side != m_side || item.i != $signed(
                m_i
            ) || item.q != $signed(
                m_q
            )) begin
          errors++;
          $error(
              "seed %0d channel %0d cycle %0d: expected cycle %0d tag %h side %h i %0d q %0d, seen tag %h side %h i %0d q %0d",
              seed, item.channel, cycle, item.cycle, item.tag, item.side, item.i, item.q, m_tag,
              m_side, $signed(m_i), $signed(m_q));
        end
      end
    end
    if (rst_n && !m_valid && expected.size() != 0 && expected[0].cycle >= 0 &&
        expected[0].cycle < cycle) begin
      errors++;
      $error("seed %0d channel %0d cycle %0d: output due at cycle %0d missing", seed,
             expected[0].channel, cycle, expected[0].cycle);
      void'(expected.pop_front());
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int sample_value();
    int value;
    if ($urandom_range(99) < 8) begin
      return ($urandom_range(1) == 1) ? 2047 : -2047;
    end
    value = 0;
    for (int k = 0; k < 4; k++) value += $signed($urandom_range(600)) - 300;
    return value;
  endfunction

  slot_source source;

  initial begin
    int ch;
    int remaining;
    bit [TAG_W-1:0] tag;
    bit [`MTK_SIDE_W-1:0] side;
    bit [`MTK_RATE_W-1:0] new_rate;
    int i;
    int q;

    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("channels=%d", channels)) channels = 1;
    if (!$value$plusargs("run=%d", run_length)) run_length = 1;
    if (!$value$plusargs("rate=%d", rate_mode)) rate_mode = 3;
    if (!$value$plusargs("clear_pct=%d", clear_pct)) clear_pct = 0;
    if (!$value$plusargs("reset_pmil=%d", reset_pmil)) reset_pmil = 0;
    if (!$value$plusargs("beats=%d", beats)) beats = 4000;
    void'($urandom(seed));
    $display("tb_decimator: %0d channels in the bank, seed %0d", NUM_CHANNELS, seed);
    if (channels > NUM_CHANNELS) channels = NUM_CHANNELS;

    source    = new(NUM_CHANNELS);
    history_i = new[NUM_CHANNELS];
    history_q = new[NUM_CHANNELS];
    clip_acc  = new[NUM_CHANNELS];

    rst_n     = 1'b0;
    s_valid   = 1'b0;
    s_tag     = '0;
    s_side    = '0;
    s_i       = '0;
    s_q       = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    ch = 0;
    remaining = 0;
    for (int beat = 0; beat < beats; beat++) begin
      if (remaining == 0) begin
        ch = (channels == 1) ? 0 : $urandom_range(channels - 1);
        remaining = (run_length <= 1) ? 1 : $urandom_range(2 * run_length - 1, 1);
      end
      remaining--;

      new_rate = (rate_mode == 3) ? $urandom_range(2) : rate_mode;
      tag = '0;
      if (TAG_W > `MTK_TAG_W) tag = {$urandom, $urandom, $urandom, $urandom};
      if (!source.started[ch] || $urandom_range(99) < clear_pct) begin
        tag[`MTK_TAG_W-1:0] = source.clear_beat(ch, new_rate);
      end else begin
        tag[`MTK_TAG_W-1:0] = source.next_beat(ch, $urandom_range(1), $urandom_range(99) < 2);
      end
      side = {$urandom, $urandom};
      side[`MTK_SIDE_CLIP] = ($urandom_range(99) < 10);
      i = sample_value();
      q = sample_value();
      reference(ch, tag, side, i, q);

      s_valid <= 1'b1;
      s_tag   <= tag;
      s_side  <= side;
      s_i     <= i;
      s_q     <= q;
      @(posedge clk);
      s_valid <= 1'b0;
      s_tag   <= (TAG_W > `MTK_TAG_W) ? {$urandom, $urandom, $urandom, $urandom} :
                                        {$urandom, $urandom, $urandom};
      s_i     <= $urandom;
      s_q     <= $urandom;
      if ($urandom_range(999) < reset_pmil) begin
        // Reset with the beat in flight, next beat in the first cycle after
        repeat ($urandom_range(8)) @(posedge clk);
        rst_n <= 1'b0;
        repeat ($urandom_range(4, 1)) @(posedge clk);
        expected.delete();
        for (int k = 0; k < NUM_CHANNELS; k++) source.started[k] = 1'b0;
        resets++;
        rst_n <= 1'b1;
        @(posedge clk);
      end else begin
        repeat (SLOT - 1) @(posedge clk);
        if ($urandom_range(99) < 5) repeat ($urandom_range(20)) @(posedge clk);
      end
    end

    repeat (SLOT) @(posedge clk);
    if (reset_pmil != 0) $display("%0d resets in traffic", resets);
    if (expected.size() != 0) begin
      errors++;
      $error("seed %0d: %0d outputs never seen", seed, expected.size());
    end
    if (USE_CIC == 0) begin
      $display("%0d cycles compared with the CIC twin", twin_checks);
      if (twin_checks == 0) errors++;
      errors += twin_errors;
    end
    if (errors != 0) begin
      $fatal(1, "tb_decimator seed %0d: %0d errors", seed, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
