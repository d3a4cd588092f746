// ============================================================================
// mtk_decimator_checker.sv : assertions of the CIC decimator
// ============================================================================
`include "mtk_defs.vh"

module mtk_decimator_checker #(
    parameter TAG_W   = `MTK_TAG_W,
    parameter USE_CIC = 1
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_valid,
    input wire [      TAG_W-1:0] s_tag,
    input wire                   m_valid,
    input wire [      TAG_W-1:0] m_tag,
    input wire [`MTK_LINE_W-1:0] m_i,
    input wire [`MTK_LINE_W-1:0] m_q,
    input wire                   bank_rd_en,
    input wire                   bank_wr_en
);

  localparam LATENCY = 4;
  localparam WRITE_DELAY = 3;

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

  wire [1:0] dphase = s_tag[`MTK_TAG_DPHASE];
  wire [1:0] last_phase = (s_tag[`MTK_TAG_RATE] == `MTK_RATE_9K6) ? 2'd0 :
                          (s_tag[`MTK_TAG_RATE] == `MTK_RATE_4K8) ? 2'd1 : 2'd3;
  wire strobe = s_tag[`MTK_TAG_DSTROBE];
  wire tag_legal = (dphase <= last_phase) && (strobe == (dphase == last_phase)) &&
      (!s_tag[`MTK_TAG_CLR] || strobe);
  wire strobe_in = s_valid && strobe;
  wire in_range = ($signed(m_i) >= -511) && ($signed(m_q) >= -511);

  // At most one sample in any 16 cycles
  a_slot_spacing :
  assert property (s_valid |=> !s_valid [* 15])
  else $error("mtk_decimator: s_valid closer than 16 cycles at %0t", $time);

  // Tag consistent with the rate
  a_tag_phase :
  assert property (s_valid |-> tag_legal)
  else $error("mtk_decimator: DPHASE %0d, DSTROBE or CLR illegal at %0t", dphase, $time);

  // Without the CIC every beat is a 9.6 kbaud sample
  a_direct_rate :
  assert property (s_valid && (USE_CIC == 0) |-> s_tag[`MTK_TAG_RATE] == `MTK_RATE_9K6)
  else $error("mtk_decimator: RATE %0d without the CIC at %0t", s_tag[`MTK_TAG_RATE], $time);

  // Output exactly on the last beat of a sample, fixed latency
  a_latency :
  assert property (settled |-> m_valid == $past(strobe_in, LATENCY))
  else $error("mtk_decimator: m_valid not %0d cycles after a strobe beat at %0t", LATENCY, $time);

  a_tag :
  assert property (m_valid |-> m_tag == $past(s_tag, LATENCY))
  else $error("mtk_decimator: tag not handed on at %0t", $time);

  // Saturated output
  a_range :
  assert property (m_valid |-> in_range)
  else $error("mtk_decimator: output below -511 at %0t", $time);

  // Row written back within the slot
  a_write_back :
  assert property (bank_rd_en |-> ##WRITE_DELAY bank_wr_en)
  else $error("mtk_decimator: row not written back at %0t", $time);

  a_no_stray_write :
  assert property (bank_wr_en |-> $past(bank_rd_en, WRITE_DELAY))
  else $error("mtk_decimator: write without a read at %0t", $time);

endmodule

bind mtk_decimator mtk_decimator_checker #(
    .TAG_W  (TAG_W),
    .USE_CIC(USE_CIC)
) u_decimator_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_tag     (s_tag),
    .m_valid   (m_valid),
    .m_tag     (m_tag),
    .m_i       (m_i),
    .m_q       (m_q),
    .bank_rd_en(s_valid),
    .bank_wr_en(pipe_reg[3])
);
