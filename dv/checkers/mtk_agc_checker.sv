// ============================================================================
// mtk_agc_checker.sv : assertions of the AGC
// ============================================================================
`include "mtk_defs.vh"

module mtk_agc_checker #(
    parameter TAG_W = `MTK_TAG_W
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_valid,
    input wire [      TAG_W-1:0] s_tag,
    input wire [  `MTK_IN_W-1:0] s_i,
    input wire [  `MTK_IN_W-1:0] s_q,
    input wire                   m_valid,
    input wire [      TAG_W-1:0] m_tag,
    input wire [`MTK_SIDE_W-1:0] m_side,
    input wire [ `MTK_AGC_W-1:0] m_i,
    input wire [ `MTK_AGC_W-1:0] m_q,
    input wire                   blank,
    input wire                   bank_rd_en,
    input wire                   bank_wr_en,
    input wire                   freeze,
    input wire                   sum_kept,
    input wire                   sum_carry,
    input wire                   row_frozen
);

  localparam LATENCY = 8;
  localparam WRITE_DELAY = 6;
  localparam CODE_MAX = 191;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Cycles since reset ended, saturating
  reg [3:0] up_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      up_count_reg <= 4'd0;
    end else if (up_count_reg != 4'd15) begin
      up_count_reg <= up_count_reg + 4'd1;
    end
  end

  wire settled = (up_count_reg >= LATENCY);

  wire clip_in = (s_i == 12'h7FF) || (s_i == 12'h800) || (s_q == 12'h7FF) || (s_q == 12'h800);
  wire clip_out = m_side[`MTK_SIDE_CLIP];
  wire in_range = ($signed(m_i) >= -2047) && ($signed(m_q) >= -2047);
  wire zero_out = (m_i == 12'd0) && (m_q == 12'd0);

  // At most one sample in any 16 cycles
  a_slot_spacing :
  assert property (s_valid |=> !s_valid [* 15])
  else $error("mtk_agc: s_valid closer than 16 cycles at %0t", $time);

  // Fixed latency, tag handed on
  a_latency :
  assert property (settled |-> m_valid == $past(s_valid, LATENCY))
  else $error("mtk_agc: m_valid not %0d cycles after s_valid at %0t", LATENCY, $time);

  a_tag :
  assert property (m_valid |-> m_tag == $past(s_tag, LATENCY))
  else $error("mtk_agc: tag not handed on at %0t", $time);

  // Side band: clip of this sample, no frequency
  a_clip :
  assert property (m_valid |-> clip_out == $past(clip_in, LATENCY))
  else $error("mtk_agc: CLIP does not match the input at %0t", $time);

  a_freq_zero :
  assert property (m_valid |-> m_side[`MTK_SIDE_FREQ] == 16'd0)
  else $error("mtk_agc: FREQ not zero at %0t", $time);

  // Gain code in the RSSI field, no squelch
  a_sq_zero :
  assert property (m_valid |-> !m_side[`MTK_SIDE_SQ])
  else $error("mtk_agc: SQ set at %0t", $time);

  a_code_range :
  assert property (m_valid |-> m_side[`MTK_SIDE_RSSI] <= CODE_MAX)
  else $error("mtk_agc: gain code past E = 23 at %0t", $time);

  // Saturated, and zero when blanked
  a_range :
  assert property (m_valid |-> in_range)
  else $error("mtk_agc: output below -2047 at %0t", $time);

  a_blank_zero :
  assert property (m_valid && blank |-> zero_out)
  else $error("mtk_agc: blanked sample not zero at %0t", $time);

  // Row written back within the slot
  a_write_back :
  assert property (bank_rd_en |-> ##WRITE_DELAY bank_wr_en)
  else $error("mtk_agc: row not written back at %0t", $time);

  a_no_stray_write :
  assert property (bank_wr_en |-> $past(bank_rd_en, WRITE_DELAY))
  else $error("mtk_agc: write without a read at %0t", $time);

  // Low-beat and stretch sums fit the row
  a_sum_fits :
  assert property (bank_wr_en && sum_kept |-> !sum_carry)
  else $error("mtk_agc: run sum overflows the row at %0t", $time);

  // Tracking mode: P kept, runs and stretch cleared
  a_frozen_row :
  assert property (bank_wr_en && freeze |-> row_frozen)
  else $error("mtk_agc: row changed in tracking mode at %0t", $time);

endmodule

bind mtk_agc mtk_agc_checker #(
    .TAG_W(TAG_W)
) u_agc_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_tag     (s_tag),
    .s_i       (s_i),
    .s_q       (s_q),
    .m_valid   (m_valid),
    .m_tag     (m_tag),
    .m_side    (m_side),
    .m_i       (m_i),
    .m_q       (m_q),
    .blank     (blank_reg),
    .bank_rd_en(s_valid),
    .bank_wr_en(pipe_reg[6]),
    .freeze    (freeze),
    .sum_kept  (!freeze && !load_reg && !run_full && (blank_reg || (low_reg && !attack_reg))),
    .sum_carry (run_total_reg[SUM_W]),
    .row_frozen((power_next == power_reg) && (sum_next == 0) && (run_next == 0) && !stretch_next_reg)
);
