// ============================================================================
// mtk_ctx_engine.v : slot issue, channel entries and event store
// ============================================================================
`include "mtk_defs.vh"

module mtk_ctx_engine #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                                clk,
    input  wire                                rst_n,
    output wire                                slot_pop,
    input  wire                                beat_valid,
    input  wire [               `MTK_CH_W-1:0] beat_channel,
    input  wire [             2*`MTK_IN_W-1:0] beat_data,
    input  wire [            NUM_CHANNELS-1:0] cfg_enable,
    input  wire [NUM_CHANNELS*`MTK_RATE_W-1:0] cfg_rate,
    input  wire                                clear_req_valid,
    input  wire [               `MTK_CH_W-1:0] clear_req_channel,
    output wire [            NUM_CHANNELS-1:0] act_enable,
    output wire [NUM_CHANNELS*`MTK_RATE_W-1:0] act_rate,
    input  wire                                ev_valid,
    input  wire [               `MTK_CH_W-1:0] ev_channel,
    input  wire [               `MTK_EV_W-1:0] ev_code,
    input  wire [              `MTK_IDX_W-1:0] ev_index,
    input  wire [              `MTK_GEN_W-1:0] ev_gen,
    output wire                                m_valid,
    output wire [              `MTK_TAG_W-1:0] m_tag,
    output wire [               `MTK_IN_W-1:0] m_i,
    output wire [               `MTK_IN_W-1:0] m_q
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
  localparam DATA_W = 2 * `MTK_IN_W;

  // Slot phases
  localparam [`MTK_PHASE_W-1:0] PHASE_POP = 4'd0;
  localparam [`MTK_PHASE_W-1:0] PHASE_LAST = 4'd15;

  // Entry row fields
  localparam ENTRY_IDX_LSB = 0;
  localparam ENTRY_SIDX_LSB = ENTRY_IDX_LSB + IDX_W;
  localparam ENTRY_DPHASE_LSB = ENTRY_SIDX_LSB + SIDX_W;
  localparam ENTRY_TRACK = ENTRY_DPHASE_LSB + DPHASE_W;
  localparam ENTRY_W = ENTRY_TRACK + 1;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  reg [`MTK_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_POP;
    end else if (phase_reg == PHASE_LAST) begin
      phase_reg <= PHASE_POP;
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

  assign act_enable = act_enable_reg;
  assign act_rate   = act_rate_reg;

  // ==========================================================================
  // Beat stage, bank reads
  // ==========================================================================
  wire beat_take = beat_valid && pop_d2_reg && ({1'b0, beat_channel} < CH_LIMIT);
  wire [ADDR_W-1:0] beat_index = beat_channel[ADDR_W-1:0];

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

  // Event targets. A read that meets a write of the same row is skipped,
  // and the commit takes the target from the bypass register instead.
  wire              event_accept;
  wire [ADDR_W-1:0] event_index;
  wire [ IDX_W-1:0] event_target = ev_index + `MTK_EVENT_DELAY;
  // Stored less one, so the due test at the commit compares it with the last
  // IDX of the bank row and waits for no increment.
  wire [ IDX_W-1:0] event_bound = event_target - 1'b1;
  wire              target_rd_en = beat_take && !(event_accept && (event_index == beat_index));
  wire [ IDX_W-1:0] target_rd_data;

  mtk_sram_2p #(
      .DEPTH (N),
      .WIDTH (IDX_W),
      .ADDR_W(ADDR_W)
  ) u_target_store (
      .clk    (clk),
      .wr_en  (event_accept),
      .wr_addr(event_index),
      .wr_data(event_bound),
      .rd_en  (target_rd_en),
      .rd_addr(beat_index),
      .rd_data(target_rd_data)
  );

  reg              bypass_valid_reg;
  reg [ADDR_W-1:0] bypass_index_reg;
  reg [ IDX_W-1:0] bypass_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_valid_reg <= 1'b0;
    end else begin
      bypass_valid_reg <= event_accept;
    end
  end

  always @(posedge clk) begin
    if (event_accept) begin
      bypass_index_reg  <= event_index;
      bypass_target_reg <= event_bound;
    end
  end

  // ==========================================================================
  // Commit stage
  // ==========================================================================
  wire [ADDR_W-1:0] ch = slot_index_reg;
  wire commit = slot_valid_reg && act_enable_reg[ch];

  wire [RATE_W-1:0] old_rate = act_rate_reg[ch*RATE_W+:RATE_W];
  wire [GEN_W-1:0] old_gen = gen_reg[ch*GEN_W+:GEN_W];
  wire [EV_W-1:0] old_code = ev_code_reg[ch*EV_W+:EV_W];
  wire old_init = pend_init_reg[ch];
  wire old_discard = pend_discard_reg[ch];
  wire new_cfg_enable = cfg_enable[ch];
  wire [RATE_W-1:0] new_cfg_rate = cfg_rate[ch*RATE_W+:RATE_W];

  wire [IDX_W-1:0] last_idx = entry_rd_data[ENTRY_IDX_LSB+:IDX_W];
  wire [SIDX_W-1:0] last_sidx = entry_rd_data[ENTRY_SIDX_LSB+:SIDX_W];
  wire [DPHASE_W-1:0] last_dphase = entry_rd_data[ENTRY_DPHASE_LSB+:DPHASE_W];
  wire last_track = entry_rd_data[ENTRY_TRACK];

  wire bypass_hit = bypass_valid_reg && (bypass_index_reg == ch);
  wire [IDX_W-1:0] bound = bypass_hit ? bypass_target_reg : target_rd_data;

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

  // Pending event, target compared modulo 2^32. The distance of IDX + 1 from
  // the target equals that of IDX from the bound, and a channel with init
  // pending has no due event.
  wire [IDX_W-1:0] target_distance = last_idx - bound;
  wire command_clear = old_init || old_discard;
  wire event_due = !command_clear && (old_code != `MTK_EV_NONE) && seq_dstrobe &&
                   !target_distance[IDX_W-1];
  wire config_due = event_due && (old_code == `MTK_EV_CONFIG);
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
  assign event_index = ev_channel[ADDR_W-1:0];
  wire ev_meets_commit = commit && (event_index == ch);
  wire [GEN_W-1:0] ev_cur_gen = ev_meets_commit ? new_gen : gen_reg[event_index*GEN_W+:GEN_W];
  wire [EV_W-1:0] ev_cur_code = ev_meets_commit ? new_code : ev_code_reg[event_index*EV_W+:EV_W];

  // Codes are ordered by priority, CONFIG over REACQ over TRACK
  assign event_accept = ev_valid && ev_in_range && (ev_gen == ev_cur_gen) && (ev_code > ev_cur_code);

  // ==========================================================================
  // Clear commands, delayed to the commit of the popped beat
  // ==========================================================================
  // A command in the cycle of slot_pop or earlier reaches the flags before
  // that beat commits, and a later one waits for the next beat.
  reg              clear_d1_valid_reg;
  reg [ADDR_W-1:0] clear_d1_index_reg;
  reg              clear_d2_valid_reg;
  reg [ADDR_W-1:0] clear_d2_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_d1_valid_reg <= 1'b0;
      clear_d2_valid_reg <= 1'b0;
    end else begin
      clear_d1_valid_reg <= clear_req_valid && ({1'b0, clear_req_channel} < CH_LIMIT);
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
  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_channel
      wire commit_here = commit && (ch == c);
      wire enable_now = !act_enable_reg[c] && cfg_enable[c];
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
          if (enable_now || (commit_here && clear)) begin
            act_enable_reg[c]              <= cfg_enable[c];
            act_rate_reg[c*RATE_W+:RATE_W] <= cfg_rate[c*RATE_W+:RATE_W];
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
      m_tag_reg[`MTK_TAG_CH]      <= slot_channel_reg;
      m_tag_reg[`MTK_TAG_IDX]     <= seq_idx;
      m_tag_reg[`MTK_TAG_SIDX]    <= new_sidx;
      m_tag_reg[`MTK_TAG_GEN]     <= new_gen;
      m_tag_reg[`MTK_TAG_RATE]    <= new_rate;
      m_tag_reg[`MTK_TAG_DPHASE]  <= new_dphase;
      m_tag_reg[`MTK_TAG_CLR]     <= clear;
      m_tag_reg[`MTK_TAG_DISCARD] <= clear && !old_init;
      m_tag_reg[`MTK_TAG_TRACK]   <= new_track;
      m_tag_reg[`MTK_TAG_REACQ]   <= reacq_due;
      m_tag_reg[`MTK_TAG_CFGPEND] <= new_cfgpend;
      m_tag_reg[`MTK_TAG_DSTROBE] <= new_dstrobe;
      m_i_reg                     <= slot_data_reg[`MTK_IN_W+:`MTK_IN_W];
      m_q_reg                     <= slot_data_reg[0+:`MTK_IN_W];
    end
  end

  assign m_valid = m_valid_reg;
  assign m_tag   = m_tag_reg;
  assign m_i     = m_i_reg;
  assign m_q     = m_q_reg;

endmodule
