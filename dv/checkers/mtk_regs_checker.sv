// ============================================================================
// mtk_regs_checker.sv : APB4 timing and register store checks
// ============================================================================
module mtk_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] prdata,
    input logic        irq
);

  localparam MAX_WAIT_STATES = 9;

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
  // Wait states
  // ==========================================================================
  // Cycles of the access phase without pready, counted from the first cycle
  // of the access phase or the first cycle after reset
  int waited;

  always @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) begin
      waited <= 0;
    end else begin
      waited <= waited + 1;
    end
  end

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && waited == MAX_WAIT_STATES |-> pready)
  else $error("regs: no pready after %0d wait states", MAX_WAIT_STATES);

  a_min_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready |-> waited >= 2)
  else $error("regs: completion with fewer than 2 wait states");

endmodule

module mtk_regs_store_checker #(
    parameter NUM_CHANNELS = 128
) (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] phase,
    input logic       cfg_rd_valid,
    input logic       in_ovr_valid,
    input logic       page_ovr_valid,
    input logic       crc_fail_valid,
    input logic       abort_valid,
    input logic       st_valid,
    input logic       event_valid,
    input logic       event_take,
    input logic [1:0] status_count,
    input logic       status_take,
    input logic       sweep,
    input logic [7:0] defer_count,
    input logic       row_write,
    input logic       apb_op,
    input logic       ts_valid,
    input logic       track_valid,
    input logic       track_take,
    input logic       clear_valid
);

  localparam MAX_DEFER = 240;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  // The context engine raises cfg_rd_valid at its own phase 2, so the two
  // phase counts are equal whenever a beat is taken.
  a_phase_equal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rd_valid |-> phase == 4'd2)
  else $error("regs_store: cfg_rd_valid at store phase %0d", phase);

  a_phase_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> phase == 4'd0)
  else $error("regs_store: phase not 0 in the first cycle after reset");

  a_apb_op_phase :
  assert property (@(posedge clk) disable iff (!rst_n) apb_op |-> phase == 4'd5 || phase == 4'd13)
  else $error("regs_store: APB op at phase %0d", phase);

  // ==========================================================================
  // Port timing
  // ==========================================================================
  a_in_ovr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) in_ovr_valid |-> phase != 4'd2)
  else $error("regs_store: input overrun strobed in phase 2");

  a_event_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_ovr_valid || crc_fail_valid || abort_valid |-> phase == 4'd1)
  else $error("regs_store: frame output event at phase %0d", phase);

  a_ts_phase :
  assert property (@(posedge clk) disable iff (!rst_n) ts_valid |-> phase == 4'd8)
  else $error("regs_store: tracking status at phase %0d", phase);

  // Table-write clears at phase 3, CODE-change clears in R + 1 of an APB op
  a_clear_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid |-> phase == 4'd3 || phase == 4'd6 || phase == 4'd14)
  else $error("regs_store: clear request at phase %0d", phase);

  a_event_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({page_ovr_valid, crc_fail_valid, abort_valid}))
  else $error("regs_store: two frame output events in one cycle");

  // ==========================================================================
  // Holding registers and deferred overruns
  // ==========================================================================
  a_event_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_ovr_valid || crc_fail_valid || abort_valid |-> !event_valid || event_take)
  else $error("regs_store: frame output event holding register overwritten");

  a_status_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_valid |-> status_count < 2'd2 || status_take)
  else $error("regs_store: status holding store overwritten");

  a_track_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) ts_valid |-> !track_valid || track_take)
  else $error("regs_store: tracking status holding register overwritten");

  a_defer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> defer_count <= MAX_DEFER)
  else $error("regs_store: deferred overrun count %0d above %0d", defer_count, MAX_DEFER);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_status_full :
  cover property (@(posedge clk) disable iff (!rst_n) status_count == 2'd2);

  c_defer_deep :
  cover property (@(posedge clk) disable iff (!rst_n) sweep && defer_count >= 8'd15);

  c_track_op :
  cover property (@(posedge clk) disable iff (!rst_n) track_take);

  c_table_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear_valid && phase == 4'd3);

  c_row_write :
  cover property (@(posedge clk) disable iff (!rst_n) row_write);

endmodule

bind mtk_regs mtk_regs_checker u_regs_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr),
    .prdata (s_apb_prdata),
    .irq    (irq)
);

bind mtk_regs_store mtk_regs_store_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_regs_store_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase_reg),
    .cfg_rd_valid  (cfg_rd_valid),
    .in_ovr_valid  (in_ovr_valid),
    .page_ovr_valid(page_ovr_valid),
    .crc_fail_valid(crc_fail_valid),
    .abort_valid   (abort_valid),
    .st_valid      (st_valid),
    .event_valid   (event_valid_reg),
    .event_take    (event_take),
    .status_count  (status_count_reg),
    .status_take   (status_take),
    .sweep         (phase_sweep),
    .defer_count   (defer_count),
    .row_write     (write_en_reg),
    .apb_op        (apb_op),
    .ts_valid      (ts_valid),
    .track_valid   (track_valid_reg),
    .track_take    (track_take),
    .clear_valid   (clear_valid)
);
