// ============================================================================
// mtk_ds_fft_checker.sv : assertions of the code search FFT
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_fft_checker #(
    parameter FFT_LAT    = 29,
    parameter WIDE_START = 20,
    parameter X_START    = 28
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_valid,
    input wire                                   select_valid,
    input wire                                   wide_valid,
    input wire                                   x_valid,
    input wire [                              3:0] x_tau,
    input wire                                   m_start,
    input wire [              `MTK_DS_TAG_W-1:0] m_tag,
    input wire [              `MTK_DS_LANES-1:0] m_bin_valid,
    input wire [`MTK_DS_LANES*`MTK_DS_BIN_W-1:0] m_bin_index
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam LANES = `MTK_DS_LANES;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam BIN_MAX = `MTK_DS_BIN_MAX;
  localparam BINS = 2 * BIN_MAX + 1;
  localparam EVEN_BINS = 2 * (BIN_MAX / 2) + 1;
  localparam ODD_BINS = 2 * ((BIN_MAX + 1) / 2);
  localparam SPAN = FFT_LAT + SLOT;
  localparam BEATS_HELD = (SPAN + SLOT) / SLOT;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Slot history
  // ==========================================================================
  // Bit k of history is s_valid k cycles ago
  reg  [SPAN:0] history_reg;
  reg  [SPAN:0] known_reg;
  wire [SPAN:0] history = {history_reg[SPAN-1:0], s_valid};
  wire [SPAN:0] known = {known_reg[SPAN-1:0], 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      history_reg <= '0;
      known_reg   <= '0;
    end else begin
      history_reg <= history;
      known_reg   <= known;
    end
  end

  wire in_window = |history[FFT_LAT+1+:SLOT];
  wire window_last = history[SPAN];

  // ==========================================================================
  // Input spacing and occupancy
  // ==========================================================================
  a_input_spacing :
  assert property (s_valid |-> (history_reg[SLOT-2:0] == '0))
  else $error("mtk_ds_fft: two beats within %0d cycles at %0t", SLOT, $time);

  // Beats from s_valid to their last bin
  a_occupancy :
  assert property ($countones(history) <= BEATS_HELD)
  else $error("mtk_ds_fft: more than %0d beats in flight at %0t", BEATS_HELD, $time);

  // Each stream stage carries one beat for exactly 16 cycles
  a_select_occupancy :
  assert property (select_valid == (|history[1+:SLOT]))
  else $error("mtk_ds_fft: point selection out of its 16 cycles at %0t", $time);

  a_swap_occupancy :
  assert property (wide_valid == (|history[WIDE_START+:SLOT]))
  else $error("mtk_ds_fft: wide swap output out of its 16 cycles at %0t", $time);

  a_output_occupancy :
  assert property (x_valid == (|history[X_START+:SLOT]))
  else $error("mtk_ds_fft: last butterfly out of its 16 cycles at %0t", $time);

  // ==========================================================================
  // Fixed latency and bin window
  // ==========================================================================
  a_start_latency :
  assert property (known[FFT_LAT] |-> (m_start == history[FFT_LAT]))
  else $error("mtk_ds_fft: m_start not exactly %0d cycles after s_valid at %0t", FFT_LAT, $time);

  a_no_early_start :
  assert property (!known[FFT_LAT] |-> !m_start)
  else $error("mtk_ds_fft: m_start before any beat at %0t", $time);

  a_bins_in_window :
  assert property ((m_bin_valid != '0) |-> in_window)
  else $error("mtk_ds_fft: bin outside the 16 cycles after m_start at %0t", $time);

  // The last butterfly carries the points of a beat in tau order
  a_output_tau :
  assert property (x_valid |-> (history[X_START] ? (x_tau == 4'd0) : (x_tau == $past(x_tau) + 4'd1)))
  else $error("mtk_ds_fft: last butterfly out of tau order at %0t", $time);

  a_control_known :
  assert property (!$isunknown({m_start, m_bin_valid}))
  else $error("mtk_ds_fft: unknown m_start or m_bin_valid at %0t", $time);

  // ==========================================================================
  // Kept bins of each beat, once each
  // ==========================================================================
  wire    [`MTK_SIDX_W-1:0] m_index = m_tag[`MTK_TAG_SIDX];
  reg     [       BINS-1:0] seen;
  reg                       odd_half;
  integer                   lane;
  integer                   bin;
  integer                   count;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen  = '0;
      count = 0;
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (m_bin_valid[lane]) begin
          bin = $signed(m_bin_index[lane*BIN_W+:BIN_W]);
          if ($isunknown(m_bin_index[lane*BIN_W+:BIN_W])) begin
            $error("mtk_ds_fft: unknown bin index in lane %0d at %0t", lane, $time);
          end else if (bin < -BIN_MAX || bin > BIN_MAX) begin
            $error("mtk_ds_fft: bin %0d outside the kept range at %0t", bin, $time);
          end else if ((bin % 2 != 0) != odd_half) begin
            $error("mtk_ds_fft: bin %0d in the wrong half at %0t", bin, $time);
          end else if (seen[bin+BIN_MAX]) begin
            $error("mtk_ds_fft: bin %0d twice in one beat at %0t", bin, $time);
          end else begin
            seen[bin+BIN_MAX] = 1'b1;
            count = count + 1;
          end
        end
      end
      if (window_last && count != (odd_half ? ODD_BINS : EVEN_BINS)) begin
        $error("mtk_ds_fft: %0d bins in a beat, expected %0d at %0t", count,
               odd_half ? ODD_BINS : EVEN_BINS, $time);
      end
      // A beat 16 cycles later starts in the last bin cycle of this one
      if (m_start) begin
        seen     = '0;
        count    = 0;
        odd_half = !m_index[0];
      end
    end
  end

endmodule

bind mtk_ds_fft mtk_ds_fft_checker #(
    .FFT_LAT   (FFT_LAT),
    .WIDE_START(WIDE_START),
    .X_START   (X_START)
) u_ds_fft_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .select_valid(select_active_reg),
    .wide_valid  (wide_ctl[CTL_VALID]),
    .x_valid     (x_ctl[CTL_VALID]),
    .x_tau       (x_tau),
    .m_start     (m_start),
    .m_tag       (m_tag),
    .m_bin_valid (m_bin_valid),
    .m_bin_index (m_bin_index)
);
