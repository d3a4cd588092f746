// ============================================================================
// mtk_ds_top.v : Mintaka-DS 128-channel spread BPSK acquisition and despreading
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_top #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,

    input  wire [31:0]                s_axis_tdata,
    input  wire [`MTK_CH_W-1:0]       s_axis_tuser,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,

    output wire [31:0]                m_axis_tdata,
    output wire [3:0]                 m_axis_tkeep,
    output wire                       m_axis_tlast,
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,

    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`MTK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [31:0]                s_apb_pwdata,
    input  wire [3:0]                 s_apb_pstrb,
    input  wire [2:0]                 s_apb_pprot,
    output wire [31:0]                s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire                       irq
);

  localparam N = NUM_CHANNELS;
  localparam TAG_W = `MTK_DS_TAG_W;

  // ==========================================================================
  // Configuration and status between registers and units
  // ==========================================================================
  wire                             clear_req_valid;
  wire [`MTK_CH_W-1:0]             clear_req_channel;
  wire [N-1:0]                     act_enable;

  wire                             cfg_rd_valid;
  wire [`MTK_CH_W-1:0]             cfg_rd_channel;
  wire                             cfg_rd_enable;
  wire [`MTK_RATE_W-1:0]           cfg_rd_rate;
  wire                             cfg_rd_crc_drop;
  wire [7:0]                       cfg_rd_sq_level;
  wire [3:0]                       cfg_rd_sync_err;
  wire [3:0]                       cfg_rd_dot_run;
  wire [`MTK_DS_CODE_SEL_W-1:0]    cfg_rd_code;
  wire                             cfg_wr_valid;
  wire [`MTK_CH_W-1:0]             cfg_wr_channel;
  wire                             cfg_wr_enable;
  wire [`MTK_RATE_W-1:0]           cfg_wr_rate;
  wire [`MTK_CH_W-1:0]             act_rd_channel;
  wire                             act_rd_enable;
  wire [`MTK_RATE_W-1:0]           act_rd_rate;

  wire [`MTK_FIFO_LEVEL_W-1:0]     in_fifo_level;
  wire [`MTK_FIFO_LEVEL_W-1:0]     frame_queue_level;

  wire                             in_ovr_valid;
  wire [`MTK_CH_W-1:0]             in_ovr_channel;
  wire                             page_ovr_valid;
  wire [`MTK_CH_W-1:0]             page_ovr_channel;
  wire                             crc_fail_valid;
  wire [`MTK_CH_W-1:0]             crc_fail_channel;
  wire                             abort_valid;
  wire [`MTK_CH_W-1:0]             abort_channel;
  wire [`MTK_ABORT_W-1:0]          abort_reason;
  wire                             frame_queued_valid;
  wire [`MTK_CH_W-1:0]             frame_queued_channel;
  wire                             frame_sent_valid;
  wire                             frame_lost_valid;

  wire                             st_valid;
  wire [`MTK_CH_W-1:0]             st_channel;
  wire                             st_busy;
  wire                             st_lock;
  wire                             st_squelch;
  wire [`MTK_RSSI_W-1:0]           st_rssi;
  wire [`MTK_FREQ_W-1:0]           st_freq;

  wire [`MTK_DS_CODE_SEL_W-1:0]    code_search_sel;
  wire [`MTK_DS_CHIPS-1:0]         code_search_chips;
  wire [`MTK_DS_CODE_SEL_W-1:0]    code_track_sel;
  wire [`MTK_DS_CHIPS-1:0]         code_track_chips;

  wire                             ts_valid;
  wire [`MTK_CH_W-1:0]             ts_channel;
  wire [`MTK_DS_STATE_W-1:0]       ts_state;
  wire [`MTK_DS_CODE_PHASE_W-1:0]  ts_phase;
  wire                             ts_nosync;

  // ==========================================================================
  // Input scheduler and context engine
  // ==========================================================================
  wire                             slot_pop;
  wire                             beat_valid;
  wire [`MTK_CH_W-1:0]             beat_channel;
  wire [2*`MTK_IN_W-1:0]           beat_data;

  wire                             ev_valid;
  wire [`MTK_CH_W-1:0]             ev_channel;
  wire [`MTK_EV_W-1:0]             ev_code;
  wire [`MTK_EVENT_TGT_W-1:0]      ev_index;
  wire [`MTK_GEN_W-1:0]            ev_gen;

  wire                             issue_valid;
  wire [`MTK_TAG_W-1:0]            issue_tag;
  wire [`MTK_IN_W-1:0]             issue_i;
  wire [`MTK_IN_W-1:0]             issue_q;

  mtk_input_sched #(
      .NUM_CHANNELS(N)
  ) u_input_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .act_enable        (act_enable),
      .slot_pop          (slot_pop),
      .beat_valid        (beat_valid),
      .beat_channel      (beat_channel),
      .beat_data         (beat_data),
      .ovr_valid         (in_ovr_valid),
      .ovr_channel       (in_ovr_channel),
      .fifo_level        (in_fifo_level)
  );

  mtk_ctx_engine #(
      .NUM_CHANNELS   (N),
      .CLEAR_AT_COMMIT(1)
  ) u_ctx_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_pop          (slot_pop),
      .beat_valid        (beat_valid),
      .beat_channel      (beat_channel),
      .beat_data         (beat_data),
      .cfg_rd_valid      (cfg_rd_valid),
      .cfg_rd_channel    (cfg_rd_channel),
      .cfg_rd_enable     (cfg_rd_enable),
      .cfg_rd_rate       (cfg_rd_rate),
      .cfg_rd_crc_drop   (cfg_rd_crc_drop),
      .cfg_rd_sq_level   (cfg_rd_sq_level),
      .cfg_rd_sync_err   (cfg_rd_sync_err),
      .cfg_rd_dot_run    (cfg_rd_dot_run),
      .cfg_wr_valid      (cfg_wr_valid),
      .cfg_wr_channel    (cfg_wr_channel),
      .cfg_wr_enable     (cfg_wr_enable),
      .cfg_wr_rate       (cfg_wr_rate),
      .clear_req_valid   (clear_req_valid),
      .clear_req_channel (clear_req_channel),
      .act_enable        (act_enable),
      .act_rd_channel    (act_rd_channel),
      .act_rd_enable     (act_rd_enable),
      .act_rd_rate       (act_rd_rate),
      .ev_valid          (ev_valid),
      .ev_channel        (ev_channel),
      .ev_code           (ev_code),
      .ev_index          (ev_index),
      .ev_gen            (ev_gen),
      .m_valid           (issue_valid),
      .m_tag             (issue_tag),
      .m_i               (issue_i),
      .m_q               (issue_q)
  );

  // ==========================================================================
  // Slot tag with CODE and THRESH
  // ==========================================================================
  // The register store returns CODE in the commit cycle, one cycle after the
  // configuration read, and the context engine issues in the next, so CODE
  // is held from that cycle to the issue.
  reg                              cfg_reply_reg;
  reg [`MTK_DS_CODE_SEL_W-1:0]     code_reg;
  reg [TAG_W-1:0]                  issue_tag_wide;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_reply_reg <= 1'b0;
    end else begin
      cfg_reply_reg <= cfg_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (cfg_reply_reg) begin
      code_reg <= cfg_rd_code;
    end
  end

  always @(*) begin
    issue_tag_wide                      = {TAG_W{1'b0}};
    issue_tag_wide[`MTK_TAG_W-1:0]      = issue_tag;
    issue_tag_wide[`MTK_DS_TAG_CODE]    = code_reg;
    issue_tag_wide[`MTK_DS_TAG_THRESH]  = issue_tag[`MTK_TAG_SQ_LEVEL];
  end

  // ==========================================================================
  // AGC
  // ==========================================================================
  wire                             agc_valid;
  wire [TAG_W-1:0]                 agc_tag;
  wire [`MTK_SIDE_W-1:0]           agc_side;
  wire [`MTK_AGC_W-1:0]            agc_i;
  wire [`MTK_AGC_W-1:0]            agc_q;

  mtk_agc #(
      .NUM_CHANNELS(N),
      .TAG_W       (TAG_W)
  ) u_agc (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (issue_valid),
      .s_tag        (issue_tag_wide),
      .s_i          (issue_i),
      .s_q          (issue_q),
      .m_valid      (agc_valid),
      .m_tag        (agc_tag),
      .m_side       (agc_side),
      .m_i          (agc_i),
      .m_q          (agc_q)
  );

  // ==========================================================================
  // Derotator
  // ==========================================================================
  wire                             rot_valid;
  wire [TAG_W-1:0]                 rot_tag;
  wire [`MTK_SIDE_W-1:0]           rot_side;
  wire [`MTK_ROT_W-1:0]            rot_i;
  wire [`MTK_ROT_W-1:0]            rot_q;

  wire                             fll_rd_en;
  wire [`MTK_CH_W-1:0]             fll_rd_channel;
  wire [`MTK_FLLH_W-1:0]           fll_rd_data;

  mtk_derotator #(
      .NUM_CHANNELS (N),
      .TAG_W        (TAG_W),
      .HISTORY_COUNT(1)
  ) u_derotator (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (agc_valid),
      .s_tag          (agc_tag),
      .s_side         (agc_side),
      .s_i            (agc_i),
      .s_q            (agc_q),
      .fll_rd_en      (fll_rd_en),
      .fll_rd_channel (fll_rd_channel),
      .fll_rd_data    (fll_rd_data),
      .m_valid        (rot_valid),
      .m_tag          (rot_tag),
      .m_side         (rot_side),
      .m_i            (rot_i),
      .m_q            (rot_q)
  );

  // ==========================================================================
  // Scaling to 10 bits
  // ==========================================================================
  wire                             dec_valid;
  wire [TAG_W-1:0]                 dec_tag;
  wire [`MTK_SIDE_W-1:0]           dec_side;
  wire [`MTK_LINE_W-1:0]           dec_i;
  wire [`MTK_LINE_W-1:0]           dec_q;

  mtk_decimator #(
      .NUM_CHANNELS(N),
      .TAG_W       (TAG_W),
      .USE_CIC     (0)
  ) u_decimator (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (rot_valid),
      .s_tag   (rot_tag),
      .s_side  (rot_side),
      .s_i     (rot_i),
      .s_q     (rot_q),
      .m_valid (dec_valid),
      .m_tag   (dec_tag),
      .m_side  (dec_side),
      .m_i     (dec_i),
      .m_q     (dec_q)
  );

  // ==========================================================================
  // Chip matched filter
  // ==========================================================================
  wire                             flt_valid;
  wire [TAG_W-1:0]                 flt_tag;
  wire [`MTK_SIDE_W-1:0]           flt_side;
  wire [`MTK_FILT_W-1:0]           flt_mf_i;
  wire [`MTK_FILT_W-1:0]           flt_mf_q;
  // Without the band-edge filters these outputs are zero, and z4 and z16
  // go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_FILT_W-1:0]           flt_narrow_a_i;
  wire [`MTK_FILT_W-1:0]           flt_narrow_a_q;
  wire [`MTK_FILT_W-1:0]           flt_narrow_b_i;
  wire [`MTK_FILT_W-1:0]           flt_narrow_b_q;
  wire [`MTK_FILT_W-1:0]           flt_wide_a_i;
  wire [`MTK_FILT_W-1:0]           flt_wide_a_q;
  wire [`MTK_FILT_W-1:0]           flt_wide_b_i;
  wire [`MTK_FILT_W-1:0]           flt_wide_b_q;
  wire [2*`MTK_LINE_W-1:0]         flt_lag4;
  wire [2*`MTK_LINE_W-1:0]         flt_lag16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             flt_lag_valid;
  wire [2*`MTK_LINE_W-1:0]         flt_lag0;
  wire [2*`MTK_LINE_W-1:0]         flt_lag1;
  // The band limit of the RSSI is not built, and the burst detector does not
  // take it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             flt_burst_valid;
  wire [2*`MTK_LINE_W-1:0]         flt_burst;
  /* verilator lint_on UNUSEDSIGNAL */

  mtk_filter_array #(
      .NUM_CHANNELS(N),
      .TAG_W       (TAG_W),
      .BAND_EDGE   (0),
      .BURST_BAND  (0)
  ) u_filter_array (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (dec_valid),
      .s_tag          (dec_tag),
      .s_side         (dec_side),
      .s_i            (dec_i),
      .s_q            (dec_q),
      .m_valid        (flt_valid),
      .m_tag          (flt_tag),
      .m_side         (flt_side),
      .m_mf_i         (flt_mf_i),
      .m_mf_q         (flt_mf_q),
      .m_narrow_a_i   (flt_narrow_a_i),
      .m_narrow_a_q   (flt_narrow_a_q),
      .m_narrow_b_i   (flt_narrow_b_i),
      .m_narrow_b_q   (flt_narrow_b_q),
      .m_wide_a_i     (flt_wide_a_i),
      .m_wide_a_q     (flt_wide_a_q),
      .m_wide_b_i     (flt_wide_b_i),
      .m_wide_b_q     (flt_wide_b_q),
      .m_lag_valid    (flt_lag_valid),
      .m_lag0         (flt_lag0),
      .m_lag1         (flt_lag1),
      .m_lag4         (flt_lag4),
      .m_lag16        (flt_lag16),
      .m_burst_valid  (flt_burst_valid),
      .m_burst        (flt_burst)
  );

  // ==========================================================================
  // Burst detector
  // ==========================================================================
  // RSSI alone is used. The filter array's m_valid strobes the same beats,
  // and the squelch follows the channel state instead.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             burst_valid;
  wire                             burst_sq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MTK_RSSI_W-1:0]           burst_rssi;

  // The RSSI offset takes out the band limit's gain halfway between noise
  // (+1.44 dB, its 16.7 kHz noise bandwidth against 12 kHz) and the spread
  // signal (+0.61 dB), because the burst lies below the noise within the
  // band at low Eb/N0 and above it at high Eb/N0. The long averages hold
  // the spread of the reading on noise near 0.2 dB.
  localparam RSSI_OFFSET = 19526;
  localparam RSSI_LEAK_SHIFT = 10;
  localparam RSSI_GAIN_SHIFT = 8;

  mtk_burst_det #(
      .NUM_CHANNELS(N),
      .TAG_W       (TAG_W),
      .OFFSET_9K6  (RSSI_OFFSET),
      .LEAK_SHIFT  (RSSI_LEAK_SHIFT),
      .GAIN_SHIFT  (RSSI_GAIN_SHIFT),
      .GAIN_LEAK_SHIFT(RSSI_GAIN_SHIFT),
      .GAIN_JUMP   (0),
      .LAG         (0),
      .BAND        (0)
  ) u_burst_det (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (dec_valid),
      .s_tag        (dec_tag),
      .s_side       (dec_side),
      .s_lag_valid  (flt_lag_valid),
      .s_lag0       (flt_lag0),
      .s_lag1       (flt_lag1),
      .s_burst_valid(flt_burst_valid),
      .s_burst      (flt_burst),
      .m_valid      (burst_valid),
      .m_sq         (burst_sq),
      .m_rssi       (burst_rssi)
  );

  // ==========================================================================
  // Code search
  // ==========================================================================
  wire                             search_valid;
  wire [TAG_W-1:0]                 search_tag;
  wire                             search_det;
  wire [`MTK_DS_PHASE_W-1:0]       search_det_phase;
  wire [`MTK_DS_BIN_W-1:0]         search_det_bin;
  // The search ends in the handoff store, so its state and the figures of
  // the detection serve only its own testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             search_searching;
  wire [`MTK_DS_SUM_W-1:0]         search_det_sum;
  wire [`MTK_DS_LOOKS_W-1:0]       search_det_looks;
  wire [`MTK_DS_FLOOR_W-1:0]       search_det_floor;
  /* verilator lint_on UNUSEDSIGNAL */

  mtk_ds_search #(
      .NUM_CHANNELS(N)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (flt_valid),
      .s_tag        (flt_tag),
      .s_mf_i       (flt_mf_i),
      .s_mf_q       (flt_mf_q),
      .code_rd_sel  (code_search_sel),
      .code_rd_chips(code_search_chips),
      .m_valid      (search_valid),
      .m_tag        (search_tag),
      .m_searching  (search_searching),
      .m_det        (search_det),
      .m_det_phase  (search_det_phase),
      .m_det_bin    (search_det_bin),
      .m_det_sum    (search_det_sum),
      .m_det_looks  (search_det_looks),
      .m_det_floor  (search_det_floor)
  );

  // ==========================================================================
  // Despreading and tracking
  // ==========================================================================
  wire                             sym_valid;
  wire [TAG_W-1:0]                 sym_tag;
  wire [`MTK_SIDE_W-1:0]           sym_side;
  wire [`MTK_SYM_W-1:0]            sym_i;
  wire [`MTK_SYM_W-1:0]            sym_q;

  wire                             track_ev_valid;
  wire [`MTK_CH_W-1:0]             track_ev_channel;
  wire [`MTK_EV_W-1:0]             track_ev_code;
  wire [`MTK_EVENT_TGT_W-1:0]      track_ev_index;
  wire [`MTK_GEN_W-1:0]            track_ev_gen;

  wire                             pll_valid;
  wire [TAG_W-1:0]                 pll_tag;
  wire                             pll_lock;

  wire                             handoff_valid = search_valid && search_det;

  mtk_ds_track #(
      .NUM_CHANNELS(N)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (flt_valid),
      .s_tag         (flt_tag),
      .s_side        (flt_side),
      .s_mf_i        (flt_mf_i),
      .s_mf_q        (flt_mf_q),
      .s_rssi        (burst_rssi),
      .code_rd_sel   (code_track_sel),
      .code_rd_chips (code_track_chips),
      .ho_valid      (handoff_valid),
      .ho_tag        (search_tag),
      .ho_phase      (search_det_phase),
      .ho_bin        (search_det_bin),
      .lock_valid    (pll_valid),
      .lock_channel  (pll_tag[`MTK_TAG_CH]),
      .lock_value    (pll_lock),
      .fll_rd_en     (fll_rd_en),
      .fll_rd_channel(fll_rd_channel),
      .fll_rd_data   (fll_rd_data),
      .m_valid       (sym_valid),
      .m_tag         (sym_tag),
      .m_side        (sym_side),
      .m_i           (sym_i),
      .m_q           (sym_q),
      .ev_valid      (track_ev_valid),
      .ev_channel    (track_ev_channel),
      .ev_code       (track_ev_code),
      .ev_index      (track_ev_index),
      .ev_gen        (track_ev_gen),
      .ts_valid      (ts_valid),
      .ts_channel    (ts_channel),
      .ts_state      (ts_state),
      .ts_phase      (ts_phase),
      .ts_nosync     (ts_nosync)
  );

  // ==========================================================================
  // Decision PLL
  // ==========================================================================
  wire [`MTK_SIDE_W-1:0]           pll_side;
  wire                             pll_bit;
  wire [`MTK_SOFT_W-1:0]           pll_soft;
  wire                             pll_slip;
  wire [`MTK_SNR_W-1:0]            pll_snr;
  wire [`MTK_FREQ_W-1:0]           pll_freq;

  mtk_dd_pll #(
      .NUM_CHANNELS(N),
      .TAG_W       (TAG_W),
      .FREQ_SHIFT  (`MTK_DS_PLL_FREQ_SHIFT)
  ) u_dd_pll (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (sym_valid),
      .s_tag   (sym_tag),
      .s_side  (sym_side),
      .s_i     (sym_i),
      .s_q     (sym_q),
      .m_valid (pll_valid),
      .m_tag   (pll_tag),
      .m_side  (pll_side),
      .m_bit   (pll_bit),
      .m_soft  (pll_soft),
      .m_lock  (pll_lock),
      .m_slip  (pll_slip),
      .m_snr   (pll_snr),
      .m_freq  (pll_freq)
  );

  // ==========================================================================
  // Frame synchronizer
  // ==========================================================================
  wire                             sync_ev_valid;
  wire [`MTK_CH_W-1:0]             sync_ev_channel;
  wire [`MTK_EV_W-1:0]             sync_ev_code;
  wire [`MTK_EVENT_TGT_W-1:0]      sync_ev_index;
  wire [`MTK_GEN_W-1:0]            sync_ev_gen;

  wire                             fr_valid;
  wire [`MTK_CH_W-1:0]             fr_channel;
  wire [`MTK_FR_OP_W-1:0]          fr_op;
  wire [7:0]                       fr_byte;
  wire [`MTK_BIDX_W-1:0]           fr_index;
  wire [`MTK_IDX_W-1:0]            fr_timestamp;
  wire [`MTK_DS_HDR_SEL_W-1:0]     fr_code;
  wire [`MTK_RSSI_W-1:0]           fr_rssi;
  wire [`MTK_FREQ_W-1:0]           fr_freq;
  wire [`MTK_SNR_W-1:0]            fr_snr;
  wire [`MTK_LEN_W-1:0]            fr_length;
  wire [`MTK_FR_FLAGS_W-1:0]       fr_flags;
  wire [`MTK_ABORT_W-1:0]          fr_abort;

  mtk_frame_sync #(
      .NUM_CHANNELS  (N),
      .TAG_W         (TAG_W),
      .HDR_SEL_LSB   (`MTK_DS_HDR_SEL_LSB),
      .HDR_SEL_W     (`MTK_DS_HDR_SEL_W),
      .SEARCH_TIMEOUT(`MTK_DS_SYNC_TIMEOUT),
      .REACQ_IDLE    (1)
  ) u_frame_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (pll_valid),
      .s_tag        (pll_tag),
      .s_side       (pll_side),
      .s_bit        (pll_bit),
      .s_soft       (pll_soft),
      .s_lock       (pll_lock),
      .s_slip       (pll_slip),
      .s_snr        (pll_snr),
      .s_freq       (pll_freq),
      .ev_valid     (sync_ev_valid),
      .ev_channel   (sync_ev_channel),
      .ev_code      (sync_ev_code),
      .ev_index     (sync_ev_index),
      .ev_gen       (sync_ev_gen),
      .fr_valid     (fr_valid),
      .fr_channel   (fr_channel),
      .fr_op        (fr_op),
      .fr_byte      (fr_byte),
      .fr_index     (fr_index),
      .fr_timestamp (fr_timestamp),
      .fr_rate      (fr_code),
      .fr_rssi      (fr_rssi),
      .fr_freq      (fr_freq),
      .fr_snr       (fr_snr),
      .fr_length    (fr_length),
      .fr_flags     (fr_flags),
      .fr_abort     (fr_abort),
      .st_valid     (st_valid),
      .st_channel   (st_channel),
      .st_busy      (st_busy),
      .st_lock      (st_lock),
      .st_squelch   (st_squelch),
      .st_rssi      (st_rssi),
      .st_freq      (st_freq)
  );

  // ==========================================================================
  // Event merge
  // ==========================================================================
  // The tracking unit raises its events at phase 8 and the synchronizer at
  // phase 12, so a multiplexer serves the one event port.
  assign ev_valid   = track_ev_valid || sync_ev_valid;
  assign ev_channel = track_ev_valid ? track_ev_channel : sync_ev_channel;
  assign ev_code    = track_ev_valid ? track_ev_code : sync_ev_code;
  assign ev_index   = track_ev_valid ? track_ev_index : sync_ev_index;
  assign ev_gen     = track_ev_valid ? track_ev_gen : sync_ev_gen;

  // ==========================================================================
  // Frame output
  // ==========================================================================
  mtk_frame_out #(
      .NUM_CHANNELS(N),
      .HDR_SEL_W   (`MTK_DS_HDR_SEL_W)
  ) u_frame_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fr_valid             (fr_valid),
      .fr_channel           (fr_channel),
      .fr_op                (fr_op),
      .fr_byte              (fr_byte),
      .fr_index             (fr_index),
      .fr_timestamp         (fr_timestamp),
      .fr_rate              (fr_code),
      .fr_rssi              (fr_rssi),
      .fr_freq              (fr_freq),
      .fr_snr               (fr_snr),
      .fr_length            (fr_length),
      .fr_flags             (fr_flags),
      .fr_abort             (fr_abort),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tkeep         (m_axis_tkeep),
      .m_axis_tlast         (m_axis_tlast),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .page_ovr_valid       (page_ovr_valid),
      .page_ovr_channel     (page_ovr_channel),
      .crc_fail_valid       (crc_fail_valid),
      .crc_fail_channel     (crc_fail_channel),
      .abort_valid          (abort_valid),
      .abort_channel        (abort_channel),
      .abort_reason         (abort_reason),
      .frame_queued_valid   (frame_queued_valid),
      .frame_queued_channel (frame_queued_channel),
      .frame_sent_valid     (frame_sent_valid),
      .frame_lost_valid     (frame_lost_valid),
      .queue_level          (frame_queue_level)
  );

  // ==========================================================================
  // Registers, code table and interrupts
  // ==========================================================================
  mtk_regs #(
      .NUM_CHANNELS(N),
      .DS_MAP      (1)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .cfg_rd_valid         (cfg_rd_valid),
      .cfg_rd_channel       (cfg_rd_channel),
      .cfg_rd_enable        (cfg_rd_enable),
      .cfg_rd_rate          (cfg_rd_rate),
      .cfg_rd_crc_drop      (cfg_rd_crc_drop),
      .cfg_rd_sq_level      (cfg_rd_sq_level),
      .cfg_rd_sync_err      (cfg_rd_sync_err),
      .cfg_rd_dot_run       (cfg_rd_dot_run),
      .cfg_rd_code          (cfg_rd_code),
      .cfg_wr_valid         (cfg_wr_valid),
      .cfg_wr_channel       (cfg_wr_channel),
      .cfg_wr_enable        (cfg_wr_enable),
      .cfg_wr_rate          (cfg_wr_rate),
      .clear_req_valid      (clear_req_valid),
      .clear_req_channel    (clear_req_channel),
      .act_rd_channel       (act_rd_channel),
      .act_rd_enable        (act_rd_enable),
      .act_rd_rate          (act_rd_rate),
      .st_valid             (st_valid),
      .st_channel           (st_channel),
      .st_busy              (st_busy),
      .st_lock              (st_lock),
      .st_squelch           (st_squelch),
      .st_rssi              (st_rssi),
      .st_freq              (st_freq),
      .code_search_sel      (code_search_sel),
      .code_search_chips    (code_search_chips),
      .code_track_sel       (code_track_sel),
      .code_track_chips     (code_track_chips),
      .ts_valid             (ts_valid),
      .ts_channel           (ts_channel),
      .ts_state             (ts_state),
      .ts_phase             (ts_phase),
      .ts_nosync            (ts_nosync),
      .in_ovr_valid         (in_ovr_valid),
      .in_ovr_channel       (in_ovr_channel),
      .page_ovr_valid       (page_ovr_valid),
      .page_ovr_channel     (page_ovr_channel),
      .crc_fail_valid       (crc_fail_valid),
      .crc_fail_channel     (crc_fail_channel),
      .abort_valid          (abort_valid),
      .abort_channel        (abort_channel),
      .abort_reason         (abort_reason),
      .frame_queued_valid   (frame_queued_valid),
      .frame_queued_channel (frame_queued_channel),
      .frame_sent_valid     (frame_sent_valid),
      .frame_lost_valid     (frame_lost_valid),
      .in_fifo_level        (in_fifo_level),
      .frame_queue_level    (frame_queue_level),
      .irq                  (irq)
  );

endmodule
