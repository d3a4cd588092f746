// ============================================================================
// mtk_ctx_miter.sv : channel isolation miter of two context engines
// ============================================================================
`include "mtk_defs.vh"

module mtk_ctx_miter #(
    parameter NUM_CHANNELS = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        a_beat_valid,
    input wire [       `MTK_CH_W-1:0] a_beat_channel,
    input wire [     2*`MTK_IN_W-1:0] a_beat_data,
    input wire                        a_cfg_rd_enable,
    input wire [     `MTK_RATE_W-1:0] a_cfg_rd_rate,
    input wire                        a_cfg_rd_crc_drop,
    input wire [                 7:0] a_cfg_rd_sq_level,
    input wire [                 3:0] a_cfg_rd_sync_err,
    input wire [                 3:0] a_cfg_rd_dot_run,
    input wire                        a_cfg_wr_valid,
    input wire [       `MTK_CH_W-1:0] a_cfg_wr_channel,
    input wire                        a_cfg_wr_enable,
    input wire [     `MTK_RATE_W-1:0] a_cfg_wr_rate,
    input wire [       `MTK_CH_W-1:0] a_act_rd_channel,
    input wire                        a_clear_valid,
    input wire [       `MTK_CH_W-1:0] a_clear_channel,
    input wire                        a_ev_valid,
    input wire [       `MTK_CH_W-1:0] a_ev_channel,
    input wire [       `MTK_EV_W-1:0] a_ev_code,
    input wire [`MTK_EVENT_TGT_W-1:0] a_ev_index,
    input wire [      `MTK_GEN_W-1:0] a_ev_gen,
    input wire                        b_beat_valid,
    input wire [       `MTK_CH_W-1:0] b_beat_channel,
    input wire [     2*`MTK_IN_W-1:0] b_beat_data,
    input wire                        b_cfg_rd_enable,
    input wire [     `MTK_RATE_W-1:0] b_cfg_rd_rate,
    input wire                        b_cfg_rd_crc_drop,
    input wire [                 7:0] b_cfg_rd_sq_level,
    input wire [                 3:0] b_cfg_rd_sync_err,
    input wire [                 3:0] b_cfg_rd_dot_run,
    input wire                        b_cfg_wr_valid,
    input wire [       `MTK_CH_W-1:0] b_cfg_wr_channel,
    input wire                        b_cfg_wr_enable,
    input wire [     `MTK_RATE_W-1:0] b_cfg_wr_rate,
    input wire [       `MTK_CH_W-1:0] b_act_rd_channel,
    input wire                        b_clear_valid,
    input wire [       `MTK_CH_W-1:0] b_clear_channel,
    input wire                        b_ev_valid,
    input wire [       `MTK_CH_W-1:0] b_ev_channel,
    input wire [       `MTK_EV_W-1:0] b_ev_code,
    input wire [`MTK_EVENT_TGT_W-1:0] b_ev_index,
    input wire [      `MTK_GEN_W-1:0] b_ev_gen
);

  localparam N = NUM_CHANNELS;
  localparam RATE_W = `MTK_RATE_W;

  // ==========================================================================
  // Two engines, channel 0 driven alike
  // ==========================================================================
  wire                  a_slot_pop;
  wire                  a_cfg_rd_valid;
  wire [ `MTK_CH_W-1:0] a_cfg_rd_channel;
  wire [         N-1:0] a_act_enable;
  wire                  a_act_rd_enable;
  wire [    RATE_W-1:0] a_act_rd_rate;
  wire                  a_m_valid;
  wire [`MTK_TAG_W-1:0] a_m_tag;
  wire [ `MTK_IN_W-1:0] a_m_i;
  wire [ `MTK_IN_W-1:0] a_m_q;
  wire                  b_slot_pop;
  wire                  b_cfg_rd_valid;
  wire [ `MTK_CH_W-1:0] b_cfg_rd_channel;
  wire [         N-1:0] b_act_enable;
  wire                  b_act_rd_enable;
  wire [    RATE_W-1:0] b_act_rd_rate;
  wire                  b_m_valid;
  wire [`MTK_TAG_W-1:0] b_m_tag;
  wire [ `MTK_IN_W-1:0] b_m_i;
  wire [ `MTK_IN_W-1:0] b_m_q;

  mtk_ctx_engine #(
      .NUM_CHANNELS(N)
  ) a (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_pop         (a_slot_pop),
      .beat_valid       (a_beat_valid),
      .beat_channel     (a_beat_channel),
      .beat_data        (a_beat_data),
      .cfg_rd_valid     (a_cfg_rd_valid),
      .cfg_rd_channel   (a_cfg_rd_channel),
      .cfg_rd_enable    (a_cfg_rd_enable),
      .cfg_rd_rate      (a_cfg_rd_rate),
      .cfg_rd_crc_drop  (a_cfg_rd_crc_drop),
      .cfg_rd_sq_level  (a_cfg_rd_sq_level),
      .cfg_rd_sync_err  (a_cfg_rd_sync_err),
      .cfg_rd_dot_run   (a_cfg_rd_dot_run),
      .cfg_wr_valid     (a_cfg_wr_valid),
      .cfg_wr_channel   (a_cfg_wr_channel),
      .cfg_wr_enable    (a_cfg_wr_enable),
      .cfg_wr_rate      (a_cfg_wr_rate),
      .clear_req_valid  (a_clear_valid),
      .clear_req_channel(a_clear_channel),
      .act_enable       (a_act_enable),
      .act_rd_channel   (a_act_rd_channel),
      .act_rd_enable    (a_act_rd_enable),
      .act_rd_rate      (a_act_rd_rate),
      .ev_valid         (a_ev_valid),
      .ev_channel       (a_ev_channel),
      .ev_code          (a_ev_code),
      .ev_index         (a_ev_index),
      .ev_gen           (a_ev_gen),
      .m_valid          (a_m_valid),
      .m_tag            (a_m_tag),
      .m_i              (a_m_i),
      .m_q              (a_m_q)
  );

  mtk_ctx_engine #(
      .NUM_CHANNELS(N)
  ) b (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_pop         (b_slot_pop),
      .beat_valid       (b_beat_valid),
      .beat_channel     (b_beat_channel),
      .beat_data        (b_beat_data),
      .cfg_rd_valid     (b_cfg_rd_valid),
      .cfg_rd_channel   (b_cfg_rd_channel),
      .cfg_rd_enable    (b_cfg_rd_enable),
      .cfg_rd_rate      (b_cfg_rd_rate),
      .cfg_rd_crc_drop  (b_cfg_rd_crc_drop),
      .cfg_rd_sq_level  (b_cfg_rd_sq_level),
      .cfg_rd_sync_err  (b_cfg_rd_sync_err),
      .cfg_rd_dot_run   (b_cfg_rd_dot_run),
      .cfg_wr_valid     (b_cfg_wr_valid),
      .cfg_wr_channel   (b_cfg_wr_channel),
      .cfg_wr_enable    (b_cfg_wr_enable),
      .cfg_wr_rate      (b_cfg_wr_rate),
      .clear_req_valid  (b_clear_valid),
      .clear_req_channel(b_clear_channel),
      .act_enable       (b_act_enable),
      .act_rd_channel   (b_act_rd_channel),
      .act_rd_enable    (b_act_rd_enable),
      .act_rd_rate      (b_act_rd_rate),
      .ev_valid         (b_ev_valid),
      .ev_channel       (b_ev_channel),
      .ev_code          (b_ev_code),
      .ev_index         (b_ev_index),
      .ev_gen           (b_ev_gen),
      .m_valid          (b_m_valid),
      .m_tag            (b_m_tag),
      .m_i              (b_m_i),
      .m_q              (b_m_q)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire a_beat0 = a_beat_valid && (a_beat_channel == 0);
  wire b_beat0 = b_beat_valid && (b_beat_channel == 0);
  wire a_clear0 = a_clear_valid && (a_clear_channel == 0);
  wire b_clear0 = b_clear_valid && (b_clear_channel == 0);
  wire a_ev0 = a_ev_valid && (a_ev_channel == 0);
  wire b_ev0 = b_ev_valid && (b_ev_channel == 0);
  wire a_wr0 = a_cfg_wr_valid && (a_cfg_wr_channel == 0);
  wire b_wr0 = b_cfg_wr_valid && (b_cfg_wr_channel == 0);

  // The register store answers a read of channel 0 alike in the next cycle
  reg  a_rd0_reg = 1'b0;
  reg  b_rd0_reg = 1'b0;

  always @(posedge clk) begin
    a_rd0_reg <= rst_n && a_cfg_rd_valid && (a_cfg_rd_channel == 0);
    b_rd0_reg <= rst_n && b_cfg_rd_valid && (b_cfg_rd_channel == 0);
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (a_beat0 == b_beat0);
    if (a_beat0) assume (a_beat_data == b_beat_data);
    assume (a_wr0 == b_wr0);
    if (a_wr0) begin
      assume (a_cfg_wr_enable == b_cfg_wr_enable);
      assume (a_cfg_wr_rate == b_cfg_wr_rate);
    end
    if (a_rd0_reg && b_rd0_reg) begin
      assume (a_cfg_rd_enable == b_cfg_rd_enable);
      assume (a_cfg_rd_rate == b_cfg_rd_rate);
      assume (a_cfg_rd_crc_drop == b_cfg_rd_crc_drop);
      assume (a_cfg_rd_sq_level == b_cfg_rd_sq_level);
      assume (a_cfg_rd_sync_err == b_cfg_rd_sync_err);
      assume (a_cfg_rd_dot_run == b_cfg_rd_dot_run);
    end
    assume (a_clear0 == b_clear0);
    assume (a_ev0 == b_ev0);
    if (a_ev0) begin
      assume (a_ev_code == b_ev_code);
      assume (a_ev_index == b_ev_index);
      assume (a_ev_gen == b_ev_gen);
    end
  end

  // ==========================================================================
  // Channel 0 alike in both
  // ==========================================================================
  wire a_issue0 = a_m_valid && (a_m_tag[`MTK_TAG_CH] == 0);
  wire b_issue0 = b_m_valid && (b_m_tag[`MTK_TAG_CH] == 0);

  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (a_issue0 == b_issue0);
      if (a_issue0) assert (a_m_tag == b_m_tag && a_m_i == b_m_i && a_m_q == b_m_q);
      assert (a_rd0_reg == b_rd0_reg);
      assert (a_act_enable[0] == b_act_enable[0]);
      assert (a.act_rate_reg[0+:RATE_W] == b.act_rate_reg[0+:RATE_W]);
      if (a_act_rd_channel == 0 && b_act_rd_channel == 0) begin
        assert (a_act_rd_enable == b_act_rd_enable && a_act_rd_rate == b_act_rd_rate);
      end
      assert (a.gen_reg[`MTK_GEN_W-1:0] == b.gen_reg[`MTK_GEN_W-1:0]);
      assert (a.ev_code_reg[`MTK_EV_W-1:0] == b.ev_code_reg[`MTK_EV_W-1:0]);
      if (a.ev_code_reg[`MTK_EV_W-1:0] != `MTK_EV_NONE) begin
        assert (a.ev_bound_reg[`MTK_EVENT_TGT_W-1:0] == b.ev_bound_reg[`MTK_EVENT_TGT_W-1:0]);
      end
      assert (a.pend_init_reg[0] == b.pend_init_reg[0]);
      assert (a.pend_discard_reg[0] == b.pend_discard_reg[0]);
    end
  end

endmodule
