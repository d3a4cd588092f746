// ============================================================================
// mtk_ds_fft_formal_top.sv : beats in flight and bin windows of the FFT
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_fft_formal_top (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire                                      s_valid,
    input wire [                 `MTK_DS_TAG_W-1:0] s_tag,
    input wire [`MTK_DS_LINE_LEN*2*`MTK_DS_Q_W-1:0] s_window,
    input wire [                 `MTK_DS_CHIPS-1:0] code_rd_chips,
    input wire                                      pick,
    input wire [                 `MTK_DS_BIN_W-1:0] bin
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam LANES = `MTK_DS_LANES;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam BIN_MAX = `MTK_DS_BIN_MAX;
  localparam TAU_W = dut.TAU_W;
  localparam CTL_W = dut.CTL_W;
  localparam CTL_VALID = dut.CTL_VALID;
  localparam CTL_TAU_LSB = dut.CTL_TAU_LSB;
  localparam CTL_ODD = dut.CTL_ODD;
  localparam FFT_LAT = dut.FFT_LAT;
  localparam SPAN = FFT_LAT + SLOT;
  localparam AGE_W = $clog2(SPAN + 2);

  wire                                     m_start;
  wire [                `MTK_DS_TAG_W-1:0] m_tag;
  wire [             `MTK_DS_ENERGY_W-1:0] m_energy;
  wire [                        LANES-1:0] m_bin_valid;
  wire [                  LANES*BIN_W-1:0] m_bin_index;
  wire [LANES*`MTK_DS_POWER_W-1:0] m_bin_power;
  wire [           `MTK_DS_CODE_SEL_W-1:0] code_rd_sel;

  // ==========================================================================
  // Reset first, beats at least 16 cycles apart, any tag
  // ==========================================================================
  reg started = 1'b0;
  reg [SLOT-2:0] recent_reg;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      recent_reg <= {(SLOT - 1) {1'b0}};
    end else begin
      recent_reg <= {recent_reg[SLOT-3:0], s_valid};
    end
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (!rst_n || recent_reg != {(SLOT - 1) {1'b0}}) assume (!s_valid);
  end

  mtk_ds_fft dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_tag        (s_tag),
      .s_window     (s_window),
      .code_rd_sel  (code_rd_sel),
      .code_rd_chips(code_rd_chips),
      .m_start      (m_start),
      .m_tag        (m_tag),
      .m_energy     (m_energy),
      .m_bin_valid  (m_bin_valid),
      .m_bin_index  (m_bin_index),
      .m_bin_power  (m_bin_power)
  );

  // ==========================================================================
  // Beat history, odd halves alongside
  // ==========================================================================
  reg  [SPAN:1] history_reg;
  reg  [SPAN:1] odd_reg;
  wire [SPAN:0] history = {history_reg, s_valid};
  wire [`MTK_SIDX_W-1:0] s_index = s_tag[`MTK_TAG_SIDX];
  wire [SPAN:0] odd = {odd_reg, !s_index[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      history_reg <= {SPAN{1'b0}};
    end else begin
      history_reg <= history[SPAN-1:0];
    end
    odd_reg <= odd[SPAN-1:0];
  end

  // ==========================================================================
  // Stream stages: one beat each for exactly 16 cycles, tau in order
  // ==========================================================================
  function stage_ok;
    input [CTL_W-1:0] ctl;
    input integer start;
    integer age;
    begin
      stage_ok = (ctl[CTL_VALID] == |history[start+:SLOT]);
      for (age = 0; age < SLOT; age = age + 1) begin
        if (history[start+age]) begin
          stage_ok = stage_ok && (ctl[CTL_TAU_LSB+:TAU_W] == age) && (ctl[CTL_ODD] == odd[start+age]);
        end
      end
    end
  endfunction

  // ==========================================================================
  // One beat picked: its tag at m_start, each kept bin once in its window
  // ==========================================================================
  // Watched bin, held after the first cycle
  reg [BIN_W-1:0] bin_reg;

  always @(posedge clk) begin
    bin_reg <= bin;
  end

  always @(*) begin
    if (started) assume (bin == bin_reg);
  end

  reg             tracked_reg;
  reg [AGE_W-1:0] age_reg;
  reg [`MTK_DS_TAG_W-1:0] tag_reg;
  reg             tracked_odd_reg;
  reg [      1:0] count_reg;
  integer         lane;
  reg [      2:0] hits;

  always @(*) begin
    hits = 3'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (m_bin_valid[lane] && m_bin_index[lane*BIN_W+:BIN_W] == bin) hits = hits + 3'd1;
    end
  end

  wire in_window = tracked_reg && (age_reg > FFT_LAT) && (age_reg <= SPAN);
  wire [3:0] total = {2'b00, count_reg} + {1'b0, hits};
  wire kept = ($signed(bin) >= -BIN_MAX) && ($signed(bin) <= BIN_MAX) && (bin[0] == tracked_odd_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_reg <= 1'b0;
    end else if (!tracked_reg && s_valid && pick) begin
      tracked_reg     <= 1'b1;
      age_reg         <= 1;
      tag_reg         <= s_tag;
      tracked_odd_reg <= !s_index[0];
      count_reg       <= 2'd0;
    end else if (tracked_reg) begin
      age_reg <= age_reg + 1'b1;
      if (in_window) count_reg <= total[1:0];
      if (age_reg == SPAN) tracked_reg <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      // every stage holds one beat for exactly 16 cycles, in order
      assert (dut.select_active_reg == |history[1+:SLOT]);
      assert (stage_ok(dut.point_ctl, dut.SELECT_START + 1));
      assert (stage_ok(dut.a_ctl, dut.A_START));
      assert (stage_ok(dut.s1_ctl, dut.S1_START));
      assert (stage_ok(dut.t1_ctl, dut.T1_START));
      assert (stage_ok(dut.wide_ctl, dut.WIDE_START));
      assert (stage_ok(dut.s2_ctl, dut.S2_START));
      assert (stage_ok(dut.t2_ctl, dut.T2_START));
      assert (stage_ok(dut.narrow_ctl, dut.NARROW_START));
      assert (stage_ok(dut.x_ctl, dut.X_START));

      // m_start at the fixed latency with the beat's tag
      if (tracked_reg) assert (age_reg >= 1 && age_reg <= SPAN && history[age_reg]);
      if (tracked_reg) assert (tracked_odd_reg == odd[age_reg]);
      assert (m_start == history[FFT_LAT]);
      if (tracked_reg && age_reg == FFT_LAT) assert (m_start && m_tag == tag_reg);

      // bins only in the 16 cycles after m_start, each kept bin exactly once
      assert ((m_bin_valid == {LANES{1'b0}}) || |history[FFT_LAT+1+:SLOT]);
      if (in_window) assert (total <= 4'd1);
      if (tracked_reg && age_reg == SPAN) assert (total == (kept ? 4'd1 : 4'd0));
    end
  end

endmodule
