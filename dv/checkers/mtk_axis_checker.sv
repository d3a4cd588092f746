// ============================================================================
// mtk_axis_checker.sv : AXI4-Stream protocol assertions
// ============================================================================
module mtk_axis_checker #(
    parameter DATA_W            = 32,
    parameter USER_W            = 7,
    parameter KEEP_W            = DATA_W / 8,
    parameter DESIGN_IS_SOURCE  = 0,
    parameter READY_AFTER_RESET = 0,
    parameter CHECK_KEEP        = 0
) (
    input wire              clk,
    input wire              rst_n,
    input wire [DATA_W-1:0] tdata,
    input wire [USER_W-1:0] tuser,
    input wire [KEEP_W-1:0] tkeep,
    input wire              tlast,
    input wire              tvalid,
    input wire              tready
);

  // The design neither offers nor accepts a transfer in reset
  generate
    if (DESIGN_IS_SOURCE) begin : g_source_reset
      a_reset_idle :
      assert property (@(posedge clk) !rst_n |-> !tvalid)
      else $error("mtk_axis_checker %m: tvalid high in reset at %0t", $time);
    end else begin : g_sink_reset
      a_reset_idle :
      assert property (@(posedge clk) !rst_n |-> !tready)
      else $error("mtk_axis_checker %m: tready high in reset at %0t", $time);
    end
  endgenerate

  // Known handshake once reset is over
  a_valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid) && !$isunknown(tready))
  else $error("mtk_axis_checker %m: tvalid or tready unknown at %0t", $time);

  a_payload_known :
  assert property (@(posedge clk) rst_n && tvalid |-> !$isunknown(
      {tdata, tuser, tkeep, tlast}
  ))
  else $error("mtk_axis_checker %m: unknown payload with tvalid at %0t", $time);

  // tvalid holds until tready, with every payload signal stable
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("mtk_axis_checker %m: tvalid dropped before tready at %0t", $time);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      {tdata, tuser, tkeep, tlast}
  ))
  else $error("mtk_axis_checker %m: payload changed while stalled at %0t", $time);

  // The sample input is always ready from the cycle after reset ends
  generate
    if (READY_AFTER_RESET) begin : g_ready
      a_ready_after_reset :
      assert property (@(posedge clk) rst_n && $past(rst_n) |-> tready)
      else $error("mtk_axis_checker %m: tready low after reset at %0t", $time);
    end
  endgenerate

  // Only the last word of a frame may have fewer bytes, and only low bytes
  generate
    if (CHECK_KEEP) begin : g_keep
      a_keep_full :
      assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == '1)
      else $error("mtk_axis_checker %m: partial tkeep before tlast at %0t", $time);

      a_keep_low :
      assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tkeep != '0 && (
          (tkeep & (tkeep + 1'b1)) == '0))
      else $error("mtk_axis_checker %m: tkeep 0x%0h not contiguous from byte 0 at %0t", tkeep,
                  $time);
    end
  endgenerate

  // Cover points
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready ##1 tvalid && tready);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready ##1 tvalid && tready);

  c_transfer_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n ##1 tvalid && tready);

  c_offered_in_reset :
  cover property (@(posedge clk) !rst_n && tvalid ##1 rst_n ##1 tvalid && tready);

  generate
    if (CHECK_KEEP) begin : g_keep_cover
      for (genvar bytes = 1; bytes <= KEEP_W; bytes++) begin : g_bytes
        c_last_bytes :
        cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready && tlast &&
                                                            tkeep == KEEP_W'((1 << bytes) - 1));
      end
    end
  endgenerate

endmodule

bind mtk_rx_top mtk_axis_checker #(
    .DATA_W           (32),
    .USER_W           (`MTK_CH_W),
    .DESIGN_IS_SOURCE (0),
    .READY_AFTER_RESET(1),
    .CHECK_KEEP       (0)
) u_axis_in_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (s_axis_tdata),
    .tuser (s_axis_tuser),
    .tkeep (4'hF),
    .tlast (1'b0),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready)
);

bind mtk_rx_top mtk_axis_checker #(
    .DATA_W           (32),
    .USER_W           (1),
    .DESIGN_IS_SOURCE (1),
    .READY_AFTER_RESET(0),
    .CHECK_KEEP       (1)
) u_axis_out_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tdata (m_axis_tdata),
    .tuser (1'b0),
    .tkeep (m_axis_tkeep),
    .tlast (m_axis_tlast),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready)
);
