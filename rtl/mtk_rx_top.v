// ============================================================================
// mtk_rx_top.v : Mintaka-RX 128-channel BPSK burst demodulator
// ============================================================================
`include "mtk_defs.vh"
`include "mtk_ds_defs.vh"

module mtk_rx_top #(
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
      .NUM_CHANNELS(N)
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
  // AGC and burst detector
  // ==========================================================================
  wire                             agc_valid;
  wire [`MTK_TAG_W-1:0]            agc_tag;
  wire [`MTK_SIDE_W-1:0]           agc_side;
  wire [`MTK_AGC_W-1:0]            agc_i;
  wire [`MTK_AGC_W-1:0]            agc_q;

  mtk_agc #(
      .NUM_CHANNELS(N)
  ) u_agc (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (issue_valid),
      .s_tag        (issue_tag),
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
  wire [`MTK_TAG_W-1:0]            rot_tag;
  wire [`MTK_SIDE_W-1:0]           rot_side;
  wire [`MTK_ROT_W-1:0]            rot_i;
  wire [`MTK_ROT_W-1:0]            rot_q;

  wire                             fll_rd_en;
  wire [`MTK_CH_W-1:0]             fll_rd_channel;
  wire [`MTK_FLLH_W-1:0]           fll_rd_data;

  mtk_derotator #(
      .NUM_CHANNELS(N)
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
  // Decimator
  // ==========================================================================
  wire                             dec_valid;
  wire [`MTK_TAG_W-1:0]            dec_tag;
  wire [`MTK_SIDE_W-1:0]           dec_side;
  wire [`MTK_LINE_W-1:0]           dec_i;
  wire [`MTK_LINE_W-1:0]           dec_q;

  mtk_decimator #(
      .NUM_CHANNELS(N)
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
  // Filter array
  // ==========================================================================
  wire                             flt_valid;
  wire [`MTK_TAG_W-1:0]            flt_tag;
  wire [`MTK_SIDE_W-1:0]           flt_side;
  wire [`MTK_FILT_W-1:0]           flt_mf_i;
  wire [`MTK_FILT_W-1:0]           flt_mf_q;
  wire [`MTK_FILT_W-1:0]           flt_narrow_a_i;
  wire [`MTK_FILT_W-1:0]           flt_narrow_a_q;
  wire [`MTK_FILT_W-1:0]           flt_narrow_b_i;
  wire [`MTK_FILT_W-1:0]           flt_narrow_b_q;
  // The FLL no longer takes the wide pair
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_FILT_W-1:0]           flt_wide_a_i;
  wire [`MTK_FILT_W-1:0]           flt_wide_a_q;
  wire [`MTK_FILT_W-1:0]           flt_wide_b_i;
  wire [`MTK_FILT_W-1:0]           flt_wide_b_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             flt_lag_valid;
  wire [2*`MTK_LINE_W-1:0]         flt_lag0;
  wire [2*`MTK_LINE_W-1:0]         flt_lag1;
  wire [2*`MTK_LINE_W-1:0]         flt_lag4;
  wire [2*`MTK_LINE_W-1:0]         flt_lag16;
  wire                             flt_burst_valid;
  wire [2*`MTK_LINE_W-1:0]         flt_burst;

  mtk_filter_array #(
      .NUM_CHANNELS(N)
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
  // Carrier estimate
  // ==========================================================================
  // The filter array's m_valid strobes the same samples as est_result_valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             est_result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             est_valid;
  wire [`MTK_EST_W-1:0]            est_freq;
  wire [`MTK_EST_THETA_W-1:0]      est_theta;
  wire                             est_busy;
  wire                             est_settle;

  mtk_freq_est #(
      .NUM_CHANNELS(N)
  ) u_freq_est (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (dec_valid),
      .s_tag      (dec_tag),
      .s_lag_valid(flt_lag_valid),
      .s_lag0     (flt_lag0),
      .s_lag1     (flt_lag1),
      .s_lag4     (flt_lag4),
      .s_lag16    (flt_lag16),
      .m_valid    (est_result_valid),
      .m_est_valid(est_valid),
      .m_est_freq (est_freq),
      .m_est_theta(est_theta),
      .m_est_busy (est_busy),
      .m_est_settle(est_settle)
  );

  // ==========================================================================
  // Burst detector
  // ==========================================================================
  // The filter array's m_valid strobes the same samples as burst_valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             burst_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             burst_sq;
  wire [`MTK_RSSI_W-1:0]           burst_rssi;

  mtk_burst_det #(
      .NUM_CHANNELS(N)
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
  // FLL, timing recovery and Farrow interpolator
  // ==========================================================================
  wire                             sym_valid;
  wire [`MTK_TAG_W-1:0]            sym_tag;
  wire [`MTK_SIDE_W-1:0]           sym_side;
  wire [`MTK_SYM_W-1:0]            sym_i;
  wire [`MTK_SYM_W-1:0]            sym_q;

  mtk_fll_timing #(
      .NUM_CHANNELS(N)
  ) u_fll_timing (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (flt_valid),
      .s_tag          (flt_tag),
      .s_side         (flt_side),
      .s_mf_i         (flt_mf_i),
      .s_mf_q         (flt_mf_q),
      .s_narrow_a_i   (flt_narrow_a_i),
      .s_narrow_a_q   (flt_narrow_a_q),
      .s_narrow_b_i   (flt_narrow_b_i),
      .s_narrow_b_q   (flt_narrow_b_q),
      .s_sq           (burst_sq),
      .s_rssi         (burst_rssi),
      .s_est_valid    (est_valid),
      .s_est_freq     (est_freq),
      .s_est_theta    (est_theta),
      .s_est_busy     (est_busy),
      .s_est_settle   (est_settle),
      .fll_rd_en      (fll_rd_en),
      .fll_rd_channel (fll_rd_channel),
      .fll_rd_data    (fll_rd_data),
      .m_valid        (sym_valid),
      .m_tag          (sym_tag),
      .m_side         (sym_side),
      .m_i            (sym_i),
      .m_q            (sym_q)
  );

  // ==========================================================================
  // Decision-feedback PLL
  // ==========================================================================
  wire                             dec_bit_valid;
  wire [`MTK_TAG_W-1:0]            dec_bit_tag;
  wire [`MTK_SIDE_W-1:0]           dec_bit_side;
  wire                             dec_bit;
  wire [`MTK_SOFT_W-1:0]           dec_soft;
  wire                             dec_lock;
  wire                             dec_slip;
  wire [`MTK_SNR_W-1:0]            dec_snr;
  wire [`MTK_FREQ_W-1:0]           dec_freq;

  mtk_dd_pll #(
      .NUM_CHANNELS(N)
  ) u_dd_pll (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (sym_valid),
      .s_tag   (sym_tag),
      .s_side  (sym_side),
      .s_i     (sym_i),
      .s_q     (sym_q),
      .m_valid (dec_bit_valid),
      .m_tag   (dec_bit_tag),
      .m_side  (dec_bit_side),
      .m_bit   (dec_bit),
      .m_soft  (dec_soft),
      .m_lock  (dec_lock),
      .m_slip  (dec_slip),
      .m_snr   (dec_snr),
      .m_freq  (dec_freq)
  );

  // ==========================================================================
  // Frame synchronizer
  // ==========================================================================
  wire                             fr_valid;
  wire [`MTK_CH_W-1:0]             fr_channel;
  wire [`MTK_FR_OP_W-1:0]          fr_op;
  wire [7:0]                       fr_byte;
  wire [`MTK_BIDX_W-1:0]           fr_index;
  wire [`MTK_IDX_W-1:0]            fr_timestamp;
  wire [`MTK_RATE_W-1:0]           fr_rate;
  wire [`MTK_RSSI_W-1:0]           fr_rssi;
  wire [`MTK_FREQ_W-1:0]           fr_freq;
  wire [`MTK_SNR_W-1:0]            fr_snr;
  wire [`MTK_LEN_W-1:0]            fr_length;
  wire [`MTK_FR_FLAGS_W-1:0]       fr_flags;
  wire [`MTK_ABORT_W-1:0]          fr_abort;

  mtk_frame_sync #(
      .NUM_CHANNELS(N)
  ) u_frame_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (dec_bit_valid),
      .s_tag        (dec_bit_tag),
      .s_side       (dec_bit_side),
      .s_bit        (dec_bit),
      .s_soft       (dec_soft),
      .s_lock       (dec_lock),
      .s_slip       (dec_slip),
      .s_snr        (dec_snr),
      .s_freq       (dec_freq),
      .ev_valid     (ev_valid),
      .ev_channel   (ev_channel),
      .ev_code      (ev_code),
      .ev_index     (ev_index),
      .ev_gen       (ev_gen),
      .fr_valid     (fr_valid),
      .fr_channel   (fr_channel),
      .fr_op        (fr_op),
      .fr_byte      (fr_byte),
      .fr_index     (fr_index),
      .fr_timestamp (fr_timestamp),
      .fr_rate      (fr_rate),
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
  // Frame output
  // ==========================================================================
  mtk_frame_out #(
      .NUM_CHANNELS(N)
  ) u_frame_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fr_valid             (fr_valid),
      .fr_channel           (fr_channel),
      .fr_op                (fr_op),
      .fr_byte              (fr_byte),
      .fr_index             (fr_index),
      .fr_timestamp         (fr_timestamp),
      .fr_rate              (fr_rate),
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
  // Registers and interrupts
  // ==========================================================================
  // The DS map's code table and tracking status are not built here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_DS_CODE_SEL_W-1:0]    cfg_rd_code;
  wire [`MTK_DS_CHIPS-1:0]         code_search_chips;
  wire [`MTK_DS_CHIPS-1:0]         code_track_chips;
  /* verilator lint_on UNUSEDSIGNAL */

  mtk_regs #(
      .NUM_CHANNELS(N),
      .DS_MAP      (0)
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
      .code_search_sel      (4'd0),
      .code_track_sel       (4'd0),
      .code_search_chips    (code_search_chips),
      .code_track_chips     (code_track_chips),
      .ts_valid             (1'b0),
      .ts_channel           (7'd0),
      .ts_state             (2'd0),
      .ts_phase             (16'd0),
      .ts_nosync            (1'b0),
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
