// ============================================================================
// mtk_ds_cand_stream.v : bin stream, candidate looks and hypothesis best
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_cand_stream (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         first,
    input  wire [                     `MTK_DS_LANES-1:0] s_bin_valid,
    input  wire [      `MTK_DS_LANES*`MTK_DS_BIN_W-1:0] s_bin_index,
    input  wire [    `MTK_DS_LANES*`MTK_DS_POWER_W-1:0] s_bin_power,
    input  wire [                     `MTK_DS_CANDS-1:0] cand_match,
    input  wire [      `MTK_DS_CANDS*`MTK_DS_BIN_W-1:0] cand_bin,
    output wire [    `MTK_DS_CANDS*`MTK_DS_POWER_W-1:0] m_near_power,
    output wire [                  `MTK_DS_POWER_W-1:0] m_best_power,
    output wire [                    `MTK_DS_BIN_W-1:0] m_best_bin
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam LANES = `MTK_DS_LANES;
  localparam CANDS = `MTK_DS_CANDS;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam POWER_W = `MTK_DS_POWER_W;
  localparam DIFF_W = BIN_W + 1;

  // Start value of the best bin, above every kept bin, so that the first
  // kept bin replaces it even at zero power
  localparam [BIN_W-1:0] BIN_TOP = {1'b0, {(BIN_W - 1) {1'b1}}};

  // ==========================================================================
  // Lane register
  // ==========================================================================
  reg [        LANES-1:0] lane_valid_reg;
  reg [  LANES*BIN_W-1:0] lane_index_reg;
  reg [LANES*POWER_W-1:0] lane_power_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= {LANES{1'b0}};
    end else begin
      lane_valid_reg <= s_bin_valid;
    end
  end

  always @(posedge clk) begin
    lane_index_reg <= s_bin_index;
    lane_power_reg <= s_bin_power;
  end

  // ==========================================================================
  // Comparisons
  // ==========================================================================
  function [POWER_W-1:0] larger;
    input [POWER_W-1:0] a;
    input [POWER_W-1:0] b;
    begin
      larger = (b > a) ? b : a;
    end
  endfunction

  // Higher power first, then the lower bin
  function better;
    input [POWER_W-1:0] power_a;
    input [BIN_W-1:0] bin_a;
    input [POWER_W-1:0] power_b;
    input [BIN_W-1:0] bin_b;
    begin
      better = (power_a > power_b) || ((power_a == power_b) && ($signed(bin_a) < $signed(bin_b)));
    end
  endfunction

  // ==========================================================================
  // Neighbour maximum per candidate
  // ==========================================================================
  reg  [CANDS*POWER_W-1:0] near_power_reg;
  reg  [CANDS*POWER_W-1:0] near_power_next;
  reg  [      POWER_W-1:0] masked          [0:LANES-1];
  reg  [      POWER_W-1:0] pair_low;
  reg  [      POWER_W-1:0] pair_high;
  reg  [      POWER_W-1:0] held;
  reg  [       DIFF_W-1:0] diff;
  integer                  cand;
  integer                  lane;

  always @(*) begin
    near_power_next = near_power_reg;
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        diff = {lane_index_reg[lane*BIN_W+BIN_W-1], lane_index_reg[lane*BIN_W+:BIN_W]} -
               {cand_bin[cand*BIN_W+BIN_W-1], cand_bin[cand*BIN_W+:BIN_W]};
        masked[lane] = {POWER_W{1'b0}};
        if (lane_valid_reg[lane] && cand_match[cand] &&
            ($signed(diff) >= -1) && ($signed(diff) <= 1)) begin
          masked[lane] = lane_power_reg[lane*POWER_W+:POWER_W];
        end
      end
      pair_low = larger(masked[0], masked[1]);
      pair_high = larger(masked[2], masked[3]);
      held = first ? {POWER_W{1'b0}} : near_power_reg[cand*POWER_W+:POWER_W];
      near_power_next[cand*POWER_W+:POWER_W] = larger(held, larger(pair_low, pair_high));
    end
  end

  always @(posedge clk) begin
    near_power_reg <= near_power_next;
  end

  // ==========================================================================
  // Best bin of the half
  // ==========================================================================
  reg [POWER_W-1:0] best_power_reg;
  reg [  BIN_W-1:0] best_bin_reg;
  reg [POWER_W-1:0] entry_power  [0:LANES];
  reg [  BIN_W-1:0] entry_bin    [0:LANES];
  reg [POWER_W-1:0] pair_power   [0:1];
  reg [  BIN_W-1:0] pair_bin     [0:1];
  reg [POWER_W-1:0] final_power;
  reg [  BIN_W-1:0] final_bin;
  reg [POWER_W-1:0] stage_power;
  reg [  BIN_W-1:0] stage_bin;
  integer           pair;

  // An idle lane enters as zero power at the top bin and never wins. The
  // order is strict because every bin appears once, so a tree of pairs
  // finds the same bin as a scan in bin order.
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      entry_power[lane] = lane_valid_reg[lane] ? lane_power_reg[lane*POWER_W+:POWER_W] : {POWER_W{1'b0}};
      entry_bin[lane]   = lane_valid_reg[lane] ? lane_index_reg[lane*BIN_W+:BIN_W] : BIN_TOP;
    end
    entry_power[LANES] = first ? {POWER_W{1'b0}} : best_power_reg;
    entry_bin[LANES]   = first ? BIN_TOP : best_bin_reg;

    for (pair = 0; pair < 2; pair = pair + 1) begin
      if (better(entry_power[2*pair+1], entry_bin[2*pair+1], entry_power[2*pair], entry_bin[2*pair])) begin
        pair_power[pair] = entry_power[2*pair+1];
        pair_bin[pair]   = entry_bin[2*pair+1];
      end else begin
        pair_power[pair] = entry_power[2*pair];
        pair_bin[pair]   = entry_bin[2*pair];
      end
    end

    if (better(pair_power[1], pair_bin[1], pair_power[0], pair_bin[0])) begin
      stage_power = pair_power[1];
      stage_bin   = pair_bin[1];
    end else begin
      stage_power = pair_power[0];
      stage_bin   = pair_bin[0];
    end

    if (better(stage_power, stage_bin, entry_power[LANES], entry_bin[LANES])) begin
      final_power = stage_power;
      final_bin   = stage_bin;
    end else begin
      final_power = entry_power[LANES];
      final_bin   = entry_bin[LANES];
    end
  end

  always @(posedge clk) begin
    best_power_reg <= final_power;
    best_bin_reg   <= final_bin;
  end

  assign m_near_power = near_power_reg;
  assign m_best_power = best_power_reg;
  assign m_best_bin   = best_bin_reg;

endmodule
