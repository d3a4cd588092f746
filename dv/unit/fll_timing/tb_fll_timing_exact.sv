// ============================================================================
// tb_fll_timing_exact.sv : outputs and history rows against the integer model
// ============================================================================
`include "mtk_defs.vh"

module tb_fll_timing_exact #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam LATENCY = 16;
  localparam HIST_READ = 12;
  localparam MAX_SAMPLES = 8000;
  localparam MIN_STROBES = 400;

  string  path;
  integer seed;

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                         s_valid = 1'b0;
  reg  [      `MTK_TAG_W-1:0] s_tag = '0;
  reg  [     `MTK_SIDE_W-1:0] s_side = '0;
  reg  [     `MTK_FILT_W-1:0] s_mf_i = '0;
  reg  [     `MTK_FILT_W-1:0] s_mf_q = '0;
  reg  [     `MTK_FILT_W-1:0] s_a_i = '0;
  reg  [     `MTK_FILT_W-1:0] s_a_q = '0;
  reg  [     `MTK_FILT_W-1:0] s_b_i = '0;
  reg  [     `MTK_FILT_W-1:0] s_b_q = '0;
  reg                         s_sq = 1'b0;
  reg  [     `MTK_RSSI_W-1:0] s_rssi = '0;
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
      .s_mf_i        (s_mf_i),
      .s_mf_q        (s_mf_q),
      .s_narrow_a_i  (s_a_i),
      .s_narrow_a_q  (s_a_q),
      .s_narrow_b_i  (s_b_i),
      .s_narrow_b_q  (s_b_q),
      .s_sq          (s_sq),
      .s_rssi        (s_rssi),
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

  integer cycle = 0;
  integer errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 2_000_000) $fatal(1, "tb_fll_timing_exact: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Expected outputs, one entry per sample
  // ==========================================================================
  typedef struct {
    integer               number;
    integer               due;
    reg [`MTK_TAG_W-1:0]  tag;
    reg                   valid;
    reg [`MTK_SYM_W-1:0]  symbol_i;
    reg [`MTK_SYM_W-1:0]  symbol_q;
    reg [`MTK_SIDE_W-1:0] side;
  } expect_t;

  expect_t pending[$];
  integer outputs = 0;
  integer strobes = 0;
  integer settled = 0;
  integer clipped = 0;

  always @(posedge clk) begin
    expect_t head;
    reg      due_now;
    due_now = (pending.size() > 0) && (pending[0].due == cycle);
    if (due_now) head = pending.pop_front();
    if (m_valid && !due_now) begin
      errors = errors + 1;
      $error("seed %0d cycle %0d: output not %0d cycles after a sample", seed, cycle, LATENCY);
    end else if (due_now) begin
      if (m_valid !== head.valid) begin
        errors = errors + 1;
        $error("seed %0d sample %0d ch %0d cycle %0d: m_valid expected %0d, seen %0d", seed,
               head.number, head.tag[`MTK_TAG_CH], cycle, head.valid, m_valid);
      end else if (m_valid) begin
        outputs = outputs + 1;
        if (head.symbol_i != 0 || head.symbol_q != 0) strobes = strobes + 1;
        if (head.side[`MTK_SIDE_SETTLE]) settled = settled + 1;
        if (head.side[`MTK_SIDE_CLIP]) clipped = clipped + 1;
        if (m_tag !== head.tag || m_side !== head.side || m_i !== head.symbol_i ||
            m_q !== head.symbol_q) begin
          errors = errors + 1;
          $error(
              "seed %0d sample %0d ch %0d cycle %0d: expected %0d %0d side %h, seen %0d %0d side %h",
              seed, head.number, head.tag[`MTK_TAG_CH], cycle, $signed(head.symbol_i),
              $signed(head.symbol_q), head.side, $signed(m_i), $signed(m_q), m_side);
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    integer                   file;
    integer                   number;
    integer                   k;
    integer                   gap;
    integer                   fields;
    integer                   v           [20];
    reg      [          31:0] side_word;
    integer                   exp_valid;
    integer                   exp_i;
    integer                   exp_q;
    reg      [          31:0] exp_side;
    reg      [          79:0] exp_history;
    reg      [`MTK_TAG_W-1:0] tag;
    expect_t                  entry;
    string                    line;

    seed = $urandom;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no vector file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "vector file %s not read", path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    number = 0;
    while (!$feof(
        file
    )) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %h %h",
          v[0],
          v[1],
          v[2],
          v[3],
          v[4],
          v[5],
          v[6],
          v[7],
          v[8],
          v[9],
          v[10],
          v[11],
          v[12],
          v[13],
          v[14],
          v[15],
          v[16],
          v[17],
          v[18],
          v[19],
          side_word,
          exp_valid,
          exp_i,
          exp_q,
          exp_side,
          exp_history
      );
      if (fields != 26) $fatal(1, "vector line %0d unparsed: %s", number, line);
      if (v[0] >= NUM_CHANNELS) $fatal(1, "vector channel %0d above the bank", v[0]);

      tag = '0;
      tag[`MTK_TAG_CH] = v[0];
      tag[`MTK_TAG_CLR] = v[1];
      tag[`MTK_TAG_REACQ] = v[2];
      tag[`MTK_TAG_TRACK] = v[3];
      tag[`MTK_TAG_RATE] = v[4];
      tag[`MTK_TAG_SIDX] = v[5];
      tag[`MTK_TAG_GEN] = v[6];
      tag[`MTK_TAG_DSTROBE] = 1'b1;
      tag[`MTK_TAG_IDX] = $urandom;
      tag[`MTK_TAG_SQ_LEVEL] = $urandom;
      s_tag <= tag;
      s_mf_i <= v[7];
      s_mf_q <= v[8];
      s_a_i <= v[9];
      s_a_q <= v[10];
      s_b_i <= v[11];
      s_b_q <= v[12];
      s_est_valid <= v[13];
      s_est_busy <= v[14];
      s_est_settle <= v[15];
      s_est_freq <= v[16];
      s_est_theta <= v[17];
      s_sq <= v[18];
      s_rssi <= v[19];
      s_side <= side_word[`MTK_SIDE_W-1:0];
      s_valid <= 1'b1;
      entry.number = number;
      entry.due = cycle + 1 + LATENCY;
      entry.tag = tag;
      entry.valid = exp_valid;
      entry.symbol_i = exp_i;
      entry.symbol_q = exp_q;
      entry.side = exp_side[`MTK_SIDE_W-1:0];
      pending.push_back(entry);
      @(posedge clk);
      s_valid <= 1'b0;
      s_est_valid <= 1'b0;
      s_est_busy <= 1'b0;
      s_est_settle <= 1'b0;
      s_est_freq <= $urandom;
      s_est_theta <= $urandom;
      s_sq <= $urandom;
      s_rssi <= $urandom;

      // History row of the sample, read after its write
      repeat (HIST_READ - 1) @(posedge clk);
      fll_rd_en <= 1'b1;
      fll_rd_channel <= v[0];
      @(posedge clk);
      fll_rd_en <= 1'b0;
      @(posedge clk);
      if (fll_rd_data !== exp_history[`MTK_FLLH_W-1:0]) begin
        errors = errors + 1;
        $error("seed %0d sample %0d ch %0d cycle %0d: history row expected %h, seen %h", seed,
               number, v[0], cycle, exp_history[`MTK_FLLH_W-1:0], fll_rd_data);
      end

      // Next sample 16 cycles after this one, or later
      gap = ($urandom % 3 == 0) ? 0 : $urandom % 6;
      repeat (LATENCY - HIST_READ - 2 + gap) @(posedge clk);
      number = number + 1;
      if (number > MAX_SAMPLES) $fatal(1, "vector file longer than %0d samples", MAX_SAMPLES);
    end
    $fclose(file);
    repeat (LATENCY + 4) @(posedge clk);

    $display("%0d samples, %0d outputs, %0d nonzero symbols, %0d with SETTLE, %0d with CLIP",
             number, outputs, strobes, settled, clipped);
    if (pending.size() != 0) begin
      errors = errors + 1;
      $error("seed %0d: %0d samples without their output cycle", seed, pending.size());
    end
    if (strobes < MIN_STROBES || settled == 0 || clipped == 0 || clipped == outputs) begin
      errors = errors + 1;
      $error("seed %0d: only %0d symbols, %0d SETTLE and %0d CLIP outputs of %0d compared", seed,
             strobes, settled, clipped, outputs);
    end
    if (errors != 0) $fatal(1, "tb_fll_timing_exact: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
