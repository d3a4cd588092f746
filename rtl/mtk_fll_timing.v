// ============================================================================
// mtk_fll_timing.v : band-edge FLL, timing recovery and interpolation
// ============================================================================
`include "mtk_defs.vh"

module mtk_fll_timing #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_valid,
    input  wire [      `MTK_TAG_W-1:0] s_tag,
    // Only CLIP and FREQ of the side band are handed on
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `MTK_SIDE_W-1:0] s_side,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `MTK_FILT_W-1:0] s_mf_i,
    input  wire [     `MTK_FILT_W-1:0] s_mf_q,
    input  wire [     `MTK_FILT_W-1:0] s_narrow_a_i,
    input  wire [     `MTK_FILT_W-1:0] s_narrow_a_q,
    input  wire [     `MTK_FILT_W-1:0] s_narrow_b_i,
    input  wire [     `MTK_FILT_W-1:0] s_narrow_b_q,
    input  wire                        s_sq,
    input  wire [     `MTK_RSSI_W-1:0] s_rssi,
    input  wire                        s_est_valid,
    input  wire [      `MTK_EST_W-1:0] s_est_freq,
    input  wire [`MTK_EST_THETA_W-1:0] s_est_theta,
    input  wire                        s_est_busy,
    input  wire                        s_est_settle,
    input  wire                        fll_rd_en,
    input  wire [       `MTK_CH_W-1:0] fll_rd_channel,
    output wire [     `MTK_FLLH_W-1:0] fll_rd_data,
    output wire                        m_valid,
    output wire [      `MTK_TAG_W-1:0] m_tag,
    output wire [     `MTK_SIDE_W-1:0] m_side,
    output wire [      `MTK_SYM_W-1:0] m_i,
    output wire [      `MTK_SYM_W-1:0] m_q
);

  // ==========================================================================
  // Widths and timing bank row
  // ==========================================================================
  localparam CH_W = `MTK_CH_W;
  localparam X_W = `MTK_FILT_W;
  localparam FLL_W = `MTK_FLL_ERR_W;
  localparam EST_W = `MTK_EST_W;
  localparam PHASE_W = 24;
  localparam INT_W = 24;
  localparam POWER_W = 24;
  localparam LAST_STAGE = 16;
  localparam WRITE_STAGE = 14;
  localparam HIST_STAGE = 9;

  localparam PHASE_LSB = 0;
  localparam WRAP_BIT = PHASE_LSB + PHASE_W;
  localparam INT_LSB = WRAP_BIT + 1;
  localparam POWER_LSB = INT_LSB + INT_W;
  localparam HIST_LSB = POWER_LSB + POWER_W;
  localparam HIST_W = 6 * X_W;
  localparam FLL_LSB = HIST_LSB + HIST_W;
  localparam CLIP_BIT = FLL_LSB + 2 * FLL_W;
  localparam STATE_W = CLIP_BIT + 1;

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
  // s_valid is at most once in 16 cycles, so one register per field holds
  // the sample until its result leaves.
  reg [`MTK_TAG_W-1:0] tag_reg;
  reg clip_reg;
  reg [`MTK_FREQ_W-1:0] freq_reg;
  reg [X_W-1:0] mf_i_reg;
  reg [X_W-1:0] mf_q_reg;
  reg [X_W-1:0] narrow_a_i_reg;
  reg [X_W-1:0] narrow_a_q_reg;
  reg [X_W-1:0] narrow_b_i_reg;
  reg [X_W-1:0] narrow_b_q_reg;
  reg sq_reg;
  reg [`MTK_RSSI_W-1:0] rssi_reg;
  reg est_valid_reg;
  reg est_busy_reg;
  reg est_settle_reg;
  reg [FLL_W-1:0] est_freq_reg;
  reg [PHASE_W-1:0] est_theta_reg;

  // Estimate saturated to the history entry
  wire est_high = !s_est_freq[EST_W-1] && (s_est_freq[EST_W-2:FLL_W-1] != {(EST_W - FLL_W) {1'b0}});
  wire est_low = s_est_freq[EST_W-1] && (s_est_freq[EST_W-2:FLL_W-1] != {(EST_W - FLL_W) {1'b1}});
  wire [FLL_W-1:0] est_saturated = est_high ? {1'b0, {(FLL_W - 1) {1'b1}}} :
                                   est_low ? {1'b1, {(FLL_W - 1) {1'b0}}} : s_est_freq[FLL_W-1:0];

  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg        <= s_tag;
      clip_reg       <= s_side[`MTK_SIDE_CLIP];
      freq_reg       <= s_side[`MTK_SIDE_FREQ];
      mf_i_reg       <= s_mf_i;
      mf_q_reg       <= s_mf_q;
      narrow_a_i_reg <= s_narrow_a_i;
      narrow_a_q_reg <= s_narrow_a_q;
      narrow_b_i_reg <= s_narrow_b_i;
      narrow_b_q_reg <= s_narrow_b_q;
      sq_reg         <= s_sq;
      rssi_reg       <= s_rssi;
      est_valid_reg  <= s_est_valid;
      est_busy_reg   <= s_est_busy;
      est_settle_reg <= s_est_settle;
      est_freq_reg   <= est_saturated;
      est_theta_reg  <= s_est_theta;
    end
  end

  wire [   CH_W-1:0] channel = tag_reg[`MTK_TAG_CH];
  wire               clear = tag_reg[`MTK_TAG_CLR];
  wire               reacquire = tag_reg[`MTK_TAG_REACQ];
  wire               track = tag_reg[`MTK_TAG_TRACK];

  // ==========================================================================
  // Timing bank
  // ==========================================================================
  wire [STATE_W-1:0] bank_rd_data;
  wire [STATE_W-1:0] bank_wr_data;

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (STATE_W),
      .ADDR_W(CH_W)
  ) u_timing_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[`MTK_TAG_CH]),
      .rd_data(bank_rd_data),
      .wr_en  (stage[WRITE_STAGE]),
      .wr_addr(channel),
      .wr_data(bank_wr_data)
  );

  // Reset values: a clear zeroes the row, a reacquire only the loops. The
  // carrier estimate then presets the timing NCO and clears the integrator.
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    state_next = bank_rd_data;
    if (clear) begin
      state_next = {STATE_W{1'b0}};
    end else if (reacquire) begin
      state_next[PHASE_LSB+:PHASE_W] = {PHASE_W{1'b0}};
      state_next[WRAP_BIT]           = 1'b0;
      state_next[INT_LSB+:INT_W]     = {INT_W{1'b0}};
      state_next[FLL_LSB+:2*FLL_W]   = {(2 * FLL_W) {1'b0}};
    end
    if (est_valid_reg) begin
      state_next[PHASE_LSB+:PHASE_W] = est_theta_reg;
      state_next[WRAP_BIT]           = 1'b0;
      state_next[INT_LSB+:INT_W]     = {INT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (stage[1]) begin
      state_reg <= state_next;
    end
  end

  wire [PHASE_W-1:0] phase = state_reg[PHASE_LSB+:PHASE_W];
  wire               strobe = state_reg[WRAP_BIT];
  wire [  INT_W-1:0] integrator = state_reg[INT_LSB+:INT_W];
  wire [POWER_W-1:0] power = state_reg[POWER_LSB+:POWER_W];
  wire [    X_W-1:0] hist0_i = state_reg[HIST_LSB+0*X_W+:X_W];
  wire [    X_W-1:0] hist0_q = state_reg[HIST_LSB+1*X_W+:X_W];
  wire [    X_W-1:0] hist1_i = state_reg[HIST_LSB+2*X_W+:X_W];
  wire [    X_W-1:0] hist1_q = state_reg[HIST_LSB+3*X_W+:X_W];
  wire [    X_W-1:0] hist2_i = state_reg[HIST_LSB+4*X_W+:X_W];
  wire [    X_W-1:0] hist2_q = state_reg[HIST_LSB+5*X_W+:X_W];
  wire [  FLL_W-1:0] fll_prev0 = state_reg[FLL_LSB+:FLL_W];
  wire [  FLL_W-1:0] fll_prev1 = state_reg[FLL_LSB+FLL_W+:FLL_W];
  wire               clip_held = state_reg[CLIP_BIT];

  // ==========================================================================
  // FLL error and timing loop
  // ==========================================================================
  // The proportional path runs while the estimator waits and holds in SETTLE.
  // The integrator holds whenever the estimator is busy, because on noise
  // alone it would random-walk. Tracking gains apply from the estimate on.
  wire               timing_tracking = track || !est_busy_reg;
  wire               proportional_hold = est_settle_reg || est_valid_reg;
  wire               integral_hold = est_busy_reg || est_valid_reg;
  wire [  FLL_W-1:0] fll_correction;
  wire [PHASE_W-1:0] phase_next;
  wire               wrap_next;
  wire [  INT_W-1:0] integrator_next;
  wire [POWER_W-1:0] power_next;

  mtk_timing_loop #(
      .PHASE_W(PHASE_W),
      .INT_W  (INT_W),
      .POWER_W(POWER_W)
  ) u_timing_loop (
      .clk              (clk),
      .stage            (stage),
      .tracking         (timing_tracking),
      .rate             (tag_reg[`MTK_TAG_RATE]),
      .proportional_hold(proportional_hold),
      .integral_hold    (integral_hold),
      .narrow_a_i       (narrow_a_i_reg),
      .narrow_a_q       (narrow_a_q_reg),
      .narrow_b_i       (narrow_b_i_reg),
      .narrow_b_q       (narrow_b_q_reg),
      .phase            (phase),
      .integrator       (integrator),
      .power            (power),
      .fll_correction   (fll_correction),
      .phase_next       (phase_next),
      .wrap_next        (wrap_next),
      .integrator_next  (integrator_next),
      .power_next       (power_next)
  );

  // ==========================================================================
  // Correction of the sample
  // ==========================================================================
  // The FLL is held while the carrier estimator is busy and in tracking,
  // and the estimate replaces the FLL correction of the sample that brings it.
  wire [FLL_W-1:0] correction = est_valid_reg ? est_freq_reg :
                                (est_busy_reg || track) ? {FLL_W{1'b0}} : fll_correction;

  // ==========================================================================
  // Interpolator
  // ==========================================================================
  wire [`MTK_SYM_W-1:0] symbol_i;
  wire [`MTK_SYM_W-1:0] symbol_q;

  mtk_farrow u_farrow (
      .clk  (clk),
      .stage(stage),
      .x0_i (hist2_i),
      .x0_q (hist2_q),
      .x1_i (hist1_i),
      .x1_q (hist1_q),
      .x2_i (hist0_i),
      .x2_q (hist0_q),
      .x3_i (mf_i_reg),
      .x3_q (mf_q_reg),
      .lag  (phase[PHASE_W-1:PHASE_W-14]),
      .y_i  (symbol_i),
      .y_q  (symbol_q)
  );

  // ==========================================================================
  // CLIP since the last output
  // ==========================================================================
  // A symbol carries the CLIP of every sample since the channel's previous
  // output, because only one sample in four leaves the unit.
  wire symbol_out = strobe || clear || reacquire;
  wire clip_any = clip_held || clip_reg;

  // ==========================================================================
  // Row write-back
  // ==========================================================================
  assign bank_wr_data = {
    clip_any && !symbol_out,
    fll_prev0,
    correction,
    hist1_q,
    hist1_i,
    hist0_q,
    hist0_i,
    mf_q_reg,
    mf_i_reg,
    power_next,
    integrator_next,
    wrap_next,
    phase_next
  };

  // ==========================================================================
  // FLL history
  // ==========================================================================
  // The write waits one cycle when the derotator reads the same row, which
  // the two-port RAM does not allow.
  reg                    hist_pending_reg;
  reg  [       CH_W-1:0] hist_addr_reg;
  reg  [`MTK_FLLH_W-1:0] hist_data_reg;

  wire                   hist_conflict = fll_rd_en && (fll_rd_channel == hist_addr_reg);
  wire                   hist_wr_en = hist_pending_reg && !hist_conflict;

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_pending_reg <= 1'b0;
    end else if (stage[HIST_STAGE]) begin
      hist_pending_reg <= 1'b1;
    end else if (hist_wr_en) begin
      hist_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (stage[HIST_STAGE]) begin
      hist_addr_reg <= channel;
      hist_data_reg <= {
        tag_reg[`MTK_TAG_GEN], tag_reg[`MTK_TAG_SIDX], fll_prev1, fll_prev0, correction
      };
    end
  end

  mtk_sram_2p #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (`MTK_FLLH_W),
      .ADDR_W(CH_W)
  ) u_fll_history (
      .clk    (clk),
      .wr_en  (hist_wr_en),
      .wr_addr(hist_addr_reg),
      .wr_data(hist_data_reg),
      .rd_en  (fll_rd_en),
      .rd_addr(fll_rd_channel),
      .rd_data(fll_rd_data)
  );

  // ==========================================================================
  // Symbol output
  // ==========================================================================
  // A clear or reacquire always leaves, with a zero symbol when no strobe
  // falls on it, so that the units downstream restart with the channel.
  // Symbols leave as zero with SETTLE while the carrier estimate settles,
  // because the filters still mix samples from before and after the
  // correction. SQ and RSSI are the burst detector's of the same sample.
  reg m_valid_reg;
  reg symbol_strobe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg       <= 1'b0;
      symbol_strobe_reg <= 1'b0;
    end else begin
      m_valid_reg       <= stage[LAST_STAGE-1] && symbol_out;
      symbol_strobe_reg <= stage[LAST_STAGE-1] && strobe && !est_settle_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_tag   = tag_reg;
  assign m_side  = {est_settle_reg, freq_reg, clip_any, sq_reg, rssi_reg};
  assign m_i     = symbol_strobe_reg ? symbol_i : {`MTK_SYM_W{1'b0}};
  assign m_q     = symbol_strobe_reg ? symbol_q : {`MTK_SYM_W{1'b0}};

endmodule
