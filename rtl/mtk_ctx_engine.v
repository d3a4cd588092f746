// ============================================================================
// mtk_ctx_engine.v : slot issue, channel entries and event store
// ============================================================================
`include "mtk_defs.vh"

module mtk_ctx_engine #(
    parameter NUM_CHANNELS    = 128,
    parameter CLEAR_AT_COMMIT = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    output wire                        slot_pop,
    input  wire                        beat_valid,
    input  wire [       `MTK_CH_W-1:0] beat_channel,
    input  wire [     2*`MTK_IN_W-1:0] beat_data,
    output wire                        cfg_rd_valid,
    output wire [       `MTK_CH_W-1:0] cfg_rd_channel,
    input  wire                        cfg_rd_enable,
    input  wire [     `MTK_RATE_W-1:0] cfg_rd_rate,
    input  wire                        cfg_rd_crc_drop,
    input  wire [                 7:0] cfg_rd_sq_level,
    input  wire [                 3:0] cfg_rd_sync_err,
    input  wire [                 3:0] cfg_rd_dot_run,
    input  wire                        cfg_wr_valid,
    input  wire [       `MTK_CH_W-1:0] cfg_wr_channel,
    input  wire                        cfg_wr_enable,
    input  wire [     `MTK_RATE_W-1:0] cfg_wr_rate,
    input  wire                        clear_req_valid,
    input  wire [       `MTK_CH_W-1:0] clear_req_channel,
    output wire [    NUM_CHANNELS-1:0] act_enable,
    input  wire [       `MTK_CH_W-1:0] act_rd_channel,
    output wire                        act_rd_enable,
    output wire [     `MTK_RATE_W-1:0] act_rd_rate,
    input  wire                        ev_valid,
    input  wire [       `MTK_CH_W-1:0] ev_channel,
    input  wire [       `MTK_EV_W-1:0] ev_code,
    input  wire [`MTK_EVENT_TGT_W-1:0] ev_index,
    input  wire [      `MTK_GEN_W-1:0] ev_gen,
    output wire                        m_valid,
    output wire [      `MTK_TAG_W-1:0] m_tag,
    output wire [       `MTK_IN_W-1:0] m_i,
    output wire [       `MTK_IN_W-1:0] m_q
);

  localparam N = NUM_CHANNELS;
  localparam ADDR_W = (N > 1) ? $clog2(N) : 1;
  localparam [`MTK_CH_W:0] CH_LIMIT = N[`MTK_CH_W:0];
  localparam RATE_W = `MTK_RATE_W;
  localparam GEN_W = `MTK_GEN_W;
  localparam IDX_W = `MTK_IDX_W;
  localparam SIDX_W = `MTK_SIDX_W;
  localparam DPHASE_W = `MTK_DPHASE_W;
  localparam EV_W = `MTK_EV_W;
  localparam TGT_W = `MTK_EVENT_TGT_W;
  localparam DATA_W = 2 * `MTK_IN_W;

  // Slot phases
  localparam [`MTK_PHASE_W-1:0] PHASE_LAST = 4'd15;

  // Event bound, the target less one
  localparam [TGT_W-1:0] BOUND_OFFSET = `MTK_EVENT_DELAY - 1;

  // Entry row fields
  localparam ENTRY_IDX_LSB = 0;
  localparam ENTRY_SIDX_LSB = ENTRY_IDX_LSB + IDX_W;
  localparam ENTRY_DPHASE_LSB = ENTRY_SIDX_LSB + SIDX_W;
  localparam ENTRY_TRACK = ENTRY_DPHASE_LSB + DPHASE_W;
  localparam ENTRY_W = ENTRY_TRACK + 1;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  // Held at 15 in reset, so phase 0 and the first pop fall in the first cycle
  // after reset, as the register store counts.
  reg [`MTK_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_LAST;
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  reg slot_pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_pop_reg <= 1'b0;
    end else begin
      slot_pop_reg <= (phase_reg == PHASE_LAST);
    end
  end

  assign slot_pop = slot_pop_reg;

  // The scheduler answers a pop two cycles later, and a beat at any other
  // time is ignored.
  reg pop_d1_reg;
  reg pop_d2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_d1_reg <= 1'b0;
      pop_d2_reg <= 1'b0;
    end else begin
      pop_d1_reg <= slot_pop_reg;
      pop_d2_reg <= pop_d1_reg;
    end
  end

  // ==========================================================================
  // Per-channel state
  // ==========================================================================
  reg [       N-1:0] act_enable_reg;
  reg [N*RATE_W-1:0] act_rate_reg;
  reg [ N*GEN_W-1:0] gen_reg;
  reg [       N-1:0] pend_init_reg;
  reg [       N-1:0] pend_discard_reg;
  reg [  N*EV_W-1:0] ev_code_reg;
  reg [ N*TGT_W-1:0] ev_bound_reg;

  assign act_enable = act_enable_reg;

  // Active values for the APB op of the register store
  wire act_rd_in_range = ({1'b0, act_rd_channel} < CH_LIMIT);
  wire [ADDR_W-1:0] act_rd_index = act_rd_channel[ADDR_W-1:0];

  assign act_rd_enable = act_rd_in_range && act_enable_reg[act_rd_index];
  assign act_rd_rate = act_rd_in_range ? act_rate_reg[act_rd_index*RATE_W+:RATE_W] : `MTK_RATE_9K6;

  // ==========================================================================
  // Beat stage, bank reads
  // ==========================================================================
  wire beat_take = beat_valid && pop_d2_reg && ({1'b0, beat_channel} < CH_LIMIT);
  wire [ADDR_W-1:0] beat_index = beat_channel[ADDR_W-1:0];

  // Slot configuration, returned by the register store in the commit cycle
  assign cfg_rd_valid   = beat_take;
  assign cfg_rd_channel = beat_channel;

  reg slot_valid_reg;
  reg [`MTK_CH_W-1:0] slot_channel_reg;
  reg [ADDR_W-1:0] slot_index_reg;
  reg [DATA_W-1:0] slot_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= 1'b0;
    end else begin
      slot_valid_reg <= beat_take;
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      slot_channel_reg <= beat_channel;
      slot_index_reg <= beat_index;
      slot_data_reg <= beat_data;
    end
  end

  // Entry bank, written back one cycle after the read
  wire               entry_wr_en;
  wire [ENTRY_W-1:0] entry_wr_data;
  wire [ENTRY_W-1:0] entry_rd_data;

  mtk_ctx_bank #(
      .DEPTH (N),
      .WIDTH (ENTRY_W),
      .ADDR_W(ADDR_W)
  ) u_entry_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (beat_take),
      .rd_addr(beat_index),
      .rd_data(entry_rd_data),
      .wr_en  (entry_wr_en),
      .wr_addr(slot_index_reg),
      .wr_data(entry_wr_data)
  );

  // ==========================================================================
  // Commit stage
  // ==========================================================================
  wire [ADDR_W-1:0] ch = slot_index_reg;
  wire commit = slot_valid_reg && act_enable_reg[ch];

  wire [RATE_W-1:0] old_rate = act_rate_reg[ch*RATE_W+:RATE_W];
  wire [GEN_W-1:0] old_gen = gen_reg[ch*GEN_W+:GEN_W];
  wire [EV_W-1:0] old_code = ev_code_reg[ch*EV_W+:EV_W];
  wire old_init = pend_init_reg[ch];
  wire [TGT_W-1:0] old_bound = ev_bound_reg[ch*TGT_W+:TGT_W];
  wire old_discard = pend_discard_reg[ch];
  wire new_cfg_enable = cfg_rd_enable;
  wire [RATE_W-1:0] new_cfg_rate = cfg_rd_rate;

  wire [IDX_W-1:0] last_idx = entry_rd_data[ENTRY_IDX_LSB+:IDX_W];
  wire [SIDX_W-1:0] last_sidx = entry_rd_data[ENTRY_SIDX_LSB+:SIDX_W];
  wire [DPHASE_W-1:0] last_dphase = entry_rd_data[ENTRY_DPHASE_LSB+:DPHASE_W];
  wire last_track = entry_rd_data[ENTRY_TRACK];

  // Last DPHASE of a 4-sps sample, D - 1
  function [DPHASE_W-1:0] dphase_last;
    input [RATE_W-1:0] rate;
    begin
      case (rate)
        `MTK_RATE_9K6: dphase_last = 2'd0;
        `MTK_RATE_4K8: dphase_last = 2'd1;
        default:       dphase_last = 2'd3;
      endcase
    end
  endfunction

  // Beat in sequence
  wire [DPHASE_W-1:0] old_dphase_last = dphase_last(old_rate);
  wire sample_start = (last_dphase == old_dphase_last);
  wire [DPHASE_W-1:0] seq_dphase = sample_start ? {DPHASE_W{1'b0}} : last_dphase + 1'b1;
  wire [SIDX_W-1:0] seq_sidx = sample_start ? last_sidx + 1'b1 : last_sidx;
  wire [IDX_W-1:0] seq_idx = old_init ? {IDX_W{1'b0}} : last_idx + 1'b1;
  wire seq_dstrobe = (seq_dphase == old_dphase_last);

  // Pending event. The bound is the target less one, kept modulo 16, and the
  // distance of IDX + 1 from the target lies in -7 to +3, so bit 3 of the
  // 4-bit difference is the sign. A channel with init pending has no due event.
  wire [TGT_W-1:0] target_distance = last_idx[TGT_W-1:0] - old_bound;
  wire command_clear = old_init || old_discard;
  wire event_due = !command_clear && (old_code != `MTK_EV_NONE) && seq_dstrobe &&
                   !target_distance[TGT_W-1];

  // A CONFIG event whose change was written back is dropped at its beat
  wire cfg_differs = !new_cfg_enable || (new_cfg_rate != old_rate);
  wire config_due = event_due && (old_code == `MTK_EV_CONFIG) && cfg_differs;
  wire track_due = event_due && (old_code == `MTK_EV_TRACK);
  wire reacq_due = event_due && (old_code == `MTK_EV_REACQ);

  // Clear
  wire clear = command_clear || config_due;
  wire new_enable = clear ? new_cfg_enable : 1'b1;
  wire [RATE_W-1:0] new_rate = clear ? new_cfg_rate : old_rate;
  wire [GEN_W-1:0] new_gen = clear ? old_gen + 1'b1 : old_gen;
  wire [EV_W-1:0] new_code = (clear || event_due) ? `MTK_EV_NONE : old_code;
  wire [DPHASE_W-1:0] new_dphase = clear ? dphase_last(new_cfg_rate) : seq_dphase;
  wire [SIDX_W-1:0] new_sidx = clear ? {SIDX_W{1'b0}} : seq_sidx;
  wire new_dstrobe = clear || seq_dstrobe;
  wire new_track = !clear && (track_due || (last_track && !reacq_due));
  wire new_cfgpend = (new_cfg_enable != new_enable) || (new_cfg_rate != new_rate);

  assign entry_wr_en   = commit;
  assign entry_wr_data = {new_track, new_dphase, new_sidx, seq_idx};

  // ==========================================================================
  // Event merge, after the commit of the same cycle
  // ==========================================================================
  wire ev_in_range = ({1'b0, ev_channel} < CH_LIMIT);
  wire [ADDR_W-1:0] event_index = ev_channel[ADDR_W-1:0];
  wire [TGT_W-1:0] event_bound = ev_index + BOUND_OFFSET;
  wire ev_meets_commit = commit && (event_index == ch);
  wire [GEN_W-1:0] ev_cur_gen = ev_meets_commit ? new_gen : gen_reg[event_index*GEN_W+:GEN_W];
  wire [EV_W-1:0] ev_cur_code = ev_meets_commit ? new_code : ev_code_reg[event_index*EV_W+:EV_W];

  // Codes are ordered by priority, CONFIG over REACQ over TRACK
  wire event_accept = ev_valid && ev_in_range && (ev_gen == ev_cur_gen) && (ev_code > ev_cur_code);

  // ==========================================================================
  // Clear commands, delayed to the commit of the popped beat
  // ==========================================================================
  // A command in the cycle of slot_pop or earlier reaches the flags before
  // that beat commits, and a later one waits for the next beat.
  reg clear_d1_valid_reg;
  reg [ADDR_W-1:0] clear_d1_index_reg;
  reg clear_d2_valid_reg;
  reg [ADDR_W-1:0] clear_d2_index_reg;

  // With CLEAR_AT_COMMIT a request can come in the commit cycle. It is
  // dropped when that commit clears the same channel, because the beat
  // already restarts the channel, and it waits for the next beat otherwise.
  wire clear_req_index_hit = (clear_req_channel[ADDR_W-1:0] == ch);
  wire clear_req_met = (CLEAR_AT_COMMIT != 0) && commit && clear && clear_req_index_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_d1_valid_reg <= 1'b0;
      clear_d2_valid_reg <= 1'b0;
    end else begin
      clear_d1_valid_reg <= clear_req_valid && ({1'b0, clear_req_channel} < CH_LIMIT) &&
          !clear_req_met;
      clear_d2_valid_reg <= clear_d1_valid_reg;
    end
  end

  always @(posedge clk) begin
    clear_d1_index_reg <= clear_req_channel[ADDR_W-1:0];
    clear_d2_index_reg <= clear_d1_index_reg;
  end

  // ==========================================================================
  // Per-channel state update
  // ==========================================================================
  // Only an enable of a disabled channel acts on a configuration write
  wire cfg_wr_here = cfg_wr_valid && cfg_wr_enable && ({1'b0, cfg_wr_channel} < CH_LIMIT);
  wire [ADDR_W-1:0] cfg_wr_index = cfg_wr_channel[ADDR_W-1:0];

  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_channel
      wire commit_here = commit && (ch == c);
      wire enable_now = cfg_wr_here && (cfg_wr_index == c) && !act_enable_reg[c];
      wire clear_here = clear_d2_valid_reg && (clear_d2_index_reg == c) && act_enable_reg[c];
      wire event_here = event_accept && (event_index == c);

      always @(posedge clk) begin
        if (!rst_n) begin
          act_enable_reg[c]              <= 1'b0;
          act_rate_reg[c*RATE_W+:RATE_W] <= `MTK_RATE_9K6;
          gen_reg[c*GEN_W+:GEN_W]        <= {GEN_W{1'b0}};
          pend_init_reg[c]               <= 1'b0;
          pend_discard_reg[c]            <= 1'b0;
          ev_code_reg[c*EV_W+:EV_W]      <= `MTK_EV_NONE;
        end else begin
          if (enable_now) begin
            act_enable_reg[c]              <= 1'b1;
            act_rate_reg[c*RATE_W+:RATE_W] <= cfg_wr_rate;
          end else if (commit_here && clear) begin
            act_enable_reg[c]              <= new_cfg_enable;
            act_rate_reg[c*RATE_W+:RATE_W] <= new_cfg_rate;
          end

          if (commit_here) begin
            gen_reg[c*GEN_W+:GEN_W] <= new_gen;
          end

          if (enable_now) begin
            pend_init_reg[c] <= 1'b1;
          end else if (commit_here) begin
            pend_init_reg[c] <= 1'b0;
          end

          if (clear_here) begin
            pend_discard_reg[c] <= 1'b1;
          end else if (commit_here) begin
            pend_discard_reg[c] <= 1'b0;
          end

          if (event_here) begin
            ev_code_reg[c*EV_W+:EV_W] <= ev_code;
          end else if (commit_here) begin
            ev_code_reg[c*EV_W+:EV_W] <= new_code;
          end
        end
      end

      // The bound is read only while a code is pending, so it is not reset
      always @(posedge clk) begin
        if (event_here) begin
          ev_bound_reg[c*TGT_W+:TGT_W] <= event_bound;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Issue
  // ==========================================================================
  reg                  m_valid_reg;
  reg [`MTK_TAG_W-1:0] m_tag_reg;
  reg [ `MTK_IN_W-1:0] m_i_reg;
  reg [ `MTK_IN_W-1:0] m_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= commit;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      m_tag_reg[`MTK_TAG_CH]       <= slot_channel_reg;
      m_tag_reg[`MTK_TAG_IDX]      <= seq_idx;
      m_tag_reg[`MTK_TAG_SIDX]     <= new_sidx;
      m_tag_reg[`MTK_TAG_GEN]      <= new_gen;
      m_tag_reg[`MTK_TAG_RATE]     <= new_rate;
      m_tag_reg[`MTK_TAG_DPHASE]   <= new_dphase;
      m_tag_reg[`MTK_TAG_CLR]      <= clear;
      m_tag_reg[`MTK_TAG_DISCARD]  <= clear && !old_init;
      m_tag_reg[`MTK_TAG_TRACK]    <= new_track;
      m_tag_reg[`MTK_TAG_REACQ]    <= reacq_due;
      m_tag_reg[`MTK_TAG_CFGPEND]  <= new_cfgpend;
      m_tag_reg[`MTK_TAG_DSTROBE]  <= new_dstrobe;
      m_tag_reg[`MTK_TAG_SQ_LEVEL] <= cfg_rd_sq_level;
      m_tag_reg[`MTK_TAG_SYNC_ERR] <= cfg_rd_sync_err;
      m_tag_reg[`MTK_TAG_DOT_RUN]  <= cfg_rd_dot_run;
      m_tag_reg[`MTK_TAG_CRC_DROP] <= cfg_rd_crc_drop;
      m_i_reg                      <= slot_data_reg[`MTK_IN_W+:`MTK_IN_W];
      m_q_reg                      <= slot_data_reg[0+:`MTK_IN_W];
    end
  end

  assign m_valid = m_valid_reg;
  assign m_tag   = m_tag_reg;
  assign m_i     = m_i_reg;
  assign m_q     = m_q_reg;

endmodule
