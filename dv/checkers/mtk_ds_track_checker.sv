// ============================================================================
// mtk_ds_track_checker.sv : assertions of the DS tracking unit
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_track_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_valid,
    input wire [   `MTK_DS_TAG_W-1:0] s_tag,
    input wire                        m_valid,
    input wire [   `MTK_DS_TAG_W-1:0] m_tag,
    input wire [     `MTK_SIDE_W-1:0] m_side,
    input wire [      `MTK_SYM_W-1:0] m_i,
    input wire [      `MTK_SYM_W-1:0] m_q,
    input wire                        ev_valid,
    input wire [       `MTK_CH_W-1:0] ev_channel,
    input wire [       `MTK_EV_W-1:0] ev_code,
    input wire [`MTK_EVENT_TGT_W-1:0] ev_index,
    input wire [      `MTK_GEN_W-1:0] ev_gen,
    input wire                        ts_valid,
    input wire [       `MTK_CH_W-1:0] ts_channel,
    input wire [ `MTK_DS_STATE_W-1:0] ts_state,
    input wire                        row_stage,
    input wire                        write_stage,
    input wire [   `MTK_DS_TAG_W-1:0] tag,
    input wire [ `MTK_DS_STATE_W-1:0] state_read,
    input wire                        pending_read,
    input wire [    `MTK_DS_HO_W-1:0] ho_row,
    input wire [ `MTK_DS_STATE_W-1:0] state_after,
    input wire                        symbol_close,
    input wire                        track_rd_en,
    input wire [       `MTK_CH_W-1:0] track_rd_addr,
    input wire                        track_wr_en,
    input wire [       `MTK_CH_W-1:0] track_wr_addr,
    input wire                        corr_wr_en,
    input wire [       `MTK_CH_W-1:0] corr_wr_addr,
    input wire                        hist_wr_en,
    input wire [       `MTK_CH_W-1:0] hist_wr_addr,
    input wire                        fll_rd_en,
    input wire [       `MTK_CH_W-1:0] fll_rd_channel,
    input wire [                27:0] floor_next,
    input wire [                95:0] arms_next,
    input wire [                27:0] energy_next,
    input wire [                87:0] sums_next,
    input wire [               202:0] est_next
);

  localparam LATENCY = 16;
  localparam WRITE_BACK = 15;

  wire [`MTK_SIDX_W-1:0] sample_index = tag[`MTK_TAG_SIDX];
  wire [`MTK_IDX_W-1:0] m_index = m_tag[`MTK_TAG_IDX];
  wire restart = tag[`MTK_TAG_CLR] || tag[`MTK_TAG_REACQ];
  wire idle_due = (state_after == `MTK_DS_ST_SEARCH) && (sample_index[7:0] == `MTK_DS_IDLE_SIDX);
  wire symbol_due = (state_after != `MTK_DS_ST_SEARCH) && symbol_close;

  // ==========================================================================
  // Slot and latency
  // ==========================================================================
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |=> !s_valid [* 15])
  else $error("mtk_ds_track: s_valid closer than 16 cycles at %0t", $time);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, LATENCY))
  else $error("mtk_ds_track: m_valid not %0d cycles after s_valid at %0t", LATENCY, $time);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_tag == $past(s_tag, LATENCY))
  else $error("mtk_ds_track: tag not handed on at %0t", $time);

  a_known_output :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_valid, ev_valid}
  ) && (!m_valid || !$isunknown(
      {m_i, m_q, m_side, ts_state}
  )))
  else $error("mtk_ds_track: unknown output at %0t", $time);

  a_status_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_valid == m_valid && (!m_valid || ts_channel == m_tag[`MTK_TAG_CH]))
  else $error("mtk_ds_track: status strobe apart from the result at %0t", $time);

  // ==========================================================================
  // One result per case
  // ==========================================================================
  // A beat hands on a result exactly when it clears or reacquires, when it
  // ends in SEARCH at SIDX[7:0] = 0xFF, or when it closes a symbol out of
  // SEARCH.
  a_result_cases :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stage |=> m_valid == (restart || idle_due || symbol_due))
  else $error("mtk_ds_track: result outside its cases at %0t", $time);

  a_restart_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && (m_tag[`MTK_TAG_CLR] || m_tag[`MTK_TAG_REACQ]) |->
      m_i == '0 && m_q == '0 && !m_side[`MTK_SIDE_SETTLE] && !m_side[`MTK_SIDE_SQ] &&
      ts_state == `MTK_DS_ST_SEARCH)
  else $error("mtk_ds_track: clear or reacquire result not zero at %0t", $time);

  a_idle_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && ts_state == `MTK_DS_ST_SEARCH |->
      m_i == '0 && m_q == '0 && !m_side[`MTK_SIDE_SETTLE] && !m_side[`MTK_SIDE_SQ])
  else $error("mtk_ds_track: nonzero result in SEARCH at %0t", $time);

  // ==========================================================================
  // Events
  // ==========================================================================
  a_event_phase :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> $past(s_valid, LATENCY))
  else $error("mtk_ds_track: event off its phase at %0t", $time);

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid |-> ev_code == `MTK_EV_REACQ && ev_channel == m_tag[`MTK_TAG_CH] &&
      ev_index == m_index[`MTK_EVENT_TGT_W-1:0] && ev_gen == m_tag[`MTK_TAG_GEN])
  else $error("mtk_ds_track: event other than REACQ of the beat at %0t", $time);

  // The symbol that abandons is handed on with SQ low
  a_event_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid |-> m_valid && !m_side[`MTK_SIDE_SQ] && ts_state != `MTK_DS_ST_SEARCH)
  else $error("mtk_ds_track: event without its closed symbol at %0t", $time);

  // ==========================================================================
  // Handoff and states
  // ==========================================================================
  // A pending flag with the beat's GEN never sees a SIDX past the due one
  wire [`MTK_SIDX_W-1:0] ho_distance = sample_index - ho_row[`MTK_DS_HO_SIDX];

  a_pending_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_stage && pending_read && ho_row[`MTK_DS_HO_GEN] == tag[`MTK_TAG_GEN] |->
      ho_distance <= `MTK_DS_HANDOFF_DELAY)
  else
    $error(
        "mtk_ds_track: pending handoff of channel %0d past its beat at %0t", tag[`MTK_TAG_CH], $time
    );

  a_track_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_stage && tag[`MTK_TAG_TRACK] && !restart |->
      state_read != `MTK_DS_ST_SEARCH && state_read != `MTK_DS_ST_PULL_IN)
  else
    $error(
        "mtk_ds_track: TRACK in the tag of channel %0d in state %0d at %0t",
        tag[`MTK_TAG_CH],
        state_read,
        $time
    );

  // ==========================================================================
  // Values within the held fields of the rows
  // ==========================================================================
  // Unsigned below 2^bits, or signed within bits
  function automatic logic below(input logic [63:0] value, input int bits);
    return (value >> bits) == '0;
  endfunction

  function automatic logic fits(input logic [63:0] value, input int width, input int bits);
    logic [63:0] top;
    top = value >> (bits - 1);
    return (top == '0) || (top == ({64{1'b1}} >> (64 - width + bits - 1)));
  endfunction

  wire arms_ok = below(arms_next[0+:32], 31) && below(arms_next[32+:32], 31) &&
      below(arms_next[64+:32], 31);
  wire first_ok = fits(sums_next[44+:22], 22, 21) && fits(sums_next[66+:22], 22, 21);
  wire est_ok = below(est_next[0+:4], 3) && fits(est_next[4+:36], 36, 35) &&
      fits(est_next[40+:36], 36, 35) && fits(est_next[76+:36], 36, 34) &&
      fits(est_next[112+:36], 36, 34);

  a_floor_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stage && symbol_close && !$isunknown(floor_next) |-> below(floor_next, 27))
  else $error("mtk_ds_track: prompt floor %0d above its field at %0t", floor_next, $time);

  a_arms_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stage && symbol_close && !$isunknown(arms_next) |-> arms_ok)
  else $error("mtk_ds_track: arm average above its field at %0t", $time);

  a_energy_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stage && !$isunknown(energy_next) |-> below(energy_next, 27))
  else $error("mtk_ds_track: energy %0d above its field at %0t", energy_next, $time);

  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stage && !$isunknown(sums_next) |-> first_ok)
  else $error("mtk_ds_track: half prompt P1 outside its field at %0t", $time);

  a_estimate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stage && !$isunknown(est_next[147:0]) |-> est_ok)
  else $error("mtk_ds_track: estimate step or sum outside its field at %0t", $time);

  // ==========================================================================
  // Banks
  // ==========================================================================
  a_track_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) track_wr_en |-> $past(
      track_rd_en, WRITE_BACK
  ) && track_wr_addr == $past(
      track_rd_addr, WRITE_BACK
  ))
  else
    $error("mtk_ds_track: track row written %0d cycles after its read at %0t", WRITE_BACK, $time);

  a_corr_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) corr_wr_en |-> $past(
      track_rd_en, WRITE_BACK
  ) && corr_wr_addr == $past(
      track_rd_addr, WRITE_BACK
  ))
  else $error("mtk_ds_track: corr row written %0d cycles after its read at %0t", WRITE_BACK, $time);

  a_history_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hist_wr_en && fll_rd_en && (fll_rd_channel == hist_wr_addr)))
  else
    $error("mtk_ds_track: history row %0d read and written together at %0t", hist_wr_addr, $time);

