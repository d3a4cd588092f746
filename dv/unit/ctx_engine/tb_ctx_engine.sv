// ============================================================================
// tb_ctx_engine.sv : testbench of the context engine
// ============================================================================
`include "mtk_defs.vh"

module tb_ctx_engine #(
    parameter NUM_CHANNELS    = 4,
    parameter CLEAR_AT_COMMIT = 0
);

  localparam N = NUM_CHANNELS;
  localparam SLOT = 16;
  localparam POP_TO_BEAT = 2;
  localparam POP_TO_COMMIT = 3;
  localparam EVENT_DELAY = `MTK_EVENT_DELAY;

  // Channel N stands for an absent channel, which the 7-bit port cannot
  // carry at 128 channels.
  localparam CH_PICK_MAX = (N < 128) ? N : N - 1;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                   rst_n;
  wire                  slot_pop;
  reg                   beat_valid;
  reg  [           6:0] beat_channel;
  reg  [          23:0] beat_data;
  wire                  cfg_rd_valid;
  wire [           6:0] cfg_rd_channel;
  reg                   cfg_rd_enable;
  reg  [           1:0] cfg_rd_rate;
  reg                   cfg_rd_crc_drop;
  reg  [           7:0] cfg_rd_sq_level;
  reg  [           3:0] cfg_rd_sync_err;
  reg  [           3:0] cfg_rd_dot_run;
  reg                   cfg_wr_valid;
  reg  [           6:0] cfg_wr_channel;
  reg                   cfg_wr_enable;
  reg  [           1:0] cfg_wr_rate;
  reg                   clear_req_valid;
  reg  [           6:0] clear_req_channel;
  wire [         N-1:0] act_enable;
  reg  [           6:0] act_rd_channel;
  wire                  act_rd_enable;
  wire [           1:0] act_rd_rate;
  reg                   ev_valid;
  reg  [           6:0] ev_channel;
  reg  [           1:0] ev_code;
  reg  [           3:0] ev_index;
  reg  [           3:0] ev_gen;
  wire                  m_valid;
  wire [`MTK_TAG_W-1:0] m_tag;
  wire [          11:0] m_i;
  wire [          11:0] m_q;

  mtk_ctx_engine #(
      .NUM_CHANNELS   (N),
      .CLEAR_AT_COMMIT(CLEAR_AT_COMMIT)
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
  // Register store model: written CFG fields, slot read and enable strobes
  // ==========================================================================
  typedef struct {
    bit       enable;
    bit [1:0] rate;
    bit       crc_drop;
    bit [7:0] sq_level;
    bit [3:0] sync_err;
    bit [3:0] dot_run;
  } config_t;

  typedef struct {
    bit [6:0] ch;
    bit       strobe0;
    config_t  value;
  } write_t;

  localparam config_t CONFIG_RESET = '{
      enable: 1'b0,
      rate: 2'd0,
      crc_drop: 1'b0,
      sq_level: 8'd60,
      sync_err: 4'd1,
      dot_run: 4'd8
  };

  config_t written[N];
  write_t  write_q[$];

  // ==========================================================================
  // Reference model of the channel semantics
  // ==========================================================================
  typedef struct {
    bit        act_en;
    bit [1:0]  act_rate;
    bit [3:0]  gen;
    bit        pend_init;
    bit        pend_clear;
    bit [1:0]  code;
    bit [31:0] target;
    bit [31:0] idx;
    bit [15:0] sidx;
    bit [1:0]  dphase;
    bit        track;
  } channel_t;

  typedef struct {
    bit        valid;
    bit [6:0]  ch;
    bit        clear_cmd;
    bit [23:0] data;
    config_t   cfg;
    longint    pop_cycle;
  } slot_t;

  channel_t model[N];
  int unsigned seed;
  int errors = 0;
  longint cyc = 0;

  slot_t slot_q[$];
  bit exp_valid;
  bit [`MTK_TAG_W-1:0] exp_tag;
  bit [23:0] exp_data;

  int n_issued, n_init, n_discard, n_config, n_track, n_reacq, n_cfgpend, n_disabled_clear;
  int n_events, n_events_taken, n_clears, n_same_channel;
  int n_config_dropped, n_enables, n_writes, n_cancels;
  int cancel_pct = 0;

  // Clear commands in the commit cycle of their channel
  int commit_clear_pct = 0;
  int n_meet_clear, n_meet_plain;
  bit commit_done;
  bit commit_was_clear;
  bit [6:0] commit_channel;

  function automatic bit [1:0] last_phase(bit [1:0] rate);
    return (rate == 0) ? 2'd0 : (rate == 1) ? 2'd1 : 2'd3;
  endfunction

  // Stimulus state read by the model
  longint beat_cycle = -1;
  slot_t next_beat;
  bit [6:0] last_slot_channel;
  bit [3:0] phase_now;
  bit read_seen;
  config_t read_value;

  task automatic fail(string what, int ch, string detail);
    $error("seed %0d cycle %0d ch %0d: %s %s", seed, cyc, ch, what, detail);
    errors++;
  endtask

  // Commit of one beat, as the specification orders it
  task automatic commit_beat(slot_t s);
    channel_t m;
    bit [1:0] old_last, seq_dphase, new_rate;
    bit [15:0] seq_sidx;
    bit [31:0] seq_idx;
    bit seq_strobe, due, config_due, clear, new_en, reacq, differs;
    if (!model[s.ch].act_en) return;
    commit_done = 1;
    commit_channel = s.ch;
    m = model[s.ch];
    old_last = last_phase(m.act_rate);
    seq_dphase = (m.dphase == old_last) ? 2'd0 : m.dphase + 2'd1;
    seq_sidx = (m.dphase == old_last) ? m.sidx + 16'd1 : m.sidx;
    seq_idx = m.pend_init ? 32'd0 : m.idx + 32'd1;
    seq_strobe = (seq_dphase == old_last);
    due = !(m.pend_init || s.clear_cmd) && m.code != 0 && seq_strobe &&
        $signed(seq_idx - m.target) >= 0;
    differs = !s.cfg.enable || s.cfg.rate != m.act_rate;
    config_due = due && m.code == `MTK_EV_CONFIG && differs;
    if (due && m.code == `MTK_EV_CONFIG && !differs) n_config_dropped++;
    clear = m.pend_init || s.clear_cmd || config_due;
    reacq = due && m.code == `MTK_EV_REACQ;
    new_en = clear ? s.cfg.enable : 1'b1;
    new_rate = clear ? s.cfg.rate : m.act_rate;

    exp_tag = '0;
    exp_tag[`MTK_TAG_CH] = s.ch;
    exp_tag[`MTK_TAG_IDX] = seq_idx;
    exp_tag[`MTK_TAG_SIDX] = clear ? 16'd0 : seq_sidx;
    exp_tag[`MTK_TAG_GEN] = clear ? m.gen + 4'd1 : m.gen;
    exp_tag[`MTK_TAG_RATE] = new_rate;
    exp_tag[`MTK_TAG_DPHASE] = clear ? last_phase(new_rate) : seq_dphase;
    exp_tag[`MTK_TAG_CLR] = clear;
    exp_tag[`MTK_TAG_DISCARD] = clear && !m.pend_init;
    exp_tag[`MTK_TAG_TRACK] = clear ? 1'b0 :
                              (due && m.code == `MTK_EV_TRACK) ? 1'b1 : reacq ? 1'b0 : m.track;
    exp_tag[`MTK_TAG_REACQ] = reacq;
    exp_tag[`MTK_TAG_CFGPEND] = (s.cfg.enable != new_en) || (s.cfg.rate != new_rate);
    exp_tag[`MTK_TAG_DSTROBE] = clear || seq_strobe;
    exp_tag[`MTK_TAG_SQ_LEVEL] = s.cfg.sq_level;
    exp_tag[`MTK_TAG_SYNC_ERR] = s.cfg.sync_err;
    exp_tag[`MTK_TAG_DOT_RUN] = s.cfg.dot_run;
    exp_tag[`MTK_TAG_CRC_DROP] = s.cfg.crc_drop;
    exp_valid = 1;
    exp_data = s.data;
    commit_was_clear = clear;

    if (due && m.code == `MTK_EV_TRACK) n_track++;

    m.idx = seq_idx;
    m.sidx = exp_tag[`MTK_TAG_SIDX];
    m.dphase = exp_tag[`MTK_TAG_DPHASE];
    m.track = exp_tag[`MTK_TAG_TRACK];
    m.gen = exp_tag[`MTK_TAG_GEN];
    m.pend_init = 0;
    if (clear || due) m.code = 0;
    if (clear) begin
      m.act_en   = new_en;
      m.act_rate = new_rate;
    end
    model[s.ch] = m;

    n_issued++;
    if (clear && !exp_tag[`MTK_TAG_DISCARD]) n_init++;
    if (exp_tag[`MTK_TAG_DISCARD]) n_discard++;
    if (config_due) n_config++;

    if (reacq) n_reacq++;
    if (exp_tag[`MTK_TAG_CFGPEND]) n_cfgpend++;
    if (clear && !new_en) n_disabled_clear++;
  endtask

  always @(posedge clk) begin
    bit [N-1:0] act_before;
    cyc = cyc + 1;
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        model[c].act_en = 0;
        model[c].act_rate = 0;
        model[c].gen = 0;
        model[c].pend_init = 0;
        model[c].pend_clear = 0;
        model[c].code = 0;
        model[c].track = 0;
        written[c] = CONFIG_RESET;
      end
      slot_q.delete();
      write_q.delete();
      exp_valid = 0;
      read_seen = 0;
      phase_now = 4'd14;
    end else begin
      phase_now = slot_pop ? 4'd0 : phase_now + 4'd1;

      // Outputs of this cycle
      if (m_valid !== exp_valid) begin
        fail("m_valid", exp_tag[`MTK_TAG_CH], $sformatf("seen %b expected %b", m_valid, exp_valid));
      end else if (exp_valid && (m_tag !== exp_tag || {m_i, m_q} !== exp_data)) begin
        fail("tag", exp_tag[`MTK_TAG_CH], $sformatf(
             "seen %h i %h q %h expected %h data %h (diff %h)",
             m_tag,
             m_i,
             m_q,
             exp_tag,
             exp_data,
             m_tag ^ exp_tag
             ));
      end
      for (int c = 0; c < N; c++) begin
        if (act_enable[c] !== model[c].act_en) begin
          fail("act", c, $sformatf("seen %b expected %b", act_enable[c], model[c].act_en));
        end
      end
      if (act_rd_channel < N) begin
        if (act_rd_enable !== model[act_rd_channel].act_en ||
            act_rd_rate !== model[act_rd_channel].act_rate) begin
          fail("act_rd", act_rd_channel, $sformatf(
               "seen %b/%0d expected %b/%0d",
               act_rd_enable,
               act_rd_rate,
               model[act_rd_channel].act_en,
               model[act_rd_channel].act_rate
               ));
        end
      end else if (act_rd_enable !== 1'b0) begin
        fail("act_rd", act_rd_channel, "absent channel reads enabled");
      end
      if (cfg_rd_valid !== (beat_valid && cyc == beat_cycle && beat_channel < N)) begin
        fail("cfg_rd_valid", beat_channel, $sformatf("seen %b", cfg_rd_valid));
      end
      exp_valid = 0;
      for (int c = 0; c < N; c++) act_before[c] = model[c].act_en;

      // Commit, then the event of the same cycle
      commit_done = 0;
      if (slot_q.size() != 0 && slot_q[0].pop_cycle + POP_TO_COMMIT == cyc) begin
        slot_t s;
        s = slot_q.pop_front();
        if (s.valid) commit_beat(s);
      end
      if (ev_valid && ev_channel < N) begin
        n_events++;
        if (ev_gen == model[ev_channel].gen && ev_code > model[ev_channel].code) begin
          model[ev_channel].code   = ev_code;
          model[ev_channel].target = ev_full_index + EVENT_DELAY;
          n_events_taken++;
          // Some changes are written back while their CONFIG event waits
          if (ev_code == `MTK_EV_CONFIG && model[ev_channel].act_en && $urandom_range(
                  0, 99
              ) < cancel_pct) begin
            write_t w;
            w.ch = ev_channel;
            w.strobe0 = 1;
            w.value = written[ev_channel];
            w.value.enable = 1;
            w.value.rate = model[ev_channel].act_rate;
            write_q.push_front(w);
            n_cancels++;
          end
        end
      end

      // Written fields and the enable strobe of a disabled channel
      if (cfg_wr_valid) begin
        if (cfg_wr_enable && cfg_wr_channel < N && !act_before[cfg_wr_channel]) begin
          model[cfg_wr_channel].act_en = 1;
          model[cfg_wr_channel].act_rate = cfg_wr_rate;
          model[cfg_wr_channel].pend_init = 1;
          n_enables++;
        end
      end
      if (write_commit_valid) begin
        written[write_commit.ch] = write_commit.value;
        n_writes++;
      end

      // Slot configuration read
      read_seen = cfg_rd_valid;
      if (cfg_rd_valid) read_value = written[cfg_rd_channel];
      if (clear_req_valid && clear_req_channel < N && commit_done &&
          clear_req_channel == commit_channel) begin
        if (commit_was_clear) n_meet_clear++;
        else n_meet_plain++;
      end
      // A command that meets a clearing commit of its channel is dropped
      // when the engine takes commands at the commit
      if (clear_req_valid && clear_req_channel < N && act_before[clear_req_channel] &&
          !(CLEAR_AT_COMMIT != 0 && commit_done && commit_was_clear &&
            clear_req_channel == commit_channel)) begin
        model[clear_req_channel].pend_clear = 1;
        n_clears++;
      end

      // Pop: the beat takes the clear commands seen so far
      if (slot_pop) begin
        slot_t s;
        s.pop_cycle = cyc;
        s.valid = 0;
        if ($urandom_range(0, 7) != 0) begin
          int pick;
          // Mostly active channels, sometimes the channel of the last slot
          pick = $urandom_range(0, N - 1);
          if ($urandom_range(0, 3) == 0) pick = last_slot_channel;
          if (model[pick].act_en || $urandom_range(0, 15) == 0) begin
            s.valid = 1;
            s.ch = pick;
            s.data = $urandom;
            if (s.ch == last_slot_channel) n_same_channel++;
            last_slot_channel = pick;
          end
        end
        if (s.valid && model[s.ch].act_en) begin
          s.clear_cmd = model[s.ch].pend_clear;
          model[s.ch].pend_clear = 0;
        end
        if (s.valid) s.cfg = written[s.ch];
        slot_q.push_back(s);
        next_beat  = s;
        beat_cycle = cyc + POP_TO_BEAT;
      end
    end
  end

  // ==========================================================================
  // Stimulus, changed between clock edges
  // ==========================================================================
  int clear_rate = 120;
  int cfg_rate_inv = 300;
  int event_rate = 12;
  int code_weight[4] = '{1, 4, 2, 1};

  // Register store writes of the next cycle, an op at phase 5 or 13 whose
  // row changes and strobe follow in phases 6 and 14
  bit write_commit_valid;
  write_t write_commit;
  bit [31:0] ev_full_index;

  function automatic config_t random_config();
    config_t value;
    value.enable = ($urandom_range(0, 3) != 0);
    value.rate = 2'($urandom_range(0, 2));
    value.crc_drop = 1'($urandom);
    value.sq_level = 8'($urandom);
    value.sync_err = 4'($urandom);
    value.dot_run = 4'($urandom);
    return value;
  endfunction

  always @(negedge clk) begin
    bit [3:0] phase_next;
    phase_next = phase_now + 4'd1;

    // Beat two cycles after its pop
    beat_valid <= 1'b0;
    if (rst_n && cyc + 1 == beat_cycle && next_beat.valid) begin
      beat_valid   <= 1'b1;
      beat_channel <= next_beat.ch;
      beat_data    <= next_beat.data;
    end

    // Slot configuration in the commit cycle, noise in the others
    if (rst_n && read_seen) begin
      cfg_rd_enable   <= read_value.enable;
      cfg_rd_rate     <= read_value.rate;
      cfg_rd_crc_drop <= read_value.crc_drop;
      cfg_rd_sq_level <= read_value.sq_level;
      cfg_rd_sync_err <= read_value.sync_err;
      cfg_rd_dot_run  <= read_value.dot_run;
    end else begin
      cfg_rd_enable   <= 1'($urandom);
      cfg_rd_rate     <= 2'($urandom);
      cfg_rd_crc_drop <= 1'($urandom);
      cfg_rd_sq_level <= 8'($urandom);
      cfg_rd_sync_err <= 4'($urandom);
      cfg_rd_dot_run  <= 4'($urandom);
    end

    // Configuration writes, rate 0 to 2, some without strobe 0
    cfg_wr_valid <= 1'b0;
    write_commit_valid = 0;
    if (rst_n && (phase_next == 4'd6 || phase_next == 4'd14)) begin
      if (write_q.size() == 0 && $urandom_range(0, cfg_rate_inv / 8) == 0) begin
        write_t w;
        w.ch = 7'($urandom_range(0, N - 1));
        w.strobe0 = ($urandom_range(0, 7) != 0);
        w.value = random_config();
        if (!w.strobe0) begin
          w.value.enable = written[w.ch].enable;
          w.value.rate   = written[w.ch].rate;
        end
        write_q.push_back(w);
      end
      if (write_q.size() != 0) begin
        write_commit = write_q.pop_front();
        write_commit_valid = 1;
      end
    end
    if (write_commit_valid && write_commit.strobe0) begin
      cfg_wr_valid   <= 1'b1;
      cfg_wr_channel <= write_commit.ch;
      cfg_wr_enable  <= write_commit.value.enable;
      cfg_wr_rate    <= write_commit.value.rate;
    end else begin
      cfg_wr_channel <= 7'($urandom);
      cfg_wr_enable  <= 1'($urandom);
      cfg_wr_rate    <= 2'($urandom);
    end

    act_rd_channel  <= 7'($urandom_range(0, CH_PICK_MAX));

    // Clear commands, some of absent channels
    clear_req_valid <= 1'b0;
    if ($urandom_range(0, clear_rate - 1) == 0) begin
      clear_req_valid   <= 1'b1;
      clear_req_channel <= 7'($urandom_range(0, CH_PICK_MAX));
    end
    if (commit_clear_pct != 0 && slot_q.size() != 0 && slot_q[0].valid &&
        slot_q[0].pop_cycle + POP_TO_COMMIT == cyc + 1) begin
      if ($urandom_range(0, 99) < commit_clear_pct) begin
        clear_req_valid   <= 1'b1;
        clear_req_channel <= slot_q[0].ch;
      end
    end

    // Events of samples at most 5 beats behind the channel's last commit,
    // some stale
    ev_valid <= 1'b0;
    if ($urandom_range(
            0, event_rate - 1
        ) == 0 || (slot_q.size() != 0 && slot_q[0].valid && $urandom_range(
            0, 2
        ) == 0 && cyc + 1 >= slot_q[0].pop_cycle + POP_TO_COMMIT - 1)) begin
      int c;
      int pick;
      bit [31:0] last;
      c = $urandom_range(0, CH_PICK_MAX);
      // Some events meet the read or the commit of their channel's beat
      if (slot_q.size() != 0 && slot_q[0].valid && $urandom_range(0, 1) == 0) c = slot_q[0].ch;
      ev_valid   <= 1'b1;
      ev_channel <= 7'(c);
      // TRACK most often, since every other code overrides it
      pick =
          $urandom_range(0, code_weight[0] + code_weight[1] + code_weight[2] + code_weight[3] - 1);
      ev_code <= `MTK_EV_CONFIG;
      for (int k = 0; k < 3; k++) begin
        if (pick < code_weight[k]) begin
          ev_code <= 2'(k);
          break;
        end
        pick -= code_weight[k];
      end
      if (c < N) begin
        last = model[c].idx;
        // A commit at the next edge comes before the event
        if (slot_q.size() != 0 && slot_q[0].valid && slot_q[0].ch == c &&
            slot_q[0].pop_cycle + POP_TO_COMMIT == cyc + 1 && model[c].act_en &&
            !model[c].pend_init)
          last = last + 32'd1;
        ev_full_index = last - 32'($urandom_range(0, 5));
        // A stale event carries the GEN of an earlier clear, never the current
        // one or the one that a clear at the next edge leaves. Its IDX is that
        // of the last commit, and section 5.1 holds only for an event raised
        // by a beat of its own GEN.
        ev_gen   <= ($urandom_range(0, 4) == 0) ? model[c].gen - 4'($urandom_range(1, 14)) :
            model[c].gen;
        ev_index <= ev_full_index[3:0];
      end else begin
        ev_gen   <= 4'($urandom);
        ev_index <= 4'($urandom);
      end
    end
  end

  // ==========================================================================
  // Watchdog and sequence
  // ==========================================================================
  int slots;

  task automatic enable_all();
    for (int c = 0; c < N; c++) begin
      write_t w;
      w.ch = 7'(c);
      w.strobe0 = 1;
      w.value = random_config();
      w.value.enable = 1;
      write_q.push_back(w);
    end
  endtask

  initial begin
    repeat ((slots + 100) * SLOT * 2 + 100000) @(posedge clk);
    $fatal(1, "seed %0d: watchdog at cycle %0d", seed, cyc);
  end

  initial begin
    seed = $get_initial_random_seed();
    if (!$value$plusargs("slots=%d", slots)) slots = 3000;
    void'($value$plusargs("clear_rate=%d", clear_rate));
    void'($value$plusargs("event_rate=%d", event_rate));
    void'($value$plusargs("cfg_rate=%d", cfg_rate_inv));
    void'($value$plusargs("cancel_pct=%d", cancel_pct));
    void'($value$plusargs("commit_clear_pct=%d", commit_clear_pct));
    void'($value$plusargs("none_weight=%d", code_weight[0]));
    void'($value$plusargs("track_weight=%d", code_weight[1]));
    void'($value$plusargs("reacq_weight=%d", code_weight[2]));
    void'($value$plusargs("config_weight=%d", code_weight[3]));
    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat_channel = 0;
    beat_data = 0;
    clear_req_valid = 1'b0;
    clear_req_channel = 0;
    ev_valid = 1'b0;
    ev_channel = 0;
    ev_code = 0;
    ev_index = 0;
    ev_gen = 0;
    act_rd_channel = 0;
    cfg_wr_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Enable every channel at a random rate
    enable_all();

    repeat (slots / 2 * SLOT) @(negedge clk);

    // Reset under traffic, then the channels enabled again at once
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    enable_all();

    repeat (slots / 2 * SLOT) @(negedge clk);
    repeat (2 * SLOT) @(negedge clk);

    $display("issued %0d: init %0d discard %0d config %0d track %0d reacq %0d cfgpend %0d",
             n_issued, n_init, n_discard, n_config, n_track, n_reacq, n_cfgpend);
    $display("disabling clears %0d, events %0d taken %0d, clears %0d, same channel %0d",
             n_disabled_clear, n_events, n_events_taken, n_clears, n_same_channel);
    $display("writes %0d, enables %0d, CONFIG dropped %0d, write-backs %0d", n_writes, n_enables,
             n_config_dropped, n_cancels);
    if (commit_clear_pct != 0) begin
      $display("commands in the commit cycle: clearing commit %0d, other commit %0d", n_meet_clear,
               n_meet_plain);
    end
    if (n_config == 0 || n_track == 0 || n_reacq == 0 || n_discard == 0 || n_init == 0 ||
        n_config_dropped == 0 || (commit_clear_pct != 0 && (n_meet_clear == 0 || n_meet_plain == 0))) begin
      $error("seed %0d: a case was never reached", seed);
      errors++;
    end
    if (errors != 0) $fatal(1, "seed %0d: %0d errors", seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
