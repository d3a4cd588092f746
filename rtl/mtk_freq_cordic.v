// ============================================================================
// mtk_freq_cordic.v : normalising vectoring CORDIC of the carrier estimate
// ============================================================================
module mtk_freq_cordic #(
    parameter Z_W = 24
) (
    input  wire           clk,
    input  wire [Z_W-1:0] z_re,
    input  wire [Z_W-1:0] z_im,
    input  wire           norm_en,
    input  wire           scale_en,
    input  wire           start_en,
    input  wire           resume_en,
    input  wire [   16:0] resume_x,
    input  wire [   17:0] resume_y,
    input  wire [   19:0] resume_angle,
    input  wire           step_en,
    input  wire [    3:0] step_index,
    output wire [   16:0] x,
    output wire [   17:0] y,
    output wire [   19:0] angle
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam NORM_W = 16;
  localparam DATA_W = 18;
  localparam X_W = DATA_W - 1;
  localparam ANGLE_W = 20;
  localparam SHIFT_W = $clog2(Z_W);
  localparam [ANGLE_W-1:0] QUARTER = 20'd262144;
  localparam [SHIFT_W-1:0] TOP_SHIFT = Z_W - 2;

  // ==========================================================================
  // Leading sign position of both components
  // ==========================================================================
  // Without a bit that differs from the sign the shift is Z_W - 2
  reg     [SHIFT_W-1:0] lead;
  integer               k;

  always @(*) begin
    lead = {SHIFT_W{1'b0}};
    for (k = 0; k < Z_W - 1; k = k + 1) begin
      if ((z_re[k] ^ z_re[Z_W-1]) || (z_im[k] ^ z_im[Z_W-1])) begin
        lead = k[SHIFT_W-1:0];
      end
    end
  end

  reg [SHIFT_W-1:0] shift_reg;

  always @(posedge clk) begin
    if (norm_en) begin
      shift_reg <= TOP_SHIFT - lead;
    end
  end

  // ==========================================================================
  // Scaled vector, top NORM_W bits
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   Z_W-1:0] re_shifted = z_re << shift_reg;
  wire [   Z_W-1:0] im_shifted = z_im << shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [NORM_W-1:0] norm_re_reg;
  reg  [NORM_W-1:0] norm_im_reg;

  always @(posedge clk) begin
    if (scale_en) begin
      norm_re_reg <= re_shifted[Z_W-1-:NORM_W];
      norm_im_reg <= im_shifted[Z_W-1-:NORM_W];
    end
  end

  wire signed [ DATA_W-1:0] norm_re = {{(DATA_W - NORM_W) {norm_re_reg[NORM_W-1]}}, norm_re_reg};
  wire signed [ DATA_W-1:0] norm_im = {{(DATA_W - NORM_W) {norm_im_reg[NORM_W-1]}}, norm_im_reg};

  // ==========================================================================
  // Quarter turn into the right half plane
  // ==========================================================================
  reg signed  [ DATA_W-1:0] start_x;
  reg signed  [ DATA_W-1:0] start_y;
  reg         [ANGLE_W-1:0] start_angle;

  always @(*) begin
    start_x     = norm_re;
    start_y     = norm_im;
    start_angle = {ANGLE_W{1'b0}};
    if (norm_re < 0) begin
      if (norm_im >= 0) begin
        start_x     = norm_im;
        start_y     = -norm_re;
        start_angle = QUARTER;
      end else begin
        start_x     = -norm_im;
        start_y     = norm_re;
        start_angle = -QUARTER;
      end
    end
  end

  // ==========================================================================
  // Arctangents, units of pi 2^-19
  // ==========================================================================
  function [ANGLE_W-1:0] arctangent;
    input [3:0] index;
    begin
      case (index)
        4'd0:    arctangent = 20'd131072;
        4'd1:    arctangent = 20'd77376;
        4'd2:    arctangent = 20'd40884;
        4'd3:    arctangent = 20'd20753;
        4'd4:    arctangent = 20'd10417;
        4'd5:    arctangent = 20'd5213;
        4'd6:    arctangent = 20'd2607;
        4'd7:    arctangent = 20'd1304;
        4'd8:    arctangent = 20'd652;
        4'd9:    arctangent = 20'd326;
        4'd10:   arctangent = 20'd163;
        4'd11:   arctangent = 20'd81;
        4'd12:   arctangent = 20'd41;
        4'd13:   arctangent = 20'd20;
        4'd14:   arctangent = 20'd10;
        default: arctangent = 20'd5;
      endcase
    end
  endfunction

  // ==========================================================================
  // One vectoring iteration per cycle
  // ==========================================================================
  // x never goes negative after the quarter turn, so the row keeps it
  // without its sign bit.
  reg signed  [ DATA_W-1:0] x_reg;
  reg signed  [ DATA_W-1:0] y_reg;
  reg         [ANGLE_W-1:0] angle_reg;

  wire                      down = !y_reg[DATA_W-1];
  wire signed [ DATA_W-1:0] x_shift = x_reg >>> step_index;
  wire signed [ DATA_W-1:0] y_shift = y_reg >>> step_index;
  wire        [ANGLE_W-1:0] atan_step = arctangent(step_index);

  always @(posedge clk) begin
    if (start_en) begin
      x_reg     <= start_x;
      y_reg     <= start_y;
      angle_reg <= start_angle;
    end else if (resume_en) begin
      x_reg     <= {1'b0, resume_x};
      y_reg     <= resume_y;
      angle_reg <= resume_angle;
    end else if (step_en) begin
      x_reg     <= down ? x_reg + y_shift : x_reg - y_shift;
      y_reg     <= down ? y_reg - x_shift : y_reg + x_shift;
      angle_reg <= down ? angle_reg + atan_step : angle_reg - atan_step;
    end
  end

  assign x     = x_reg[X_W-1:0];
  assign y     = y_reg;
  assign angle = angle_reg;

endmodule
