// ============================================================================
// mtk_ds_fft_rotate.v : four-lane twiddle multiply with rounding
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_fft_rotate #(
    parameter IN_W  = 8,
    parameter OUT_W = 9,
    parameter CTL_W = 6
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [                       CTL_W-1:0] s_ctl,
    input  wire [        `MTK_DS_LANES*2*IN_W-1:0] s_data,
    input  wire [`MTK_DS_LANES*2*`MTK_DS_TW_W-1:0] s_twiddle,
    output wire [                       CTL_W-1:0] m_ctl,
    output wire [       `MTK_DS_LANES*2*OUT_W-1:0] m_data
);

  // ==========================================================================
  // Word lengths
  // ==========================================================================
  localparam LANES = `MTK_DS_LANES;
  localparam TW_W = `MTK_DS_TW_W;
  localparam FRAC = `MTK_DS_TW_FRAC;
  localparam PROD_W = IN_W + TW_W;
  localparam SUM_W = PROD_W + 1;
  localparam ROTATE_LAT = 2;
  localparam signed [SUM_W-1:0] HALF = {{(SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}};

  // ==========================================================================
  // Sideband, bit 0 is the valid flag
  // ==========================================================================
  reg [ROTATE_LAT-1:0] valid_reg;
  reg [     CTL_W-1:1] ctl_reg   [0:ROTATE_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ROTATE_LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[ROTATE_LAT-2:0], s_ctl[0]};
    end
  end

  always @(posedge clk) begin
    ctl_reg[0] <= s_ctl[CTL_W-1:1];
    ctl_reg[1] <= ctl_reg[0];
  end

  assign m_ctl = {ctl_reg[ROTATE_LAT-1], valid_reg[ROTATE_LAT-1]};

  // ==========================================================================
  // Lanes: four products, then sum and round
  // ==========================================================================
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [  IN_W-1:0] data_real = s_data[lane*2*IN_W+:IN_W];
      wire signed [  IN_W-1:0] data_imag = s_data[lane*2*IN_W+IN_W+:IN_W];
      wire signed [  TW_W-1:0] twiddle_real = s_twiddle[lane*2*TW_W+:TW_W];
      wire signed [  TW_W-1:0] twiddle_imag = s_twiddle[lane*2*TW_W+TW_W+:TW_W];

      reg signed  [PROD_W-1:0] real_real_reg;
      reg signed  [PROD_W-1:0] imag_imag_reg;
      reg signed  [PROD_W-1:0] real_imag_reg;
      reg signed  [PROD_W-1:0] imag_real_reg;

      always @(posedge clk) begin
        real_real_reg <= data_real * twiddle_real;
        imag_imag_reg <= data_imag * twiddle_imag;
        real_imag_reg <= data_real * twiddle_imag;
        imag_real_reg <= data_imag * twiddle_real;
      end

      // The top bits of the rounded sums are dropped; the word lengths of the
      // algorithm leave no overflow.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] sum_real = real_real_reg - imag_imag_reg + HALF;
      wire signed [SUM_W-1:0] sum_imag = real_imag_reg + imag_real_reg + HALF;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [OUT_W-1:0] out_real_reg;
      reg [OUT_W-1:0] out_imag_reg;

      always @(posedge clk) begin
        out_real_reg <= sum_real[FRAC+:OUT_W];
        out_imag_reg <= sum_imag[FRAC+:OUT_W];
      end

      assign m_data[lane*2*OUT_W+:2*OUT_W] = {out_imag_reg, out_real_reg};
    end
  endgenerate

endmodule
