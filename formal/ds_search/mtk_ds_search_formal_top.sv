// ============================================================================
// mtk_ds_search_formal_top.sv : slot progress of the code search
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_search_formal_top #(
    parameter NUM_CHANNELS = 2
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_valid,
    input wire [`MTK_DS_TAG_W-1:0] s_tag,
    input wire [  `MTK_FILT_W-1:0] s_mf_i,
    input wire [  `MTK_FILT_W-1:0] s_mf_q,
    input wire [`MTK_DS_CHIPS-1:0] code_rd_chips
);

  localparam LINE_LAT = dut.u_line.LINE_LAT;
  localparam FFT_LAT = dut.u_fft.FFT_LAT;
  localparam CAND_LAT = dut.u_cand.CAND_LAT;
  localparam WRITE = dut.u_cand.WRITE;
  localparam SEARCH_LAT = LINE_LAT + FFT_LAT + CAND_LAT;
  localparam START_LAT = LINE_LAT + FFT_LAT;

  wire [`MTK_DS_CODE_SEL_W-1:0] code_rd_sel;
  wire                          m_valid;
  wire [     `MTK_DS_TAG_W-1:0] m_tag;
  wire                          m_searching;
  wire                          m_det;
  wire [   `MTK_DS_PHASE_W-1:0] m_det_phase;
  wire [     `MTK_DS_BIN_W-1:0] m_det_bin;
  wire [     `MTK_DS_SUM_W-1:0] m_det_sum;
  wire [   `MTK_DS_LOOKS_W-1:0] m_det_looks;
  wire [   `MTK_DS_FLOOR_W-1:0] m_det_floor;
  wire                          started;

  mtk_ds_formal_env #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_env (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_valid),
      .tag    (s_tag),
      .started(started)
  );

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

  // ==========================================================================
  // Beat history
  // ==========================================================================
  reg  [SEARCH_LAT:1] history_reg;
  wire [SEARCH_LAT:0] history = {history_reg, s_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      history_reg <= {SEARCH_LAT{1'b0}};
    end else begin
      history_reg <= history[SEARCH_LAT-1:0];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (SEARCH_LAT <= `MTK_DS_SEARCH_LAT_MAX);
      assert (dut.line_valid == history[LINE_LAT]);
      assert (dut.fft_start == history[START_LAT]);
      assert (dut.u_cand.u_bank.wr_en == history[START_LAT+WRITE]);
      assert (m_valid == history[SEARCH_LAT]);
    end
  end

endmodule
