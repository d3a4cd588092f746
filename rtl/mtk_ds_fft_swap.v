// ============================================================================
// mtk_ds_fft_swap.v : delay commutator between FFT stages
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_fft_swap #(
    parameter WORD_W = 18,
    parameter STRIDE = 4,
    parameter CTL_W  = 6
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [               CTL_W-1:0] s_ctl,
    input  wire [`MTK_DS_LANES*WORD_W-1:0] s_data,
    output wire [               CTL_W-1:0] m_ctl,
    output wire [`MTK_DS_LANES*WORD_W-1:0] m_data
);

  // ==========================================================================
  // Exchange of the lane with one time digit
  // ==========================================================================
  // The word of lane L at beat time 4 T1 + T0 leaves in the lane of its time
  // digit (T0 for a stride of 1, T1 for 4), with that digit replaced by L,
  // SWAP_LAT cycles later. Lane L is delayed by L x STRIDE before the switch
  // and output lane L' by (3 - L') x STRIDE after it. The switch of output
  // lane L' is set by the beat time of L' x STRIDE cycles back, so beats can
  // follow one another at any spacing of 16 cycles or more.
  localparam LANES = `MTK_DS_LANES;
  localparam TAU_LSB = 1;
  localparam DIGIT_LSB = (STRIDE == 1) ? TAU_LSB : TAU_LSB + 2;
  localparam SPAN = (LANES - 1) * STRIDE;
  localparam SWAP_LAT = SPAN + 1;

  // ==========================================================================
  // Sideband history
  // ==========================================================================
  reg  [SWAP_LAT-1:0] valid_reg;
  reg  [   CTL_W-1:0] ctl_reg   [1:SWAP_LAT];
  wire [   CTL_W-1:0] ctl_at    [0:SWAP_LAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SWAP_LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[SWAP_LAT-2:0], s_ctl[0]};
    end
  end

  assign ctl_at[0] = s_ctl;

  genvar age;
  generate
    for (age = 1; age <= SWAP_LAT; age = age + 1) begin : g_history
      always @(posedge clk) begin
        ctl_reg[age] <= ctl_at[age-1];
      end
      assign ctl_at[age] = ctl_reg[age];
    end
  endgenerate

  assign m_ctl = {ctl_reg[SWAP_LAT][CTL_W-1:1], valid_reg[SWAP_LAT-1]};

  // ==========================================================================
  // Input delays
  // ==========================================================================
  wire [WORD_W-1:0] switch_in[0:LANES-1];

  genvar lane;
  genvar tap;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_input
      wire [WORD_W-1:0] word = s_data[lane*WORD_W+:WORD_W];
      if (lane == 0) begin : g_direct
        assign switch_in[lane] = word;
      end else begin : g_delayed
        reg [WORD_W-1:0] delay_reg[1:lane*STRIDE];
        always @(posedge clk) begin
          delay_reg[1] <= word;
        end
        for (tap = 2; tap <= lane * STRIDE; tap = tap + 1) begin : g_tap
          always @(posedge clk) begin
            delay_reg[tap] <= delay_reg[tap-1];
          end
        end
        assign switch_in[lane] = delay_reg[lane*STRIDE];
      end
    end
  endgenerate

  // ==========================================================================
  // Switch and output delays
  // ==========================================================================
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_output
      wire [       1:0] source = ctl_at[lane*STRIDE][DIGIT_LSB+:2];
      reg  [WORD_W-1:0] delay_reg                                  [0:(LANES-1-lane)*STRIDE];

      always @(posedge clk) begin
        delay_reg[0] <= switch_in[source];
      end

      for (tap = 1; tap <= (LANES - 1 - lane) * STRIDE; tap = tap + 1) begin : g_tap
        always @(posedge clk) begin
          delay_reg[tap] <= delay_reg[tap-1];
        end
      end

      assign m_data[lane*WORD_W+:WORD_W] = delay_reg[(LANES-1-lane)*STRIDE];
    end
  endgenerate

endmodule
