// ============================================================================
// mtk_ctx_engine_checker.sv : assertions of the context engine
// ============================================================================
`include "mtk_defs.vh"

module mtk_ctx_engine_checker #(
    parameter NUM_CHANNELS    = 128,
    parameter ADDR_W          = 7,
    parameter CLEAR_AT_COMMIT = 0
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     slot_pop,
    input wire                                     beat_valid,
    input wire [                    `MTK_CH_W-1:0] beat_channel,
    input wire                                     m_valid,
    input wire [                   `MTK_TAG_W-1:0] m_tag,
    input wire [                 NUM_CHANNELS-1:0] act_enable,
    input wire [                 `MTK_PHASE_W-1:0] phase,
    input wire                                     cfg_rd_valid,
    input wire [                    `MTK_CH_W-1:0] cfg_rd_channel,
    input wire                                     cfg_rd_enable,
    input wire [                  `MTK_RATE_W-1:0] cfg_rd_rate,
    input wire                                     cfg_wr_valid,
    input wire [                    `MTK_CH_W-1:0] cfg_wr_channel,
    input wire                                     cfg_wr_enable,
    input wire [                    `MTK_CH_W-1:0] act_rd_channel,
    input wire                                     act_rd_enable,
    input wire                                     commit,
    input wire [                       ADDR_W-1:0] commit_index,
    input wire                                     command_clear,
    input wire                                     commit_clear,
    input wire                                     event_due,
    input wire [                   `MTK_IDX_W-1:0] commit_idx,
    input wire                                     event_accept,
    input wire [                       ADDR_W-1:0] event_index,
    input wire [                    `MTK_EV_W-1:0] event_code,
    input wire [             `MTK_EVENT_TGT_W-1:0] event_low_index,
    input wire                                     clear_req_valid,
    input wire [                    `MTK_CH_W-1:0] clear_req_channel,
    input wire                                     ev_valid,
    input wire [                    `MTK_CH_W-1:0] ev_channel,
    input wire                                     clear_set_valid,
    input wire [                       ADDR_W-1:0] clear_set_index,
    input wire [                 NUM_CHANNELS-1:0] pend_init,
    input wire [                 NUM_CHANNELS-1:0] pend_discard,
    input wire [      NUM_CHANNELS*`MTK_GEN_W-1:0] gen,
    input wire [       NUM_CHANNELS*`MTK_EV_W-1:0] code,
    input wire [NUM_CHANNELS*`MTK_EVENT_TGT_W-1:0] bound
);

  localparam N = NUM_CHANNELS;
  localparam TGT_W = `MTK_EVENT_TGT_W;
  localparam IDX_W = `MTK_IDX_W;

  // Distance of a pending target from the committed IDX, section 5.1
  localparam int DISTANCE_MIN = -7;
  localparam int DISTANCE_MAX = 3;
  localparam int MERGE_LAG_MAX = 5;

  // ==========================================================================
  // Slot progress
  // ==========================================================================
  a_phase_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |=> phase == 4'd0)
  else $error("mtk_ctx_engine: phase not 0 in the first cycle after reset at %0t", $time);

  a_pop_period :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pop |-> ##16 slot_pop)
  else $error("mtk_ctx_engine: slot_pop missing 16 cycles after the last at %0t", $time);

  a_pop_once :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pop |=> !slot_pop [* 15])
  else $error("mtk_ctx_engine: two slot_pop within 16 cycles at %0t", $time);

  a_pop_phase :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pop |-> phase == 4'd0)
  else $error("mtk_ctx_engine: slot_pop off phase 0 at %0t", $time);

  // A beat of an enabled channel answering the pop is issued in its slot
  a_issue_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      slot_pop, 2
  ) && beat_valid && beat_channel < N && act_enable[beat_channel] |-> ##2 m_valid)
  else $error("mtk_ctx_engine: popped beat of channel %0d not issued at %0t", beat_channel, $time);

  a_issue_phase :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(slot_pop, 4))
  else $error("mtk_ctx_engine: issue off its slot phase at %0t", $time);

  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |=> !m_valid [* 15])
  else $error("mtk_ctx_engine: two issues within 16 cycles at %0t", $time);

  // ==========================================================================
  // Register store ports
  // ==========================================================================
  a_cfg_rd_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_rd_valid |-> phase == 4'd2 && cfg_rd_channel == beat_channel)
  else $error("mtk_ctx_engine: cfg_rd_valid at phase %0d at %0t", phase, $time);

  a_commit_after_cfg_rd :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> $past(cfg_rd_valid))
  else $error("mtk_ctx_engine: commit without its configuration read at %0t", $time);

  a_act_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_rd_enable == (act_rd_channel < N && act_enable[act_rd_channel]))
  else $error("mtk_ctx_engine: act_rd_enable of channel %0d wrong at %0t", act_rd_channel, $time);

  // ==========================================================================
  // Tag form
  // ==========================================================================
  a_clear_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_tag[`MTK_TAG_CLR] |-> m_tag[`MTK_TAG_DSTROBE] && m_tag[`MTK_TAG_SIDX] == 0)
  else $error("mtk_ctx_engine: clear beat without DSTROBE or with SIDX at %0t", $time);

  a_dstrobe_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> m_tag[`MTK_TAG_DSTROBE] == (m_tag[`MTK_TAG_DPHASE] ==
          ((m_tag[`MTK_TAG_RATE] == 2'd0) ? 2'd0 : (m_tag[`MTK_TAG_RATE] == 2'd1) ? 2'd1 : 2'd3)))
  else $error("mtk_ctx_engine: DSTROBE does not match DPHASE at %0t", $time);

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> !(m_tag[`MTK_TAG_CLR] && (m_tag[`MTK_TAG_REACQ] || m_tag[`MTK_TAG_TRACK])))
  else $error("mtk_ctx_engine: clear beat carries REACQ or TRACK at %0t", $time);

  // ==========================================================================
  // Events against a full-width shadow of every pending target
  // ==========================================================================
  // The shadow rebuilds the full IDX of an event from its 4 bits and the
  // last committed IDX of the channel, which is at most 5 beats later.
  reg [`MTK_EV_W-1:0] shadow_code[0:N-1];
  reg [IDX_W-1:0] shadow_target[0:N-1];
  reg [IDX_W-1:0] last_idx[0:N-1];
  reg [`MTK_DPHASE_W-1:0] last_dphase[0:N-1];
  reg [`MTK_RATE_W-1:0] last_rate[0:N-1];

  // Expected effect at the commit
  wire [`MTK_EV_W-1:0] pend_code = shadow_code[commit_index];
  wire [`MTK_RATE_W-1:0] rate_now = last_rate[commit_index];
  wire [`MTK_DPHASE_W-1:0] d_last = (rate_now == 2'd0) ? 2'd0 : (rate_now == 2'd1) ? 2'd1 : 2'd3;
  wire [`MTK_DPHASE_W-1:0] seq_dphase = (last_dphase[commit_index] == d_last) ? 2'd0 :
                                        last_dphase[commit_index] + 2'd1;
  wire [IDX_W-1:0] distance = commit_idx - shadow_target[commit_index];
  wire pending = !command_clear && (pend_code != `MTK_EV_NONE);
  wire due = pending && (seq_dphase == d_last) && !distance[IDX_W-1];
  wire differs = !cfg_rd_enable || (cfg_rd_rate != rate_now);

  // Event merge, after a commit of the same cycle
  wire [IDX_W-1:0] merge_last = (commit && commit_index == event_index) ? commit_idx :
                                last_idx[event_index];
  wire [TGT_W-1:0] merge_lag = merge_last[TGT_W-1:0] - event_low_index;
  wire [IDX_W-1:0] merge_index = merge_last - merge_lag;

  reg command_d;
  reg due_d;
  reg differs_d;
  reg [`MTK_EV_W-1:0] pend_code_d;
  wire [ADDR_W-1:0] tag_index = m_tag[ADDR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) shadow_code[c] <= `MTK_EV_NONE;
      command_d <= 1'b0;
      due_d <= 1'b0;
    end else begin
      if (commit) begin
        command_d              <= command_clear;
        due_d                  <= due;
        differs_d              <= differs;
        pend_code_d            <= pend_code;
        last_idx[commit_index] <= commit_idx;
        if (command_clear || due) shadow_code[commit_index] <= `MTK_EV_NONE;
      end
      if (event_accept) begin
        shadow_code[event_index]   <= event_code;
        shadow_target[event_index] <= merge_index + `MTK_EVENT_DELAY;
      end
      if (m_valid) begin
        last_dphase[tag_index] <= m_tag[`MTK_TAG_DPHASE];
        last_rate[tag_index]   <= m_tag[`MTK_TAG_RATE];
      end
    end
  end

  a_merge_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_accept && act_enable[event_index] &&
          (!pend_init[event_index] || (commit && commit_index == event_index)) |->
          merge_lag <= MERGE_LAG_MAX)
  else
    $error(
        "mtk_ctx_engine: event of channel %0d merged %0d beats after its own",
        event_index,
        merge_lag
    );

  a_target_distance :
  assert property (@(posedge clk) disable iff (!rst_n) commit && pending |-> $signed(
      distance
  ) >= DISTANCE_MIN && $signed(
      distance
  ) <= DISTANCE_MAX)
  else
    $error(
        "mtk_ctx_engine: channel %0d target at distance %0d at %0t",
        commit_index,
        $signed(
            distance
        ),
        $time
    );

  a_narrow_due :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> event_due == due)
  else
    $error(
        "mtk_ctx_engine: narrow due test %b, full %b, channel %0d at %0t",
        $sampled(
            event_due
        ),
        $sampled(
            due
        ),
        $sampled(
            commit_index
        ),
        $time
    );

  a_event_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && due_d && pend_code_d == `MTK_EV_CONFIG && differs_d |->
          m_tag[`MTK_TAG_CLR] && m_tag[`MTK_TAG_DISCARD])
  else $error("mtk_ctx_engine: CONFIG event not applied at its beat at %0t", $time);

  a_event_config_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !command_d && due_d && pend_code_d == `MTK_EV_CONFIG && !differs_d |->
          !m_tag[`MTK_TAG_CLR])
  else $error("mtk_ctx_engine: cancelled CONFIG event cleared the channel at %0t", $time);

  a_event_reacq :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !command_d |-> m_tag[`MTK_TAG_REACQ] == (due_d && pend_code_d == `MTK_EV_REACQ))
  else $error("mtk_ctx_engine: REACQ applied at the wrong beat at %0t", $time);

  a_event_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && due_d && pend_code_d == `MTK_EV_TRACK |-> m_tag[`MTK_TAG_TRACK])
  else $error("mtk_ctx_engine: TRACK event not applied at its beat at %0t", $time);

  a_clear_cause :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_tag[`MTK_TAG_CLR] |->
      command_d || (due_d && pend_code_d == `MTK_EV_CONFIG && differs_d))
  else $error("mtk_ctx_engine: clear beat without a cause at %0t", $time);

  // ==========================================================================
  // Frame condition: a channel's state changes only through its own beat,
  // clear, event or configuration
  // ==========================================================================
  // Every per-channel cause comes from that channel at the ports
  a_commit_cause :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> $past(
      beat_valid
  ) && $past(
      beat_channel
  ) == commit_index)
  else $error("mtk_ctx_engine: commit of channel %0d without its beat at %0t", commit_index, $time);

  a_clear_set_cause :
  assert property (@(posedge clk) disable iff (!rst_n) clear_set_valid |-> $past(
      clear_req_valid, 2
  ) && $past(
      clear_req_channel, 2
  ) == clear_set_index)
  else $error("mtk_ctx_engine: clear flag set without its command at %0t", $time);

  // A clear command in the commit cycle of its own channel
  wire command_meets_commit = clear_req_valid && clear_req_channel < N && commit &&
      clear_req_channel[ADDR_W-1:0] == commit_index;

  a_command_at_clearing_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_meets_commit && commit_clear |-> ##2
      (clear_set_valid && clear_set_index == $past(commit_index, 2)) == (CLEAR_AT_COMMIT == 0))
  else $error("mtk_ctx_engine: command at a clearing commit not %s at %0t",
              CLEAR_AT_COMMIT ? "dropped" : "kept", $time);

  a_command_at_plain_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_meets_commit && !commit_clear |-> ##2
      clear_set_valid && clear_set_index == $past(commit_index, 2))
  else $error("mtk_ctx_engine: command at a commit without clear not kept at %0t", $time);

  c_command_at_clearing_commit :
  cover property (@(posedge clk) disable iff (!rst_n) command_meets_commit && commit_clear);

  c_command_at_plain_commit :
  cover property (@(posedge clk) disable iff (!rst_n) command_meets_commit && !commit_clear);

  a_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_accept |-> ev_valid && ev_channel == event_index)
  else $error("mtk_ctx_engine: event accepted for another channel at %0t", $time);

  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_frame
      // The causes are written out in full in each property because a
      // generate-local wire inside $past is sampled late by Verilator.

      a_gen_frame :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && gen[c*`MTK_GEN_W+:`MTK_GEN_W] != $past(
          gen[c*`MTK_GEN_W+:`MTK_GEN_W]
      ) |-> $past(
          commit && (commit_index == c)
      ))
      else $error("mtk_ctx_engine: GEN of channel %0d changed by another channel at %0t", c, $time);

      a_code_frame :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && code[c*`MTK_EV_W+:`MTK_EV_W] != $past(
          code[c*`MTK_EV_W+:`MTK_EV_W]
      ) |-> $past(
          (commit && (commit_index == c)) || (event_accept && (event_index == c))
      ))
      else
        $error("mtk_ctx_engine: event of channel %0d changed by another channel at %0t", c, $time);

      a_bound_frame :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && bound[c*TGT_W+:TGT_W] != $past(
          bound[c*TGT_W+:TGT_W]
      ) |-> $past(
          event_accept && (event_index == c)
      ))
      else
        $error("mtk_ctx_engine: target of channel %0d changed by another channel at %0t", c, $time);

      a_clear_frame :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && pend_discard[c] != $past(
          pend_discard[c]
      ) |-> $past(
          (commit && (commit_index == c)) || (clear_set_valid && (clear_set_index == c))
      ))
      else
        $error(
            "mtk_ctx_engine: clear flag of channel %0d changed by another channel at %0t", c, $time
        );

      a_enable_frame :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && (act_enable[c] != $past(
          act_enable[c]
      ) || pend_init[c] != $past(
          pend_init[c]
      )) |-> $past(
          (commit && (commit_index == c)) ||
          (cfg_wr_valid && cfg_wr_enable && (cfg_wr_channel == c) && !act_enable[c])
      ))
      else
        $error("mtk_ctx_engine: enable of channel %0d changed by another channel at %0t", c, $time);
    end
  endgenerate

endmodule

bind mtk_ctx_engine mtk_ctx_engine_checker #(
    .NUM_CHANNELS   (NUM_CHANNELS),
    .ADDR_W         (ADDR_W),
    .CLEAR_AT_COMMIT(CLEAR_AT_COMMIT)
) u_ctx_engine_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_pop         (slot_pop),
    .beat_valid       (beat_valid),
    .beat_channel     (beat_channel),
    .m_valid          (m_valid),
    .m_tag            (m_tag),
    .act_enable       (act_enable),
    .phase            (phase_reg),
    .cfg_rd_valid     (cfg_rd_valid),
    .cfg_rd_channel   (cfg_rd_channel),
    .cfg_rd_enable    (cfg_rd_enable),
    .cfg_rd_rate      (cfg_rd_rate),
    .cfg_wr_valid     (cfg_wr_valid),
    .cfg_wr_channel   (cfg_wr_channel),
    .cfg_wr_enable    (cfg_wr_enable),
    .act_rd_channel   (act_rd_channel),
    .act_rd_enable    (act_rd_enable),
    .commit           (commit),
    .commit_index     (ch),
    .command_clear    (command_clear),
    .commit_clear     (clear),
    .event_due        (event_due),
    .commit_idx       (seq_idx),
    .event_accept     (event_accept),
    .event_index      (event_index),
    .event_code       (ev_code),
    .event_low_index  (ev_index),
    .clear_req_valid  (clear_req_valid),
    .clear_req_channel(clear_req_channel),
    .ev_valid         (ev_valid),
    .ev_channel       (ev_channel),
    .clear_set_valid  (clear_d2_valid_reg),
    .clear_set_index  (clear_d2_index_reg),
    .pend_init        (pend_init_reg),
    .pend_discard     (pend_discard_reg),
    .gen              (gen_reg),
    .code             (ev_code_reg),
    .bound            (ev_bound_reg)
);
