// ============================================================================
// mtk_ds_track.v : Mintaka-DS despreading, tracking and channel state
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_track #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_valid,
    input  wire [       `MTK_DS_TAG_W-1:0] s_tag,
    // Only CLIP and FREQ of the side band are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `MTK_SIDE_W-1:0] s_side,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         `MTK_FILT_W-1:0] s_mf_i,
    input  wire [         `MTK_FILT_W-1:0] s_mf_q,
    input  wire [         `MTK_RSSI_W-1:0] s_rssi,
    output wire [  `MTK_DS_CODE_SEL_W-1:0] code_rd_sel,
    input  wire [       `MTK_DS_CHIPS-1:0] code_rd_chips,
    input  wire                            ho_valid,
    // Only CH, SIDX and GEN of the search tag are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `MTK_DS_TAG_W-1:0] ho_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `MTK_DS_PHASE_W-1:0] ho_phase,
    input  wire [       `MTK_DS_BIN_W-1:0] ho_bin,
    input  wire                            lock_valid,
    input  wire [           `MTK_CH_W-1:0] lock_channel,
    input  wire                            lock_value,
    input  wire                            fll_rd_en,
    input  wire [           `MTK_CH_W-1:0] fll_rd_channel,
    output wire [         `MTK_FLLH_W-1:0] fll_rd_data,
    output wire                            m_valid,
    output wire [       `MTK_DS_TAG_W-1:0] m_tag,
    output wire [         `MTK_SIDE_W-1:0] m_side,
    output wire [          `MTK_SYM_W-1:0] m_i,
    output wire [          `MTK_SYM_W-1:0] m_q,
    output wire                            ev_valid,
    output wire [           `MTK_CH_W-1:0] ev_channel,
    output wire [           `MTK_EV_W-1:0] ev_code,
    output wire [    `MTK_EVENT_TGT_W-1:0] ev_index,
    output wire [          `MTK_GEN_W-1:0] ev_gen,
    output wire                            ts_valid,
    output wire [           `MTK_CH_W-1:0] ts_channel,
    output wire [     `MTK_DS_STATE_W-1:0] ts_state,
    output wire [`MTK_DS_CODE_PHASE_W-1:0] ts_phase,
    output wire                            ts_nosync
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================
  localparam CH_W = `MTK_CH_W;
  localparam TAG_W = `MTK_DS_TAG_W;
  localparam X_W = `MTK_FILT_W;
  localparam Y_W = `MTK_SYM_W;
  localparam ST_W = `MTK_DS_STATE_W;
  localparam ENTRY_W = `MTK_FLL_ERR_W;
  localparam SIDX_W = `MTK_SIDX_W;
  localparam HO_W = `MTK_DS_HO_W;
  localparam COUNT_W = 8;
  localparam NCO_W = 26;
  localparam RATE_W = 12;
  localparam PULL_W = 5;
  localparam BELOW_W = 3;
  localparam PHASE_W = 16;
  localparam FLOOR_W = 28;
  localparam ARM_W = 32;
  localparam ARMS_W = 3 * ARM_W;
  localparam THETA_W = 10;
  localparam PROMPT_W = 2 * Y_W;
  localparam RING = 8;
  localparam SUM_W = 22;
  localparam SUMS_W = 4 * SUM_W;
  localparam ENERGY_W = 28;
  localparam STEP_W = 4;
  localparam ACC_W = 36;
  localparam ENGINE_W = 55;
  localparam EST_W = STEP_W + 4 * ACC_W + ENGINE_W;

  // Row fields held in fewer bits than they are computed with, which their
  // values never exceed
  localparam FLOOR_HELD_W = 27;
  localparam ARM_HELD_W = 31;
  localparam ARMS_HELD_W = 3 * ARM_HELD_W;
  localparam FIRST_HELD_W = 21;
  localparam SUMS_HELD_W = 2 * SUM_W + 2 * FIRST_HELD_W;
  localparam ENERGY_HELD_W = 27;
  localparam STEP_HELD_W = 3;
  localparam R1_HELD_W = 35;
  localparam R4_HELD_W = 34;
  localparam EST_HELD_W = STEP_HELD_W + 2 * R1_HELD_W + 2 * R4_HELD_W + ENGINE_W;

  localparam LAST_STAGE = 16;
  localparam ROW_STAGE = 1;
  localparam HIST_STAGE = 14;
  localparam WRITE_STAGE = 15;

  // Chip 0 of the first symbol at least 39 beats after the handoff beat.
  // The handoff comes 8 beats after the detection and its carrier enters
  // the derotator 3 beats later, so this keeps the 37 beats after a load at
  // the detection beat + 1, and the interpolator taps of that symbol start
  // after the last filter output that holds input from before the load.
  localparam [8:0] FIRST_CHIP = 9'd39;
  localparam [8:0] SYMBOL_BEATS = 9'd256;
  localparam [7:0] LAST_POINT = 8'd127;
  localparam [NCO_W-1:0] HALF_STEP = 26'd8388608;
  localparam [ENTRY_W-1:0] BIN_STEP = `MTK_DS_BIN_STEP;

  // ==========================================================================
  // Track row
  // ==========================================================================
  localparam T_STATE = 0;
  localparam T_GONE = T_STATE + ST_W;
  localparam T_OPEN = T_GONE + 1;
  localparam T_CLOSE = T_OPEN + 1;
  localparam T_FRESH = T_CLOSE + 1;
  localparam T_SETTLE = T_FRESH + 1;
  localparam T_WAS_LOCK = T_SETTLE + 1;
  localparam T_CLIP = T_WAS_LOCK + 1;
  localparam T_COUNT = T_CLIP + 1;
  localparam T_FRAC = T_COUNT + COUNT_W;
  localparam T_RATE = T_FRAC + NCO_W;
  localparam T_PULL = T_RATE + RATE_W;
  localparam T_BELOW = T_PULL + PULL_W;
  localparam T_PHASE = T_BELOW + BELOW_W;
  localparam T_PREV0 = T_PHASE + PHASE_W;
  localparam T_PREV1 = T_PREV0 + ENTRY_W;
  localparam T_FLOOR = T_PREV1 + ENTRY_W;
  localparam T_ARMS = T_FLOOR + FLOOR_HELD_W;
  localparam T_THETA = T_ARMS + ARMS_HELD_W;
  localparam T_RING = T_THETA + THETA_W;
  localparam T_FLL = T_RING + RING * PROMPT_W;
  localparam T_EST = T_FLL + 1;
  localparam E_R1_RE = T_EST + STEP_HELD_W;
  localparam E_R1_IM = E_R1_RE + R1_HELD_W;
  localparam E_R4_RE = E_R1_IM + R1_HELD_W;
  localparam E_R4_IM = E_R4_RE + R4_HELD_W;
  localparam T_ENGINE = T_EST + EST_HELD_W - ENGINE_W;
  localparam TRACK_W = T_EST + EST_HELD_W;

  // ==========================================================================
  // Corr row
  // ==========================================================================
  localparam C_HIST = 0;
  localparam C_SUMS = C_HIST + 6 * X_W;
  localparam C_HALF_SUMS = C_SUMS + SUMS_HELD_W;
  localparam C_ENERGY = C_HALF_SUMS + SUMS_W;
  localparam C_HALF = C_ENERGY + ENERGY_HELD_W;
  localparam CORR_W = C_HALF + 2 * Y_W;

  // ==========================================================================
  // Slot sequence
  // ==========================================================================
  reg  [LAST_STAGE:1] stage_reg;
  wire [LAST_STAGE:0] stage = {stage_reg, s_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {LAST_STAGE{1'b0}};
    end else begin
      stage_reg <= stage[LAST_STAGE-1:0];
    end
  end

  // ==========================================================================
  // Input capture
  // ==========================================================================
  reg [TAG_W-1:0] tag_reg;
  reg clip_reg;
  reg [`MTK_FREQ_W-1:0] freq_reg;
  reg [X_W-1:0] mf_i_reg;
  reg [X_W-1:0] mf_q_reg;
  reg [`MTK_RSSI_W-1:0] rssi_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg  <= s_tag;
      clip_reg <= s_side[`MTK_SIDE_CLIP];
      freq_reg <= s_side[`MTK_SIDE_FREQ];
      mf_i_reg <= s_mf_i;
      mf_q_reg <= s_mf_q;
      rssi_reg <= s_rssi;
    end
  end

  wire [CH_W-1:0] channel = tag_reg[`MTK_TAG_CH];
  wire [SIDX_W-1:0] sample_index = tag_reg[`MTK_TAG_SIDX];
  wire [`MTK_GEN_W-1:0] generation = tag_reg[`MTK_TAG_GEN];
  wire clear = tag_reg[`MTK_TAG_CLR];
  wire reacquire = tag_reg[`MTK_TAG_REACQ];
  wire restart = clear || reacquire;
  wire in_frame = tag_reg[`MTK_TAG_TRACK];
  // The event target takes only the low bits of IDX
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_IDX_W-1:0] beat_index = tag_reg[`MTK_TAG_IDX];
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Code table read
  // ==========================================================================
  reg [`MTK_DS_CHIPS-1:0] chips_reg;

  assign code_rd_sel = s_valid ? s_tag[`MTK_DS_TAG_CODE] : tag_reg[`MTK_DS_TAG_CODE];

  always @(posedge clk) begin
    if (s_valid) begin
      chips_reg <= code_rd_chips;
    end
  end

  // ==========================================================================
  // Pending and lock flags, one per channel
  // ==========================================================================
  reg [NUM_CHANNELS-1:0] pending_reg;
  reg [NUM_CHANNELS-1:0] lock_flag_reg;
  reg pending_read_reg;
  reg lock_read_reg;
  reg ho_write_reg;
  reg [CH_W-1:0] ho_channel_reg;
  reg [HO_W-1:0] ho_row_reg;
  reg pending_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_write_reg <= 1'b0;
    end else begin
      ho_write_reg <= ho_valid;
    end
  end

  always @(posedge clk) begin
    if (ho_valid) begin
      ho_channel_reg <= ho_tag[`MTK_TAG_CH];
      ho_row_reg     <= {ho_bin, ho_phase, ho_tag[`MTK_TAG_GEN], ho_tag[`MTK_TAG_SIDX]};
    end
  end

  // A set and a clear of one flag in the same cycle leave it set
  integer flag;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= {NUM_CHANNELS{1'b0}};
      lock_flag_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      for (flag = 0; flag < NUM_CHANNELS; flag = flag + 1) begin
        if (ho_write_reg && (ho_channel_reg == flag[CH_W-1:0])) begin
          pending_reg[flag] <= 1'b1;
        end else if (pending_clear_reg && (channel == flag[CH_W-1:0])) begin
          pending_reg[flag] <= 1'b0;
        end
        if (lock_valid && (lock_channel == flag[CH_W-1:0])) begin
          lock_flag_reg[flag] <= lock_value;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      pending_read_reg <= pending_reg[s_tag[`MTK_TAG_CH]];
      lock_read_reg    <= lock_flag_reg[s_tag[`MTK_TAG_CH]];
    end
  end

  // ==========================================================================
  // Handoff store
  // ==========================================================================
  wire [HO_W-1:0] ho_rd_data;

  mtk_sram_2p #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (HO_W),
      .ADDR_W(CH_W)
  ) u_handoff (
      .clk    (clk),
      .wr_en  (ho_write_reg),
      .wr_addr(ho_channel_reg),
      .wr_data(ho_row_reg),
      .rd_en  (s_valid),
      .rd_addr(s_tag[`MTK_TAG_CH]),
      .rd_data(ho_rd_data)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [TRACK_W-1:0] track_rd_data;
  wire [ CORR_W-1:0] corr_rd_data;
  reg  [TRACK_W-1:0] track_wr_data;
  reg  [ CORR_W-1:0] corr_wr_data;

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (TRACK_W),
      .ADDR_W(CH_W)
  ) u_track_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[`MTK_TAG_CH]),
      .rd_data(track_rd_data),
      .wr_en  (stage[WRITE_STAGE]),
      .wr_addr(channel),
      .wr_data(track_wr_data)
  );

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (CORR_W),
      .ADDR_W(CH_W)
  ) u_corr_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[`MTK_TAG_CH]),
      .rd_data(corr_rd_data),
      .wr_en  (stage[WRITE_STAGE]),
      .wr_addr(channel),
      .wr_data(corr_wr_data)
  );

  // ==========================================================================
  // Rows of the beat
  // ==========================================================================
  // A clear uses the reset rows. A reacquire resets the track row, so its
  // history row holds three zero entries, and keeps the matched-filter
  // history.
  wire [ST_W-1:0] state_read = clear ? `MTK_DS_ST_SEARCH : track_rd_data[T_STATE+:ST_W];

  reg [TRACK_W-1:0] track_reg;
  reg [CORR_W-1:0] corr_reg;
  reg [ST_W-1:0] state_before_reg;

  always @(posedge clk) begin
    if (stage[ROW_STAGE]) begin
      state_before_reg <= state_read;
      if (clear) begin
        track_reg <= {TRACK_W{1'b0}};
        corr_reg  <= {CORR_W{1'b0}};
      end else if (reacquire) begin
        track_reg <= {TRACK_W{1'b0}};
        corr_reg  <= corr_rd_data;
      end else begin
        track_reg <= track_rd_data;
        corr_reg  <= corr_rd_data;
      end
    end
  end

  wire [ST_W-1:0] state = track_reg[T_STATE+:ST_W];
  wire gone = track_reg[T_GONE];
  wire open = track_reg[T_OPEN];
  wire close = track_reg[T_CLOSE];
  wire fresh = track_reg[T_FRESH];
  wire settle_first = track_reg[T_SETTLE];
  wire was_lock = track_reg[T_WAS_LOCK];
  wire clip_held = track_reg[T_CLIP];
  wire [ENTRY_W-1:0] prev0 = track_reg[T_PREV0+:ENTRY_W];
  wire [ENTRY_W-1:0] prev1 = track_reg[T_PREV1+:ENTRY_W];
  wire searching = (state == `MTK_DS_ST_SEARCH);
  wire pulling = (state == `MTK_DS_ST_PULL_IN);
  wire tracking = (state == `MTK_DS_ST_TRACK) && !in_frame;
  // The point k = 127 leaves the interpolator at stage 13, after the slot's
  // symbol window, so each symbol is closed by the channel's next beat.
  wire work = close && open && !searching;
  wire fll_resume = track_reg[T_FLL] && !searching;

  // ==========================================================================
  // Held fields widened to their computed widths
  // ==========================================================================
  function [SUM_W-1:0] first_wide;
    input [FIRST_HELD_W-1:0] value;
    begin
      first_wide = {{(SUM_W - FIRST_HELD_W) {value[FIRST_HELD_W-1]}}, value};
    end
  endfunction

  function [ACC_W-1:0] r1_wide;
    input [R1_HELD_W-1:0] value;
    begin
      r1_wide = {{(ACC_W - R1_HELD_W) {value[R1_HELD_W-1]}}, value};
    end
  endfunction

  function [ACC_W-1:0] r4_wide;
    input [R4_HELD_W-1:0] value;
    begin
      r4_wide = {{(ACC_W - R4_HELD_W) {value[R4_HELD_W-1]}}, value};
    end
  endfunction

  wire [FLOOR_W-1:0] floor_row = {1'b0, track_reg[T_FLOOR+:FLOOR_HELD_W]};
  wire [ARMS_W-1:0] arms_row = {
    1'b0,
    track_reg[T_ARMS+2*ARM_HELD_W+:ARM_HELD_W],
    1'b0,
    track_reg[T_ARMS+1*ARM_HELD_W+:ARM_HELD_W],
    1'b0,
    track_reg[T_ARMS+0*ARM_HELD_W+:ARM_HELD_W]
  };
  wire [EST_W-1:0] est_row = {
    track_reg[T_ENGINE+:ENGINE_W],
    r4_wide(track_reg[E_R4_IM+:R4_HELD_W]),
    r4_wide(track_reg[E_R4_RE+:R4_HELD_W]),
    r1_wide(track_reg[E_R1_IM+:R1_HELD_W]),
    r1_wide(track_reg[E_R1_RE+:R1_HELD_W]),
    1'b0,
    track_reg[T_EST+:STEP_HELD_W]
  };
  wire [SUMS_W-1:0] sums_row = {
    first_wide(corr_reg[C_SUMS+2*SUM_W+FIRST_HELD_W+:FIRST_HELD_W]),
    first_wide(corr_reg[C_SUMS+2*SUM_W+:FIRST_HELD_W]),
    corr_reg[C_SUMS+:2*SUM_W]
  };
  wire [ENERGY_W-1:0] energy_row = {1'b0, corr_reg[C_ENERGY+:ENERGY_HELD_W]};

  // ==========================================================================
  // Handoff
  // ==========================================================================
  // Taken at SIDX + 8 with the GEN of the detection, in SEARCH, on a beat
  // without CLR or REACQ.
  wire [SIDX_W-1:0] ho_sidx = ho_rd_data[`MTK_DS_HO_SIDX];
  wire [`MTK_GEN_W-1:0] ho_gen = ho_rd_data[`MTK_DS_HO_GEN];
  wire [`MTK_DS_PHASE_W-1:0] ho_code_phase = ho_rd_data[`MTK_DS_HO_PHASE];
  wire [`MTK_DS_BIN_W-1:0] ho_code_bin = ho_rd_data[`MTK_DS_HO_BIN];
  wire ho_gen_ok = (ho_gen == generation);
  wire ho_due = (sample_index == ho_sidx + `MTK_DS_HANDOFF_DELAY);
  wire take = pending_read_reg && ho_gen_ok && ho_due && !restart &&
      (state_read == `MTK_DS_ST_SEARCH);

  // Chip 0 of the channel's symbols lies at beat 2 PHASE + 4 modulo 256
  wire [7:0] chip_offset = {ho_code_phase, 1'b0} + 8'd4 - sample_index[7:0];
  wire [8:0] first_chip = (chip_offset < FIRST_CHIP[7:0]) ? {1'b0, chip_offset} + SYMBOL_BEATS :
      {1'b0, chip_offset};
  wire [7:0] lead_points = first_chip[8:1] - 8'd1;

  reg take_reg;
  reg [COUNT_W-1:0] place_count_reg;
  reg [NCO_W-1:0] place_frac_reg;
  reg [`MTK_DS_BIN_W-1:0] bin_reg;

  always @(posedge clk) begin
    if (stage[ROW_STAGE]) begin
      take_reg        <= take;
      place_count_reg <= LAST_POINT - lead_points;
      place_frac_reg  <= first_chip[0] ? {NCO_W{1'b0}} : HALF_STEP;
      bin_reg         <= ho_code_bin;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_clear_reg <= 1'b0;
    end else begin
      pending_clear_reg <= stage[ROW_STAGE] && pending_read_reg && (take || restart || !ho_gen_ok);
    end
  end

  // ==========================================================================
  // Code NCO and correlators
  // ==========================================================================
  wire [COUNT_W-1:0] count_next;
  wire [NCO_W-1:0] frac_next;
  wire open_next;
  wire close_next;
  // The bits above the held fields are never set
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUMS_W-1:0] sums_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUMS_W-1:0] sums_half_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENERGY_W-1:0] energy_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Y_W-1:0] half_i_next;
  wire [Y_W-1:0] half_q_next;
  wire phase_load;
  wire [PHASE_W-1:0] phase_point;
  wire [NCO_W-1:0] dll_step;

  mtk_ds_track_corr u_corr (
      .clk           (clk),
      .stage         (stage),
      .active        (!searching),
      .place         (take_reg),
      .place_count   (place_count_reg),
      .place_frac    (place_frac_reg),
      .count         (track_reg[T_COUNT+:COUNT_W]),
      .frac          (track_reg[T_FRAC+:NCO_W]),
      .rate          (track_reg[T_RATE+:RATE_W]),
      .open          (open),
      .close         (close),
      .chips         (chips_reg),
      .x0_i          (corr_reg[C_HIST+4*X_W+:X_W]),
      .x0_q          (corr_reg[C_HIST+5*X_W+:X_W]),
      .x1_i          (corr_reg[C_HIST+2*X_W+:X_W]),
      .x1_q          (corr_reg[C_HIST+3*X_W+:X_W]),
      .x2_i          (corr_reg[C_HIST+0*X_W+:X_W]),
      .x2_q          (corr_reg[C_HIST+1*X_W+:X_W]),
      .x3_i          (mf_i_reg),
      .x3_q          (mf_q_reg),
      .sums          (sums_row),
      .sums_half     (corr_reg[C_HALF_SUMS+:SUMS_W]),
      .energy        (energy_row),
      .half_i        (corr_reg[C_HALF+:Y_W]),
      .half_q        (corr_reg[C_HALF+Y_W+:Y_W]),
      .sample_low    (sample_index[7:0]),
      .dll_step      (dll_step),
      .count_next    (count_next),
      .frac_next     (frac_next),
      .open_next     (open_next),
      .close_next    (close_next),
      .sums_next     (sums_next),
      .sums_half_next(sums_half_next),
      .energy_next   (energy_next),
      .half_i_next   (half_i_next),
      .half_q_next   (half_q_next),
      .phase_load    (phase_load),
      .phase_next    (phase_point)
  );

  // ==========================================================================
  // Symbol loops
  // ==========================================================================
  wire [RATE_W-1:0] rate_next;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLOOR_W-1:0] floor_next;
  wire [ARMS_W-1:0] arms_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BELOW_W-1:0] below_next;
  wire [PULL_W-1:0] pull_next;
  wire was_lock_next;
  wire store;
  wire done;
  wire leave;
  wire [Y_W-1:0] prompt_i;
  wire [Y_W-1:0] prompt_q;
  wire [ENTRY_W-1:0] fll_entry;
  wire [Y_W-1:0] symbol_i;
  wire [Y_W-1:0] symbol_q;
  wire [127:0] lane_p;
  wire [54:0] engine_state;

  wire lend;
  wire [63:0] lend_a;
  wire [63:0] lend_b;
  wire [71:0] lend_z;
  wire lend_norm;
  wire lend_scale;
  wire lend_start;
  wire lend_resume;
  wire [54:0] lend_resume_state;
  wire lend_step;
  wire [3:0] lend_index;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EST_W-1:0] est_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire est_entry_valid;
  wire [ENTRY_W-1:0] est_entry;
  wire [THETA_W-1:0] theta_next;

  mtk_ds_track_symbol u_symbol (
      .clk              (clk),
      .stage            (stage),
      .work             (work),
      .pulling          (pulling),
      .tracking         (tracking),
      .fresh            (fresh),
      .sums             (sums_row),
      .sums_half        (corr_reg[C_HALF_SUMS+:SUMS_W]),
      .energy           (energy_row),
      .floor            (floor_row),
      .arms             (arms_row),
      .below            (track_reg[T_BELOW+:BELOW_W]),
      .pull             (track_reg[T_PULL+:PULL_W]),
      .rate             (track_reg[T_RATE+:RATE_W]),
      .was_lock         (was_lock),
      .lock             (lock_read_reg),
      .theta            (track_reg[T_THETA+:THETA_W]),
      .rotate           (!pulling),
      .fll_resume       (fll_resume),
      .fll_state        (track_reg[T_ENGINE+:ENGINE_W]),
      .lend             (lend),
      .lend_a           (lend_a),
      .lend_b           (lend_b),
      .lane_p           (lane_p),
      .lend_z           (lend_z),
      .lend_norm        (lend_norm),
      .lend_scale       (lend_scale),
      .lend_start       (lend_start),
      .lend_resume      (lend_resume),
      .lend_resume_state(lend_resume_state),
      .lend_step        (lend_step),
      .lend_index       (lend_index),
      .engine_state     (engine_state),
      .dll_step         (dll_step),
      .rate_next        (rate_next),
      .floor_next       (floor_next),
      .arms_next        (arms_next),
      .below_next       (below_next),
      .pull_next        (pull_next),
      .was_lock_next    (was_lock_next),
      .store            (store),
      .done             (done),
      .leave            (leave),
      .prompt_i         (prompt_i),
      .prompt_q         (prompt_q),
      .fll_entry        (fll_entry),
      .m_i              (symbol_i),
      .m_q              (symbol_q)
  );

  // ==========================================================================
  // Pull-in estimate
  // ==========================================================================
  mtk_ds_track_pull u_pull (
      .clk              (clk),
      .stage            (stage),
      .run              (!searching && !work && !take_reg),
      .est              (est_row),
      .ring             (track_reg[T_RING+:RING*PROMPT_W]),
      .pull             (track_reg[T_PULL+:PULL_W]),
      .theta            (track_reg[T_THETA+:THETA_W]),
      .lane_p           (lane_p),
      .engine_state     (engine_state),
      .lend             (lend),
      .lend_a           (lend_a),
      .lend_b           (lend_b),
      .lend_z           (lend_z),
      .lend_norm        (lend_norm),
      .lend_scale       (lend_scale),
      .lend_start       (lend_start),
      .lend_resume      (lend_resume),
      .lend_resume_state(lend_resume_state),
      .lend_step        (lend_step),
      .lend_index       (lend_index),
      .est_next         (est_next),
      .entry_valid      (est_entry_valid),
      .entry            (est_entry),
      .theta_next       (theta_next)
  );

  // ==========================================================================
  // Channel state
  // ==========================================================================
  // A REACQ raised here is raised once, and the channel keeps its state
  // until the REACQ beat. The tag's TRACK bit alone makes the state FRAME.
  wire raise = leave && !gone && !in_frame;
  wire enter_track = done && !gone && !in_frame;

  reg [ST_W-1:0] state_after;

  always @(*) begin
    if (restart) begin
      state_after = `MTK_DS_ST_SEARCH;
    end else if (take_reg) begin
      state_after = `MTK_DS_ST_PULL_IN;
    end else if (in_frame) begin
      state_after = `MTK_DS_ST_FRAME;
    end else if (enter_track) begin
      state_after = `MTK_DS_ST_TRACK;
    end else begin
      state_after = state;
    end
  end

  // ==========================================================================
  // FLL history entry of the sample
  // ==========================================================================
  reg [ENTRY_W-1:0] entry;

  always @(*) begin
    entry = {ENTRY_W{1'b0}};
    if (restart) begin
      entry = {ENTRY_W{1'b0}};
    end else if (take_reg) begin
      entry = {{(ENTRY_W - `MTK_DS_BIN_W) {bin_reg[`MTK_DS_BIN_W-1]}}, bin_reg} * BIN_STEP;
    end else if (est_entry_valid) begin
      entry = est_entry;
    end else if (fll_resume) begin
      entry = fll_entry;
    end
  end

  // The write waits one cycle when the derotator reads the same row, which
  // the two-port RAM does not allow.
  reg hist_pending_reg;
  reg [CH_W-1:0] hist_addr_reg;
  reg [`MTK_FLLH_W-1:0] hist_data_reg;
  wire hist_conflict = fll_rd_en && (fll_rd_channel == channel);
  wire hist_late_conflict = fll_rd_en && (fll_rd_channel == hist_addr_reg);
  wire hist_now = stage[HIST_STAGE] && !hist_conflict;
  wire hist_late = hist_pending_reg && !hist_late_conflict;
  wire [`MTK_FLLH_W-1:0] hist_row = {generation, sample_index, prev1, prev0, entry};

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_pending_reg <= 1'b0;
    end else if (stage[HIST_STAGE] && hist_conflict) begin
      hist_pending_reg <= 1'b1;
    end else if (hist_late) begin
      hist_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (stage[HIST_STAGE]) begin
      hist_addr_reg <= channel;
      hist_data_reg <= hist_row;
    end
  end

  mtk_sram_2p #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (`MTK_FLLH_W),
      .ADDR_W(CH_W)
  ) u_fll_history (
      .clk    (clk),
      .wr_en  (hist_now || hist_late),
      .wr_addr(hist_now ? channel : hist_addr_reg),
      .wr_data(hist_now ? hist_row : hist_data_reg),
      .rd_en  (fll_rd_en),
      .rd_addr(fll_rd_channel),
      .rd_data(fll_rd_data)
  );

  // ==========================================================================
  // Result of the beat
  // ==========================================================================
  wire idle_strobe = (state_after == `MTK_DS_ST_SEARCH) && (sample_index[7:0] == `MTK_DS_IDLE_SIDX);
  wire symbol_out = work && !restart;
  wire result = restart || idle_strobe || symbol_out;
  wire settle = symbol_out && (pulling || settle_first);
  wire squelch = symbol_out && !gone && !raise;
  wire clip_any = clip_held || clip_reg;

  // ==========================================================================
  // Row write-back
  // ==========================================================================
  wire [EST_HELD_W-1:0] est_held = {
    est_next[STEP_W+4*ACC_W+:ENGINE_W],
    est_next[STEP_W+3*ACC_W+:R4_HELD_W],
    est_next[STEP_W+2*ACC_W+:R4_HELD_W],
    est_next[STEP_W+1*ACC_W+:R1_HELD_W],
    est_next[STEP_W+0*ACC_W+:R1_HELD_W],
    est_next[0+:STEP_HELD_W]
  };

  reg [PHASE_W-1:0] phase_new;
  reg [RING*PROMPT_W-1:0] ring_new;
  wire [2:0] ring_slot = pull_next[2:0] - 3'd1;

  always @(*) begin
    phase_new = phase_load ? phase_point : track_reg[T_PHASE+:PHASE_W];
    ring_new  = track_reg[T_RING+:RING*PROMPT_W];
    if (store) begin
      ring_new[ring_slot*PROMPT_W+:PROMPT_W] = {prompt_q, prompt_i};
    end
  end

  always @(*) begin
    track_wr_data                        = track_reg;
    track_wr_data[T_STATE+:ST_W]         = state_after;
    track_wr_data[T_GONE]                = gone || raise;
    track_wr_data[T_OPEN]                = open_next;
    track_wr_data[T_CLOSE]               = close_next;
    track_wr_data[T_FRESH]               = take_reg || (fresh && !work);
    track_wr_data[T_SETTLE]              = enter_track || (settle_first && !work);
    track_wr_data[T_WAS_LOCK]            = !enter_track && was_lock_next;
    track_wr_data[T_CLIP]                = clip_any && !result;
    track_wr_data[T_COUNT+:COUNT_W]      = count_next;
    track_wr_data[T_FRAC+:NCO_W]         = frac_next;
    track_wr_data[T_RATE+:RATE_W]        = take_reg ? {RATE_W{1'b0}} : rate_next;
    track_wr_data[T_PULL+:PULL_W]        = take_reg ? {PULL_W{1'b0}} : pull_next;
    track_wr_data[T_BELOW+:BELOW_W]      = (take_reg || enter_track) ? {BELOW_W{1'b0}} : below_next;
    track_wr_data[T_PHASE+:PHASE_W]      = phase_new;
    track_wr_data[T_PREV0+:ENTRY_W]      = entry;
    track_wr_data[T_PREV1+:ENTRY_W]      = prev0;
    if (work) begin
      track_wr_data[T_FLOOR+:FLOOR_HELD_W] = floor_next[FLOOR_HELD_W-1:0];
      track_wr_data[T_ARMS+0*ARM_HELD_W+:ARM_HELD_W] = arms_next[0*ARM_W+:ARM_HELD_W];
      track_wr_data[T_ARMS+1*ARM_HELD_W+:ARM_HELD_W] = arms_next[1*ARM_W+:ARM_HELD_W];
      track_wr_data[T_ARMS+2*ARM_HELD_W+:ARM_HELD_W] = arms_next[2*ARM_W+:ARM_HELD_W];
    end
    track_wr_data[T_THETA+:THETA_W]      = take_reg ? {THETA_W{1'b0}} : theta_next;
    track_wr_data[T_RING+:RING*PROMPT_W] = ring_new;
    track_wr_data[T_FLL]                 = work && !pulling;
    track_wr_data[T_EST+:EST_HELD_W]     = take_reg ? {EST_HELD_W{1'b0}} : est_held;
    if (enter_track) begin
      track_wr_data[T_EST+:STEP_HELD_W] = 3'd1;
    end
    if (work && !pulling) begin
      track_wr_data[T_ENGINE+:ENGINE_W] = engine_state;
    end
  end

  always @(*) begin
    corr_wr_data                      = corr_reg;
    corr_wr_data[C_HIST+0*X_W+:X_W]   = mf_i_reg;
    corr_wr_data[C_HIST+1*X_W+:X_W]   = mf_q_reg;
    corr_wr_data[C_HIST+2*X_W+:2*X_W] = corr_reg[C_HIST+0*X_W+:2*X_W];
    corr_wr_data[C_HIST+4*X_W+:2*X_W] = corr_reg[C_HIST+2*X_W+:2*X_W];
    corr_wr_data[C_SUMS+:SUMS_HELD_W] = {
      sums_next[3*SUM_W+:FIRST_HELD_W], sums_next[2*SUM_W+:FIRST_HELD_W], sums_next[0+:2*SUM_W]
    };
    corr_wr_data[C_HALF_SUMS+:SUMS_W] = sums_half_next;
    corr_wr_data[C_ENERGY+:ENERGY_HELD_W] = energy_next[ENERGY_HELD_W-1:0];
    corr_wr_data[C_HALF+:Y_W]         = half_i_next;
    corr_wr_data[C_HALF+Y_W+:Y_W]     = half_q_next;
  end

  // ==========================================================================
  // Outputs, cycle 16
  // ==========================================================================
  reg m_valid_reg;
  reg ev_valid_reg;
  reg [`MTK_SIDE_W-1:0] side_reg;
  reg [Y_W-1:0] m_i_reg;
  reg [Y_W-1:0] m_q_reg;
  reg [ST_W-1:0] ts_state_reg;
  reg [PHASE_W-1:0] ts_phase_reg;
  reg ts_nosync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg  <= 1'b0;
      ev_valid_reg <= 1'b0;
    end else begin
      m_valid_reg  <= stage[WRITE_STAGE] && result;
      ev_valid_reg <= stage[WRITE_STAGE] && raise;
    end
  end

  always @(posedge clk) begin
    if (stage[WRITE_STAGE]) begin
      side_reg <= {settle, freq_reg, clip_any, squelch, rssi_reg};
      m_i_reg <= symbol_out ? symbol_i : {Y_W{1'b0}};
      m_q_reg <= symbol_out ? symbol_q : {Y_W{1'b0}};
      ts_state_reg <= state_after;
      ts_phase_reg  <= (state_after == `MTK_DS_ST_SEARCH) ? {PHASE_W{1'b0}} :
          track_reg[T_PHASE+:PHASE_W];
      ts_nosync_reg <= reacquire && !clear && ((state_before_reg == `MTK_DS_ST_PULL_IN) ||
                                               (state_before_reg == `MTK_DS_ST_TRACK));
    end
  end

  assign m_valid    = m_valid_reg;
  assign m_tag      = tag_reg;
  assign m_side     = side_reg;
  assign m_i        = m_i_reg;
  assign m_q        = m_q_reg;
  assign ev_valid   = ev_valid_reg;
  assign ev_channel = channel;
  assign ev_code    = `MTK_EV_REACQ;
  assign ev_index   = beat_index[`MTK_EVENT_TGT_W-1:0];
  assign ev_gen     = generation;
  assign ts_valid   = m_valid_reg;
  assign ts_channel = channel;
  assign ts_state   = ts_state_reg;
  assign ts_phase   = ts_phase_reg;
  assign ts_nosync  = ts_nosync_reg;

endmodule
