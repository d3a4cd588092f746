// ============================================================================
// mtk_ds_cand.v : code search candidates, floor and detection
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_cand #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      s_start,
    input  wire [                 `MTK_DS_TAG_W-1:0] s_tag,
    input  wire [              `MTK_DS_ENERGY_W-1:0] s_energy,
    input  wire [                 `MTK_DS_LANES-1:0] s_bin_valid,
    input  wire [  `MTK_DS_LANES*`MTK_DS_BIN_W-1:0] s_bin_index,
    input  wire [`MTK_DS_LANES*`MTK_DS_POWER_W-1:0] s_bin_power,
    output wire                                      m_valid,
    output wire [                 `MTK_DS_TAG_W-1:0] m_tag,
    output wire                                      m_searching,
    output wire                                      m_det,
    output wire [               `MTK_DS_PHASE_W-1:0] m_det_phase,
    output wire [                 `MTK_DS_BIN_W-1:0] m_det_bin,
    output wire [                 `MTK_DS_SUM_W-1:0] m_det_sum,
    output wire [               `MTK_DS_LOOKS_W-1:0] m_det_looks,
    output wire [               `MTK_DS_FLOOR_W-1:0] m_det_floor
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam TAG_W = `MTK_DS_TAG_W;
  localparam CANDS = `MTK_DS_CANDS;
  localparam INDEX_W = `MTK_DS_CAND_IDX_W;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam PHASE_W = `MTK_DS_PHASE_W;
  localparam POWER_W = `MTK_DS_POWER_W;
  localparam SUM_W = `MTK_DS_SUM_W;
  localparam LOOKS_W = `MTK_DS_LOOKS_W;
  localparam FILL_W = `MTK_DS_FILL_W;
  localparam FLOOR_W = `MTK_DS_FLOOR_W;
  localparam FLOOR_HELD_W = `MTK_DS_FLOOR_HELD_W;
  localparam POWER_HELD_W = `MTK_DS_POWER_HELD_W;
  localparam SUM_HELD_W = `MTK_DS_SUM_HELD_W;
  localparam ENERGY_W = `MTK_DS_ENERGY_W;
  localparam THRESH_W = `MTK_DS_THRESH_W;
  localparam ROW_W = `MTK_DS_ROW_W;
  localparam CAND_W = `MTK_DS_CAND_W;
  localparam CAND_LSB = `MTK_DS_ROW_CAND_LSB;
  localparam FLOOR_FRAC = `MTK_DS_FLOOR_FRAC;
  localparam FLOOR_LEAK = `MTK_DS_FLOOR_LEAK;
  localparam POWER_SHIFT = `MTK_DS_POWER_SHIFT;
  localparam THRESH_FRAC = `MTK_DS_THRESH_FRAC;
  localparam ENTRY_SHIFT = `MTK_DS_ENTRY_SHIFT;

  localparam [LOOKS_W-1:0] LOOKS = `MTK_DS_LOOKS;
  localparam [LOOKS_W-1:0] HANDOFF_LOOKS = `MTK_DS_HANDOFF_LOOKS;
  localparam [FILL_W-1:0] FILL_FULL = {FILL_W{1'b1}};
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};

  // Floor measure before and after the power shift, leak difference
  localparam GAUGE_W = FLOOR_W + ENERGY_W + 2 + FLOOR_FRAC;
  localparam DIFF_W = FLOOR_W + 2;

  // Test: sum x 2^(F + T_frac) against T x looks x floor
  localparam SCALE = FLOOR_FRAC + THRESH_FRAC;
  localparam LEVEL_W = THRESH_W + FLOOR_W;
  localparam TEST_W = LEVEL_W + LOOKS_W;

  // Average comparisons by cross products
  localparam CROSS_W = SUM_W + LOOKS_W;

  // ==========================================================================
  // Slot phases, cycles after s_start
  // ==========================================================================
  // The candidates of the channel are read at s_start so that the bins can
  // be matched as they stream. The previous beat of the same channel may
  // still be in flight then, and its row is written only after this read.
  // That beat changes the list in just two ways that this beat could see:
  // it empties it (CLR, REACQ) or it places an entrant at its own code
  // phase, which differs from this beat's. Neither alters a candidate that
  // this beat looks at, so the early copy serves for matching only and the
  // row itself is read again at ROW_READ, which the write follows within 15
  // cycles.
  localparam SNAP_TAKE = 1;
  localparam STREAM_FIRST = 2;
  localparam ROW_READ = 15;
  localparam ROW_TAKE = 16;
  localparam PREP = 17;
  localparam LOOK = 18;
  localparam TEST = 19;
  localparam RANK_FIRST = 20;
  localparam RANK_LAST = RANK_FIRST + CANDS - 1;
  localparam DECIDE = RANK_LAST + 1;
  localparam WRITE = DECIDE + 1;
  localparam CAND_LAT = WRITE;

  // ==========================================================================
  // Slot pipeline, one-hot by cycle after s_start
  // ==========================================================================
  reg [CAND_LAT:1] pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_reg <= {CAND_LAT{1'b0}};
    end else begin
      pipe_reg <= {pipe_reg[CAND_LAT-1:1], s_start};
    end
  end

  // ==========================================================================
  // Hypothesis of a tag
  // ==========================================================================
  // j odd computes the even half of t = (j - 1) / 2, j even the odd half of
  // t = (j - 2) / 2. The code phase is t mod 128.
  function [PHASE_W-1:0] phase_of;
    input [PHASE_W:0] sample;
    begin
      phase_of = sample[PHASE_W:1] - {{(PHASE_W - 1) {1'b0}}, !sample[0]};
    end
  endfunction

  // Only the low bits of the sample index select the half and the phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_SIDX_W-1:0] start_index = s_tag[`MTK_TAG_SIDX];
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Beat capture
  // ==========================================================================
  reg [   TAG_W-1:0] stream_tag_reg;
  reg [ENERGY_W-1:0] stream_energy_reg;
  reg [ PHASE_W-1:0] stream_phase_reg;

  always @(posedge clk) begin
    if (s_start) begin
      stream_tag_reg    <= s_tag;
      stream_energy_reg <= s_energy;
      stream_phase_reg  <= phase_of(start_index[PHASE_W:0]);
    end
  end

  reg [   TAG_W-1:0] tag_reg;
  reg [ENERGY_W-1:0] energy_reg;
  reg [ PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (pipe_reg[ROW_TAKE]) begin
      tag_reg    <= stream_tag_reg;
      energy_reg <= stream_energy_reg;
      phase_reg  <= stream_phase_reg;
    end
  end

  wire [ADDR_W-1:0] channel = tag_reg[ADDR_W-1:0];
  wire              clear = tag_reg[`MTK_TAG_CLR];
  wire              reacquire = tag_reg[`MTK_TAG_REACQ];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_SIDX_W-1:0] sample_index = tag_reg[`MTK_TAG_SIDX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire              even_half = sample_index[0];
  wire [THRESH_W-1:0] thresh = tag_reg[`MTK_DS_TAG_THRESH];

  // ==========================================================================
  // Search bank
  // ==========================================================================
  wire [ROW_W-1:0] rd_data;
  reg  [ROW_W-1:0] row_next_reg;

  wire              bank_rd_en = s_start || pipe_reg[ROW_READ];
  wire [ADDR_W-1:0] bank_rd_addr = s_start ? s_tag[ADDR_W-1:0] : stream_tag_reg[ADDR_W-1:0];

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (ROW_W),
      .ADDR_W(ADDR_W)
  ) u_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (bank_rd_en),
      .rd_addr(bank_rd_addr),
      .rd_data(rd_data),
      .wr_en  (pipe_reg[WRITE]),
      .wr_addr(channel),
      .wr_data(row_next_reg)
  );

  // ==========================================================================
  // Early copy of the candidates for the bin stream
  // ==========================================================================
  reg     [      CANDS-1:0] snap_match_reg;
  reg     [CANDS*BIN_W-1:0] snap_bin_reg;
  integer                   cand;

  genvar slot;
  generate
    for (slot = 0; slot < CANDS; slot = slot + 1) begin : g_snap
      // Sum and the even part are not needed for matching
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CAND_W-1:0] snap_record = rd_data[CAND_LSB+slot*CAND_W+:CAND_W];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (pipe_reg[SNAP_TAKE]) begin
          snap_match_reg[slot] <= (snap_record[`MTK_DS_CAND_LOOKS] != {LOOKS_W{1'b0}}) &&
                                  (snap_record[`MTK_DS_CAND_PHASE] == stream_phase_reg);
          snap_bin_reg[slot*BIN_W+:BIN_W] <= snap_record[`MTK_DS_CAND_BIN];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Bin stream
  // ==========================================================================
  wire [CANDS*POWER_W-1:0] near_power;
  wire [      POWER_W-1:0] half_power;
  wire [        BIN_W-1:0] half_bin;

  mtk_ds_cand_stream u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .first       (pipe_reg[STREAM_FIRST]),
      .s_bin_valid (s_bin_valid),
      .s_bin_index (s_bin_index),
      .s_bin_power (s_bin_power),
      .cand_match  (snap_match_reg),
      .cand_bin    (snap_bin_reg),
      .m_near_power(near_power),
      .m_best_power(half_power),
      .m_best_bin  (half_bin)
  );

  // ==========================================================================
  // Row of the beat, reset state on a clear
  // ==========================================================================
  // A REACQ also restarts the fill count. The line then holds samples that
  // the derotator turned with the word of the abandoned detection, and a
  // window over them would enter its candidate one or two bins off.
  reg [ROW_W-1:0] row_reg;

  always @(posedge clk) begin
    if (pipe_reg[ROW_TAKE]) begin
      if (stream_tag_reg[`MTK_TAG_CLR]) begin
        row_reg                      <= {ROW_W{1'b0}};
        row_reg[`MTK_DS_ROW_SEARCHING] <= 1'b1;
      end else if (stream_tag_reg[`MTK_TAG_REACQ]) begin
        row_reg                   <= rd_data;
        row_reg[`MTK_DS_ROW_FILL] <= {FILL_W{1'b0}};
      end else begin
        row_reg <= rd_data;
      end
    end
  end

  wire                 row_searching = row_reg[`MTK_DS_ROW_SEARCHING];
  wire                 row_half_open = row_reg[`MTK_DS_ROW_HALF_OPEN];
  wire                 row_floor_ok = row_reg[`MTK_DS_ROW_FLOOR_OK];
  wire [   FILL_W-1:0] row_fill = row_reg[`MTK_DS_ROW_FILL];
  wire [  FLOOR_W-1:0] row_floor = {{(FLOOR_W - FLOOR_HELD_W) {1'b0}}, row_reg[`MTK_DS_ROW_FLOOR]};
  wire [  POWER_W-1:0] row_even_power = {{(POWER_W - POWER_HELD_W) {1'b0}}, row_reg[`MTK_DS_ROW_EVEN_P]};
  wire [    BIN_W-1:0] row_even_bin = row_reg[`MTK_DS_ROW_EVEN_K];

  wire [        CANDS-1:0] cand_valid;
  wire [CANDS*PHASE_W-1:0] cand_phase;
  wire [  CANDS*BIN_W-1:0] cand_bin;
  wire [  CANDS*SUM_W-1:0] cand_sum;
  wire [CANDS*LOOKS_W-1:0] cand_looks;
  wire [CANDS*POWER_W-1:0] cand_even;

  genvar field;
  generate
    for (field = 0; field < CANDS; field = field + 1) begin : g_fields
      wire [CAND_W-1:0] row_record = row_reg[CAND_LSB+field*CAND_W+:CAND_W];
      assign cand_valid[field]                  = (row_record[`MTK_DS_CAND_LOOKS] != {LOOKS_W{1'b0}});
      assign cand_phase[field*PHASE_W+:PHASE_W] = row_record[`MTK_DS_CAND_PHASE];
      assign cand_bin[field*BIN_W+:BIN_W]       = row_record[`MTK_DS_CAND_BIN];
      assign cand_sum[field*SUM_W+:SUM_W]       = {{(SUM_W - SUM_HELD_W) {1'b0}}, row_record[`MTK_DS_CAND_SUM]};
      assign cand_looks[field*LOOKS_W+:LOOKS_W] = row_record[`MTK_DS_CAND_LOOKS];
      assign cand_even[field*POWER_W+:POWER_W]  = {{(POWER_W - POWER_HELD_W) {1'b0}}, row_record[`MTK_DS_CAND_EVEN]};
    end
  endgenerate

  // ==========================================================================
  // Halves evaluated, fill count, floor and level
  // ==========================================================================
  wire window_full = (row_fill == FILL_FULL);
  wire quiet = !clear && !reacquire;
  wire eval_even = even_half && row_searching && window_full && quiet;
  wire eval_odd = !even_half && row_half_open && quiet;
  wire floor_update = even_half && window_full && !clear;

  // Bits above the floor width are zero for every energy
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAUGE_W-1:0] gauge_wide = {{FLOOR_W{1'b0}}, energy_reg, {(2 + FLOOR_FRAC) {1'b0}}} >> POWER_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FLOOR_W-1:0] gauge = gauge_wide[FLOOR_W-1:0];
  wire signed [DIFF_W-1:0] floor_diff = $signed({2'b00, gauge}) - $signed({2'b00, row_floor});
  wire signed [DIFF_W-1:0] floor_step = floor_diff >>> FLOOR_LEAK;
  // The leaked floor lies between the old floor and the gauge
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIFF_W-1:0] floor_leaked = {2'b00, row_floor} + floor_step;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [FILL_W-1:0] fill_next = (even_half || row_fill == FILL_FULL) ? row_fill : row_fill + 1'b1;

  reg               eval_even_reg;
  reg               eval_odd_reg;
  reg               floor_ok_next_reg;
  reg [ FILL_W-1:0] fill_next_reg;
  reg [FLOOR_W-1:0] floor_next_reg;
  reg [LEVEL_W-1:0] level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eval_even_reg <= 1'b0;
      eval_odd_reg  <= 1'b0;
    end else if (pipe_reg[PREP]) begin
      eval_even_reg <= eval_even;
      eval_odd_reg  <= eval_odd;
    end
  end

  always @(posedge clk) begin
    if (pipe_reg[PREP]) begin
      floor_ok_next_reg <= row_floor_ok || floor_update;
      fill_next_reg     <= fill_next;
      if (floor_update) begin
        floor_next_reg <= row_floor_ok ? floor_leaked[FLOOR_W-1:0] : gauge;
      end else begin
        floor_next_reg <= row_floor;
      end
      level_reg <= thresh * row_floor;
    end
  end

  // ==========================================================================
  // Looks, over both halves at the odd half
  // ==========================================================================
  reg [        CANDS-1:0] looked;
  reg [  CANDS*SUM_W-1:0] sum_next;
  reg [CANDS*LOOKS_W-1:0] looks_next;
  reg [CANDS*POWER_HELD_W-1:0] even_next;
  reg [      POWER_W-1:0] look;
  reg [        SUM_W:0] sum_wide;

  always @(*) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      looked[cand] = cand_valid[cand] && (cand_phase[cand*PHASE_W+:PHASE_W] == phase_reg);
      look = near_power[cand*POWER_W+:POWER_W];
      if (cand_even[cand*POWER_W+:POWER_W] > look) begin
        look = cand_even[cand*POWER_W+:POWER_W];
      end
      sum_wide = {1'b0, cand_sum[cand*SUM_W+:SUM_W]} + {{(SUM_W + 1 - POWER_W) {1'b0}}, look};
      sum_next[cand*SUM_W+:SUM_W] = cand_sum[cand*SUM_W+:SUM_W];
      looks_next[cand*LOOKS_W+:LOOKS_W] = cand_looks[cand*LOOKS_W+:LOOKS_W];
      even_next[cand*POWER_HELD_W+:POWER_HELD_W] = {POWER_HELD_W{1'b0}};
      if (looked[cand] && eval_odd_reg) begin
        sum_next[cand*SUM_W+:SUM_W] = sum_wide[SUM_W] ? SUM_MAX : sum_wide[SUM_W-1:0];
        looks_next[cand*LOOKS_W+:LOOKS_W] = cand_looks[cand*LOOKS_W+:LOOKS_W] + 1'b1;
      end
      if (looked[cand] && eval_even_reg) begin
        even_next[cand*POWER_HELD_W+:POWER_HELD_W] = near_power[cand*POWER_W+:POWER_HELD_W];
      end
    end
  end

  // Best bin of the hypothesis, the even half's when powers are equal and
  // its bin is lower
  wire even_wins = (row_even_power > half_power) ||
                   ((row_even_power == half_power) && ($signed(row_even_bin) < $signed(half_bin)));

  reg [        CANDS-1:0] looked_reg;
  reg [  CANDS*SUM_W-1:0] sum_reg;
  reg [CANDS*LOOKS_W-1:0] looks_reg;
  reg [CANDS*POWER_HELD_W-1:0] even_reg;
  reg [      POWER_W-1:0] best_power_reg;
  reg [        BIN_W-1:0] best_bin_reg;

  always @(posedge clk) begin
    if (pipe_reg[LOOK]) begin
      looked_reg <= looked & {CANDS{eval_odd_reg}};
      sum_reg    <= sum_next;
      looks_reg  <= looks_next;
      even_reg   <= even_next;
      if (eval_odd_reg && even_wins) begin
        best_power_reg <= row_even_power;
        best_bin_reg   <= row_even_bin;
      end else begin
        best_power_reg <= half_power;
        best_bin_reg   <= half_bin;
      end
    end
  end

  // ==========================================================================
  // Tests at M looks, eligibility for the handoff, entrant blocked
  // ==========================================================================
  reg [        CANDS-1:0] passed;
  reg [        CANDS-1:0] kept;
  reg [        CANDS-1:0] eligible;
  reg [        CANDS-1:0] near_entrant;
  reg [ TEST_W-1:0] scaled;
  reg [ TEST_W-1:0] own_level;
  reg [ PHASE_W-1:0] phase_gap;
  reg [   BIN_W:0] bin_gap;
  wire [ TEST_W-1:0] full_level = level_reg * LOOKS;

  always @(*) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      scaled = {{(TEST_W - SUM_W) {1'b0}}, sum_reg[cand*SUM_W+:SUM_W]} << SCALE;
      own_level = level_reg * looks_reg[cand*LOOKS_W+:LOOKS_W];
      passed[cand] = looked_reg[cand] && (looks_reg[cand*LOOKS_W+:LOOKS_W] == LOOKS) &&
                     (scaled >= full_level);
      kept[cand] = cand_valid[cand] && !(looked_reg[cand] &&
                   (looks_reg[cand*LOOKS_W+:LOOKS_W] == LOOKS) && !passed[cand]);
      eligible[cand] = kept[cand] && (looks_reg[cand*LOOKS_W+:LOOKS_W] >= HANDOFF_LOOKS) &&
                       (scaled >= own_level);
      phase_gap = cand_phase[cand*PHASE_W+:PHASE_W] - phase_reg;
      bin_gap = {cand_bin[cand*BIN_W+BIN_W-1], cand_bin[cand*BIN_W+:BIN_W]} -
                {best_bin_reg[BIN_W-1], best_bin_reg};
      near_entrant[cand] = kept[cand] &&
                           ((phase_gap == {PHASE_W{1'b0}}) || (phase_gap == {{(PHASE_W - 1) {1'b0}}, 1'b1}) ||
                            (phase_gap == {PHASE_W{1'b1}})) &&
                           (($signed(bin_gap) >= -1) && ($signed(bin_gap) <= 1));
    end
  end

  reg             detect_reg;
  reg             blocked_reg;
  reg [CANDS-1:0] kept_reg;
  reg [CANDS-1:0] eligible_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      detect_reg <= 1'b0;
    end else if (pipe_reg[TEST]) begin
      detect_reg <= |passed;
    end
  end

  always @(posedge clk) begin
    if (pipe_reg[TEST]) begin
      blocked_reg  <= |near_entrant;
      kept_reg     <= kept;
      eligible_reg <= eligible;
    end
  end

  // ==========================================================================
  // Strongest eligible and weakest candidate, one candidate per cycle
  // ==========================================================================
  reg  [INDEX_W-1:0] rank_index_reg;
  reg                strong_found_reg;
  reg  [INDEX_W-1:0] strong_index_reg;
  reg  [  SUM_W-1:0] strong_sum_reg;
  reg  [LOOKS_W-1:0] strong_looks_reg;
  reg                weak_found_reg;
  reg                weak_free_reg;
  reg  [INDEX_W-1:0] weak_index_reg;
  reg  [  SUM_W-1:0] weak_sum_reg;
  reg  [LOOKS_W-1:0] weak_looks_reg;

  wire               ranking = |pipe_reg[RANK_LAST:RANK_FIRST];
  wire [  SUM_W-1:0] rank_sum = sum_reg[rank_index_reg*SUM_W+:SUM_W];
  wire [LOOKS_W-1:0] rank_looks = looks_reg[rank_index_reg*LOOKS_W+:LOOKS_W];
  wire               rank_kept = kept_reg[rank_index_reg];
  wire               rank_eligible = eligible_reg[rank_index_reg];

  // Average of a below that of b when sum(a) looks(b) < sum(b) looks(a)
  wire [CROSS_W-1:0] rank_by_strong = rank_sum * strong_looks_reg;
  wire [CROSS_W-1:0] strong_by_rank = strong_sum_reg * rank_looks;
  wire [CROSS_W-1:0] rank_by_weak = rank_sum * weak_looks_reg;
  wire [CROSS_W-1:0] weak_by_rank = weak_sum_reg * rank_looks;

  wire take_strong = rank_eligible && (!strong_found_reg || (strong_by_rank < rank_by_strong));
  wire take_weak = !weak_free_reg && (!rank_kept || !weak_found_reg || (rank_by_weak < weak_by_rank));

  always @(posedge clk) begin
    if (!rst_n) begin
      rank_index_reg   <= {INDEX_W{1'b0}};
      strong_found_reg <= 1'b0;
      weak_found_reg   <= 1'b0;
      weak_free_reg    <= 1'b0;
    end else if (pipe_reg[TEST]) begin
      rank_index_reg   <= {INDEX_W{1'b0}};
      strong_found_reg <= 1'b0;
      weak_found_reg   <= 1'b0;
      weak_free_reg    <= 1'b0;
    end else if (ranking) begin
      rank_index_reg <= rank_index_reg + 1'b1;
      if (take_strong) begin
        strong_found_reg <= 1'b1;
      end
      if (take_weak) begin
        weak_found_reg <= 1'b1;
        weak_free_reg  <= !rank_kept;
      end
    end
  end

  always @(posedge clk) begin
    if (ranking && take_strong) begin
      strong_index_reg <= rank_index_reg;
      strong_sum_reg   <= rank_sum;
      strong_looks_reg <= rank_looks;
    end
    if (ranking && take_weak) begin
      weak_index_reg <= rank_index_reg;
      weak_sum_reg   <= rank_sum;
      weak_looks_reg <= rank_looks;
    end
  end

  // ==========================================================================
  // Detection, replacement and the row written back
  // ==========================================================================
  // An entrant is the largest of 69 bins, so its single look must beat the
  // weakest average by a margin of 2^ENTRY_SHIFT
  wire [CROSS_W-1:0] entrant_by_weak = best_power_reg * weak_looks_reg;
  wire [CROSS_W-1:0] weak_margin = {{(CROSS_W - SUM_W) {1'b0}}, weak_sum_reg} << ENTRY_SHIFT;
  wire replace = eval_odd_reg && !detect_reg && !blocked_reg &&
                 (weak_free_reg || (entrant_by_weak > weak_margin));
  wire empty = clear || reacquire;

  reg [ROW_W-1:0] row_next;
  reg [CAND_W-1:0] entry;

  always @(*) begin
    row_next = {ROW_W{1'b0}};
    row_next[`MTK_DS_ROW_SEARCHING] = (row_searching || reacquire) && !detect_reg;
    row_next[`MTK_DS_ROW_HALF_OPEN] = eval_even_reg;
    row_next[`MTK_DS_ROW_FLOOR_OK] = floor_ok_next_reg;
    row_next[`MTK_DS_ROW_FILL] = fill_next_reg;
    row_next[`MTK_DS_ROW_FLOOR] = floor_next_reg[FLOOR_HELD_W-1:0];
    if (eval_even_reg) begin
      row_next[`MTK_DS_ROW_EVEN_P] = best_power_reg[POWER_HELD_W-1:0];
      row_next[`MTK_DS_ROW_EVEN_K] = best_bin_reg;
    end
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      entry = {CAND_W{1'b0}};
      if (replace && (weak_index_reg == cand[INDEX_W-1:0])) begin
        entry[`MTK_DS_CAND_PHASE] = phase_reg;
        entry[`MTK_DS_CAND_BIN] = best_bin_reg;
        entry[`MTK_DS_CAND_SUM] = {{(SUM_HELD_W - POWER_HELD_W) {1'b0}}, best_power_reg[POWER_HELD_W-1:0]};
        entry[`MTK_DS_CAND_LOOKS] = {{(LOOKS_W - 1) {1'b0}}, 1'b1};
      end else if (kept_reg[cand] && !empty) begin
        entry[`MTK_DS_CAND_PHASE] = cand_phase[cand*PHASE_W+:PHASE_W];
        entry[`MTK_DS_CAND_BIN] = cand_bin[cand*BIN_W+:BIN_W];
        entry[`MTK_DS_CAND_SUM] = sum_reg[cand*SUM_W+:SUM_HELD_W];
        entry[`MTK_DS_CAND_LOOKS] = looks_reg[cand*LOOKS_W+:LOOKS_W];
        entry[`MTK_DS_CAND_EVEN] = even_reg[cand*POWER_HELD_W+:POWER_HELD_W];
      end
      row_next[CAND_LSB+cand*CAND_W+:CAND_W] = entry;
    end
  end

  reg               searching_reg;
  reg               det_reg;
  reg [PHASE_W-1:0] det_phase_reg;
  reg [  BIN_W-1:0] det_bin_reg;
  reg [  SUM_W-1:0] det_sum_reg;
  reg [LOOKS_W-1:0] det_looks_reg;
  reg [FLOOR_W-1:0] det_floor_reg;

  always @(posedge clk) begin
    if (pipe_reg[DECIDE]) begin
      row_next_reg <= row_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      searching_reg <= 1'b0;
      det_reg       <= 1'b0;
      det_phase_reg <= {PHASE_W{1'b0}};
      det_bin_reg   <= {BIN_W{1'b0}};
      det_sum_reg   <= {SUM_W{1'b0}};
      det_looks_reg <= {LOOKS_W{1'b0}};
      det_floor_reg <= {FLOOR_W{1'b0}};
    end else if (pipe_reg[DECIDE]) begin
      searching_reg <= row_next[`MTK_DS_ROW_SEARCHING];
      det_reg       <= detect_reg;
      det_phase_reg <= {PHASE_W{1'b0}};
      det_bin_reg   <= {BIN_W{1'b0}};
      det_sum_reg   <= {SUM_W{1'b0}};
      det_looks_reg <= {LOOKS_W{1'b0}};
      det_floor_reg <= {FLOOR_W{1'b0}};
      if (detect_reg) begin
        det_phase_reg <= cand_phase[strong_index_reg*PHASE_W+:PHASE_W];
        det_bin_reg   <= cand_bin[strong_index_reg*BIN_W+:BIN_W];
        det_sum_reg   <= strong_sum_reg;
        det_looks_reg <= strong_looks_reg;
        det_floor_reg <= floor_next_reg;
      end
    end
  end

  assign m_valid     = pipe_reg[CAND_LAT];
  assign m_tag       = tag_reg;
  assign m_searching = searching_reg;
  assign m_det       = det_reg;
  assign m_det_phase = det_phase_reg;
  assign m_det_bin   = det_bin_reg;
  assign m_det_sum   = det_sum_reg;
  assign m_det_looks = det_looks_reg;
  assign m_det_floor = det_floor_reg;

endmodule
