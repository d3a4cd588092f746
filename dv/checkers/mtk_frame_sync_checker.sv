// ============================================================================
// mtk_frame_sync_checker.sv : assertions of the frame synchronizer
// ============================================================================
`include "mtk_defs.vh"

module mtk_frame_sync_checker #(
    parameter NUM_CHANNELS = 128,
    parameter TAG_W        = `MTK_TAG_W
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_valid,
    input wire [       TAG_W-1:0] s_tag,
    input wire                    ev_valid,
    input wire [   `MTK_CH_W-1:0] ev_channel,
    input wire [   `MTK_EV_W-1:0] ev_code,
    input wire                    fr_valid,
    input wire [   `MTK_CH_W-1:0] fr_channel,
    input wire [`MTK_FR_OP_W-1:0] fr_op,
    input wire [ `MTK_BIDX_W-1:0] fr_index,
    input wire [`MTK_ABORT_W-1:0] fr_abort,
    input wire                    st_valid,
    input wire [   `MTK_CH_W-1:0] st_channel,
    input wire                    st_busy
);

  localparam SLOT = 16;

  // ==========================================================================
  // Symbol windows
  // ==========================================================================
  reg [          4:0] since_input_reg;
  reg                 window_open_reg;
  reg [          1:0] records_reg;
  reg [          1:0] events_reg;
  reg [          1:0] status_reg;
  reg [`MTK_CH_W-1:0] window_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_input_reg <= 5'd0;
      window_open_reg <= 1'b0;
      records_reg     <= 2'd0;
      events_reg      <= 2'd0;
      status_reg      <= 2'd0;
    end else if (s_valid) begin
      since_input_reg    <= 5'd1;
      window_open_reg    <= 1'b1;
      records_reg        <= 2'd0;
      events_reg         <= 2'd0;
      status_reg         <= 2'd0;
      window_channel_reg <= s_tag[`MTK_TAG_CH];
    end else begin
      if (since_input_reg == SLOT) window_open_reg <= 1'b0;
      if (since_input_reg != 5'd31) since_input_reg <= since_input_reg + 5'd1;
      if (fr_valid && records_reg != 2'd3) records_reg <= records_reg + 2'd1;
      if (ev_valid && events_reg != 2'd3) events_reg <= events_reg + 2'd1;
      if (st_valid && status_reg != 2'd3) status_reg <= status_reg + 2'd1;
    end
  end

  property p_input_spacing;
    @(posedge clk) disable iff (!rst_n) s_valid |=> !s_valid [* (SLOT - 1)];
  endproperty
  a_input_spacing :
  assert property (p_input_spacing)
  else $error("mtk_frame_sync: s_valid closer than %0d cycles at %0t", SLOT, $time);

  // Every output within 16 clocks of its symbol, for the channel of the symbol
  property p_output_in_window;
    @(posedge clk) disable iff (!rst_n)
      (fr_valid || ev_valid || st_valid) |-> window_open_reg && !s_valid;
  endproperty
  a_output_in_window :
  assert property (p_output_in_window)
  else $error("mtk_frame_sync: output outside the 16 clocks after s_valid at %0t", $time);

  property p_output_channel;
    @(posedge clk) disable iff (!rst_n)
      (fr_valid -> fr_channel == window_channel_reg) &&
      (ev_valid -> ev_channel == window_channel_reg) &&
      (st_valid -> st_channel == window_channel_reg);
  endproperty
  a_output_channel :
  assert property (p_output_channel)
  else $error("mtk_frame_sync: output for another channel at %0t", $time);

  // At most one record and one event, exactly one status per symbol
  property p_one_record;
    @(posedge clk) disable iff (!rst_n) fr_valid |-> records_reg == 2'd0;
  endproperty
  a_one_record :
  assert property (p_one_record)
  else $error("mtk_frame_sync: second record for one symbol at %0t", $time);

  property p_one_event;
    @(posedge clk) disable iff (!rst_n) ev_valid |-> events_reg == 2'd0;
  endproperty
  a_one_event :
  assert property (p_one_event)
  else $error("mtk_frame_sync: second event for one symbol at %0t", $time);

  property p_one_status;
    @(posedge clk) disable iff (!rst_n)
      window_open_reg && (since_input_reg == SLOT) |-> (status_reg + {1'b0, st_valid}) == 2'd1;
  endproperty
  a_one_status :
  assert property (p_one_status)
  else $error("mtk_frame_sync: status not reported once for a symbol at %0t", $time);

  property p_known_outputs;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {fr_valid, ev_valid, st_valid}
    ) && (!fr_valid || !$isunknown(
        {fr_channel, fr_op}
    )) && (!ev_valid || !$isunknown(
        {ev_channel, ev_code}
    ));
  endproperty
  a_known_outputs :
  assert property (p_known_outputs)
  else $error("mtk_frame_sync: unknown output at %0t", $time);

  // ==========================================================================
  // Record order per channel
  // ==========================================================================
  reg [NUM_CHANNELS-1:0] in_frame_reg;
  reg [`MTK_BIDX_W:0] next_index_reg[0:NUM_CHANNELS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame_reg <= {NUM_CHANNELS{1'b0}};
    end else if (fr_valid) begin
      if (fr_op == `MTK_FR_START) begin
        in_frame_reg[fr_channel]   <= 1'b1;
        next_index_reg[fr_channel] <= '0;
      end else if (fr_op == `MTK_FR_BYTE) begin
        next_index_reg[fr_channel] <= next_index_reg[fr_channel] + 1'b1;
      end else begin
        in_frame_reg[fr_channel] <= 1'b0;
      end
    end
  end

  wire record_in_frame = in_frame_reg[fr_channel];

  property p_start_outside_frame;
    @(posedge clk) disable iff (!rst_n) fr_valid && fr_op == `MTK_FR_START |-> !record_in_frame;
  endproperty
  a_start_outside_frame :
  assert property (p_start_outside_frame)
  else $error("mtk_frame_sync: START inside a frame of channel %0d at %0t", fr_channel, $time);

  property p_record_inside_frame;
    @(posedge clk) disable iff (!rst_n) fr_valid && fr_op != `MTK_FR_START |-> record_in_frame;
  endproperty
  a_record_inside_frame :
  assert property (p_record_inside_frame)
  else
    $error(
        "mtk_frame_sync: BYTE, END or ABORT outside a frame of channel %0d at %0t",
        fr_channel,
        $time
    );

  property p_byte_order;
    @(posedge clk) disable iff (!rst_n)
      fr_valid && fr_op == `MTK_FR_BYTE |-> {1'b0, fr_index} == next_index_reg[fr_channel];
  endproperty
  a_byte_order :
  assert property (p_byte_order)
  else
    $error(
        "mtk_frame_sync: byte index %0d out of order on channel %0d at %0t",
        fr_index,
        fr_channel,
        $time
    );

  // ==========================================================================
  // Events and status with the records
  // ==========================================================================
  // Records, events and status of a symbol leave in the same cycle
  property p_start_tracks;
    @(posedge clk) disable iff (!rst_n)
      fr_valid && fr_op == `MTK_FR_START |-> ev_valid && ev_code == `MTK_EV_TRACK && st_busy;
  endproperty
  a_start_tracks :
  assert property (p_start_tracks)
  else $error("mtk_frame_sync: START without TRACK or busy status at %0t", $time);

  property p_end_reacquires;
    @(posedge clk) disable iff (!rst_n)
      fr_valid && (fr_op == `MTK_FR_END || fr_op == `MTK_FR_ABORT && fr_abort != `MTK_ABORT_CLEAR)
      |-> ev_valid && (ev_code == `MTK_EV_REACQ || ev_code == `MTK_EV_CONFIG);
  endproperty
  a_end_reacquires :
  assert property (p_end_reacquires)
  else $error("mtk_frame_sync: END or ABORT without REACQ at %0t", $time);

  // An abort by a clear runs its symbol from the reset state, which can
  // start a search, so it is left out
  property p_end_idles;
    @(posedge clk) disable iff (!rst_n)
      fr_valid && (fr_op == `MTK_FR_END || fr_op == `MTK_FR_ABORT && fr_abort != `MTK_ABORT_CLEAR)
      |-> st_valid && !st_busy;
  endproperty
  a_end_idles :
  assert property (p_end_idles)
  else $error("mtk_frame_sync: channel busy after END or ABORT at %0t", $time);

endmodule

bind mtk_frame_sync mtk_frame_sync_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .TAG_W       (TAG_W)
) u_frame_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_tag     (s_tag),
    .ev_valid  (ev_valid),
    .ev_channel(ev_channel),
    .ev_code   (ev_code),
    .fr_valid  (fr_valid),
    .fr_channel(fr_channel),
    .fr_op     (fr_op),
    .fr_index  (fr_index),
    .fr_abort  (fr_abort),
    .st_valid  (st_valid),
    .st_channel(st_channel),
    .st_busy   (st_busy)
);
