// ============================================================================
// mtk_ds_search.v : code search, line, FFT and candidates
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_search #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          s_valid,
    input  wire [     `MTK_DS_TAG_W-1:0] s_tag,
    input  wire [       `MTK_FILT_W-1:0] s_mf_i,
    input  wire [       `MTK_FILT_W-1:0] s_mf_q,
    output wire [`MTK_DS_CODE_SEL_W-1:0] code_rd_sel,
    input  wire [     `MTK_DS_CHIPS-1:0] code_rd_chips,
    output wire                          m_valid,
    output wire [     `MTK_DS_TAG_W-1:0] m_tag,
    output wire                          m_searching,
    output wire                          m_det,
    output wire [   `MTK_DS_PHASE_W-1:0] m_det_phase,
    output wire [     `MTK_DS_BIN_W-1:0] m_det_bin,
    output wire [     `MTK_DS_SUM_W-1:0] m_det_sum,
    output wire [   `MTK_DS_LOOKS_W-1:0] m_det_looks,
    output wire [   `MTK_DS_FLOOR_W-1:0] m_det_floor
);

  localparam WINDOW_W = `MTK_DS_LINE_LEN * 2 * `MTK_DS_Q_W;

  // ==========================================================================
  // Search line
  // ==========================================================================
  wire                     line_valid;
  wire [`MTK_DS_TAG_W-1:0] line_tag;
  wire [     WINDOW_W-1:0] line_window;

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

  // ==========================================================================
  // Despreading, FFT and bin powers
  // ==========================================================================
  wire                                      fft_start;
  wire [                 `MTK_DS_TAG_W-1:0] fft_tag;
  wire [              `MTK_DS_ENERGY_W-1:0] fft_energy;
  wire [                 `MTK_DS_LANES-1:0] fft_bin_valid;
  wire [  `MTK_DS_LANES*`MTK_DS_BIN_W-1:0] fft_bin_index;
  wire [`MTK_DS_LANES*`MTK_DS_POWER_W-1:0] fft_bin_power;

  mtk_ds_fft u_fft (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (line_valid),
      .s_tag        (line_tag),
      .s_window     (line_window),
      .code_rd_sel  (code_rd_sel),
      .code_rd_chips(code_rd_chips),
      .m_start      (fft_start),
      .m_tag        (fft_tag),
      .m_energy     (fft_energy),
      .m_bin_valid  (fft_bin_valid),
      .m_bin_index  (fft_bin_index),
      .m_bin_power  (fft_bin_power)
  );

  // ==========================================================================
  // Candidates, floor and detection
  // ==========================================================================
  mtk_ds_cand #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cand (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_start    (fft_start),
      .s_tag      (fft_tag),
      .s_energy   (fft_energy),
      .s_bin_valid(fft_bin_valid),
      .s_bin_index(fft_bin_index),
      .s_bin_power(fft_bin_power),
      .m_valid    (m_valid),
      .m_tag      (m_tag),
      .m_searching(m_searching),
      .m_det      (m_det),
      .m_det_phase(m_det_phase),
      .m_det_bin  (m_det_bin),
      .m_det_sum  (m_det_sum),
      .m_det_looks(m_det_looks),
      .m_det_floor(m_det_floor)
  );

endmodule
