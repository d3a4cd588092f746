// ============================================================================
// mtk_dd_pll_checker.sv : assertions of the decision PLL
// ============================================================================
`include "mtk_defs.vh"

module mtk_dd_pll_checker #(
    parameter TAG_W = `MTK_TAG_W
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_valid,
    input wire [      TAG_W-1:0] s_tag,
    input wire [`MTK_SIDE_W-1:0] s_side,
    input wire                   m_valid,
    input wire [      TAG_W-1:0] m_tag,
    input wire [`MTK_SIDE_W-1:0] m_side,
    input wire                   m_bit,
    input wire [`MTK_SOFT_W-1:0] m_soft,
    input wire                   m_lock,
    input wire                   m_slip,
    input wire [ `MTK_SNR_W-1:0] m_snr,
    input wire [`MTK_FREQ_W-1:0] m_freq,
    input wire                   row_wr_en,
    input wire signed [    15:0] turn_re_next,
    input wire signed [    15:0] turn_im_next,
    input wire                   outlier,
    input wire                   held,
    input wire                   amp_held,
    input wire        [    31:0] evm_old,
    input wire        [    31:0] evm_next,
    input wire        [    18:0] ref_old,
    input wire        [    18:0] ref_next,
    input wire        [    17:0] amp_old,
    input wire        [    17:0] amp_next,
    input wire        [     8:0] count_next
);

  localparam LATENCY = 16;
  localparam WRITE_DELAY = 15;

  // Input contract: one sample per slot at most
  property p_input_spacing;
    @(posedge clk) disable iff (!rst_n) s_valid |=> !s_valid [* (LATENCY - 1)];
  endproperty
  a_input_spacing :
  assert property (p_input_spacing)
  else $error("mtk_dd_pll: s_valid closer than %0d cycles at %0t", LATENCY, $time);

  // Fixed latency in both directions
  property p_latency;
    @(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_valid;
  endproperty
  a_latency :
  assert property (p_latency)
  else $error("mtk_dd_pll: no m_valid %0d cycles after s_valid at %0t", LATENCY, $time);

  property p_no_spurious_output;
    @(posedge clk) disable iff (!rst_n) m_valid |-> $past(
        s_valid, LATENCY
    );
  endproperty
  a_no_spurious_output :
  assert property (p_no_spurious_output)
  else $error("mtk_dd_pll: m_valid without s_valid at %0t", $time);

  // Tag and side band pass unchanged
  property p_tag_passes;
    @(posedge clk) disable iff (!rst_n) m_valid |-> (m_tag == $past(
        s_tag, LATENCY
    )) && (m_side == $past(
        s_side, LATENCY
    ));
  endproperty
  a_tag_passes :
  assert property (p_tag_passes)
  else $error("mtk_dd_pll: tag or side band changed at %0t", $time);

  // Outputs known, decision consistent with the soft value
  property p_known_outputs;
    @(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
        {m_bit, m_soft, m_lock, m_slip, m_snr, m_freq}
    );
  endproperty
  a_known_outputs :
  assert property (p_known_outputs)
  else $error("mtk_dd_pll: unknown output at %0t", $time);

  property p_bit_matches_soft;
    @(posedge clk) disable iff (!rst_n)
      m_valid && (m_soft != 0) |-> (m_bit == !m_soft[`MTK_SOFT_W-1]);
  endproperty
  a_bit_matches_soft :
  assert property (p_bit_matches_soft)
  else $error("mtk_dd_pll: decision and soft value disagree at %0t", $time);

  // The row goes back 15 cycles after its read, before the next sample of
  // any channel can read it
  property p_row_write;
    @(posedge clk) disable iff (!rst_n) row_wr_en |-> $past(
        s_valid, WRITE_DELAY
    );
  endproperty
  a_row_write :
  assert property (p_row_write)
  else
    $error(
        "mtk_dd_pll: row written other than %0d cycles after its read at %0t", WRITE_DELAY, $time
    );

  // A settling symbol leaves as the reset state decides it
  property p_settle_outputs;
    @(posedge clk) disable iff (!rst_n) m_valid && m_side[`MTK_SIDE_SETTLE] |->
      !m_bit && (m_soft == 0) && !m_lock && !m_slip && (m_snr == 0) &&
      (m_freq == m_side[`MTK_SIDE_FREQ]);
  endproperty
  a_settle_outputs :
  assert property (p_settle_outputs)
  else $error("mtk_dd_pll: settling symbol left with a decision or loop state at %0t", $time);

  // A slip needs tracking mode
  property p_slip_in_track;
    @(posedge clk) disable iff (!rst_n) m_valid && m_slip |-> m_tag[`MTK_TAG_TRACK];
  endproperty
  a_slip_in_track :
  assert property (p_slip_in_track)
  else $error("mtk_dd_pll: slip outside tracking mode at %0t", $time);

  // The turn averages stay within four times a sample, so they never wrap
  localparam signed [15:0] TURN_LIMIT = 16'sd16384;

  property p_turn_range;
    @(posedge clk) disable iff (!rst_n) row_wr_en |->
      (turn_re_next >= -TURN_LIMIT) && (turn_re_next < TURN_LIMIT) &&
      (turn_im_next >= -TURN_LIMIT) && (turn_im_next < TURN_LIMIT);
  endproperty
  a_turn_range :
  assert property (p_turn_range)
  else $error("mtk_dd_pll: turn average out of range at %0t", $time);

  // An outlier and the symbol after it leave the EVM average and its
  // reference, and the amplitude average when abs(Re y) is not above R
  property p_outlier_held;
    @(posedge clk) disable iff (!rst_n) row_wr_en && (outlier || held) |->
      (evm_next == evm_old) && (ref_next == ref_old) && (!amp_held || (amp_next == amp_old));
  endproperty
  a_outlier_held :
  assert property (p_outlier_held)
  else $error("mtk_dd_pll: outlier or held symbol changed V, R or A at %0t", $time);

  c_outlier :
  cover property (@(posedge clk) disable iff (!rst_n) row_wr_en && outlier);

  c_held_after_outlier :
  cover property (@(posedge clk) disable iff (!rst_n) row_wr_en && held && !outlier);

  // Before sync found the symbol count stops at 31
  localparam [8:0] ACQ_COUNT_MAX = 9'd31;

  property p_count_in_acquisition;
    @(posedge clk) disable iff (!rst_n) row_wr_en && !m_tag[`MTK_TAG_TRACK] |->
      (count_next <= ACQ_COUNT_MAX);
  endproperty
  a_count_in_acquisition :
  assert property (p_count_in_acquisition)
  else $error("mtk_dd_pll: symbol count %0d above 31 before sync found at %0t", count_next,
              $time);

endmodule

bind mtk_dd_pll mtk_dd_pll_checker #(
    .TAG_W(TAG_W)
) u_dd_pll_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid),
    .s_tag    (s_tag),
    .s_side   (s_side),
    .m_valid  (m_valid),
    .m_tag    (m_tag),
    .m_side   (m_side),
    .m_bit    (m_bit),
    .m_soft   (m_soft),
    .m_lock   (m_lock),
    .m_slip   (m_slip),
    .m_snr    (m_snr),
    .m_freq   (m_freq),
    .row_wr_en(row_wr_en),
    .turn_re_next(turn_re_next_reg),
    .turn_im_next(turn_im_next_reg),
    .outlier  (outlier_reg),
    .held     (held),
    .amp_held (amp_held),
    .evm_old  (evm_reg),
    .evm_next (evm_next_reg),
    .ref_old  (ref_reg),
    .ref_next (row_wr_data[ROW_REF_LSB+:REF_W]),
    .amp_old  (amp_reg),
    .amp_next (amp_final_reg),
    .count_next(count_next_reg)
);
