// ============================================================================
// mtk_regs_checker.sv : APB4 protocol and counter checks
// ============================================================================
module mtk_regs_checker #(
    parameter NUM_CHANNELS = 128
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [15:0]               paddr,
    input logic [31:0]               pwdata,
    input logic [3:0]                pstrb,
    input logic                      pready,
    input logic                      pslverr,
    input logic [31:0]               prdata,
    input logic                      irq,
    input logic [NUM_CHANNELS*16-1:0] crc_counts,
    input logic [NUM_CHANNELS*16-1:0] ovr_counts,
    input logic [NUM_CHANNELS*16-1:0] abt_counts,
    input logic [NUM_CHANNELS-1:0]   crc_clears,
    input logic [NUM_CHANNELS-1:0]   ovr_clears,
    input logic [NUM_CHANNELS-1:0]   abt_clears
);

  // ==========================================================================
  // APB4 protocol
  // ==========================================================================
  a_setup_to_access :
  assert property (@(posedge clk)
      psel && !penable |=> psel && penable && $stable(paddr) && $stable(pwrite) &&
      $stable(pwdata) && $stable(pstrb))
  else $error("regs: setup phase not followed by its access phase");

  a_access_hold :
  assert property (@(posedge clk)
      psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite) &&
      $stable(pwdata) && $stable(pstrb))
  else $error("regs: transfer changed while waiting");

  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable)
  else $error("regs: pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("regs: pslverr without pready");

  a_read_data_idle :
  assert property (@(posedge clk) !(pready && !pwrite) |-> prdata == 32'd0)
  else $error("regs: read data outside a read completion");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !irq)
  else $error("regs: pready or irq high in reset");

  // ==========================================================================
  // Counters saturate and never wrap
  // ==========================================================================
  genvar c;
  generate
    for (c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      a_crc_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !crc_clears[c] |=> crc_counts[c*16+:16] >= $past(crc_counts[c*16+:16]))
      else $error("regs: CRC_CNT of channel %0d went down", c);

      a_ovr_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !ovr_clears[c] |=> ovr_counts[c*16+:16] >= $past(ovr_counts[c*16+:16]))
      else $error("regs: OVR_CNT of channel %0d went down", c);

      a_abt_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !abt_clears[c] |=> abt_counts[c*16+:16] >= $past(abt_counts[c*16+:16]))
      else $error("regs: ABT_CNT of channel %0d went down", c);
    end
  endgenerate

endmodule

bind mtk_regs mtk_regs_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_regs_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (s_apb_psel),
    .penable   (s_apb_penable),
    .pwrite    (s_apb_pwrite),
    .paddr     (s_apb_paddr),
    .pwdata    (s_apb_pwdata),
    .pstrb     (s_apb_pstrb),
    .pready    (s_apb_pready),
    .pslverr   (s_apb_pslverr),
    .prdata    (s_apb_prdata),
    .irq       (irq),
    .crc_counts(crc_counts),
    .ovr_counts(ovr_counts),
    .abt_counts(abt_counts),
    .crc_clears(crc_clears),
    .ovr_clears(ovr_clears),
    .abt_clears(abt_clears)
);
