// ============================================================================
// mtk_ds_top_checker.sv : slot cycles and event merge of Mintaka-DS
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_top_checker (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          cfg_reply,
    input wire [`MTK_DS_CODE_SEL_W-1:0] cfg_rd_code,
    input wire                          issue_valid,
    input wire [     `MTK_DS_TAG_W-1:0] issue_tag,
    input wire                          agc_valid,
    input wire                          rot_valid,
    input wire                          dec_valid,
    input wire                          flt_valid,
    input wire                          burst_valid,
    input wire                          search_valid,
    input wire                          sym_valid,
    input wire                          pll_valid,
    input wire                          track_ev_valid,
    input wire [         `MTK_EV_W-1:0] track_ev_code,
    input wire                          sync_ev_valid,
    input wire                          ts_valid,
    input wire                          st_valid
);

  // Cycles after issue, from the slot table of the microarchitecture
  localparam AGC_OUT = 8;
  localparam ROT_OUT = 14;
  localparam DEC_OUT = 18;
  localparam FILTER_OUT = 36;
  localparam TRACK_OUT = 52;
  localparam PLL_OUT = 68;
  localparam SYNC_OUT = 72;
  localparam SEARCH_OUT_MAX = `MTK_DS_SEARCH_IN + `MTK_DS_SEARCH_LAT_MAX;
  localparam HISTORY = SYNC_OUT + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Issue history
  // ==========================================================================
  // Bit k is an issue k cycles ago, known once k cycles have passed reset.
  reg  [HISTORY-1:1] issue_reg;
  reg  [HISTORY-1:1] known_reg;
  wire [HISTORY-1:0] issued = {issue_reg, issue_valid};
  wire [HISTORY-1:0] known = {known_reg, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= '0;
      known_reg <= '0;
    end else begin
      issue_reg <= issued[HISTORY-2:0];
      known_reg <= known[HISTORY-2:0];
    end
  end

  // ==========================================================================
  // Tag of the issue
  // ==========================================================================
  a_code_of_commit :
  assert property (issue_valid |-> issue_tag[`MTK_DS_TAG_CODE] == $past(cfg_rd_code) &&
                                   $past(cfg_reply))
  else $error("mtk_ds_top: CODE not that of the commit cycle at %0t", $time);

  a_thresh :
  assert property (issue_valid |->
                   issue_tag[`MTK_DS_TAG_THRESH] == issue_tag[`MTK_TAG_SQ_LEVEL])
  else $error("mtk_ds_top: THRESH differs from SQ_LEVEL at %0t", $time);

  // Every beat is a 9.6 kchip/s sample at D = 1
  a_sample_beat :
  assert property (issue_valid |-> issue_tag[`MTK_TAG_RATE] == `MTK_RATE_9K6 &&
                                   issue_tag[`MTK_TAG_DPHASE] == '0 &&
                                   issue_tag[`MTK_TAG_DSTROBE])
  else $error("mtk_ds_top: beat with RATE, DPHASE or DSTROBE of a decimated rate at %0t", $time);

  // ==========================================================================
  // One result per beat at each fixed cycle
  // ==========================================================================
  a_agc_cycle :
  assert property (known[AGC_OUT] |-> agc_valid == issued[AGC_OUT])
  else $error("mtk_ds_top: AGC result not at cycle %0d at %0t", AGC_OUT, $time);

  a_rot_cycle :
  assert property (known[ROT_OUT] |-> rot_valid == issued[ROT_OUT])
  else $error("mtk_ds_top: derotator result not at cycle %0d at %0t", ROT_OUT, $time);

  a_dec_cycle :
  assert property (known[DEC_OUT] |-> dec_valid == issued[DEC_OUT])
  else $error("mtk_ds_top: scaling result not at cycle %0d at %0t", DEC_OUT, $time);

  a_filter_cycle :
  assert property (known[FILTER_OUT] |-> flt_valid == issued[FILTER_OUT])
  else $error("mtk_ds_top: matched filter result not at cycle %0d at %0t", FILTER_OUT, $time);

  a_burst_cycle :
  assert property (known[FILTER_OUT] |-> burst_valid == issued[FILTER_OUT])
  else $error("mtk_ds_top: RSSI not at cycle %0d at %0t", FILTER_OUT, $time);

  // The tracking unit hands on a result for some beats only, always at
  // its fixed cycle, with the status strobe
  a_track_cycle :
  assert property ((sym_valid || track_ev_valid || ts_valid) |-> issued[TRACK_OUT])
  else $error("mtk_ds_top: tracking output not at cycle %0d at %0t", TRACK_OUT, $time);

  a_track_status :
  assert property (sym_valid |-> ts_valid)
  else $error("mtk_ds_top: tracking result without its status at %0t", $time);

  a_pll_cycle :
  assert property (known[PLL_OUT] |-> pll_valid == $past(sym_valid, PLL_OUT - TRACK_OUT))
  else $error("mtk_ds_top: PLL result not at cycle %0d at %0t", PLL_OUT, $time);

  a_sync_cycle :
  assert property ((sync_ev_valid || st_valid) |-> $past(pll_valid, SYNC_OUT - PLL_OUT))
  else $error("mtk_ds_top: synchronizer output not at cycle %0d at %0t", SYNC_OUT, $time);

  // Search results in beat order, one per beat, at one latency within the
  // specification's limit
  longint cycle;
  longint filter_cycle[$];
  longint search_latency;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      search_latency = -1;
      filter_cycle.delete();
    end else begin
      cycle = cycle + 1;
      if (flt_valid) filter_cycle.push_back(cycle - FILTER_OUT);
      if (search_valid) begin
        if (filter_cycle.size() == 0) begin
          $error("mtk_ds_top: search result without a beat at %0t", $time);
        end else begin
          if (search_latency < 0) search_latency = cycle - filter_cycle[0];
          if (cycle - filter_cycle[0] != search_latency) begin
            $error("mtk_ds_top: search result at cycle %0d, first at %0d, at %0t",
                   cycle - filter_cycle[0], search_latency, $time);
          end
          void'(filter_cycle.pop_front());
        end
      end
      if (filter_cycle.size() != 0 && cycle - filter_cycle[0] > SEARCH_OUT_MAX) begin
        $error("mtk_ds_top: no search result by cycle %0d at %0t", SEARCH_OUT_MAX, $time);
        void'(filter_cycle.pop_front());
      end
    end
  end

  // ==========================================================================
  // Event merge
  // ==========================================================================
  // The tracking unit raises events at phase 8 and the synchronizer at
  // phase 12, so the multiplexer onto the event port never drops one
  a_events_apart :
  assert property (!(track_ev_valid && sync_ev_valid))
  else $error("mtk_ds_top: tracking and synchronizer events in one cycle at %0t", $time);

  a_track_reacq_only :
  assert property (track_ev_valid |-> track_ev_code == `MTK_EV_REACQ)
  else $error("mtk_ds_top: tracking event other than REACQ at %0t", $time);

endmodule

bind mtk_ds_top mtk_ds_top_checker u_ds_top_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_reply     (cfg_reply_reg),
    .cfg_rd_code   (cfg_rd_code),
    .issue_valid   (issue_valid),
    .issue_tag     (issue_tag_wide),
    .agc_valid     (agc_valid),
    .rot_valid     (rot_valid),
    .dec_valid     (dec_valid),
    .flt_valid     (flt_valid),
    .burst_valid   (burst_valid),
    .search_valid  (search_valid),
    .sym_valid     (sym_valid),
    .pll_valid     (pll_valid),
    .track_ev_valid(track_ev_valid),
    .track_ev_code (track_ev_code),
    .sync_ev_valid (sync_ev_valid),
    .ts_valid      (ts_valid),
    .st_valid      (st_valid)
);
