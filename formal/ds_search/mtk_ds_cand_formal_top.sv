// ============================================================================
// mtk_ds_cand_formal_top.sv : paired halves and row writes of the search
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_cand_formal_top #(
    parameter NUM_CHANNELS = 2
) (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire                                      s_start,
    input wire [                 `MTK_DS_TAG_W-1:0] s_tag,
    input wire [              `MTK_DS_ENERGY_W-1:0] s_energy,
    input wire [                 `MTK_DS_LANES-1:0] s_bin_valid,
    input wire [  `MTK_DS_LANES*`MTK_DS_BIN_W-1:0] s_bin_index,
    input wire [`MTK_DS_LANES*`MTK_DS_POWER_W-1:0] s_bin_power
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam SIDX_W = `MTK_SIDX_W;
  localparam ADDR_W = dut.ADDR_W;
  localparam CAND_LAT = dut.CAND_LAT;
  localparam DECIDE = dut.DECIDE;
  localparam WRITE = dut.WRITE;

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
      .valid  (s_start),
      .tag    (s_tag),
      .started(started)
  );

  mtk_ds_cand #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_start    (s_start),
      .s_tag      (s_tag),
      .s_energy   (s_energy),
      .s_bin_valid(s_bin_valid),
      .s_bin_index(s_bin_index),
      .s_bin_power(s_bin_power),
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

  // ==========================================================================
  // Beats in flight: history and the last two tags
  // ==========================================================================
  reg  [CAND_LAT:1] history_reg;
  wire [CAND_LAT:0] history = {history_reg, s_start};
  reg  [`MTK_DS_TAG_W-1:0] newer_tag_reg;
  reg  [`MTK_DS_TAG_W-1:0] older_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      history_reg <= {CAND_LAT{1'b0}};
    end else begin
      history_reg <= history[CAND_LAT-1:0];
    end
    if (s_start) begin
      newer_tag_reg <= s_tag;
      older_tag_reg <= newer_tag_reg;
    end
  end

  // The beat at DECIDE or WRITE is the older one when a later beat started
  wire [`MTK_DS_TAG_W-1:0] decide_tag = |history[1+:DECIDE-SLOT] ? older_tag_reg : newer_tag_reg;
  wire [`MTK_DS_TAG_W-1:0] write_tag = |history[1+:WRITE-SLOT] ? older_tag_reg : newer_tag_reg;

  wire [ ADDR_W-1:0] channel = decide_tag[ADDR_W-1:0];
  wire               clear = decide_tag[`MTK_TAG_CLR];
  wire [ SIDX_W-1:0] index = decide_tag[`MTK_TAG_SIDX];
  wire               decide = dut.pipe_reg[DECIDE];
  wire               eval_even = dut.eval_even_reg;
  wire               eval_odd = dut.eval_odd_reg;

  // ==========================================================================
  // Last beat of every channel
  // ==========================================================================
  // The beat before a beat without CLR carries the index one lower
  reg [NUM_CHANNELS-1:0] open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= {NUM_CHANNELS{1'b0}};
    end else if (decide) begin
      open_reg[channel] <= eval_even;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      // one output per beat at the fixed latency, one row write to its channel
      assert (m_valid == history[CAND_LAT]);
      assert (dut.u_bank.wr_en == history[WRITE]);
      if (dut.u_bank.wr_en) assert (dut.u_bank.wr_addr == write_tag[ADDR_W-1:0]);

      // a half of the beat's own hypothesis, never both
      if (decide) begin
        assert (!(eval_even && eval_odd));
        if (eval_even) assert (index[0]);
        if (eval_odd) assert (!index[0]);
      end

      // the odd half follows the even half of the same hypothesis, no other
      // beat of the channel between them
      if (decide && eval_odd) begin
        assert (open_reg[channel]);
        assert (!clear && !decide_tag[`MTK_TAG_REACQ]);
      end
    end
  end

endmodule
