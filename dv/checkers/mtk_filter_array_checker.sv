// ============================================================================
// mtk_filter_array_checker.sv : assertions of the filter array
// ============================================================================
module mtk_filter_array_checker #(
    parameter LANES        = 6,
    parameter LATENCY      = 18,
    parameter SLOT         = 16,
    parameter ISSUE_START  = 2,
    parameter ISSUE_CYCLES = 14,
    parameter PRODUCTS     = 83,
    parameter LAG_DELAY    = 2,
    parameter LAG_W        = 20
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             m_valid,
    input wire [LANES-1:0] lane_issue,
    input wire             bank_rd_en,
    input wire             bank_wr_en,
    input wire             m_lag_valid,
    input wire [LAG_W-1:0] m_lag0,
    input wire [LAG_W-1:0] m_lag1,
    input wire [LAG_W-1:0] m_lag4,
    input wire [LAG_W-1:0] m_lag16
);

  // ==========================================================================
  // Slot history
  // ==========================================================================
  // Bit k of history is s_valid k cycles ago, bit 0 is this cycle.
  reg  [LATENCY:0] history_reg;
  reg  [LATENCY:0] known_reg;
  wire [LATENCY:0] history = {history_reg[LATENCY-1:0], s_valid};
  wire [LATENCY:0] known = {known_reg[LATENCY-1:0], 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      history_reg <= '0;
      known_reg   <= '0;
    end else begin
      history_reg <= history;
      known_reg   <= known;
    end
  end

  wire [ISSUE_CYCLES-1:0] window = history[ISSUE_START+:ISSUE_CYCLES];
  wire [SLOT-2:0] recent = history_reg[SLOT-2:0];

  // ==========================================================================
  // Input spacing and fixed latency
  // ==========================================================================
  property p_input_spacing;
    @(posedge clk) disable iff (!rst_n) s_valid |-> (recent == '0);
  endproperty
  a_input_spacing :
  assert property (p_input_spacing)
  else $error("mtk_filter_array: two inputs within %0d cycles at %0t", SLOT, $time);

  property p_latency;
    @(posedge clk) disable iff (!rst_n) known[LATENCY] |-> (m_valid == history[LATENCY]);
  endproperty
  a_latency :
  assert property (p_latency)
  else
    $error("mtk_filter_array: m_valid not exactly %0d cycles after s_valid at %0t", LATENCY, $time);

  property p_no_early_output;
    @(posedge clk) disable iff (!rst_n) !known[LATENCY] |-> !m_valid;
  endproperty
  a_no_early_output :
  assert property (p_no_early_output)
  else $error("mtk_filter_array: m_valid before any input at %0t", $time);

  // ==========================================================================
  // Multiplier issue
  // ==========================================================================
  // A lane issues only inside the window of exactly one slot, so no
  // multiplier is given two products in one cycle.
  property p_issue_in_window;
    @(posedge clk) disable iff (!rst_n) (lane_issue != '0) |-> $onehot(
        window
    );
  endproperty
  a_issue_in_window :
  assert property (p_issue_in_window)
  else $error("mtk_filter_array: lane issue outside one slot window at %0t", $time);

  // Every slot issues all of its products
  integer issue_count;
  integer lane_index;
  integer cycle_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_count = 0;
    end else begin
      if (window[0]) issue_count = 0;
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        if (lane_issue[lane_index]) issue_count = issue_count + 1;
      end
      if (window[ISSUE_CYCLES-1] && issue_count != PRODUCTS) begin
        $error("mtk_filter_array: %0d lane products in a slot, expected %0d at %0t", issue_count,
               PRODUCTS, $time);
      end
    end
  end

  // ==========================================================================
  // Line bank: two reads from s_valid, write-back within the slot
  // ==========================================================================
  property p_bank_reads;
    @(posedge clk) disable iff (!rst_n) bank_rd_en == (history[0] || history[1]);
  endproperty
  a_bank_reads :
  assert property (p_bank_reads)
  else $error("mtk_filter_array: line read outside the first two cycles at %0t", $time);

  property p_bank_writes;
    @(posedge clk) disable iff (!rst_n) bank_wr_en == (history[2] || history[3]);
  endproperty
  a_bank_writes :
  assert property (p_bank_writes)
  else $error("mtk_filter_array: line write-back out of place at %0t", $time);

  // ==========================================================================
  // Lagged samples of the carrier estimator
  // ==========================================================================
  property p_lag_timing;
    @(posedge clk) disable iff (!rst_n) known[LAG_DELAY] |-> (m_lag_valid == history[LAG_DELAY]);
  endproperty
  a_lag_timing :
  assert property (p_lag_timing)
  else
    $error("mtk_filter_array: m_lag_valid not %0d cycles after s_valid at %0t", LAG_DELAY, $time);

  // z0 comes with m_lag_valid, z1, z4 and z16 a clock later
  property p_lag_known;
    @(posedge clk) disable iff (!rst_n) m_lag_valid |-> !$isunknown(
        m_lag0
    ) ##1 !$isunknown(
        {m_lag0, m_lag1, m_lag4, m_lag16}
    );
  endproperty
  a_lag_known :
  assert property (p_lag_known)
  else $error("mtk_filter_array: unknown lagged sample at %0t", $time);

endmodule

bind mtk_filter_array mtk_filter_array_checker #(
    .LANES   (LANES),
    .PRODUCTS((BAND_EDGE != 0) ? 83 : 17)
) u_filter_array_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .m_valid    (m_valid),
    .lane_issue (lane_issue),
    .bank_rd_en (u_line.bank_rd_en),
    .bank_wr_en (u_line.bank_wr_en),
    .m_lag_valid(m_lag_valid),
    .m_lag0     (m_lag0),
    .m_lag1     (m_lag1),
    .m_lag4     (m_lag4),
    .m_lag16    (m_lag16)
);
