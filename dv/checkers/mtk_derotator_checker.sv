// ============================================================================
// mtk_derotator_checker.sv : assertions of the carrier NCO and derotator
// ============================================================================
`include "mtk_defs.vh"

module mtk_derotator_checker #(
    parameter TAG_W = `MTK_TAG_W
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_valid,
    input wire [      TAG_W-1:0] s_tag,
    input wire [`MTK_SIDE_W-1:0] s_side,
    input wire                   fll_rd_en,
    input wire [  `MTK_CH_W-1:0] fll_rd_channel,
    input wire                   m_valid,
    input wire [      TAG_W-1:0] m_tag,
    input wire [`MTK_SIDE_W-1:0] m_side,
    input wire                   history_check,
    input wire                   fll_due,
    input wire                   fll_present,
    input wire                   freq_check,
    input wire [           17:0] freq_new,
    input wire                   bank_rd_en,
    input wire                   bank_wr_en
);

  localparam LATENCY = 6;
  localparam WRITE_DELAY = 3;
  localparam signed [17:0] FREQ_LIMIT = 18'sd98304;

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

  wire [9:0] side_in = s_side[`MTK_SIDE_CLIP:0];
  wire [9:0] side_out = m_side[`MTK_SIDE_CLIP:0];
  wire history_read_ok = (fll_rd_en == s_valid) &&
      (!s_valid || fll_rd_channel == s_tag[`MTK_TAG_CH]);
  wire signed [17:0] freq_signed = freq_new;
  wire freq_in_limit = (freq_signed <= FREQ_LIMIT) && (freq_signed >= -FREQ_LIMIT);

  // At most one sample in any 16 cycles
  a_slot_spacing :
  assert property (s_valid |=> !s_valid [* 15])
  else $error("mtk_derotator: s_valid closer than 16 cycles at %0t", $time);

  // Fixed latency, tag and side band handed on
  a_latency :
  assert property (settled |-> m_valid == $past(s_valid, LATENCY))
  else $error("mtk_derotator: m_valid not %0d cycles after s_valid at %0t", LATENCY, $time);

  a_tag :
  assert property (m_valid |-> m_tag == $past(s_tag, LATENCY))
  else $error("mtk_derotator: tag not handed on at %0t", $time);

  a_side :
  assert property (m_valid |-> side_out == $past(side_in, LATENCY))
  else $error("mtk_derotator: RSSI, SQ or CLIP not handed on at %0t", $time);

  // History read with the sample, for its channel
  a_history_read :
  assert property (history_read_ok)
  else $error("mtk_derotator: history not read with the sample at %0t", $time);

  // With GEN matching, no skip and n >= 3 unless counting, the row holds the
  // entry of n - 3
  a_history_entry :
  assert property (history_check && fll_due |-> fll_present)
  else $error("mtk_derotator: history row lacks the entry of sample n - 3 at %0t", $time);

  // Frequency word within the specification's limit
  a_freq_limit :
  assert property (freq_check |-> freq_in_limit)
  else $error("mtk_derotator: frequency word %0d beyond the limit at %0t", freq_signed, $time);

  // Row written back within the slot
  a_write_back :
  assert property (bank_rd_en |-> ##WRITE_DELAY bank_wr_en)
  else $error("mtk_derotator: row not written back at %0t", $time);

  a_no_stray_write :
  assert property (bank_wr_en |-> $past(bank_rd_en, WRITE_DELAY))
  else $error("mtk_derotator: write without a read at %0t", $time);

endmodule

bind mtk_derotator mtk_derotator_checker #(
    .TAG_W(TAG_W)
) u_derotator_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_tag         (s_tag),
    .s_side        (s_side),
    .fll_rd_en     (fll_rd_en),
    .fll_rd_channel(fll_rd_channel),
    .m_valid       (m_valid),
    .m_tag         (m_tag),
    .m_side        (m_side),
    .history_check (pipe_reg[1]),
    .fll_due       (fll_due),
    .fll_present   (fll_present),
    .freq_check    (pipe_reg[2]),
    .freq_new      (freq_new),
    .bank_rd_en    (s_valid),
    .bank_wr_en    (pipe_reg[3])
);
