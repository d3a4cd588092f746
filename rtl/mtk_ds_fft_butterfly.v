// ============================================================================
// mtk_ds_fft_butterfly.v : four-lane radix-4 butterfly
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_fft_butterfly #(
    parameter IN_W  = 6,
    parameter CTL_W = 6
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [                   CTL_W-1:0] s_ctl,
    input  wire [    `MTK_DS_LANES*2*IN_W-1:0] s_data,
    output wire [                   CTL_W-1:0] m_ctl,
    output wire [`MTK_DS_LANES*2*(IN_W+2)-1:0] m_data
);

  localparam LANES = `MTK_DS_LANES;
  localparam OUT_W = IN_W + 2;

  // ==========================================================================
  // Sideband, bit 0 is the valid flag
  // ==========================================================================
  reg             valid_reg;
  reg [CTL_W-1:1] ctl_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= s_ctl[0];
    end
  end

  always @(posedge clk) begin
    ctl_reg <= s_ctl[CTL_W-1:1];
  end

  assign m_ctl = {ctl_reg, valid_reg};

  // ==========================================================================
  // Inputs, sign-extended to the output width
  // ==========================================================================
  wire signed [OUT_W-1:0] in_real[0:LANES-1];
  wire signed [OUT_W-1:0] in_imag[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_input
      wire [IN_W-1:0] real_part = s_data[lane*2*IN_W+:IN_W];
      wire [IN_W-1:0] imag_part = s_data[lane*2*IN_W+IN_W+:IN_W];
      assign in_real[lane] = {{2{real_part[IN_W-1]}}, real_part};
      assign in_imag[lane] = {{2{imag_part[IN_W-1]}}, imag_part};
    end
  endgenerate

  // ==========================================================================
  // Butterfly, output k = sum over n of x(n) (-j)^(n k)
  // ==========================================================================
  wire signed [OUT_W-1:0] even_sum_real = in_real[0] + in_real[2];
  wire signed [OUT_W-1:0] even_sum_imag = in_imag[0] + in_imag[2];
  wire signed [OUT_W-1:0] even_diff_real = in_real[0] - in_real[2];
  wire signed [OUT_W-1:0] even_diff_imag = in_imag[0] - in_imag[2];
  wire signed [OUT_W-1:0] odd_sum_real = in_real[1] + in_real[3];
  wire signed [OUT_W-1:0] odd_sum_imag = in_imag[1] + in_imag[3];
  wire signed [OUT_W-1:0] odd_diff_real = in_real[1] - in_real[3];
  wire signed [OUT_W-1:0] odd_diff_imag = in_imag[1] - in_imag[3];

  reg [OUT_W-1:0] out_real_reg[0:LANES-1];
  reg [OUT_W-1:0] out_imag_reg[0:LANES-1];

  always @(posedge clk) begin
    out_real_reg[0] <= even_sum_real + odd_sum_real;
    out_imag_reg[0] <= even_sum_imag + odd_sum_imag;
    out_real_reg[1] <= even_diff_real + odd_diff_imag;
    out_imag_reg[1] <= even_diff_imag - odd_diff_real;
    out_real_reg[2] <= even_sum_real - odd_sum_real;
    out_imag_reg[2] <= even_sum_imag - odd_sum_imag;
    out_real_reg[3] <= even_diff_real - odd_diff_imag;
    out_imag_reg[3] <= even_diff_imag + odd_diff_real;
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_output
      assign m_data[lane*2*OUT_W+:2*OUT_W] = {out_imag_reg[lane], out_real_reg[lane]};
    end
  endgenerate

endmodule
