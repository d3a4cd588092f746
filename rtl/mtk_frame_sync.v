// ============================================================================
// mtk_frame_sync.v : frame synchronizer, parser and channel events
// ============================================================================
`include "mtk_defs.vh"

module mtk_frame_sync #(
    parameter NUM_CHANNELS   = 128,
    parameter TAG_W          = `MTK_TAG_W,
    parameter HDR_SEL_LSB    = 59,
    parameter HDR_SEL_W      = `MTK_RATE_W,
    parameter SEARCH_TIMEOUT = 127,
    parameter REACQ_IDLE     = 0,
    parameter SETTLED_BOUNDS = (REACQ_IDLE == 0) ? 1 : 0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_valid,
    input  wire [           TAG_W-1:0] s_tag,
    input  wire [     `MTK_SIDE_W-1:0] s_side,
    input  wire                        s_bit,
    input  wire [     `MTK_SOFT_W-1:0] s_soft,
    input  wire                        s_lock,
    input  wire                        s_slip,
    input  wire [      `MTK_SNR_W-1:0] s_snr,
    input  wire [     `MTK_FREQ_W-1:0] s_freq,
    output reg                         ev_valid,
    output reg  [       `MTK_CH_W-1:0] ev_channel,
    output reg  [       `MTK_EV_W-1:0] ev_code,
    output reg  [`MTK_EVENT_TGT_W-1:0] ev_index,
    output reg  [      `MTK_GEN_W-1:0] ev_gen,
    output reg                         fr_valid,
    output reg  [       `MTK_CH_W-1:0] fr_channel,
    output reg  [    `MTK_FR_OP_W-1:0] fr_op,
    output reg  [                 7:0] fr_byte,
    output reg  [     `MTK_BIDX_W-1:0] fr_index,
    output reg  [      `MTK_IDX_W-1:0] fr_timestamp,
    output reg  [       HDR_SEL_W-1:0] fr_rate,
    output reg  [     `MTK_RSSI_W-1:0] fr_rssi,
    output reg  [     `MTK_FREQ_W-1:0] fr_freq,
    output reg  [      `MTK_SNR_W-1:0] fr_snr,
    output reg  [      `MTK_LEN_W-1:0] fr_length,
    output reg  [ `MTK_FR_FLAGS_W-1:0] fr_flags,
    output reg  [    `MTK_ABORT_W-1:0] fr_abort,
    output reg                         st_valid,
    output reg  [       `MTK_CH_W-1:0] st_channel,
    output reg                         st_busy,
    output reg                         st_lock,
    output reg                         st_squelch,
    output reg  [     `MTK_RSSI_W-1:0] st_rssi,
    output reg  [     `MTK_FREQ_W-1:0] st_freq
);

  // ==========================================================================
  // Widths, fields and states
  // ==========================================================================
  localparam CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam HIST_W = 18;
  localparam TIMER_W = 7;
  localparam LOST_W = 5;
  localparam COUNT_W = 4;
  localparam LEN_W = `MTK_LEN_W;
  localparam STATE_W = 3;

  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SEARCH = 3'd1;
  localparam [STATE_W-1:0] ST_LENGTH = 3'd2;
  localparam [STATE_W-1:0] ST_PAYLOAD = 3'd3;
  localparam [STATE_W-1:0] ST_CRC = 3'd4;

  localparam [TIMER_W-1:0] TIMEOUT = SEARCH_TIMEOUT[TIMER_W-1:0];
  localparam [LOST_W-1:0] LOST_LIMIT = 5'd16;
  localparam [7:0] MAX_LENGTH = `MTK_MAX_LEN;

  localparam ROW_STATE_LSB = 0;
  localparam ROW_HIST_LSB = ROW_STATE_LSB + STATE_W;
  localparam ROW_RUN_LSB = ROW_HIST_LSB + HIST_W;
  localparam ROW_DOTS_LSB = ROW_RUN_LSB + 4;
  localparam ROW_TIMER_LSB = ROW_DOTS_LSB + HIST_W;
  localparam ROW_LOST_LSB = ROW_TIMER_LSB + TIMER_W;
  localparam ROW_COUNT_LSB = ROW_LOST_LSB + LOST_W;
  localparam ROW_INDEX_LSB = ROW_COUNT_LSB + COUNT_W;
  localparam ROW_LENGTH_LSB = ROW_INDEX_LSB + LEN_W;
  localparam ROW_CRC_LSB = ROW_LENGTH_LSB + LEN_W;
  // INV in a frame, owed REACQ outside one
  localparam ROW_INV_BIT = ROW_CRC_LSB + 16;
  localparam ROW_CLIP_BIT = ROW_INV_BIT + 1;
  localparam ROW_SETTLED_BIT = ROW_CLIP_BIT + 1;
  localparam ROW_GEN_LSB = ROW_SETTLED_BIT + 1;
  localparam ROW_W = ROW_GEN_LSB + `MTK_GEN_W;

  // ==========================================================================
  // Input capture and slot sequencer
  // ==========================================================================
  reg [            3:0] stage_reg;
  reg [      TAG_W-1:0] tag_reg;
  reg [`MTK_SIDE_W-1:0] side_reg;
  reg                   bit_reg;
  reg                   lock_reg;
  reg                   slip_reg;
  reg [ `MTK_SNR_W-1:0] snr_reg;
  reg [`MTK_FREQ_W-1:0] freq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= 4'd0;
    end else begin
      stage_reg <= {stage_reg[2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg  <= s_tag;
      side_reg <= s_side;
      bit_reg  <= s_bit;
      lock_reg <= s_lock;
      slip_reg <= s_slip;
      snr_reg  <= s_snr;
      freq_reg <= s_freq;
    end
  end


  wire [ CH_W-1:0] channel = tag_reg[CH_W-1:0];
  wire             clear = tag_reg[`MTK_TAG_CLR];
  wire             discard = tag_reg[`MTK_TAG_DISCARD];
  wire             reacquire = tag_reg[`MTK_TAG_REACQ];
  wire             squelch = side_reg[`MTK_SIDE_SQ];
  wire             settle = side_reg[`MTK_SIDE_SETTLE];

  // ==========================================================================
  // Context bank
  // ==========================================================================
  wire [ROW_W-1:0] row_rd_data;
  reg  [ROW_W-1:0] row_wr_data_reg;

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (ROW_W),
      .ADDR_W(CH_W)
  ) u_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[CH_W-1:0]),
      .rd_data(row_rd_data),
      .wr_en  (stage_reg[3]),
      .wr_addr(channel),
      .wr_data(row_wr_data_reg)
  );

  // ==========================================================================
  // Stage 1: row or reset values
  // ==========================================================================
  wire [STATE_W-1:0] old_state = row_rd_data[ROW_STATE_LSB+:STATE_W];
  wire               old_in_frame = (old_state == ST_LENGTH) || (old_state == ST_PAYLOAD) ||
                                    (old_state == ST_CRC);

  // A row written under another GEN is treated as cleared, and as discarded,
  // so a clear whose own symbol was not delivered still aborts the frame
  wire gen_changed = (row_rd_data[ROW_GEN_LSB+:`MTK_GEN_W] != tag_reg[`MTK_TAG_GEN]);
  wire abort_clear = old_in_frame && (clear ? discard : gen_changed);
  wire [ROW_W-1:0] row = (clear || gen_changed) ? {ROW_W{1'b0}} : row_rd_data;

  wire [STATE_W-1:0] row_state = row[ROW_STATE_LSB+:STATE_W];
  wire row_in_frame = (row_state == ST_LENGTH) || (row_state == ST_PAYLOAD) ||
                      (row_state == ST_CRC);

  // A reacquire restarts the search history outside a frame, and with
  // REACQ_IDLE also ends a search
  wire restart_search = reacquire && !row_in_frame;
  wire restart_idle = (REACQ_IDLE != 0) && restart_search;
  reg [ROW_W-1:0] row_restarted;

  always @(*) begin
    row_restarted = row;
    if (restart_search) begin
      row_restarted[ROW_HIST_LSB+:HIST_W] = {HIST_W{1'b0}};
      row_restarted[ROW_RUN_LSB+:4]       = 4'd0;
      row_restarted[ROW_DOTS_LSB+:HIST_W] = {HIST_W{1'b0}};
    end
    if (restart_idle) begin
      row_restarted[ROW_STATE_LSB+:STATE_W] = ST_IDLE;
    end
  end

  reg [ROW_W-1:0] row_reg;
  reg             abort_clear_reg;
  reg             restart_idle_reg;

  always @(posedge clk) begin
    if (stage_reg[0]) begin
      row_reg          <= row_restarted;
      abort_clear_reg  <= abort_clear;
      restart_idle_reg <= restart_idle;
    end
  end

  // ==========================================================================
  // Stage 2: search
  // ==========================================================================
  wire [HIST_W-1:0] row_hist = row_reg[ROW_HIST_LSB+:HIST_W];
  wire [3:0] row_run = row_reg[ROW_RUN_LSB+:4];
  wire [HIST_W-1:0] row_dots = row_reg[ROW_DOTS_LSB+:HIST_W];

  wire [HIST_W:0] hist_next;
  wire [3:0] run_next;
  wire [HIST_W:0] dots_next;
  wire [3:0] run_needed;
  wire dotting;
  wire hit_normal;
  wire hit_inverted;

  mtk_sync_search #(
      .HIST_W(HIST_W)
  ) u_search (
      .hist        (row_hist),
      .run         (row_run),
      .dots        (row_dots),
      .data_bit    (bit_reg),
      .dot_run     (tag_reg[`MTK_TAG_DOT_RUN]),
      .sync_err    (tag_reg[`MTK_TAG_SYNC_ERR]),
      .hist_next   (hist_next),
      .run_next    (run_next),
      .dots_next   (dots_next),
      .run_needed  (run_needed),
      .dotting     (dotting),
      .hit_normal  (hit_normal),
      .hit_inverted(hit_inverted)
  );

  reg  [STATE_W-1:0] state_reg;
  reg  [ HIST_W-1:0] hist_reg;
  reg  [        3:0] run_reg;
  reg  [ HIST_W-1:0] dots_reg;
  reg  [TIMER_W-1:0] timer_reg;
  reg  [TIMER_W-1:0] settle_limit_reg;
  reg  [ LOST_W-1:0] lost_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [  LEN_W-1:0] index_reg;
  reg  [  LEN_W-1:0] length_reg;
  reg  [       15:0] crc_reg;
  reg                inv_reg;
  reg                clip_reg;
  reg                settled_reg;
  reg                dotting_reg;
  reg                hit_normal_reg;
  reg                hit_inverted_reg;
  reg  [        7:0] byte_reg;

  // Newest eight decisions, a byte when a field ends here
  wire [        7:0] byte_raw = hist_next[7:0];

  // Two dotting runs after SETTLE
  wire [TIMER_W-1:0] settle_limit = {{(TIMER_W - 5) {1'b0}}, run_needed, 1'b0};

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      state_reg        <= row_reg[ROW_STATE_LSB+:STATE_W];
      hist_reg         <= hist_next[HIST_W-1:0];
      run_reg          <= run_next;
      dots_reg         <= dots_next[HIST_W-1:0];
      timer_reg        <= row_reg[ROW_TIMER_LSB+:TIMER_W];
      settle_limit_reg <= settle_limit;
      lost_reg         <= row_reg[ROW_LOST_LSB+:LOST_W];
      count_reg        <= row_reg[ROW_COUNT_LSB+:COUNT_W];
      index_reg        <= row_reg[ROW_INDEX_LSB+:LEN_W];
      length_reg       <= row_reg[ROW_LENGTH_LSB+:LEN_W];
      crc_reg          <= row_reg[ROW_CRC_LSB+:16];
      inv_reg          <= row_reg[ROW_INV_BIT];
      clip_reg         <= row_reg[ROW_CLIP_BIT];
      settled_reg      <= row_reg[ROW_SETTLED_BIT];
      dotting_reg      <= dotting;
      hit_normal_reg   <= hit_normal;
      hit_inverted_reg <= hit_inverted;
      byte_reg         <= byte_raw;
    end
  end

  // ==========================================================================
  // Stage 3: frame state machine
  // ==========================================================================
  wire in_frame = (state_reg == ST_LENGTH) || (state_reg == ST_PAYLOAD) || (state_reg == ST_CRC);
  wire data_bit = bit_reg ^ inv_reg;
  wire [7:0] data_byte = byte_reg ^ {8{inv_reg}};
  wire [15:0] crc_step;

  mtk_crc16 u_crc (
      .crc     (crc_reg),
      .data_bit(data_bit),
      .crc_next(crc_step)
  );

  wire sync_hit = hit_normal_reg || hit_inverted_reg;
  // LOCK does not gate sync found, because the dotting run already shows that
  // the decisions are right
  wire start = !in_frame && sync_hit && squelch && !tag_reg[`MTK_TAG_CFGPEND] &&
      !restart_idle_reg;
  wire search_restart = dotting_reg || settle;
  wire byte_done = (count_reg[2:0] == 3'd7);
  wire crc_done = (count_reg == 4'd15);
  wire [LOST_W-1:0] lost_count = (lock_reg && squelch) ? {LOST_W{1'b0}} : lost_reg + 1'b1;
  wire lost_abort = in_frame && (lost_count >= LOST_LIMIT);
  wire slip_abort = in_frame && slip_reg;
  wire length_abort = (state_reg == ST_LENGTH) && byte_done && (data_byte > MAX_LENGTH);
  wire frame_abort = slip_abort || lost_abort || length_abort;
  wire frame_end = (state_reg == ST_CRC) && crc_done && !frame_abort;
  wire payload_byte = (state_reg == ST_PAYLOAD) && byte_done && !frame_abort;
  // Settled bounds, off where a REACQ ends the search (Mintaka-DS). A settled
  // search counts from its last SETTLE, and the dotting flags, which span the
  // slack of 18 symbols, stand in for the count from its last dotting symbol.
  wire settled_search = (SETTLED_BOUNDS != 0) && settled_reg;
  wire settled_expired = (timer_reg >= settle_limit_reg) && !(|dots_reg);
  wire timer_restart = (state_reg == ST_IDLE) || settle || (dotting_reg && !settled_search);
  wire [TIMER_W-1:0] timer_count = (&timer_reg) ? timer_reg : timer_reg + 1'b1;
  wire search_timeout = (state_reg == ST_SEARCH) && !start && !search_restart &&
      (settled_search ? settled_expired : (timer_reg >= TIMEOUT));

  // Only a search that saw SETTLE reacquires at its timeout. Any other leaves
  // the estimator in WAIT, and its REACQ, 8 beats late, could discard an
  // estimate that lands meanwhile.
  wire search_begins = (state_reg == ST_IDLE) && (squelch || search_restart) && !start;
  wire settled_next = settle || (settled_reg && !search_begins);

  reg [STATE_W-1:0] state_next;
  reg [TIMER_W-1:0] timer_next;
  reg [COUNT_W-1:0] count_next;
  reg [LEN_W-1:0] index_next;
  reg [LEN_W-1:0] length_next;
  reg [15:0] crc_next;
  reg inv_next;
  reg clip_next;

  always @(*) begin
    state_next  = state_reg;
    timer_next  = timer_reg;
    count_next  = count_reg + 1'b1;
    index_next  = index_reg;
    length_next = length_reg;
    crc_next    = crc_step;
    inv_next    = inv_reg;
    clip_next   = clip_reg || side_reg[`MTK_SIDE_CLIP];
    case (state_reg)
      ST_IDLE, ST_SEARCH: begin
        timer_next = timer_restart ? {{(TIMER_W - 1) {1'b0}}, 1'b1} : timer_count;
        if (start) begin
          state_next = ST_LENGTH;
          count_next = {COUNT_W{1'b0}};
          index_next = {LEN_W{1'b0}};
          crc_next   = `MTK_CRC_INIT;
          inv_next   = hit_inverted_reg;
          // The CLIP of this symbol covers beats before sync found
          clip_next  = 1'b0;
        end else if (search_timeout) begin
          state_next = ST_IDLE;
        end else if (state_reg == ST_IDLE) begin
          state_next = (squelch || search_restart) ? ST_SEARCH : ST_IDLE;
        end
      end
      ST_LENGTH: begin
        if (byte_done) begin
          length_next = data_byte[LEN_W-1:0];
          count_next  = {COUNT_W{1'b0}};
          state_next  = (data_byte == 8'd0) ? ST_CRC : ST_PAYLOAD;
        end
      end
      ST_PAYLOAD: begin
        if (byte_done) begin
          index_next = index_reg + 1'b1;
          count_next = {COUNT_W{1'b0}};
          if (index_reg + 1'b1 == length_reg) begin
            state_next = ST_CRC;
          end
        end
      end
      ST_CRC: begin
        if (crc_done) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
    if (frame_abort || restart_idle_reg) begin
      state_next = ST_IDLE;
    end
  end

  wire busy_next = (state_next != ST_IDLE);
  wire in_frame_next = (state_next == ST_LENGTH) || (state_next == ST_PAYLOAD) ||
                       (state_next == ST_CRC);

  // ==========================================================================
  // Records, events and status
  // ==========================================================================
  wire [`MTK_FR_FLAGS_W-1:0] end_flags;
  assign end_flags[`MTK_FR_FLAG_CRCERR] = (crc_step != 16'h0000);
  assign end_flags[`MTK_FR_FLAG_INV]    = inv_reg;
  assign end_flags[`MTK_FR_FLAG_CLIP]   = clip_next;
  assign end_flags[`MTK_FR_FLAG_DROP]   = tag_reg[`MTK_TAG_CRC_DROP];

  wire [`MTK_FR_FLAGS_W-1:0] start_flags;
  assign start_flags[`MTK_FR_FLAG_CRCERR] = 1'b0;
  assign start_flags[`MTK_FR_FLAG_INV]    = hit_inverted_reg;
  assign start_flags[`MTK_FR_FLAG_CLIP]   = 1'b0;
  assign start_flags[`MTK_FR_FLAG_DROP]   = 1'b0;

  wire [`MTK_ABORT_W-1:0] abort_reason = abort_clear_reg ? `MTK_ABORT_CLEAR :
                                         slip_abort ? `MTK_ABORT_SLIP :
                                         lost_abort ? `MTK_ABORT_TIMEOUT :
                                         `MTK_ABORT_LENGTH;

  wire record = abort_clear_reg || frame_abort || frame_end || payload_byte || start;
  wire [`MTK_FR_OP_W-1:0] record_op = (abort_clear_reg || frame_abort) ? `MTK_FR_ABORT :
                                      frame_end ? `MTK_FR_END :
                                      payload_byte ? `MTK_FR_BYTE :
                                      `MTK_FR_START;

  wire reacq_cause = frame_end || frame_abort || (search_timeout && settled_reg) ||
      (slip_reg && !clear && !restart_idle_reg);
  wire config_event = tag_reg[`MTK_TAG_CFGPEND] && !busy_next;

  // Owed REACQ. While CFGPEND is set, a CONFIG in the event store outranks a
  // REACQ and is dropped if the change is cancelled, so the REACQ is sent
  // again at every symbol with CFGPEND low until the tag shows it applied.
  wire reacq_owed = inv_reg && !in_frame;
  wire reacq_retry = reacq_owed && !tag_reg[`MTK_TAG_CFGPEND] && !reacquire && !start;
  wire owed_next = (reacq_owed && !reacquire && !start) ||
      (reacq_cause && tag_reg[`MTK_TAG_CFGPEND]);
  wire reacq_event = reacq_cause || reacq_retry;
  wire event_any = config_event || reacq_event || start;
  wire [`MTK_IDX_W-1:0] sample_index = tag_reg[`MTK_TAG_IDX];
  wire [`MTK_EVENT_TGT_W-1:0] event_index = sample_index[`MTK_EVENT_TGT_W-1:0];
  wire [`MTK_EV_W-1:0] event_code = config_event ? `MTK_EV_CONFIG :
                                    reacq_event ? `MTK_EV_REACQ :
                                    `MTK_EV_TRACK;

  always @(posedge clk) begin
    if (!rst_n) begin
      fr_valid <= 1'b0;
      ev_valid <= 1'b0;
      st_valid <= 1'b0;
    end else begin
      fr_valid <= stage_reg[2] && record;
      ev_valid <= stage_reg[2] && event_any;
      st_valid <= stage_reg[2];
    end
  end

  always @(posedge clk) begin
    if (stage_reg[2]) begin
      fr_channel   <= channel;
      fr_op        <= record_op;
      fr_byte      <= payload_byte ? data_byte : 8'd0;
      fr_index     <= payload_byte ? index_reg[`MTK_BIDX_W-1:0] : {`MTK_BIDX_W{1'b0}};
      fr_timestamp <= sample_index;
      fr_rate      <= tag_reg[HDR_SEL_LSB+:HDR_SEL_W];
      fr_rssi      <= side_reg[`MTK_SIDE_RSSI];
      fr_freq      <= freq_reg;
      fr_snr       <= snr_reg;
      fr_length    <= length_reg;
      fr_flags     <= (record_op == `MTK_FR_START) ? start_flags : end_flags;
      fr_abort     <= abort_reason;

      ev_channel   <= channel;
      ev_code      <= event_code;
      ev_index     <= event_index;
      ev_gen       <= tag_reg[`MTK_TAG_GEN];

      st_channel   <= channel;
      st_busy      <= busy_next;
      st_lock      <= lock_reg;
      st_squelch   <= squelch;
      st_rssi      <= side_reg[`MTK_SIDE_RSSI];
      st_freq      <= freq_reg;
    end
  end

  // ==========================================================================
  // Write back
  // ==========================================================================
  wire [LOST_W-1:0] lost_next = busy_next && in_frame ? lost_count : {LOST_W{1'b0}};

  always @(posedge clk) begin
    if (stage_reg[2]) begin
      row_wr_data_reg[ROW_STATE_LSB+:STATE_W]  <= state_next;
      row_wr_data_reg[ROW_HIST_LSB+:HIST_W]    <= hist_reg;
      row_wr_data_reg[ROW_RUN_LSB+:4]          <= run_reg;
      row_wr_data_reg[ROW_DOTS_LSB+:HIST_W]    <= dots_reg;
      row_wr_data_reg[ROW_TIMER_LSB+:TIMER_W]  <= timer_next;
      row_wr_data_reg[ROW_LOST_LSB+:LOST_W]    <= lost_next;
      row_wr_data_reg[ROW_COUNT_LSB+:COUNT_W]  <= count_next;
      row_wr_data_reg[ROW_INDEX_LSB+:LEN_W]    <= index_next;
      row_wr_data_reg[ROW_LENGTH_LSB+:LEN_W]   <= length_next;
      row_wr_data_reg[ROW_CRC_LSB+:16]         <= crc_next;
      row_wr_data_reg[ROW_INV_BIT]             <= in_frame_next ? inv_next : owed_next;
      row_wr_data_reg[ROW_CLIP_BIT]            <= clip_next;
      row_wr_data_reg[ROW_SETTLED_BIT]         <= settled_next;
      row_wr_data_reg[ROW_GEN_LSB+:`MTK_GEN_W] <= tag_reg[`MTK_TAG_GEN];
    end
  end

  // The soft decision, the position fields of the tag, the squelch level,
  // the derotator's frequency and the oldest history bit are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{s_soft, tag_reg[`MTK_TAG_SIDX], tag_reg[`MTK_TAG_DPHASE],
                         tag_reg[`MTK_TAG_TRACK], tag_reg[`MTK_TAG_DSTROBE],
                         tag_reg[`MTK_TAG_CH], tag_reg[`MTK_TAG_SQ_LEVEL],
                         tag_reg[`MTK_TAG_RATE], side_reg[`MTK_SIDE_FREQ],
                         hist_next[HIST_W], dots_next[HIST_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Tag bits above the Mintaka-RX tag serve only the header selection
  generate
    if (TAG_W > `MTK_TAG_W) begin : g_upper_tag
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_upper = ^tag_reg[TAG_W-1:`MTK_TAG_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
