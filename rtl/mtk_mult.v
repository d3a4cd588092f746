// ============================================================================
// mtk_mult.v : signed multiplier, two pipeline stages
// ============================================================================
module mtk_mult #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] p
);

  localparam P_W = A_W + B_W;
  localparam ROWS = (A_W + 1) / 2;
  localparam ROW_W = B_W + 1;

  // Each row is kept with its sign bit inverted, so that the sum needs no
  // sign extension. The rows then read 2^(ROW_W-1) high, and this constant
  // takes that off again.
  function [P_W-1:0] row_offset;
    input integer rows;
    integer index;
    begin
      row_offset = {P_W{1'b0}};
      for (index = 0; index < rows; index = index + 1) begin
        row_offset = row_offset - ({{(P_W - 1) {1'b0}}, 1'b1} << (ROW_W - 1 + 2 * index));
      end
    end
  endfunction

  localparam [P_W-1:0] OFFSET = row_offset(ROWS);

  // ==========================================================================
  // Stage 1: radix-4 Booth rows of b, digits from a
  // ==========================================================================
  wire [ 2*ROWS:0] a_digits;
  wire [ROW_W-1:0] b_once = {b[B_W-1], b};
  wire [ROW_W-1:0] b_twice = {b, 1'b0};

  // An odd width gets one more sign bit for the top digit
  generate
    if (2 * ROWS == A_W) begin : g_even
      assign a_digits = {a, 1'b0};
    end else begin : g_odd
      assign a_digits = {a[A_W-1], a, 1'b0};
    end
  endgenerate

  reg     [ROWS*ROW_W-1:0] row_next;
  reg     [      ROWS-1:0] negate_next;
  reg     [           2:0] digit;
  reg     [     ROW_W-1:0] selected;
  integer                  row;

  always @(*) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      digit = a_digits[2*row+:3];
      case (digit)
        3'b001, 3'b010: selected = b_once;
        3'b011:         selected = b_twice;
        3'b100:         selected = ~b_twice;
        3'b101, 3'b110: selected = ~b_once;
        default:        selected = {ROW_W{1'b0}};
      endcase
      row_next[row*ROW_W+:ROW_W] = {~selected[ROW_W-1], selected[ROW_W-2:0]};
      negate_next[row]           = digit[2] && (digit[1:0] != 2'b11);
    end
  end

  reg [ROWS*ROW_W-1:0] row_reg;
  reg [      ROWS-1:0] negate_reg;

  always @(posedge clk) begin
    row_reg    <= row_next;
    negate_reg <= negate_next;
  end

  // ==========================================================================
  // Stage 2: sum of the rows
  // ==========================================================================
  reg     [P_W-1:0] row_word;
  reg     [P_W-1:0] negate_word;
  reg     [P_W-1:0] sum;
  integer           term;

  always @(*) begin
    negate_word = {P_W{1'b0}};
    sum         = OFFSET;
    for (term = 0; term < ROWS; term = term + 1) begin
      row_word            = {P_W{1'b0}};
      row_word[ROW_W-1:0] = row_reg[term*ROW_W+:ROW_W];
      sum                 = sum + (row_word << (2 * term));
      negate_word[2*term] = negate_reg[term];
    end
    sum = sum + negate_word;
  end

  reg [P_W-1:0] p_reg;

  always @(posedge clk) begin
    p_reg <= sum;
  end

  assign p = p_reg;

endmodule
