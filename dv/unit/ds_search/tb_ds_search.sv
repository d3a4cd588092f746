// ============================================================================
// tb_ds_search.sv : code search against its integer model
// ============================================================================
`include "mtk_defs.vh"
`include "mtk_ds_defs.vh"

module tb_ds_search #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam SEARCH_LAT_MAX = 112;
  localparam BIN_CYCLES = 16;
  localparam BIN_MAX = `MTK_DS_BIN_MAX;
  localparam BINS = 2 * BIN_MAX + 1;
  localparam LANES = `MTK_DS_LANES;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam POWER_W = `MTK_DS_POWER_W;
  localparam ROW_W = `MTK_DS_ROW_W;
  localparam TAG_W = `MTK_DS_TAG_W;
  localparam ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam DRAIN_CYCLES = SEARCH_LAT_MAX + 2 * SLOT;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                           s_valid = 1'b0;
  reg  [             TAG_W-1:0] s_tag = '0;
  reg  [       `MTK_FILT_W-1:0] s_mf_i = '0;
  reg  [       `MTK_FILT_W-1:0] s_mf_q = '0;
  wire [`MTK_DS_CODE_SEL_W-1:0] code_rd_sel;
  wire [     `MTK_DS_CHIPS-1:0] code_rd_chips;
  wire                          m_valid;
  wire [             TAG_W-1:0] m_tag;
  wire                          m_searching;
  wire                          m_det;
  wire [   `MTK_DS_PHASE_W-1:0] m_det_phase;
  wire [     `MTK_DS_BIN_W-1:0] m_det_bin;
  wire [     `MTK_DS_SUM_W-1:0] m_det_sum;
  wire [   `MTK_DS_LOOKS_W-1:0] m_det_looks;
  wire [   `MTK_DS_FLOOR_W-1:0] m_det_floor;

  mtk_ds_search #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_tag        (s_tag),
      .s_mf_i       (s_mf_i),
      .s_mf_q       (s_mf_q),
      .code_rd_sel  (code_rd_sel),
      .code_rd_chips(code_rd_chips),
      .m_valid      (m_valid),
      .m_tag        (m_tag),
      .m_searching  (m_searching),
      .m_det        (m_det),
      .m_det_phase  (m_det_phase),
      .m_det_bin    (m_det_bin),
      .m_det_sum    (m_det_sum),
      .m_det_looks  (m_det_looks),
      .m_det_floor  (m_det_floor)
  );

  // Observed inside the search
  wire                        fft_start = dut.u_fft.m_start;
  wire [           TAG_W-1:0] fft_tag = dut.u_fft.m_tag;
  wire [`MTK_DS_ENERGY_W-1:0] fft_energy = dut.u_fft.m_energy;
  wire [           LANES-1:0] lane_valid = dut.u_fft.m_bin_valid;
  wire [     LANES*BIN_W-1:0] lane_index = dut.u_fft.m_bin_index;
  wire [   LANES*POWER_W-1:0] lane_power = dut.u_fft.m_bin_power;
  wire                        bank_wr_en = dut.u_cand.u_bank.wr_en;
  wire [          ADDR_W-1:0] bank_wr_addr = dut.u_cand.u_bank.wr_addr;
  wire [           ROW_W-1:0] bank_wr_data = dut.u_cand.u_bank.wr_data;

  // ==========================================================================
  // Code table, read in the same cycle
  // ==========================================================================
  reg  [   `MTK_DS_CHIPS-1:0] code_table                               [`MTK_DS_CODES];

  assign code_rd_chips = code_table[code_rd_sel];

  // ==========================================================================
  // Stimulus and expected results
  // ==========================================================================
  string                    stim_dir;
  string                    scenario;
  integer                   seed;
  integer                   scenario_channels;
  integer                   beats;
  integer                   beat_idle         [$];
  reg     [      TAG_W-1:0] beat_tag          [$];
  reg     [`MTK_FILT_W-1:0] beat_i            [$];
  reg     [`MTK_FILT_W-1:0] beat_q            [$];

  integer                   exp_channel       [$];
  integer                   exp_half          [$];
  integer                   exp_known         [$];
  integer                   exp_energy        [$];
  integer                   exp_searching     [$];
  integer                   exp_det           [$];
  integer                   exp_phase         [$];
  integer                   exp_bin           [$];
  integer                   exp_sum           [$];
  integer                   exp_looks         [$];
  integer                   exp_floor         [$];
  reg     [      ROW_W-1:0] exp_row           [$];
  integer                   exp_power         [$];
  integer                   exp_detections;

  task automatic load_stimulus();
    integer fd;
    integer got;
    integer idle;
    integer count;
    integer k;
    integer p;
    integer fields[11];
    reg [TAG_W-1:0] tag;
    reg [15:0] mf_i;
    reg [15:0] mf_q;
    reg [ROW_W-1:0] row;
    string text;

    fd = $fopen({stim_dir, "/summary.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/summary.txt", stim_dir);
    got = $fscanf(fd, "scenario %s seed %d channels %d", scenario, seed, scenario_channels);
    if (got != 3) $fatal(1, "bad summary in %s", stim_dir);
    $fclose(fd);
    if (scenario_channels > NUM_CHANNELS)
      $fatal(
          1,
          "scenario %s needs %0d channels, NUM_CHANNELS is %0d",
          scenario,
          scenario_channels,
          NUM_CHANNELS
      );

    $readmemh({stim_dir, "/codes.hex"}, code_table);

    fd = $fopen({stim_dir, "/beats.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/beats.txt", stim_dir);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%d %h %h %h\n", idle, tag, mf_i, mf_q);
      if (got == 4) begin
        beat_idle.push_back(idle);
        beat_tag.push_back(tag);
        beat_i.push_back(mf_i);
        beat_q.push_back(mf_q);
      end else if (got > 0) begin
        $fatal(1, "bad beat line %0d", beat_idle.size() + 1);
      end
    end
    $fclose(fd);
    beats = beat_idle.size();

    exp_detections = 0;
    fd = $fopen({stim_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", stim_dir);
    for (int n = 0; n < beats; n++) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %h %d",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          row,
          count
      );
      if (got != 13) $fatal(1, "bad expect line %0d", n + 1);
      exp_channel.push_back(fields[0]);
      exp_half.push_back(fields[1]);
      exp_known.push_back(fields[2]);
      exp_energy.push_back(fields[3]);
      exp_searching.push_back(fields[4]);
      exp_det.push_back(fields[5]);
      exp_phase.push_back(fields[6]);
      exp_bin.push_back(fields[7]);
      exp_sum.push_back(fields[8]);
      exp_looks.push_back(fields[9]);
      exp_floor.push_back(fields[10]);
      exp_row.push_back(row);
      exp_detections += fields[5];
      for (int b = 0; b < BINS; b++) exp_power.push_back(-1);
      for (int b = 0; b < count; b++) begin
        if ($fscanf(fd, "%d %d", k, p) != 2) $fatal(1, "bad bins on expect line %0d", n + 1);
        exp_power[n*BINS+k+BIN_MAX] = p;
      end
    end
    $fclose(fd);
    if (beats == 0) $fatal(1, "no beats in %s", stim_dir);
  endtask

  // Counters of the checks, and of expected results lost to a reset
  integer resets = 0;
  integer lost_bin_sets = 0;
  integer lost_energies = 0;
  integer lost_detections = 0;
  integer outputs = 0;
  integer outputs_compared = 0;
  integer rows_compared = 0;
  integer detections = 0;
  integer latency = -1;

  string row_field_names[12] = '{
      "SEARCHING",
      "HALF_OPEN",
      "FLOOR_OK",
      "FILL",
      "FLOOR",
      "EVEN_P",
      "EVEN_K",
      "PHASE",
      "BIN",
      "SUM",
      "LOOKS",
      "EVEN"
  };

  // ==========================================================================
  // Mismatch report
  // ==========================================================================
  integer cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic mismatch(input integer beat, input string field, input string expected,
                          input string seen);
    integer channel;
    channel = (beat >= 0 && beat < beats) ? exp_channel[beat] : -1;
    $display("MISMATCH %s seed %0d channel %0d beat %0d cycle %0d field %s", scenario, seed,
             channel, beat, cycle, field);
    $display("  expected %s", expected);
    $display("  seen     %s", seen);
    $fatal(1, "tb_ds_search: %s mismatch at beat %0d", field, beat);
  endtask

  function automatic string hex_row(input reg [ROW_W-1:0] row);
    return $sformatf("%0h", row);
  endfunction

  // ==========================================================================
  // Drive, one beat per slot at most
  // ==========================================================================
  integer issue_cycle[$];
  integer total_slots;
  integer watchdog_limit;

  initial begin
    stim_dir = ".";
    void'($value$plusargs("stim_dir=%s", stim_dir));
    load_stimulus();
    total_slots = 0;
    foreach (beat_idle[n]) total_slots += beat_idle[n] + 1;
    watchdog_limit = (total_slots + 8) * SLOT + DRAIN_CYCLES + 100;
    $display("%s seed %0d: %0d beats, %0d slots, %0d detections expected, %0d channels", scenario,
             seed, beats, total_slots, exp_detections, NUM_CHANNELS);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // First beat in the first cycle after reset. A beat marked -1 follows a
    // reset that lands while earlier beats are in flight.
    for (int n = 0; n < beats; n++) begin
      if (beat_idle[n] < 0) begin
        repeat ($urandom_range(3 * SLOT, 1)) @(posedge clk);
        rst_n <= 1'b0;
        $display("reset at cycle %0d, before beat %0d", cycle, n);
        repeat ($urandom_range(3, 1)) @(posedge clk);
        rst_n <= 1'b1;
        resets++;
      end else if (n > 0) begin
        repeat (SLOT * (beat_idle[n] + 1) - 1) @(posedge clk);
      end
      s_valid <= 1'b1;
      s_tag   <= beat_tag[n];
      s_mf_i  <= beat_i[n];
      s_mf_q  <= beat_q[n];
      @(posedge clk);
      s_valid <= 1'b0;
      s_tag   <= 'x;
      s_mf_i  <= 'x;
      s_mf_q  <= 'x;
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    finish_test();
  end

  always @(posedge clk) begin
    if (cycle > watchdog_limit)
      $fatal(1, "tb_ds_search: watchdog at cycle %0d, %0d of %0d beats out", cycle, outputs, beats);
  end

  always @(posedge clk) begin
    if (rst_n && s_valid) issue_cycle.push_back(cycle);
  end

  // ==========================================================================
  // FFT output: tag, energy and the bins of each half
  // ==========================================================================
  integer starts = 0;
  integer energies_checked = 0;
  integer bins_checked = 0;
  integer bin_sets_checked = 0;
  integer open_beat = -1;
  integer open_cycle = 0;
  integer open_count = 0;
  bit     open_seen            [BINS];

  always @(posedge clk) begin
    integer k;
    integer p;
    integer expected_count;
    if (!rst_n) begin
      if (open_beat >= 0 && exp_known[open_beat]) lost_bin_sets++;
      for (int b = starts; b < issue_cycle.size(); b++) begin
        lost_bin_sets += exp_known[b];
        lost_energies += exp_known[b];
      end
      open_beat = -1;
      starts = issue_cycle.size();
    end else begin
      // lanes of the open beat
      for (int l = 0; l < LANES; l++) begin
        if (lane_valid[l] === 1'b1) begin
          k = $signed(lane_index[l*BIN_W+:BIN_W]);
          p = lane_power[l*POWER_W+:POWER_W];
          if (open_beat < 0 || cycle - open_cycle < 1 || cycle - open_cycle > BIN_CYCLES)
            mismatch(open_beat, "m_bin_valid", "no lane outside a beat's 16 cycles", $sformatf(
                     "lane %0d bin %0d", l, k));
          if (k < -BIN_MAX || k > BIN_MAX || ((k % 2 + 2) % 2) != exp_half[open_beat])
            mismatch(open_beat, "m_bin_index", $sformatf(
                     "a kept bin of half %0d", exp_half[open_beat]), $sformatf(
                     "%0d on lane %0d", k, l));
          if (open_seen[k+BIN_MAX])
            mismatch(open_beat, "m_bin_index", "each bin once", $sformatf(
                     "bin %0d again on lane %0d", k, l));
          open_seen[k+BIN_MAX] = 1'b1;
          open_count++;
          if (exp_known[open_beat]) begin
            if (p != exp_power[open_beat*BINS+k+BIN_MAX])
              mismatch(open_beat, $sformatf("m_bin_power of bin %0d", k), $sformatf(
                       "%0d", exp_power[open_beat*BINS+k+BIN_MAX]), $sformatf("%0d", p));
            bins_checked++;
          end
        end else if (lane_valid[l] !== 1'b0) begin
          mismatch(open_beat, "m_bin_valid", "0 or 1", $sformatf("%b", lane_valid));
        end
      end

      // close the beat after its last bin cycle
      if (open_beat >= 0 && cycle - open_cycle == BIN_CYCLES) begin
        expected_count = exp_half[open_beat] ? BIN_MAX : BIN_MAX + 1;
        if (open_count != expected_count)
          mismatch(open_beat, "bin count", $sformatf("%0d", expected_count), $sformatf(
                   "%0d", open_count));
        if (exp_known[open_beat]) bin_sets_checked++;
        open_beat = -1;
      end

      // a new beat
      if (fft_start === 1'b1) begin
        if (open_beat >= 0)
          mismatch(starts, "m_start", "at least 16 cycles apart", $sformatf(
                   "%0d cycles after beat %0d", cycle - open_cycle, open_beat));
        if (starts >= beats) mismatch(starts, "m_start", "no more beats", "a start");
        if (fft_tag !== beat_tag[starts])
          mismatch(starts, "u_fft m_tag", $sformatf("%0h", beat_tag[starts]), $sformatf(
                   "%0h", fft_tag));
        if (exp_known[starts]) begin
          if (fft_energy !== exp_energy[starts])
            mismatch(starts, "m_energy", $sformatf("%0d", exp_energy[starts]), $sformatf(
                     "%0d", fft_energy));
          energies_checked++;
        end
        open_beat  = starts;
        open_cycle = cycle;
        open_count = 0;
        for (int b = 0; b < BINS; b++) open_seen[b] = 1'b0;
        starts++;
      end else if (fft_start !== 1'b0) begin
        mismatch(starts, "m_start", "0 or 1", $sformatf("%b", fft_start));
      end
    end
  end

  // ==========================================================================
  // Bank rows, one write per beat
  // ==========================================================================
  integer rows = 0;

  always @(posedge clk) begin
    if (!rst_n) rows = issue_cycle.size();
    if (rst_n && bank_wr_en === 1'b1) begin
      if (rows >= beats) mismatch(rows, "u_bank wr_en", "no more beats", "a write");
      if (bank_wr_addr !== exp_channel[rows][ADDR_W-1:0])
        mismatch(rows, "u_bank wr_addr", $sformatf("%0d", exp_channel[rows]), $sformatf(
                 "%0d", bank_wr_addr));
      if (bank_wr_data !== exp_row[rows]) report_row(rows, bank_wr_data);
      rows++;
      rows_compared++;
    end else if (rst_n && bank_wr_en !== 1'b0) begin
      mismatch(rows, "u_bank wr_en", "0 or 1", $sformatf("%b", bank_wr_en));
    end
  end

  // Name the first differing field of a row
  task automatic report_row(input integer beat, input reg [ROW_W-1:0] seen);
    reg [ROW_W-1:0] expected;
    reg [ROW_W-1:0] mask;
    reg [`MTK_DS_CAND_W-1:0] cand_mask;
    string name;
    string expected_text;
    string seen_text;
    expected = exp_row[beat];
    name = "";
    for (int f = 0; f < 12 && name == ""; f++) begin
      mask = '0;
      cand_mask = '0;
      case (f)
        0: mask[`MTK_DS_ROW_SEARCHING] = 1'b1;
        1: mask[`MTK_DS_ROW_HALF_OPEN] = 1'b1;
        2: mask[`MTK_DS_ROW_FLOOR_OK] = 1'b1;
        3: mask[`MTK_DS_ROW_FILL] = '1;
        4: mask[`MTK_DS_ROW_FLOOR] = '1;
        5: mask[`MTK_DS_ROW_EVEN_P] = '1;
        6: mask[`MTK_DS_ROW_EVEN_K] = '1;
        7: cand_mask[`MTK_DS_CAND_PHASE] = '1;
        8: cand_mask[`MTK_DS_CAND_BIN] = '1;
        9: cand_mask[`MTK_DS_CAND_SUM] = '1;
        10: cand_mask[`MTK_DS_CAND_LOOKS] = '1;
        default: cand_mask[`MTK_DS_CAND_EVEN] = '1;
      endcase
      if (f < 7) begin
        if (((expected ^ seen) & mask) !== '0) begin
          name = row_field_names[f];
          show_field(expected, mask, expected_text);
          show_field(seen, mask, seen_text);
        end
      end else begin
        for (int c = 0; c < `MTK_DS_CANDS && name == ""; c++) begin
          mask = '0;
          mask[`MTK_DS_ROW_CAND_LSB+c*`MTK_DS_CAND_W+:`MTK_DS_CAND_W] = cand_mask;
          if (((expected ^ seen) & mask) !== '0) begin
            name = $sformatf("CAND[%0d].%s", c, row_field_names[f]);
            show_field(expected, mask, expected_text);
            show_field(seen, mask, seen_text);
          end
        end
      end
    end
    if (name == "") mismatch(beat, "u_bank wr_data", hex_row(expected), hex_row(seen));
    mismatch(beat, {"u_bank wr_data ", name}, expected_text, seen_text);
  endtask

  // Field values as unsigned numbers, unknown bits as 0
  task automatic show_field(input reg [ROW_W-1:0] row, input reg [ROW_W-1:0] mask,
                            output string text);
    longint value;
    value = 0;
    for (int n = ROW_W - 1; n >= 0; n--) if (mask[n]) value = (value << 1) | (row[n] === 1'b1);
    text = $sformatf("%0d", value);
  endtask

  // ==========================================================================
  // Search outputs, fixed latency
  // ==========================================================================
  always @(posedge clk) begin
    integer beat;
    if (!rst_n) begin
      for (int b = outputs; b < issue_cycle.size(); b++) lost_detections += exp_det[b];
      outputs = issue_cycle.size();
    end
    if (rst_n && m_valid === 1'b1) begin
      beat = outputs;
      if (beat >= beats) mismatch(beat, "m_valid", "no more beats", "a strobe");
      if (latency < 0) begin
        latency = cycle - issue_cycle[beat];
        $display("search latency %0d clocks", latency);
        if (latency > SEARCH_LAT_MAX)
          mismatch(beat, "latency", $sformatf("at most %0d", SEARCH_LAT_MAX), $sformatf(
                   "%0d", latency));
      end else if (cycle - issue_cycle[beat] != latency) begin
        mismatch(beat, "latency", $sformatf("%0d", latency), $sformatf(
                 "%0d", cycle - issue_cycle[beat]));
      end
      if (m_tag !== beat_tag[beat])
        mismatch(beat, "m_tag", $sformatf("%0h", beat_tag[beat]), $sformatf("%0h", m_tag));
      if (m_searching !== exp_searching[beat][0])
        mismatch(beat, "m_searching", $sformatf("%0d", exp_searching[beat]), $sformatf(
                 "%b", m_searching));
      if (m_det !== exp_det[beat][0])
        mismatch(beat, "m_det", $sformatf("%0d", exp_det[beat]), $sformatf("%b", m_det));
      if (m_det_phase !== exp_phase[beat][`MTK_DS_PHASE_W-1:0])
        mismatch(beat, "m_det_phase", $sformatf("%0d", exp_phase[beat]), $sformatf(
                 "%0d", m_det_phase));
      if (m_det_bin !== exp_bin[beat][`MTK_DS_BIN_W-1:0])
        mismatch(beat, "m_det_bin", $sformatf("%0d", exp_bin[beat]), $sformatf(
                 "%0d", $signed(m_det_bin)));
      if (m_det_sum !== exp_sum[beat][`MTK_DS_SUM_W-1:0])
        mismatch(beat, "m_det_sum", $sformatf("%0d", exp_sum[beat]), $sformatf("%0d", m_det_sum));
      if (m_det_looks !== exp_looks[beat][`MTK_DS_LOOKS_W-1:0])
        mismatch(beat, "m_det_looks", $sformatf("%0d", exp_looks[beat]), $sformatf(
                 "%0d", m_det_looks));
      if (m_det_floor !== exp_floor[beat][`MTK_DS_FLOOR_W-1:0])
        mismatch(beat, "m_det_floor", $sformatf("%0d", exp_floor[beat]), $sformatf(
                 "%0d", m_det_floor));
      if (m_det) begin
        detections++;
        $display("beat %0d channel %0d: detection at phase %0d bin %0d, sum %0d, %0d looks", beat,
                 exp_channel[beat], m_det_phase, $signed(m_det_bin), m_det_sum, m_det_looks);
      end
      outputs++;
      outputs_compared++;
    end else if (rst_n && m_valid !== 1'b0) begin
      mismatch(outputs, "m_valid", "0 or 1", $sformatf("%b", m_valid));
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================
  integer known_beats;

  task automatic finish_test();
    known_beats = 0;
    foreach (exp_known[n]) known_beats += exp_known[n];
    if (starts != beats)
      mismatch(starts, "m_start count", $sformatf("%0d", beats), $sformatf("%0d", starts));
    if (rows != beats) mismatch(rows, "row count", $sformatf("%0d", beats), $sformatf("%0d", rows));
    if (outputs != beats)
      mismatch(outputs, "m_valid count", $sformatf("%0d", beats), $sformatf("%0d", outputs));
    if (bin_sets_checked != known_beats - lost_bin_sets ||
        energies_checked != known_beats - lost_energies)
      mismatch(-1, "complete windows compared", $sformatf(
               "%0d and %0d", known_beats - lost_bin_sets, known_beats - lost_energies), $sformatf(
               "%0d bin sets, %0d energies", bin_sets_checked, energies_checked));
    if (detections != exp_detections - lost_detections)
      mismatch(-1, "detections", $sformatf("%0d", exp_detections - lost_detections), $sformatf(
               "%0d", detections));
    if (known_beats == 0) $fatal(1, "tb_ds_search: no complete window compared");
    $display("compared: %0d beats, %0d bin sets, %0d bins, %0d energies, %0d rows, %0d detections",
             outputs_compared, bin_sets_checked, bins_checked, energies_checked, rows_compared,
             detections);
    if (resets > 0)
      $display(
          "%0d resets, results of %0d bin sets and %0d detections in flight dropped",
          resets,
          lost_bin_sets,
          lost_detections
      );
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
