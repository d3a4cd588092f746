// ============================================================================
// mtk_ctx_formal_top.sv : slot progress proof of the context engine
// ============================================================================
`include "mtk_defs.vh"

module mtk_ctx_formal_top #(
    parameter NUM_CHANNELS = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        beat_valid,
    input wire [       `MTK_CH_W-1:0] beat_channel,
    input wire [     2*`MTK_IN_W-1:0] beat_data,
    input wire                        cfg_rd_enable,
    input wire [     `MTK_RATE_W-1:0] cfg_rd_rate,
    input wire                        cfg_rd_crc_drop,
    input wire [                 7:0] cfg_rd_sq_level,
    input wire [                 3:0] cfg_rd_sync_err,
    input wire [                 3:0] cfg_rd_dot_run,
    input wire                        cfg_wr_valid,
    input wire [       `MTK_CH_W-1:0] cfg_wr_channel,
    input wire                        cfg_wr_enable,
    input wire [     `MTK_RATE_W-1:0] cfg_wr_rate,
    input wire                        clear_req_valid,
    input wire [       `MTK_CH_W-1:0] clear_req_channel,
    input wire [       `MTK_CH_W-1:0] act_rd_channel,
    input wire                        ev_valid,
    input wire [       `MTK_CH_W-1:0] ev_channel,
    input wire [       `MTK_EV_W-1:0] ev_code,
    input wire [`MTK_EVENT_TGT_W-1:0] ev_index,
    input wire [      `MTK_GEN_W-1:0] ev_gen
);

  localparam N = NUM_CHANNELS;

  wire                    slot_pop;
  wire                    cfg_rd_valid;
  wire [   `MTK_CH_W-1:0] cfg_rd_channel;
  wire [NUM_CHANNELS-1:0] act_enable;
  wire                    act_rd_enable;
  wire [ `MTK_RATE_W-1:0] act_rd_rate;
  wire                    m_valid;
  wire [  `MTK_TAG_W-1:0] m_tag;
  wire [   `MTK_IN_W-1:0] m_i;
  wire [   `MTK_IN_W-1:0] m_q;

  mtk_ctx_engine #(
      .NUM_CHANNELS(N)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_pop         (slot_pop),
      .beat_valid       (beat_valid),
      .beat_channel     (beat_channel),
      .beat_data        (beat_data),
      .cfg_rd_valid     (cfg_rd_valid),
      .cfg_rd_channel   (cfg_rd_channel),
      .cfg_rd_enable    (cfg_rd_enable),
      .cfg_rd_rate      (cfg_rd_rate),
      .cfg_rd_crc_drop  (cfg_rd_crc_drop),
      .cfg_rd_sq_level  (cfg_rd_sq_level),
      .cfg_rd_sync_err  (cfg_rd_sync_err),
      .cfg_rd_dot_run   (cfg_rd_dot_run),
      .cfg_wr_valid     (cfg_wr_valid),
      .cfg_wr_channel   (cfg_wr_channel),
      .cfg_wr_enable    (cfg_wr_enable),
      .cfg_wr_rate      (cfg_wr_rate),
      .clear_req_valid  (clear_req_valid),
      .clear_req_channel(clear_req_channel),
      .act_enable       (act_enable),
      .act_rd_channel   (act_rd_channel),
      .act_rd_enable    (act_rd_enable),
      .act_rd_rate      (act_rd_rate),
      .ev_valid         (ev_valid),
      .ev_channel       (ev_channel),
      .ev_code          (ev_code),
      .ev_index         (ev_index),
      .ev_gen           (ev_gen),
      .m_valid          (m_valid),
      .m_tag            (m_tag),
      .m_i              (m_i),
      .m_q              (m_q)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ==========================================================================
  // Slot progress
  // ==========================================================================
  reg [4:0] since_pop;
  reg [4:0] since_issue;
  reg [3:0] pop_history;
  reg [1:0] due_history;

  wire      beat_due = pop_history[1] && beat_valid && ({1'b0, beat_channel} < N) &&
                       act_enable[beat_channel[1:0]];

  // The first pop is in the first cycle after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      since_pop   <= 5'd15;
      since_issue <= 5'd16;
      pop_history <= 4'd0;
      due_history <= 2'd0;
    end else begin
      since_pop   <= slot_pop ? 5'd1 : (since_pop == 5'd16) ? since_pop : since_pop + 5'd1;
      since_issue <= m_valid ? 5'd1 : (since_issue == 5'd16) ? since_issue : since_issue + 5'd1;
      pop_history <= {pop_history[2:0], slot_pop};
      due_history <= {due_history[0], beat_due};
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // slot_pop exactly once every 16 cycles
      assert (slot_pop == (since_pop == 5'd16));
      // at most one issue in 16 cycles, four cycles after its pop
      if (m_valid) assert (since_issue == 5'd16);
      if (m_valid) assert (pop_history[3]);
      // a beat of an enabled channel that answers the pop is issued
      if (due_history[1]) assert (m_valid);
    end
  end

endmodule
