// ============================================================================
// mtk_filter_clip.v : signed saturation to the output width
// ============================================================================
module mtk_filter_clip #(
    parameter IN_W  = 18,
    parameter OUT_W = 16
) (
    input  wire [ IN_W-1:0] value,
    output wire [OUT_W-1:0] clipped
);

  localparam HEAD_W = IN_W - OUT_W + 1;

  // In range when the sign and every bit above the output agree
  wire [HEAD_W-1:0] head = value[IN_W-1:OUT_W-1];
  wire              in_range = (head == {HEAD_W{1'b0}}) || (head == {HEAD_W{1'b1}});
  wire              negative = value[IN_W-1];

  wire [ OUT_W-1:0] limit = negative ? {1'b1, {(OUT_W - 1) {1'b0}}} : {1'b0, {(OUT_W - 1) {1'b1}}};

  assign clipped = in_range ? value[OUT_W-1:0] : limit;

endmodule
