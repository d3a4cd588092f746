// ============================================================================
// mtk_ds_cand_checker.sv : assertions of the code search candidates
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_cand_checker #(
    parameter NUM_CHANNELS = 128,
    parameter ADDR_W = 7,
    parameter CAND_LAT = 29,
    parameter ROW_READ = 15,
    parameter WRITE = 29,
    parameter PREP = 17,
    parameter LOOK = 18,
    parameter DECIDE = 28
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    s_start,
    input wire [               `MTK_DS_TAG_W-1:0] s_tag,
    input wire                                    m_valid,
    input wire [               `MTK_DS_TAG_W-1:0] m_tag,
    input wire                                    m_det,
    input wire [             `MTK_DS_PHASE_W-1:0] m_det_phase,
    input wire [               `MTK_DS_BIN_W-1:0] m_det_bin,
    input wire [               `MTK_DS_SUM_W-1:0] m_det_sum,
    input wire [             `MTK_DS_LOOKS_W-1:0] m_det_looks,
    input wire [             `MTK_DS_FLOOR_W-1:0] m_det_floor,
    input wire [                      CAND_LAT:1] pipe,
    input wire                                    bank_rd_en,
    input wire                                    wr_en,
    input wire [                      ADDR_W-1:0] wr_addr,
    input wire                                    eval_even,
    input wire                                    eval_odd,
    input wire                                    strong_found,
    input wire [               `MTK_DS_TAG_W-1:0] tag,
    input wire [             `MTK_DS_PHASE_W-1:0] phase,
    input wire [               `MTK_DS_CANDS-1:0] row_valid,
    input wire [`MTK_DS_CANDS*`MTK_DS_PHASE_W-1:0] row_phase,
    input wire [  `MTK_DS_CANDS*`MTK_DS_BIN_W-1:0] row_bin,
    input wire [               `MTK_DS_CANDS-1:0] snap_match,
    input wire [  `MTK_DS_CANDS*`MTK_DS_BIN_W-1:0] snap_bin,
    input wire [             `MTK_DS_FLOOR_W-1:0] floor_next,
    input wire [             `MTK_DS_POWER_W-1:0] best_power,
    input wire                                    replace,
    input wire [               `MTK_DS_CANDS-1:0] looked,
    input wire [`MTK_DS_CANDS*`MTK_DS_POWER_W-1:0] near_power,
    input wire [               `MTK_DS_CANDS-1:0] kept,
    input wire [ `MTK_DS_CANDS*`MTK_DS_SUM_W-1:0] sums,
    input wire [`MTK_DS_CANDS*`MTK_DS_LOOKS_W-1:0] looks
);

  localparam CANDS = `MTK_DS_CANDS;
  localparam PHASE_W = `MTK_DS_PHASE_W;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam HYP_W = `MTK_SIDX_W - 1;
  localparam POWER_W = `MTK_DS_POWER_W;
  localparam SUM_W = `MTK_DS_SUM_W;
  localparam LOOKS_W = `MTK_DS_LOOKS_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Cycles since reset ended, saturating
  reg [7:0] up_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      up_count_reg <= 8'd0;
    end else if (up_count_reg != 8'd255) begin
      up_count_reg <= up_count_reg + 8'd1;
    end
  end

  wire settled = (up_count_reg > CAND_LAT);

  // ==========================================================================
  // Slots, latency and tag
  // ==========================================================================
  a_slot_spacing :
  assert property (s_start |=> !s_start [* 15])
  else $error("mtk_ds_cand: s_start closer than 16 cycles at %0t", $time);

  a_latency :
  assert property (settled |-> m_valid == $past(s_start, CAND_LAT))
  else $error("mtk_ds_cand: m_valid not %0d cycles after s_start at %0t", CAND_LAT, $time);

  a_tag :
  assert property (m_valid |-> m_tag == $past(s_tag, CAND_LAT))
  else $error("mtk_ds_cand: tag not handed on at %0t", $time);

  // ==========================================================================
  // Bank: one row write per beat, within 15 cycles of the row read
  // ==========================================================================
  a_one_write :
  assert property (settled |-> wr_en == $past(s_start, WRITE))
  else $error("mtk_ds_cand: row write not %0d cycles after s_start at %0t", WRITE, $time);

  a_write_channel :
  assert property (wr_en |-> wr_addr == $past(s_tag[ADDR_W-1:0], WRITE))
  else $error("mtk_ds_cand: row written to another channel at %0t", $time);

  // A reset between the read and the write cancels the write
  a_read_to_write :
  assert property ((up_count_reg > ROW_READ) && pipe[ROW_READ] |->
                   bank_rd_en ##(WRITE - ROW_READ) (wr_en || (up_count_reg < WRITE - ROW_READ)))
  else $error("mtk_ds_cand: row not written back in time at %0t", $time);

  initial begin
    if (WRITE - ROW_READ > 15) $error("mtk_ds_cand: row write %0d cycles after its read", WRITE - ROW_READ);
  end

  // ==========================================================================
  // Early copy of the candidates agrees with the row on every looked slot
  // ==========================================================================
  reg [CANDS-1:0] copy_stale;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < CANDS; slot = slot + 1) begin
      copy_stale[slot] = row_valid[slot] && (row_phase[slot*PHASE_W+:PHASE_W] == phase) &&
                         (!snap_match[slot] || (snap_bin[slot*BIN_W+:BIN_W] != row_bin[slot*BIN_W+:BIN_W]));
    end
  end

  a_copy_current :
  assert property (pipe[PREP] && !tag[`MTK_TAG_CLR] && !tag[`MTK_TAG_REACQ] |-> copy_stale == '0)
  else $error("mtk_ds_cand: looked candidate differs from the early copy at %0t", $time);

  // ==========================================================================
  // Halves paired, no hypothesis evaluated twice, detection on an odd half
  // ==========================================================================
  wire [ADDR_W-1:0] channel = tag[ADDR_W-1:0];
  wire [`MTK_SIDX_W-1:0] index = tag[`MTK_TAG_SIDX];
  wire [HYP_W-1:0] hypothesis = index[0] ? index[`MTK_SIDX_W-1:1] : index[`MTK_SIDX_W-1:1] - 1'b1;

  reg             even_open   [0:NUM_CHANNELS-1];
  reg [HYP_W-1:0] even_hyp    [0:NUM_CHANNELS-1];
  reg             odd_seen    [0:NUM_CHANNELS-1];
  reg [HYP_W-1:0] odd_hyp     [0:NUM_CHANNELS-1];
  reg             pair_ok;
  reg             fresh_ok;
  integer         number;

  always @(*) begin
    pair_ok  = even_open[channel] && (even_hyp[channel] == hypothesis);
    fresh_ok = !odd_seen[channel] || (odd_hyp[channel] != hypothesis);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (number = 0; number < NUM_CHANNELS; number = number + 1) begin
        even_open[number] <= 1'b0;
        odd_seen[number]  <= 1'b0;
      end
    end else if (pipe[DECIDE]) begin
      even_open[channel] <= eval_even;
      even_hyp[channel]  <= hypothesis;
      if (tag[`MTK_TAG_CLR]) begin
        odd_seen[channel] <= 1'b0;
      end else if (eval_odd) begin
        odd_seen[channel] <= 1'b1;
        odd_hyp[channel]  <= hypothesis;
      end
    end
  end

  a_halves_paired :
  assert property (pipe[DECIDE] && eval_odd |-> pair_ok)
  else $error("mtk_ds_cand: odd half evaluated without its even half at %0t", $time);

  a_evaluated_once :
  assert property (pipe[DECIDE] && eval_odd |-> fresh_ok)
  else $error("mtk_ds_cand: hypothesis evaluated twice at %0t", $time);

  a_half_parity :
  assert property (pipe[DECIDE] |-> !(eval_even && eval_odd) && (!eval_even || index[0]) &&
      (!eval_odd || !index[0]))
  else $error("mtk_ds_cand: half evaluated on a beat of the other parity at %0t", $time);

  a_even_once :
  assert property (pipe[DECIDE] && eval_even |-> !even_open[channel] || (even_hyp[channel] != hypothesis))
  else $error("mtk_ds_cand: even half evaluated twice at %0t", $time);

  a_detect_on_odd :
  assert property (pipe[DECIDE + 1] && m_det |-> $past(eval_odd))
  else $error("mtk_ds_cand: detection on a beat without an evaluated odd half at %0t", $time);

  a_detect_found :
  assert property (pipe[DECIDE + 1] && m_det |-> $past(strong_found))
  else $error("mtk_ds_cand: detection without an eligible candidate at %0t", $time);

  // ==========================================================================
  // Values within the widths of the row
  // ==========================================================================
  reg [CANDS-1:0] even_wide;
  reg [CANDS-1:0] record_wide;
  integer record;

  always @(*) begin
    for (record = 0; record < CANDS; record = record + 1) begin
      even_wide[record] = looked[record] &&
          (near_power[record*POWER_W+:POWER_W] >= (1 << `MTK_DS_POWER_HELD_W));
      record_wide[record] = kept[record] &&
          ((sums[record*SUM_W+:SUM_W] >= (1 << `MTK_DS_SUM_HELD_W)) ||
           (looks[record*LOOKS_W+:LOOKS_W] == '0));
    end
  end

  a_floor_held :
  assert property (pipe[DECIDE] |-> floor_next < (1 << `MTK_DS_FLOOR_HELD_W))
  else $error("mtk_ds_cand: floor %0d above the row field at %0t", floor_next, $time);

  a_power_held :
  assert property (pipe[DECIDE] && (eval_even || replace) |-> best_power < (1 << `MTK_DS_POWER_HELD_W))
  else $error("mtk_ds_cand: bin power %0d above the row field at %0t", best_power, $time);

  a_even_held :
  assert property (pipe[LOOK] && eval_even |-> even_wide == '0)
  else $error("mtk_ds_cand: even look above the row field at %0t", $time);

  a_record_held :
  assert property (pipe[DECIDE] |-> record_wide == '0)
  else $error("mtk_ds_cand: kept candidate with a sum above its field or no look at %0t", $time);

  a_handoff_zero :
  assert property (m_valid && !m_det |-> {m_det_phase, m_det_bin, m_det_sum, m_det_looks, m_det_floor} == '0)
  else $error("mtk_ds_cand: handoff fields not zero at %0t", $time);

endmodule

bind mtk_ds_cand mtk_ds_cand_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ADDR_W      (ADDR_W),
    .CAND_LAT    (CAND_LAT),
    .ROW_READ    (ROW_READ),
    .WRITE       (WRITE),
    .PREP        (PREP),
    .LOOK        (LOOK),
    .DECIDE      (DECIDE)
) u_ds_cand_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_start     (s_start),
    .s_tag       (s_tag),
    .m_valid     (m_valid),
    .m_tag       (m_tag),
    .m_det       (m_det),
    .m_det_phase (m_det_phase),
    .m_det_bin   (m_det_bin),
    .m_det_sum   (m_det_sum),
    .m_det_looks (m_det_looks),
    .m_det_floor (m_det_floor),
    .pipe        (pipe_reg),
    .bank_rd_en  (bank_rd_en),
    .wr_en       (pipe_reg[WRITE]),
    .wr_addr     (channel),
    .eval_even   (eval_even_reg),
    .eval_odd    (eval_odd_reg),
    .strong_found(strong_found_reg),
    .tag         (tag_reg),
    .phase       (phase_reg),
    .row_valid   (cand_valid),
    .row_phase   (cand_phase),
    .row_bin     (cand_bin),
    .snap_match  (snap_match_reg),
    .snap_bin    (snap_bin_reg),
    .floor_next  (floor_next_reg),
    .best_power  (best_power_reg),
    .replace     (replace),
    .looked      (looked),
    .near_power  (near_power),
    .kept        (kept_reg),
    .sums        (sum_reg),
    .looks       (looks_reg)
);