endmodule

bind mtk_ds_track mtk_ds_track_checker u_ds_track_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_tag         (s_tag),
    .m_valid       (m_valid),
    .m_tag         (m_tag),
    .m_side        (m_side),
    .m_i           (m_i),
    .m_q           (m_q),
    .ev_valid      (ev_valid),
    .ev_channel    (ev_channel),
    .ev_code       (ev_code),
    .ev_index      (ev_index),
    .ev_gen        (ev_gen),
    .ts_valid      (ts_valid),
    .ts_channel    (ts_channel),
    .ts_state      (ts_state),
    .row_stage     (stage[ROW_STAGE]),
    .write_stage   (stage[WRITE_STAGE]),
    .tag           (tag_reg),
    .state_read    (state_read),
    .pending_read  (pending_read_reg),
    .ho_row        (ho_rd_data),
    .state_after   (state_after),
    .symbol_close  (work),
    .track_rd_en   (s_valid),
    .track_rd_addr (s_tag[`MTK_TAG_CH]),
    .track_wr_en   (u_track_bank.wr_en),
    .track_wr_addr (u_track_bank.wr_addr),
    .corr_wr_en    (u_corr_bank.wr_en),
    .corr_wr_addr  (u_corr_bank.wr_addr),
    .hist_wr_en    (u_fll_history.wr_en),
    .hist_wr_addr  (u_fll_history.wr_addr),
    .fll_rd_en     (fll_rd_en),
    .fll_rd_channel(fll_rd_channel),
    .floor_next    (floor_next),
    .arms_next     (arms_next),
    .energy_next   (energy_next),
    .sums_next     (sums_next),
    .est_next      (est_next)
);
