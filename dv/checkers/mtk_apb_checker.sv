// ============================================================================
// mtk_apb_checker.sv : APB4 protocol assertions
// ============================================================================
module mtk_apb_checker #(
    parameter ADDR_W = 16
) (
    input wire              clk,
    input wire              rst_n,
    input wire              psel,
    input wire              penable,
    input wire              pwrite,
    input wire [ADDR_W-1:0] paddr,
    input wire [31:0]       pwdata,
    input wire [3:0]        pstrb,
    input wire [31:0]       prdata,
    input wire              pready,
    input wire              pslverr,
    input wire              irq
);

  // Slot phase, 0 in the first cycle after reset, and cycles of the access
  // phase so far. An access held over reset counts from that first cycle.
  logic [3:0] phase;
  logic       rst_before;
  logic [3:0] access_age;

  always @(posedge clk) begin
    rst_before <= rst_n;
    phase      <= (!rst_n || !rst_before) ? 4'd0 : phase + 4'd1;
    if (!rst_n || !rst_before || !(psel && penable) || pready) begin
      access_age <= 4'd0;
    end else if (access_age != 4'hF) begin
      access_age <= access_age + 4'd1;
    end
  end

  // Requester rules
  a_control_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({psel, penable}))
  else $error("mtk_apb_checker %m: psel or penable unknown at %0t", $time);

  a_request_known :
  assert property (@(posedge clk) psel |-> !$isunknown({pwrite, paddr, pstrb}) &&
                                           (!pwrite || !$isunknown(pwdata)))
  else $error("mtk_apb_checker %m: unknown request at %0t", $time);

  a_enable_selected :
  assert property (@(posedge clk) penable |-> psel)
  else $error("mtk_apb_checker %m: penable without psel at %0t", $time);

  a_setup_then_access :
  assert property (@(posedge clk) psel && !penable |=> psel && penable)
  else $error("mtk_apb_checker %m: setup phase not followed by access at %0t", $time);

  a_request_stable :
  assert property (@(posedge clk) psel && !(penable && pready) |=> $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("mtk_apb_checker %m: request changed before completion at %0t", $time);

  a_enable_drops :
  assert property (@(posedge clk) psel && penable && pready |=> !penable)
  else $error("mtk_apb_checker %m: penable held after completion at %0t", $time);

  // Completer rules: nothing completes in reset, and an access completes two
  // cycles after its op cycle, the first cycle at phase 5 or 13 in its access
  // phase, so with 2 to 9 wait states
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !pready && !irq)
  else $error("mtk_apb_checker %m: pready or irq high in reset at %0t", $time);

  a_completion_cycle :
  assert property (@(posedge clk) rst_n && psel && penable |-> pready == ((phase == 4'd7 ||
                                                                            phase == 4'd15) &&
                                                                           access_age >= 4'd2))
  else
    $error(
        "mtk_apb_checker %m: pready %b at phase %0d, %0d cycles into the access at %0t",
        pready,
        phase,
        access_age,
        $time
    );

  a_wait_bound :
  assert property (@(posedge clk) rst_n && psel && penable |-> access_age <= 4'd9)
  else $error("mtk_apb_checker %m: access past 9 wait states at %0t", $time);

  a_response_known :
  assert property (@(posedge clk) psel && penable && pready |-> !$isunknown(pslverr) &&
                                                               (pwrite || !$isunknown(prdata)))
  else
    $error(
        "mtk_apb_checker %m: unknown response at 0x%04h, prdata 0x%08h, pslverr %b at %0t",
        paddr,
        prdata,
        pslverr,
        $time
    );

  a_error_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("mtk_apb_checker %m: pslverr outside a completing access at %0t", $time);

  a_irq_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(irq))
  else $error("mtk_apb_checker %m: irq unknown at %0t", $time);

  // Cover points
  c_read_error :
  cover property (@(posedge clk) psel && penable && pready && pslverr && !pwrite);

  c_write_error :
  cover property (@(posedge clk) psel && penable && pready && pslverr && pwrite);

  c_partial_strobes :
  cover property (@(posedge clk) psel && penable && pready && pwrite && pstrb != 4'hF &&
                                 pstrb != 4'h0);

  c_no_strobes :
  cover property (@(posedge clk) psel && penable && pready && pwrite && pstrb == 4'h0);

  c_back_to_back :
  cover property (@(posedge clk) psel && penable && pready ##1 psel && !penable);

  // Both reset covers allow the wait states of the register RAM
  c_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && psel && !penable
                                 ##1 (psel && penable) [* 1:11] ##0 pready);

  c_held_over_reset :
  cover property (@(posedge clk) !rst_n && psel && penable
                                 ##1 (rst_n && psel && penable) [* 1:12] ##0 pready);

  c_longest_wait :
  cover property (@(posedge clk) psel && penable && pready && access_age == 4'd9);

  c_shortest_wait :
  cover property (@(posedge clk) psel && penable && pready && access_age == 4'd2);

  c_irq_raised :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

  c_irq_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) irq ##1 !irq);

endmodule

bind mtk_rx_top mtk_apb_checker #(
    .ADDR_W(`MTK_APB_ADDR_W)
) u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (s_apb_psel),
    .penable(s_apb_penable),
    .pwrite (s_apb_pwrite),
    .paddr  (s_apb_paddr),
    .pwdata (s_apb_pwdata),
    .pstrb  (s_apb_pstrb),
    .prdata (s_apb_prdata),
    .pready (s_apb_pready),
    .pslverr(s_apb_pslverr),
    .irq    (irq)
);
