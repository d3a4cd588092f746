// ============================================================================
// mtk_ds_fft_power.v : four-lane bin power
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_fft_power (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire [                    `MTK_DS_LANES-1:0] s_keep,
    input  wire [      `MTK_DS_LANES*`MTK_DS_BIN_W-1:0] s_index,
    input  wire [`MTK_DS_LANES*2*`MTK_DS_FFT_OUT_W-1:0] s_data,
    output wire [                    `MTK_DS_LANES-1:0] m_keep,
    output wire [      `MTK_DS_LANES*`MTK_DS_BIN_W-1:0] m_index,
    output wire [    `MTK_DS_LANES*`MTK_DS_POWER_W-1:0] m_power
);

  // ==========================================================================
  // Word lengths
  // ==========================================================================
  localparam LANES = `MTK_DS_LANES;
  localparam X_W = `MTK_DS_FFT_OUT_W;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam POWER_W = `MTK_DS_POWER_W;
  localparam SHIFT = `MTK_DS_POWER_SHIFT;
  localparam SQUARE_W = 2 * X_W - 1;
  localparam SUM_W = SQUARE_W + 1;
  localparam SHIFTED_W = SUM_W - SHIFT;
  localparam POWER_LAT = 2;

  // ==========================================================================
  // Kept lanes and their bins
  // ==========================================================================
  reg [POWER_LAT-1:0] keep_reg        [0:LANES-1];
  reg [    BIN_W-1:0] index_reg       [0:LANES-1];
  reg [    BIN_W-1:0] output_index_reg[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        if (!rst_n) begin
          keep_reg[lane] <= {POWER_LAT{1'b0}};
        end else begin
          keep_reg[lane] <= {keep_reg[lane][POWER_LAT-2:0], s_keep[lane]};
        end
      end

      always @(posedge clk) begin
        index_reg[lane]        <= s_index[lane*BIN_W+:BIN_W];
        output_index_reg[lane] <= keep_reg[lane][0] ? index_reg[lane] : {BIN_W{1'b0}};
      end

      // ======================================================================
      // Squares, then sum, shift and limit
      // ======================================================================
      wire signed [X_W-1:0] x_real = s_data[lane*2*X_W+:X_W];
      wire signed [X_W-1:0] x_imag = s_data[lane*2*X_W+X_W+:X_W];
      // A square of a signed word is never negative, so its sign bit is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*X_W-1:0] real_square = x_real * x_real;
      wire signed [2*X_W-1:0] imag_square = x_imag * x_imag;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [SQUARE_W-1:0] real_square_reg;
      reg [SQUARE_W-1:0] imag_square_reg;

      always @(posedge clk) begin
        real_square_reg <= real_square[SQUARE_W-1:0];
        imag_square_reg <= imag_square[SQUARE_W-1:0];
      end

      // Bits below the power shift are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] sum = {1'b0, real_square_reg} + {1'b0, imag_square_reg};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SHIFTED_W-1:0] shifted = sum[SUM_W-1:SHIFT];
      wire saturate = |shifted[SHIFTED_W-1:POWER_W];

      reg [POWER_W-1:0] power_reg;

      always @(posedge clk) begin
        if (!keep_reg[lane][0]) begin
          power_reg <= {POWER_W{1'b0}};
        end else if (saturate) begin
          power_reg <= {POWER_W{1'b1}};
        end else begin
          power_reg <= shifted[POWER_W-1:0];
        end
      end

      assign m_keep[lane]                   = keep_reg[lane][POWER_LAT-1];
      assign m_index[lane*BIN_W+:BIN_W]     = output_index_reg[lane];
      assign m_power[lane*POWER_W+:POWER_W] = power_reg;
    end
  endgenerate

endmodule
