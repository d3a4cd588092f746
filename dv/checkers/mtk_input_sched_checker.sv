// ============================================================================
// mtk_input_sched_checker.sv : assertions of the input scheduler
// ============================================================================
module mtk_input_sched_checker #(
    parameter NUM_CHANNELS = 128
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_axis_tvalid,
    input wire                    s_axis_tready,
    input wire [             6:0] s_axis_tuser,
    input wire [NUM_CHANNELS-1:0] act_enable,
    input wire                    slot_pop,
    input wire                    beat_valid,
    input wire [             6:0] beat_channel,
    input wire                    ovr_valid,
    input wire [             8:0] fifo_level,
    input wire                    push,
    input wire                    pop,
    input wire                    full,
    input wire                    empty
);

  localparam DEPTH = 256;

  // Enables of the cycle in which the popped beat was checked
  reg [NUM_CHANNELS-1:0] act_enable_d;

  always @(posedge clk) begin
    act_enable_d <= act_enable;
  end

  // Ready
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("mtk_input_sched: tready high in reset at %0t", $time);

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> s_axis_tready)
  else $error("mtk_input_sched: tready low after reset at %0t", $time);

  // FIFO level and flags
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= DEPTH)
  else $error("mtk_input_sched: level %0d above depth at %0t", fifo_level, $time);

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> fifo_level == $past(
      fifo_level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("mtk_input_sched: level step wrong at %0t", $time);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("mtk_input_sched: push into a full FIFO at %0t", $time);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("mtk_input_sched: pop of an empty FIFO at %0t", $time);

  a_ovr_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) ovr_valid |-> $past(
      full
  ) && $past(
      s_axis_tvalid && s_axis_tready
  ))
  else $error("mtk_input_sched: overrun without a full FIFO at %0t", $time);

  // Pop answer
  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> $past(pop, 2))
  else $error("mtk_input_sched: beat without a pop two cycles earlier at %0t", $time);

  a_beat_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |=> !beat_valid)
  else $error("mtk_input_sched: beat_valid longer than one cycle at %0t", $time);

  a_beat_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_channel < NUM_CHANNELS && act_enable_d[beat_channel])
  else $error("mtk_input_sched: beat of disabled channel %0d at %0t", beat_channel, $time);

endmodule

bind mtk_input_sched mtk_input_sched_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_input_sched_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tuser (s_axis_tuser),
    .act_enable   (act_enable),
    .slot_pop     (slot_pop),
    .beat_valid   (beat_valid),
    .beat_channel (beat_channel),
    .ovr_valid    (ovr_valid),
    .fifo_level   (fifo_level),
    .push         (push),
    .pop          (pop),
    .full         (full),
    .empty        (empty)
);
