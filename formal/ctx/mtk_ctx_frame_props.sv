// ============================================================================
// mtk_ctx_frame_props.sv : frame conditions of the context engine entries
// ============================================================================
`include "mtk_defs.vh"

module mtk_ctx_frame_props #(
    parameter NUM_CHANNELS = 4,
    parameter ADDR_W       = 2
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     commit,
    input wire [                       ADDR_W-1:0] commit_index,
    input wire                                     event_accept,
    input wire [                       ADDR_W-1:0] event_index,
    input wire                                     clear_set_valid,
    input wire [                       ADDR_W-1:0] clear_set_index,
    input wire                                     entry_wr_en,
    input wire [                       ADDR_W-1:0] entry_wr_index,
    input wire                                     cfg_wr_valid,
    input wire [                    `MTK_CH_W-1:0] cfg_wr_channel,
    input wire                                     cfg_wr_enable,
    input wire [                 NUM_CHANNELS-1:0] act_enable,
    input wire [     NUM_CHANNELS*`MTK_RATE_W-1:0] act_rate,
    input wire [                 NUM_CHANNELS-1:0] pend_init,
    input wire [                 NUM_CHANNELS-1:0] pend_discard,
    input wire [      NUM_CHANNELS*`MTK_GEN_W-1:0] gen,
    input wire [       NUM_CHANNELS*`MTK_EV_W-1:0] code,
    input wire [NUM_CHANNELS*`MTK_EVENT_TGT_W-1:0] bound,
    // Causes seen at the ports
    input wire                                     beat_take,
    input wire [                    `MTK_CH_W-1:0] beat_channel,
    input wire                                     clear_req_valid,
    input wire [                    `MTK_CH_W-1:0] clear_req_channel,
    input wire                                     ev_valid,
    input wire [                    `MTK_CH_W-1:0] ev_channel
);

  // Channel 0 is the observed channel
  localparam RATE_W = `MTK_RATE_W;
  localparam GEN_W = `MTK_GEN_W;
  localparam EV_W = `MTK_EV_W;
  localparam TGT_W = `MTK_EVENT_TGT_W;

  reg              past_valid = 1'b0;
  reg              prev_commit;
  reg              prev_event;
  reg              prev_clear_set;
  reg              prev_enable_now;
  reg              prev_act_enable;
  reg [RATE_W-1:0] prev_act_rate;
  reg              prev_pend_init;
  reg              prev_pend_discard;
  reg [ GEN_W-1:0] prev_gen;
  reg [  EV_W-1:0] prev_code;
  reg [ TGT_W-1:0] prev_bound;

  // Port-level causes of channel 0, two cycles of clear delay
  reg              beat_seen;
  reg              clear_seen_d1;
  reg              clear_seen_d2;

  always @(posedge clk) begin
    past_valid        <= rst_n;
    prev_commit       <= commit && (commit_index == 0);
    prev_event        <= event_accept && (event_index == 0);
    prev_clear_set    <= clear_set_valid && (clear_set_index == 0);
    prev_enable_now   <= cfg_wr_valid && cfg_wr_enable && (cfg_wr_channel == 0) && !act_enable[0];
    prev_act_enable   <= act_enable[0];
    prev_act_rate     <= act_rate[0+:RATE_W];
    prev_pend_init    <= pend_init[0];
    prev_pend_discard <= pend_discard[0];
    prev_gen          <= gen[0+:GEN_W];
    prev_code         <= code[0+:EV_W];
    prev_bound        <= bound[0+:TGT_W];
    beat_seen         <= beat_take && (beat_channel == 0);
    clear_seen_d1     <= rst_n && clear_req_valid && (clear_req_channel == 0);
    clear_seen_d2     <= rst_n && clear_seen_d1;
  end

  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      // Channel 0 state changes only through its own beat, clear, event or
      // configuration
      if (gen[0+:GEN_W] != prev_gen) assert (prev_commit);
      if (code[0+:EV_W] != prev_code) assert (prev_commit || prev_event);
      if (bound[0+:TGT_W] != prev_bound) assert (prev_event);
      if (pend_discard[0] != prev_pend_discard) assert (prev_commit || prev_clear_set);
      if (act_enable[0] != prev_act_enable || act_rate[0+:RATE_W] != prev_act_rate ||
          pend_init[0] != prev_pend_init)
        assert (prev_commit || prev_enable_now);
    end
    if (rst_n) begin
      // Those internal causes come from channel 0 at the ports
      if (commit && commit_index == 0) assert (beat_seen);
      if (clear_set_valid && clear_set_index == 0) assert (clear_seen_d2);
      if (event_accept && event_index == 0) assert (ev_valid && ev_channel == 0);
      if (entry_wr_en && entry_wr_index == 0) assert (commit && commit_index == 0);
    end
  end

endmodule

bind mtk_ctx_engine mtk_ctx_frame_props #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ADDR_W      (ADDR_W)
) u_frame_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .commit           (commit),
    .commit_index     (ch),
    .event_accept     (event_accept),
    .event_index      (event_index),
    .clear_set_valid  (clear_d2_valid_reg),
    .clear_set_index  (clear_d2_index_reg),
    .entry_wr_en      (entry_wr_en),
    .entry_wr_index   (slot_index_reg),
    .cfg_wr_valid     (cfg_wr_valid),
    .cfg_wr_channel   (cfg_wr_channel),
    .cfg_wr_enable    (cfg_wr_enable),
    .act_enable       (act_enable_reg),
    .act_rate         (act_rate_reg),
    .pend_init        (pend_init_reg),
    .pend_discard     (pend_discard_reg),
    .gen              (gen_reg),
    .code             (ev_code_reg),
    .bound            (ev_bound_reg),
    .beat_take        (beat_take),
    .beat_channel     (beat_channel),
    .clear_req_valid  (clear_req_valid),
    .clear_req_channel(clear_req_channel),
    .ev_valid         (ev_valid),
    .ev_channel       (ev_channel)
);
