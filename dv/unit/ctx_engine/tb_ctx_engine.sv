// ============================================================================
// tb_ctx_engine.sv : testbench of the context engine
// ============================================================================
`include "mtk_defs.vh"

module tb_ctx_engine #(
    parameter NUM_CHANNELS = 4
);

  localparam N = NUM_CHANNELS;
  localparam SLOT = 16;
  localparam POP_TO_BEAT = 2;
  localparam POP_TO_COMMIT = 3;
  localparam EVENT_DELAY = `MTK_EVENT_DELAY;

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
  reg  [         N-1:0] cfg_enable;
  reg  [       2*N-1:0] cfg_rate;
  reg                   clear_req_valid;
  reg  [           6:0] clear_req_channel;
  wire [         N-1:0] act_enable;
  wire [       2*N-1:0] act_rate;
  reg                   ev_valid;
  reg  [           6:0] ev_channel;
  reg  [           1:0] ev_code;
  reg  [          31:0] ev_index;
  reg  [           3:0] ev_gen;
  wire                  m_valid;
  wire [`MTK_TAG_W-1:0] m_tag;
  wire [          11:0] m_i;
  wire [          11:0] m_q;

  mtk_ctx_engine #(
      .NUM_CHANNELS(N)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_pop         (slot_pop),
      .beat_valid       (beat_valid),
      .beat_channel     (beat_channel),
      .beat_data        (beat_data),
      .cfg_enable       (cfg_enable),
      .cfg_rate         (cfg_rate),
      .clear_req_valid  (clear_req_valid),
      .clear_req_channel(clear_req_channel),
      .act_enable       (act_enable),
      .act_rate         (act_rate),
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

  function automatic bit [1:0] last_phase(bit [1:0] rate);
    return (rate == 0) ? 2'd0 : (rate == 1) ? 2'd1 : 2'd3;
  endfunction

  // Stimulus state read by the model
  longint beat_cycle = -1;
  slot_t next_beat;
  bit [6:0] last_slot_channel;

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
    bit seq_strobe, due, config_due, clear, new_en, reacq;
    if (!model[s.ch].act_en) return;
    m = model[s.ch];
    old_last = last_phase(m.act_rate);
    seq_dphase = (m.dphase == old_last) ? 2'd0 : m.dphase + 2'd1;
    seq_sidx = (m.dphase == old_last) ? m.sidx + 16'd1 : m.sidx;
    seq_idx = m.pend_init ? 32'd0 : m.idx + 32'd1;
    seq_strobe = (seq_dphase == old_last);
    due = !(m.pend_init || s.clear_cmd) && m.code != 0 && seq_strobe &&
        $signed(seq_idx - m.target) >= 0;
    config_due = due && m.code == `MTK_EV_CONFIG;
    clear = m.pend_init || s.clear_cmd || config_due;
    reacq = due && m.code == `MTK_EV_REACQ;
    new_en = clear ? cfg_enable[s.ch] : 1'b1;
    new_rate = clear ? cfg_rate[s.ch*2+:2] : m.act_rate;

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
    exp_tag[`MTK_TAG_CFGPEND] = (cfg_enable[s.ch] != new_en) || (cfg_rate[s.ch*2+:2] != new_rate);
    exp_tag[`MTK_TAG_DSTROBE] = clear || seq_strobe;
    exp_valid = 1;
    exp_data = s.data;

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
      end
      slot_q.delete();
      exp_valid = 0;
    end else begin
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
        if (act_enable[c] !== model[c].act_en ||
            (model[c].act_en && act_rate[c*2+:2] !== model[c].act_rate)) begin
          fail("act", c, $sformatf(
               "seen %b/%0d expected %b/%0d",
               act_enable[c],
               act_rate[c*2+:2],
               model[c].act_en,
               model[c].act_rate
               ));
        end
      end
      exp_valid = 0;
      for (int c = 0; c < N; c++) act_before[c] = model[c].act_en;

      // Commit, then the event of the same cycle
      if (slot_q.size() != 0 && slot_q[0].pop_cycle + POP_TO_COMMIT == cyc) begin
        slot_t s;
        s = slot_q.pop_front();
        if (s.valid) commit_beat(s);
      end
      if (ev_valid && ev_channel < N) begin
        n_events++;
        if (ev_gen == model[ev_channel].gen && ev_code > model[ev_channel].code) begin
          model[ev_channel].code   = ev_code;
          model[ev_channel].target = ev_index + EVENT_DELAY;
          n_events_taken++;
        end
      end

      // Enable at once, clear commands of active channels
      for (int c = 0; c < N; c++) begin
        if (!act_before[c] && cfg_enable[c]) begin
          model[c].act_en = 1;
          model[c].act_rate = cfg_rate[c*2+:2];
          model[c].pend_init = 1;
        end
      end
      if (clear_req_valid && clear_req_channel < N && act_before[clear_req_channel]) begin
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
        slot_q.push_back(s);
        next_beat  = s;
        beat_cycle = cyc + POP_TO_BEAT;
      end
    end
  end

  // ==========================================================================
  // Stimulus, changed between clock edges
  // ==========================================================================
  int clear_rate = 40;
  int cfg_rate_inv = 300;
  int event_rate = 12;

  always @(negedge clk) begin
    // Beat two cycles after its pop
    beat_valid <= 1'b0;
    if (rst_n && cyc + 1 == beat_cycle && next_beat.valid) begin
      beat_valid   <= 1'b1;
      beat_channel <= next_beat.ch;
      beat_data    <= next_beat.data;
    end

    // Clear commands, some of absent channels
    clear_req_valid <= 1'b0;
    if ($urandom_range(0, clear_rate - 1) == 0) begin
      clear_req_valid   <= 1'b1;
      clear_req_channel <= 7'($urandom_range(0, N));
    end

    // Configuration writes, rate 0 to 2
    if ($urandom_range(0, cfg_rate_inv - 1) == 0) begin
      int c;
      c = $urandom_range(0, N - 1);
      cfg_enable[c] <= ($urandom_range(0, 3) != 0);
      cfg_rate[c*2+:2] <= 2'($urandom_range(0, 2));
    end

    // Events near the channel's count, some stale, some far away
    ev_valid <= 1'b0;
    if ($urandom_range(
            0, event_rate - 1
        ) == 0 || (slot_q.size() != 0 && slot_q[0].valid && $urandom_range(
            0, 2
        ) == 0 && cyc + 1 >= slot_q[0].pop_cycle + POP_TO_COMMIT - 1)) begin
      int c;
      c = $urandom_range(0, N);
      // Some events meet the read or the commit of their channel's beat
      if (slot_q.size() != 0 && slot_q[0].valid && $urandom_range(0, 1) == 0) c = slot_q[0].ch;
      ev_valid   <= 1'b1;
      ev_channel <= 7'(c);
      ev_code    <= 2'($urandom_range(0, 3));
      if (c < N) begin
        ev_gen <= ($urandom_range(0, 4) == 0) ? 4'($urandom) : model[c].gen;
        ev_index <= ($urandom_range(
            0, 9
        ) == 0) ? $urandom : model[c].idx + 32'($signed(
            $urandom_range(0, 24)
        ) - 16);
      end else begin
        ev_gen   <= 4'($urandom);
        ev_index <= $urandom;
      end
    end
  end

  // ==========================================================================
  // Watchdog and sequence
  // ==========================================================================
  int slots;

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
    cfg_enable = '0;
    cfg_rate = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Enable every channel at a random rate
    for (int c = 0; c < N; c++) begin
      cfg_enable[c] = 1'b1;
      cfg_rate[c*2+:2] = 2'($urandom_range(0, 2));
    end

    repeat (slots / 2 * SLOT) @(negedge clk);

    // Reset under traffic, then an access in the first cycle after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cfg_enable = '1;

    repeat (slots / 2 * SLOT) @(negedge clk);
    repeat (2 * SLOT) @(negedge clk);

    $display("issued %0d: init %0d discard %0d config %0d track %0d reacq %0d cfgpend %0d",
             n_issued, n_init, n_discard, n_config, n_track, n_reacq, n_cfgpend);
    $display("disabling clears %0d, events %0d taken %0d, clears %0d, same channel %0d",
             n_disabled_clear, n_events, n_events_taken, n_clears, n_same_channel);
    if (n_config == 0 || n_track == 0 || n_reacq == 0 || n_discard == 0 || n_init == 0) begin
      $error("seed %0d: a case was never reached", seed);
      errors++;
    end
    if (errors != 0) $fatal(1, "seed %0d: %0d errors", seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
