// ============================================================================
// mtk_ds_formal_env.sv : legal beats of the code search proofs
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_formal_env #(
    parameter NUM_CHANNELS = 2
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     valid,
    input wire [`MTK_DS_TAG_W-1:0] tag,
    output reg                     started
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam SIDX_W = `MTK_SIDX_W;
  localparam CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // ==========================================================================
  // Slot spacing
  // ==========================================================================
  reg [SLOT-2:0] recent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_reg <= {(SLOT - 1) {1'b0}};
    end else begin
      recent_reg <= {recent_reg[SLOT-3:0], valid};
    end
  end

  // ==========================================================================
  // Sample index of every channel
  // ==========================================================================
  // A channel's first beat after reset is its init clear. A clear may carry
  // any index, every other beat the channel's previous index plus one.
  reg [NUM_CHANNELS-1:0] cleared_reg;
  reg [      SIDX_W-1:0] index_reg  [0:NUM_CHANNELS-1];

  wire [`MTK_CH_W-1:0] channel = tag[`MTK_TAG_CH];
  wire [ CH_ADDR_W-1:0] row = channel[CH_ADDR_W-1:0];
  wire [   SIDX_W-1:0] index = tag[`MTK_TAG_SIDX];
  wire                 clear = tag[`MTK_TAG_CLR];
  integer              number;

  always @(posedge clk) begin
    if (!rst_n) begin
      cleared_reg <= {NUM_CHANNELS{1'b0}};
    end else if (valid) begin
      cleared_reg[row] <= 1'b1;
      index_reg[row]   <= index;
    end
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (!rst_n || recent_reg != {(SLOT - 1) {1'b0}}) assume (!valid);
    if (valid) begin
      assume ({1'b0, channel} < NUM_CHANNELS);
      if (!cleared_reg[row]) assume (clear);
      if (!clear) assume (index == index_reg[row] + 1'b1);
    end
  end

endmodule
