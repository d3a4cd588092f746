// ============================================================================
// tb_frame_sync.sv : unit testbench of the frame synchronizer
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_defs.vh"

module tb_frame_sync #(
    parameter TAG_W          = `MTK_TAG_W,
    parameter HDR_SEL_LSB    = 59,
    parameter HDR_SEL_W      = `MTK_RATE_W,
    parameter SEARCH_TIMEOUT = 127,
    parameter REACQ_IDLE     = 0,
    parameter SETTLED_BOUNDS = (REACQ_IDLE == 0) ? 1 : 0
);

  localparam N = 4;
  localparam SLOT = 16;
  localparam int SYNC_WORD = 16'h2DD4;
  localparam int NONE = -1;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  longint cycles = 0;
  localparam longint WATCHDOG_CYCLES = 64_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  reg  [             N*4-1:0] cfg_sync_err = '0;
  reg  [             N*4-1:0] cfg_dot_run = '0;
  bit                         drop_sent;
  reg                         s_valid = 1'b0;
  reg  [           TAG_W-1:0] s_tag = '0;
  reg  [     `MTK_SIDE_W-1:0] s_side = '0;
  reg                         s_bit = 1'b0;
  reg  [     `MTK_SOFT_W-1:0] s_soft = '0;
  reg                         s_lock = 1'b0;
  reg                         s_slip = 1'b0;
  reg  [      `MTK_SNR_W-1:0] s_snr = '0;
  reg  [     `MTK_FREQ_W-1:0] s_freq = '0;
  wire                        ev_valid;
  wire [       `MTK_CH_W-1:0] ev_channel;
  wire [       `MTK_EV_W-1:0] ev_code;
  wire [`MTK_EVENT_TGT_W-1:0] ev_index;
  wire [      `MTK_GEN_W-1:0] ev_gen;
  wire                        fr_valid;
  wire [       `MTK_CH_W-1:0] fr_channel;
  wire [    `MTK_FR_OP_W-1:0] fr_op;
  wire [                 7:0] fr_byte;
  wire [     `MTK_BIDX_W-1:0] fr_index;
  wire [      `MTK_IDX_W-1:0] fr_timestamp;
  wire [       HDR_SEL_W-1:0] fr_rate;
  wire [     `MTK_RSSI_W-1:0] fr_rssi;
  wire [     `MTK_FREQ_W-1:0] fr_freq;
  wire [      `MTK_SNR_W-1:0] fr_snr;
  wire [      `MTK_LEN_W-1:0] fr_length;
  wire [ `MTK_FR_FLAGS_W-1:0] fr_flags;
  wire [    `MTK_ABORT_W-1:0] fr_abort;
  wire                        st_valid;
  wire [       `MTK_CH_W-1:0] st_channel;
  wire                        st_busy;
  wire                        st_lock;
  wire                        st_squelch;
  wire [     `MTK_RSSI_W-1:0] st_rssi;
  wire [     `MTK_FREQ_W-1:0] st_freq;

  mtk_frame_sync #(
      .NUM_CHANNELS  (N),
      .TAG_W         (TAG_W),
      .HDR_SEL_LSB   (HDR_SEL_LSB),
      .HDR_SEL_W     (HDR_SEL_W),
      .SEARCH_TIMEOUT(SEARCH_TIMEOUT),
      .REACQ_IDLE    (REACQ_IDLE),
      .SETTLED_BOUNDS(SETTLED_BOUNDS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_tag       (s_tag),
      .s_side      (s_side),
      .s_bit       (s_bit),
      .s_soft      (s_soft),
      .s_lock      (s_lock),
      .s_slip      (s_slip),
      .s_snr       (s_snr),
      .s_freq      (s_freq),
      .ev_valid    (ev_valid),
      .ev_channel  (ev_channel),
      .ev_code     (ev_code),
      .ev_index    (ev_index),
      .ev_gen      (ev_gen),
      .fr_valid    (fr_valid),
      .fr_channel  (fr_channel),
      .fr_op       (fr_op),
      .fr_byte     (fr_byte),
      .fr_index    (fr_index),
      .fr_timestamp(fr_timestamp),
      .fr_rate     (fr_rate),
      .fr_rssi     (fr_rssi),
      .fr_freq     (fr_freq),
      .fr_snr      (fr_snr),
      .fr_length   (fr_length),
      .fr_flags    (fr_flags),
      .fr_abort    (fr_abort),
      .st_valid    (st_valid),
      .st_channel  (st_channel),
      .st_busy     (st_busy),
      .st_lock     (st_lock),
      .st_squelch  (st_squelch),
      .st_rssi     (st_rssi),
      .st_freq     (st_freq)
  );

  // ==========================================================================
  // Symbol streams and expectations
  // ==========================================================================
  typedef struct {
    bit data;
    bit lock;
    bit sq;
    bit slip;
    bit clip;
    bit settle;
    bit clr;
    bit discard;
    bit cfgpend;
    bit reacq;
    bit gen_step;
    // expectations
    int rec_op;
    int rec_byte;
    int rec_index;
    int rec_length;
    int rec_flags;
    int rec_abort;
    int ev_code;
    int busy;
  } sym_t;

  sym_t          stream        [N] [$];
  int            position      [N];
  logic   [31:0] idx           [N];
  logic   [ 3:0] gen           [N];
  logic   [ 1:0] rate          [N];
  int            header_sel    [N];
  int            errors = 0;
  int            seed;
  string         mode;

  // Observed outputs of the last symbol
  bit            seen_rec;
  int            seen_op;
  int            seen_byte;
  int            seen_index;
  longint        seen_ts;
  int            seen_rate;
  int            seen_rssi;
  int            seen_freq;
  int            seen_snr;
  int            seen_length;
  int            seen_flags;
  int            seen_abort;
  bit            seen_ev;
  int            seen_ev_code;
  longint        seen_ev_index;
  int            seen_ev_gen;
  bit            seen_st;
  int            seen_busy;

  function automatic sym_t idle_symbol(bit data, bit sq);
    sym_t s;
    s.data = data;
    s.lock = 1'b1;
    s.sq = sq;
    s.slip = 1'b0;
    s.clip = 1'b0;
    s.settle = 1'b0;
    s.clr = 1'b0;
    s.discard = 1'b0;
    s.cfgpend = 1'b0;
    s.reacq = 1'b0;
    s.gen_step = 1'b0;
    s.rec_op = NONE;
    s.rec_byte = 0;
    s.rec_index = 0;
    s.rec_length = 0;
    s.rec_flags = 0;
    s.rec_abort = 0;
    s.ev_code = NONE;
    s.busy = NONE;
    return s;
  endfunction

  function automatic int crc16_bit(int crc, bit data);
    bit feedback;
    feedback = crc[15] ^ data;
    crc = (crc << 1) & 16'hFFFF;
    if (feedback) crc = crc ^ 16'h1021;
    return crc;
  endfunction

  // Idle symbols repeat the last decision, so they never extend a dotting run
  task automatic add_idle(int ch, int count, bit sq);
    bit data;
    data = (stream[ch].size() > 0) ? stream[ch][stream[ch].size()-1].data : 1'b0;
    for (int k = 0; k < count; k++) begin
      sym_t s = idle_symbol(data, sq);
      s.busy = sq ? NONE : 0;
      stream[ch].push_back(s);
    end
  endtask

  // Symbols with SETTLE set, each keeping the search busy
  task automatic add_settling(int ch, int count, bit data, bit sq);
    for (int k = 0; k < count; k++) begin
      sym_t s = idle_symbol(data, sq);
      s.settle = 1'b1;
      s.busy   = 1;
      stream[ch].push_back(s);
    end
  endtask

  // Idle symbols after a rejected sync word, while the search still runs
  task automatic add_idle_searching(int ch, int count);
    add_idle(ch, count, 1'b0);
    for (int k = stream[ch].size() - count; k < stream[ch].size(); k++) stream[ch][k].busy = NONE;
  endtask

  // A frame as sent, with the records and events it must produce. The
  // returned position is that of the last sync symbol.
  task automatic add_frame(int ch, byte unsigned payload[], bit invert, bit crc_error,
                           int length_byte, int sync_errors, int tail_error, output int sync_at);
    bit bits[$];
    int crc;
    int length;
    int first;
    int body_end;
    sym_t s;
    length = length_byte;
    for (int k = 0; k < 32; k++) bits.push_back((k % 2) == 0);
    if (tail_error > 0) bits[32-tail_error] = !bits[32-tail_error];
    for (int k = 15; k >= 0; k--) bits.push_back(SYNC_WORD[k]);
    for (int k = 0; k < sync_errors; k++) bits[32+3+4*k] = !bits[32+3+4*k];
    crc = 16'hFFFF;
    for (int k = 7; k >= 0; k--) begin
      bits.push_back(length[k]);
      crc = crc16_bit(crc, length[k]);
    end
    for (int b = 0; b < payload.size(); b++) begin
      for (int k = 7; k >= 0; k--) begin
        bits.push_back(payload[b][k]);
        crc = crc16_bit(crc, payload[b][k]);
      end
    end
    if (crc_error) crc = crc ^ 16'h0001;
    for (int k = 15; k >= 0; k--) bits.push_back(crc[k]);

    first   = stream[ch].size();
    sync_at = first + 47;
    for (int k = 0; k < bits.size(); k++) begin
      s = idle_symbol(bits[k] ^ invert, 1'b1);
      s.busy = 1;
      stream[ch].push_back(s);
    end
    stream[ch][sync_at].rec_op = `MTK_FR_START;
    stream[ch][sync_at].rec_flags = invert ? 2 : 0;
    stream[ch][sync_at].ev_code = `MTK_EV_TRACK;
    if (length > 64) begin
      stream[ch][sync_at+8].rec_op = `MTK_FR_ABORT;
      stream[ch][sync_at+8].rec_abort = `MTK_ABORT_LENGTH;
      stream[ch][sync_at+8].ev_code = `MTK_EV_REACQ;
      stream[ch][sync_at+8].busy = 0;
      for (int k = sync_at + 9; k < stream[ch].size(); k++) begin
        stream[ch][k].busy = NONE;
      end
    end else begin
      for (int b = 0; b < length; b++) begin
        int at = sync_at + 8 + 8 * (b + 1);
        stream[ch][at].rec_op = `MTK_FR_BYTE;
        stream[ch][at].rec_byte = payload[b];
        stream[ch][at].rec_index = b;
      end
      body_end = sync_at + 8 + 8 * length + 16;
      stream[ch][body_end].rec_op = `MTK_FR_END;
      stream[ch][body_end].rec_length = length;
      stream[ch][body_end].rec_flags = (invert ? 2 : 0) | (crc_error ? 1 : 0);
      stream[ch][body_end].ev_code = `MTK_EV_REACQ;
      stream[ch][body_end].busy = 0;
    end
  endtask

  // Drives one symbol and collects what the synchronizer writes for it
  task automatic drive(int ch, sym_t s);
    if (s.gen_step) gen[ch] = gen[ch] + 1;
    @(negedge clk);
    s_valid                  = 1'b1;
    s_tag                    = '0;
    s_tag[`MTK_TAG_CH]       = ch[`MTK_CH_W-1:0];
    s_tag[`MTK_TAG_IDX]      = idx[ch];
    s_tag[`MTK_TAG_GEN]      = gen[ch];
    s_tag[`MTK_TAG_RATE]     = rate[ch];
    s_tag[`MTK_TAG_DPHASE]   = 2'd3;
    s_tag[`MTK_TAG_CLR]      = s.clr;
    s_tag[`MTK_TAG_DISCARD]  = s.discard;
    s_tag[`MTK_TAG_REACQ]    = s.reacq;
    s_tag[`MTK_TAG_CFGPEND]  = s.cfgpend;
    s_tag[`MTK_TAG_DSTROBE]  = 1'b1;
    // Configuration of the channel, CRC_DROP and SQ_LEVEL random
    drop_sent                = 1'($urandom);
    s_tag[`MTK_TAG_SYNC_ERR] = cfg_sync_err[ch*4+:4];
    s_tag[`MTK_TAG_DOT_RUN]  = cfg_dot_run[ch*4+:4];
    s_tag[`MTK_TAG_CRC_DROP] = drop_sent;
    s_tag[`MTK_TAG_SQ_LEVEL] = 8'($urandom);
    // Header selection, RATE itself unless it lies above the Mintaka-RX tag
    if (TAG_W > `MTK_TAG_W) s_tag[TAG_W-1:`MTK_TAG_W] = {$urandom, $urandom};
    s_tag[HDR_SEL_LSB+:HDR_SEL_W] = header_sel[ch][HDR_SEL_W-1:0];
    s_side                   = '0;
    s_side[`MTK_SIDE_RSSI]   = 8'(idx[ch] * 3 + ch);
    s_side[`MTK_SIDE_SQ]     = s.sq;
    s_side[`MTK_SIDE_CLIP]   = s.clip;
    s_side[`MTK_SIDE_SETTLE] = s.settle;
    s_side[`MTK_SIDE_FREQ]   = 16'hDEAD;
    s_bit                    = s.data;
    s_soft                   = s.data ? 8'd100 : -8'sd100;
    s_lock                   = s.lock;
    s_slip                   = s.slip;
    s_snr                    = 8'(idx[ch] + 7 * ch);
    s_freq                   = 16'(idx[ch] * 5 + 100 * ch);
    seen_rec                 = 1'b0;
    seen_ev                  = 1'b0;
    seen_st                  = 1'b0;
    for (int c = 0; c < SLOT; c++) begin
      @(negedge clk);
      s_valid = 1'b0;
      if (fr_valid) begin
        seen_rec    = 1'b1;
        seen_op     = fr_op;
        seen_byte   = fr_byte;
        seen_index  = fr_index;
        seen_ts     = fr_timestamp;
        seen_rate   = fr_rate;
        seen_rssi   = fr_rssi;
        seen_freq   = fr_freq;
        seen_snr    = fr_snr;
        seen_length = fr_length;
        seen_flags  = fr_flags;
        seen_abort  = fr_abort;
      end
      if (ev_valid) begin
        seen_ev       = 1'b1;
        seen_ev_code  = ev_code;
        seen_ev_index = ev_index;
        seen_ev_gen   = ev_gen;
      end
      if (st_valid) begin
        seen_st   = 1'b1;
        seen_busy = st_busy;
        if (st_lock != s.lock || st_squelch != s.sq || st_rssi != 8'(idx[ch] * 3 + ch) ||
            st_freq != 16'(idx[ch] * 5 + 100 * ch)) begin
          $error("seed %0d ch %0d cycle %0d: status fields wrong", seed, ch, cycles);
          errors++;
        end
      end
    end
    if (!seen_st) begin
      $error("seed %0d ch %0d cycle %0d: no status for the symbol", seed, ch, cycles);
      errors++;
    end
  endtask

  // Compares the outputs of one symbol with its expectations
  task automatic check_symbol(int ch, int pos, sym_t s);
    string where;
    where = $sformatf("seed %0d ch %0d symbol %0d cycle %0d", seed, ch, pos, cycles);
    if (s.rec_op == NONE) begin
      if (seen_rec) begin
        $error("%s: unexpected record op %0d", where, seen_op);
        errors++;
      end
    end else if (!seen_rec || seen_op != s.rec_op) begin
      $error("%s: expected record op %0d, seen %0d (valid %0d)", where, s.rec_op, seen_op,
             seen_rec);
      errors++;
    end else begin
      case (s.rec_op)
        `MTK_FR_START: begin
          if (seen_ts != idx[ch] || seen_rate != header_sel[ch] ||
              seen_rssi != 8'(idx[ch] * 3 + ch) ||
              seen_freq != 16'(idx[ch] * 5 + 100 * ch) || (seen_flags & 2) != s.rec_flags) begin
            $error("%s: START fields ts %0d rate %0d rssi %0d freq %0d flags %0d, expected ts %0d",
                   where, seen_ts, seen_rate, seen_rssi, seen_freq, seen_flags, idx[ch]);
            errors++;
          end
        end
        `MTK_FR_BYTE: begin
          if (seen_byte != s.rec_byte || seen_index != s.rec_index) begin
            $error("%s: BYTE %0d = %02x, expected %0d = %02x", where, seen_index, seen_byte,
                   s.rec_index, s.rec_byte);
            errors++;
          end
        end
        `MTK_FR_END: begin
          if (seen_length != s.rec_length || seen_flags != (s.rec_flags | (drop_sent << 3)) ||
              seen_snr != 8'(idx[ch] + 7 * ch)) begin
            $error("%s: END length %0d flags %0d snr %0d, expected %0d %0d %0d", where, seen_length,
                   seen_flags, seen_snr, s.rec_length, s.rec_flags, 8'(idx[ch] + 7 * ch));
            errors++;
          end
        end
        default: begin
          if (seen_abort != s.rec_abort) begin
            $error("%s: ABORT reason %0d, expected %0d", where, seen_abort, s.rec_abort);
            errors++;
          end
        end
      endcase
    end
    if (s.ev_code == NONE) begin
      if (seen_ev) begin
        $error("%s: unexpected event %0d", where, seen_ev_code);
        errors++;
      end
    end else if (!seen_ev || seen_ev_code != s.ev_code || seen_ev_index != idx[ch] % 16 ||
                 seen_ev_gen != gen[ch]) begin
      $error("%s: expected event %0d index %0d gen %0d, seen %0d (valid %0d) index %0d gen %0d",
             where, s.ev_code, idx[ch], gen[ch], seen_ev_code, seen_ev, seen_ev_index, seen_ev_gen);
      errors++;
    end
    if (s.busy != NONE && seen_busy != s.busy) begin
      $error("%s: busy %0d, expected %0d", where, seen_busy, s.busy);
      errors++;
    end
  endtask

  // Interleaves the streams of all channels, one symbol each in turn
  task automatic run_streams();
    bit pending;
    do begin
      pending = 1'b0;
      for (int ch = 0; ch < N; ch++) begin
        if (position[ch] < stream[ch].size()) begin
          sym_t s = stream[ch][position[ch]];
          pending = 1'b1;
          drive(ch, s);
          check_symbol(ch, position[ch], s);
          idx[ch] = idx[ch] + 4;
          position[ch]++;
        end
      end
    end while (pending);
    for (int ch = 0; ch < N; ch++) begin
      stream[ch].delete();
      position[ch] = 0;
    end
  endtask

  function automatic void set_config(int ch, int dot_run, int sync_err);
    cfg_dot_run[ch*4+:4]  = dot_run[3:0];
    cfg_sync_err[ch*4+:4] = sync_err[3:0];
  endfunction

  // Clears every channel, so that no history is left from earlier streams
  task automatic clear_all();
    for (int ch = 0; ch < N; ch++) begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      s.clr = 1'b1;
      s.discard = 1'b1;
      s.busy = 0;
      s.gen_step = 1'b1;
      stream[ch].push_back(s);
    end
    run_streams();
  endtask

  function automatic void random_payload(ref byte unsigned payload[], input int length);
    payload = new[length];
    foreach (payload[k]) payload[k] = $urandom;
  endfunction

  // Symbols from the last SETTLE symbol, and from the last dotting symbol, to
  // the timeout of a search that saw SETTLE
  function automatic int settle_wait(int dot_run);
    int run;
    run = (dot_run < 4) ? 4 : dot_run;
    return SETTLED_BOUNDS ? 2 * run : SEARCH_TIMEOUT;
  endfunction

  function automatic int dots_wait();
    return SETTLED_BOUNDS ? 18 : SEARCH_TIMEOUT;
  endfunction

  // ==========================================================================
  // Directed scenarios
  // ==========================================================================
  task automatic test_good();
    byte unsigned payload[];
    int lengths[N] = '{0, 1, 17, 64};
    int sync_at;
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, 8, 1);
      random_payload(payload, lengths[ch]);
      add_idle(ch, 5 + ch, 1'b0);
      add_frame(ch, payload, 1'b0, 1'b0, lengths[ch], 0, 0, sync_at);
      add_idle(ch, 10, 1'b0);
    end
    run_streams();
  endtask

  task automatic test_inverted();
    byte unsigned payload[];
    int sync_at;
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, 8, 1);
      random_payload(payload, 3 + 7 * ch);
      add_idle(ch, 3, 1'b0);
      add_frame(ch, payload, ch % 2 == 1, 1'b0, 3 + 7 * ch, 0, 0, sync_at);
      add_idle(ch, 4, 1'b0);
    end
    run_streams();
  endtask

  task automatic test_crc_error();
    byte unsigned payload[];
    int sync_at;
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, 8, 1);
      random_payload(payload, 5 * ch);
      add_idle(ch, 2, 1'b0);
      add_frame(ch, payload, ch >= 2, 1'b1, 5 * ch, 0, 0, sync_at);
      // clipping up to sync found is not flagged, after it up to the last
      // CRC bit it is
      if (ch == 0) stream[ch][sync_at-1].clip = 1'b1;
      if (ch == 1) stream[ch][sync_at+1].clip = 1'b1;
      if (ch == 2) stream[ch][sync_at].clip = 1'b1;
      if (ch == 3) stream[ch][sync_at+8+8*5*ch+16].clip = 1'b1;
      if (ch == 1 || ch == 3) stream[ch][sync_at+8+8*5*ch+16].rec_flags |= 4;
      add_idle(ch, 4, 1'b0);
    end
    run_streams();
  endtask

  task automatic test_length();
    byte unsigned payload[];
    int sync_at;
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, 8, 1);
      random_payload(payload, 4);
      add_idle(ch, 2, 1'b0);
      // 65 and 255 are aborted, 64 is accepted
      if (ch == 3) begin
        random_payload(payload, 64);
        add_frame(ch, payload, 1'b0, 1'b0, 64, 0, 0, sync_at);
      end else begin
        add_frame(ch, payload, ch == 1, 1'b0, (ch == 2) ? 255 : 65, 0, 0, sync_at);
      end
      // the squelch stays open after the abort, so a new search runs
      if (ch == 3) add_idle(ch, 4, 1'b0);
      else add_idle_searching(ch, 4);
    end
    run_streams();
    clear_all();
  endtask

  // Errors in the sync word and the preamble tail, and short dotting runs
  task automatic test_sync_errors();
    byte unsigned payload[];
    int sync_at;
    // accepted: errors within SYNC_ERR, one wrong bit among the last two of the preamble
    set_config(0, 8, 3);
    random_payload(payload, 2);
    add_idle(0, 2, 1'b0);
    add_frame(0, payload, 1'b0, 1'b0, 2, 3, 0, sync_at);
    add_idle(0, 3, 1'b0);
    set_config(1, 15, 2);
    add_idle(1, 2, 1'b0);
    add_frame(1, payload, 1'b1, 1'b0, 2, 2, 1, sync_at);
    add_idle(1, 3, 1'b0);
    set_config(2, 2, 0);
    add_idle(2, 2, 1'b0);
    add_frame(2, payload, 1'b0, 1'b0, 2, 0, 2, sync_at);
    add_idle(2, 3, 1'b0);
    // rejected: one error more than SYNC_ERR
    set_config(3, 8, 1);
    add_idle(3, 2, 1'b0);
    add_frame(3, payload, 1'b0, 1'b0, 2, 2, 0, sync_at);
    for (int k = sync_at; k < stream[3].size(); k++) begin
      stream[3][k].rec_op  = NONE;
      stream[3][k].ev_code = NONE;
      stream[3][k].busy    = NONE;
    end
    add_idle_searching(3, 3);
    run_streams();
    clear_all();

    // rejected: a wrong bit third from the end of the preamble breaks the run
    // within the slack, and SYNC_ERR values over 3 act as 3
    set_config(0, 8, 0);
    add_idle(0, 2, 1'b0);
    add_frame(0, payload, 1'b0, 1'b0, 2, 0, 3, sync_at);
    for (int k = sync_at; k < stream[0].size(); k++) begin
      stream[0][k].rec_op  = NONE;
      stream[0][k].ev_code = NONE;
      stream[0][k].busy    = NONE;
    end
    add_idle_searching(0, 3);
    set_config(1, 8, 15);
    add_idle(1, 2, 1'b0);
    add_frame(1, payload, 1'b0, 1'b0, 2, 3, 0, sync_at);
    add_idle(1, 3, 1'b0);
    run_streams();
    clear_all();
  endtask

  // Dotting runs shorter than DOT_RUN do not arm the search
  task automatic test_dot_run();
    int sync_at;
    byte unsigned payload[];
    random_payload(payload, 1);
    for (int ch = 0; ch < N; ch++) begin
      int run_needed = 5 + 3 * ch;
      set_config(ch, run_needed, 1);
      add_idle(ch, 4, 1'b0);
      add_frame(ch, payload, 1'b0, 1'b0, 1, 0, 0, sync_at);
      // keep only the last run_needed - 1 preamble bits, after a repeated bit
      for (int k = sync_at - 47; k < sync_at - 16 - (run_needed - 2); k++) begin
        stream[ch][k].data = stream[ch][sync_at-16-(run_needed-2)].data;
      end
      for (int k = sync_at; k < stream[ch].size(); k++) begin
        stream[ch][k].rec_op  = NONE;
        stream[ch][k].ev_code = NONE;
        stream[ch][k].busy    = NONE;
      end
      add_idle_searching(ch, 3);
    end
    run_streams();
    clear_all();
  endtask

  // Lock or squelch lost for 16 symbols aborts, 15 do not; search timeout
  task automatic test_timeout();
    byte unsigned payload[];
    int sync_at;
    int first_lost;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    random_payload(payload, 10);
    // channel 0: lock lost for 16 symbols in the payload
    add_idle(0, 2, 1'b0);
    add_frame(0, payload, 1'b0, 1'b0, 10, 0, 0, sync_at);
    first_lost = sync_at + 30;
    for (int k = first_lost; k < first_lost + 16; k++) stream[0][k].lock = 1'b0;
    stream[0][first_lost+15].rec_op = `MTK_FR_ABORT;
    stream[0][first_lost+15].rec_abort = `MTK_ABORT_TIMEOUT;
    stream[0][first_lost+15].ev_code = `MTK_EV_REACQ;
    stream[0][first_lost+15].busy = 0;
    stream[0] = stream[0][0:first_lost+15];
    add_idle(0, 3, 1'b0);
    // channel 1: squelch and lock alternately lost, 15 symbols, frame survives
    add_idle(1, 2, 1'b0);
    add_frame(1, payload, 1'b1, 1'b0, 10, 0, 0, sync_at);
    for (int k = sync_at + 20; k < sync_at + 35; k++) begin
      if (k % 2) stream[1][k].lock = 1'b0;
      else stream[1][k].sq = 1'b0;
    end
    add_idle(1, 3, 1'b0);
    // channel 2: squelch lost for 16 symbols in the CRC
    add_idle(2, 2, 1'b0);
    add_frame(2, payload, 1'b0, 1'b0, 0, 0, 0, sync_at);
    for (int k = sync_at + 9; k < stream[2].size(); k++) begin
      stream[2][k].sq = 1'b0;
      stream[2][k].rec_op = NONE;
      stream[2][k].ev_code = NONE;
    end
    for (int k = 0; k < 5; k++) stream[2].push_back(idle_symbol(1'b0, 1'b0));
    stream[2][sync_at+24].rec_op = `MTK_FR_ABORT;
    stream[2][sync_at+24].rec_abort = `MTK_ABORT_TIMEOUT;
    stream[2][sync_at+24].ev_code = `MTK_EV_REACQ;
    stream[2][sync_at+24].busy = 0;
    stream[2] = stream[2][0:sync_at+24];
    add_idle(2, 3, 1'b0);
    // channel 3: squelch open, no sync word: search timeout after 128
    // symbols, without REACQ because no SETTLE fell in the search
    add_idle(3, 3, 1'b0);
    for (int k = 0; k < 127; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy = 1;
      stream[3].push_back(s);
    end
    begin
      sym_t s = idle_symbol(1'b1, 1'b0);
      s.busy = 0;
      stream[3].push_back(s);
    end
    add_idle(3, 3, 1'b0);
    // channel 3 again: a dotting run restarts the search timer, so the
    // timeout comes 127 symbols after the last dotting symbol
    for (int k = 0; k < 40; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy = 1;
      stream[3].push_back(s);
    end
    for (int k = 0; k < 10; k++) begin
      sym_t s = idle_symbol(k % 2 == 1, 1'b1);
      s.busy = 1;
      stream[3].push_back(s);
    end
    for (int k = 0; k < 126; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy = 1;
      stream[3].push_back(s);
    end
    begin
      sym_t s = idle_symbol(1'b1, 1'b0);
      s.busy = 0;
      stream[3].push_back(s);
    end
    add_idle(3, 3, 1'b0);
    run_streams();
    clear_all();
  endtask

  // LOCK does not gate sync found, only the frame timeout
  task automatic test_no_lock();
    byte unsigned payload[];
    int sync_at;
    int first;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    random_payload(payload, 5);
    // channels 0 and 1: lock low through the preamble, the sync word and the
    // first 15 symbols of the frame, which is delivered
    for (int ch = 0; ch < 2; ch++) begin
      add_idle(ch, 3, 1'b0);
      first = stream[ch].size();
      add_frame(ch, payload, ch == 1, 1'b0, 5, 0, 0, sync_at);
      for (int k = first; k <= sync_at + 15; k++) stream[ch][k].lock = 1'b0;
      add_idle(ch, 3, 1'b0);
    end
    // channel 2: lock low from the preamble on, TIMEOUT at the 16th symbol
    // after sync found
    add_idle(2, 3, 1'b0);
    first = stream[2].size();
    add_frame(2, payload, 1'b0, 1'b0, 5, 0, 0, sync_at);
    for (int k = first; k < stream[2].size(); k++) stream[2][k].lock = 1'b0;
    for (int k = sync_at + 1; k < stream[2].size(); k++) begin
      stream[2][k].rec_op  = NONE;
      stream[2][k].ev_code = NONE;
      stream[2][k].busy    = NONE;
    end
    stream[2][sync_at+16].rec_op = `MTK_FR_ABORT;
    stream[2][sync_at+16].rec_abort = `MTK_ABORT_TIMEOUT;
    stream[2][sync_at+16].ev_code = `MTK_EV_REACQ;
    stream[2][sync_at+16].busy = 0;
    stream[2] = stream[2][0:sync_at+16];
    add_idle(2, 3, 1'b0);
    // channel 3: lock low and the squelch closed at the sync word, no frame
    add_idle(3, 3, 1'b0);
    first = stream[3].size();
    add_frame(3, payload, 1'b0, 1'b0, 5, 0, 0, sync_at);
    for (int k = first; k < stream[3].size(); k++) begin
      stream[3][k].lock    = 1'b0;
      stream[3][k].sq      = (k != sync_at);
      stream[3][k].rec_op  = NONE;
      stream[3][k].ev_code = NONE;
      stream[3][k].busy    = (k < sync_at) ? 1 : NONE;
    end
    add_idle_searching(3, 3);
    run_streams();
    clear_all();
  endtask

  // SETTLE starts a search and restarts its timer
  task automatic test_settle();
    byte unsigned payload[];
    int sync_at;
    int wait_symbols;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    random_payload(payload, 2);
    wait_symbols = settle_wait(8);
    // channel 0: squelch closed, five settling symbols start the search, which
    // times out with REACQ after the last of them
    add_idle(0, 3, 1'b0);
    add_settling(0, 5, 1'b0, 1'b0);
    for (int k = 0; k < wait_symbols; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b0);
      s.busy = (k < wait_symbols - 1) ? 1 : 0;
      s.ev_code = (k < wait_symbols - 1) ? NONE : `MTK_EV_REACQ;
      stream[0].push_back(s);
    end
    add_idle(0, 3, 1'b0);
    // channel 1: squelch open on noise, settling symbols 100 symbols into the
    // search restart its timer, then a frame is found. With the settled
    // bounds the search ends with REACQ first and the squelch opens another.
    add_idle(1, 2, 1'b0);
    for (int k = 0; k < 100; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy = 1;
      stream[1].push_back(s);
    end
    add_settling(1, 5, 1'b0, 1'b1);
    for (int k = 0; k < 60; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy = (k == wait_symbols - 1) ? 0 : 1;
      s.ev_code = (k == wait_symbols - 1) ? `MTK_EV_REACQ : NONE;
      stream[1].push_back(s);
    end
    add_frame(1, payload, 1'b1, 1'b0, 2, 0, 0, sync_at);
    add_idle(1, 3, 1'b0);
    // channel 2: a search that noise opened times out quietly two symbols
    // before an estimate lands, so no REACQ can discard it, and the burst
    // after the estimate is found. Settling symbols inside the frame change
    // nothing.
    add_idle(2, 2, 1'b0);
    for (int k = 0; k < 128; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy = (k < 127) ? 1 : 0;
      stream[2].push_back(s);
    end
    for (int k = 0; k < 7; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.settle = (k >= 2);
      s.busy   = 1;
      stream[2].push_back(s);
    end
    add_frame(2, payload, 1'b0, 1'b0, 2, 0, 0, sync_at);
    for (int k = sync_at + 3; k < sync_at + 8; k++) stream[2][k].settle = 1'b1;
    add_idle(2, 3, 1'b0);
    // channel 3: squelch open, the timeout comes after the last settling
    // symbol, not after the start of the search
    add_idle(3, 2, 1'b0);
    for (int k = 0; k <= 20 + wait_symbols; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy    = (k < 20 + wait_symbols) ? 1 : 0;
      s.settle  = (k == 20);
      s.ev_code = (k < 20 + wait_symbols) ? NONE : `MTK_EV_REACQ;
      stream[3].push_back(s);
    end
    add_idle(3, 3, 1'b0);
    run_streams();
    clear_all();
  endtask

  // A search that noise opened times out quietly just before an estimate
  // lands, so no REACQ can arrive after the estimate and discard it
  task automatic test_race();
    byte unsigned payload[];
    int sync_at;
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, 8, 1);
      random_payload(payload, 3);
      add_idle(ch, 2, 1'b0);
      for (int k = 0; k < 128; k++) begin
        sym_t s = idle_symbol(k % 3 == 0, 1'b1);
        s.busy = (k < 127) ? 1 : 0;
        stream[ch].push_back(s);
      end
      // the estimate lands 0 to 3 symbols after the timeout
      for (int k = 0; k < ch + 5; k++) begin
        sym_t s = idle_symbol(k % 3 == 0, 1'b1);
        s.settle = (k >= ch);
        s.busy   = 1;
        stream[ch].push_back(s);
      end
      add_frame(ch, payload, ch % 2 == 1, 1'b0, 3, 0, 0, sync_at);
      add_idle(ch, 3, 1'b0);
    end
    run_streams();
    clear_all();
  endtask

  // Settled search: REACQ 2R symbols after SETTLE without a dotting run, and
  // 18 symbols after the last dotting symbol without a sync word
  task automatic test_settled_bounds();
    byte unsigned payload[];
    int sync_at;
    int dot_run[N] = '{2, 8, 8, 15};
    int wait_symbols;
    random_payload(payload, 3);
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, dot_run[ch], 1);
      add_idle(ch, 2 + ch, 1'b0);
      add_settling(ch, 3, 1'b0, 1'b0);
    end

    // channels 0 and 3: no dotting run after SETTLE, R of 4 and 15
    for (int ch = 0; ch < N; ch += 3) begin
      wait_symbols = settle_wait(dot_run[ch]);
      for (int k = 1; k <= wait_symbols; k++) begin
        sym_t s = idle_symbol(k % 3 == 1, 1'b0);
        s.busy    = (k < wait_symbols) ? 1 : 0;
        s.ev_code = (k < wait_symbols) ? NONE : `MTK_EV_REACQ;
        stream[ch].push_back(s);
      end
      add_idle(ch, 3, 1'b0);
    end

    // channel 1: the run reaches R at symbol R + 3, holds for 5 symbols and
    // ends without a sync word
    for (int k = 1; k <= 15; k++) begin
      sym_t s = idle_symbol((k >= 5) && (k % 2 == 1), 1'b0);
      s.busy = 1;
      stream[1].push_back(s);
    end
    wait_symbols = dots_wait();
    for (int k = 1; k <= wait_symbols; k++) begin
      sym_t s = idle_symbol(k % 3 == 1, 1'b0);
      s.busy    = (k < wait_symbols) ? 1 : 0;
      s.ev_code = (k < wait_symbols) ? NONE : `MTK_EV_REACQ;
      stream[1].push_back(s);
    end
    add_idle(1, 3, 1'b0);

    // channel 2: the last two preamble bits wrong, so the sync word ends on
    // the last symbol of the slack, where it is still found
    add_frame(2, payload, 1'b0, 1'b0, 3, 0, 2, sync_at);
    add_idle(2, 3, 1'b0);
    run_streams();
    clear_all();
  endtask

  // Settled search edges: the dotting run set exactly at the SETTLE bound,
  // one symbol too late for it, and a sync word at the end of the slack
  // against the same word with too many errors
  task automatic test_settled_edges();
    byte unsigned payload[];
    int sync_at;
    int first;
    int dot_run[N] = '{4, 8, 15, 8};
    int wait_symbols;
    random_payload(payload, 2);
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, dot_run[ch], 1);
      add_idle(ch, 2 + ch, 1'b0);
      add_settling(ch, 3, 1'b1, 1'b1);
    end

    // channels 0 to 2: the first preamble bit repeats the last settling one
    // and bit R - 1 is wrong, so the run reaches R at the timeout symbol
    for (int ch = 0; ch < 3; ch++) begin
      first = stream[ch].size();
      add_frame(ch, payload, 1'b0, 1'b0, 2, 0, 0, sync_at);
      stream[ch][first+dot_run[ch]-1].data = !stream[ch][first+dot_run[ch]-1].data;
      add_idle(ch, 3, 1'b0);
    end

    // channel 3: the run reaches R one symbol after the timeout
    wait_symbols = settle_wait(dot_run[3]);
    for (int k = 1; k <= wait_symbols; k++) begin
      sym_t s = idle_symbol((k <= dot_run[3] + 2) ? 1'b1 : ((k - dot_run[3]) % 2 == 0), 1'b0);
      s.busy    = (k < wait_symbols) ? 1 : 0;
      s.ev_code = (k < wait_symbols) ? NONE : `MTK_EV_REACQ;
      stream[3].push_back(s);
    end
    add_idle(3, 3, 1'b0);
    run_streams();
    clear_all();

    // channel 0: last two preamble bits wrong, sync found where the search
    // would time out; channel 1: the same with two sync errors, REACQ there
    for (int ch = 0; ch < 2; ch++) begin
      set_config(ch, 8, 1);
      add_idle(ch, 2 + ch, 1'b0);
      add_settling(ch, 3, 1'b0, 1'b1);
      first = stream[ch].size();
      add_frame(ch, payload, 1'b0, 1'b0, 2, 2 * ch, 2, sync_at);
      if (ch == 1) begin
        stream[ch] = stream[ch][0:sync_at];
        for (int k = first; k <= sync_at; k++) begin
          stream[ch][k].rec_op  = NONE;
          stream[ch][k].ev_code = (k < sync_at) ? NONE : `MTK_EV_REACQ;
          stream[ch][k].busy    = (k < sync_at) ? 1 : 0;
        end
        for (int k = 0; k < 3; k++) begin
          sym_t s = idle_symbol(stream[ch][sync_at].data, 1'b0);
          s.busy = 0;
          stream[ch].push_back(s);
        end
      end
      add_idle(ch, 3, 1'b0);
    end
    run_streams();
    clear_all();
  endtask

  // A REACQ that meets a pending change is sent again once the change is
  // cancelled, until the tag carries it, and is dropped by the clear of a
  // change that takes effect
  task automatic test_owed_reacq();
    byte unsigned payload[];
    int sync_at;
    int body_end;
    int wait_symbols;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    random_payload(payload, 2);
    wait_symbols = settle_wait(8);

    // channels 0 and 2: settled search timing out with a change pending
    for (int ch = 0; ch < N; ch += 2) begin
      add_idle(ch, 2 + ch, 1'b0);
      add_settling(ch, 3, 1'b0, 1'b0);
      for (int k = 1; k <= wait_symbols; k++) begin
        sym_t s = idle_symbol(k % 3 == 1, 1'b0);
        s.busy    = (k < wait_symbols) ? 1 : 0;
        s.cfgpend = (k == wait_symbols);
        s.ev_code = (k < wait_symbols) ? NONE : `MTK_EV_CONFIG;
        stream[ch].push_back(s);
      end
    end

    // channel 0: the change is cancelled, REACQ until the tag carries it
    for (int k = 0; k < 6; k++) begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      s.busy    = 0;
      s.reacq   = (k == 3);
      s.ev_code = (k < 3) ? `MTK_EV_REACQ : NONE;
      stream[0].push_back(s);
    end

    // channel 2: the change takes effect with a discard clear
    begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      s.cfgpend = 1'b1;
      s.busy    = 0;
      s.ev_code = `MTK_EV_CONFIG;
      stream[2].push_back(s);
      s = idle_symbol(1'b0, 1'b0);
      s.clr      = 1'b1;
      s.discard  = 1'b1;
      s.gen_step = 1'b1;
      s.busy     = 0;
      stream[2].push_back(s);
    end
    add_idle(2, 5, 1'b0);

    // channels 1 and 3: a frame ends with a change pending, which is then
    // cancelled, with the channel idle (1) or searching on the squelch (3)
    for (int ch = 1; ch < N; ch += 2) begin
      add_idle(ch, 2, 1'b0);
      add_frame(ch, payload, 1'b0, 1'b0, 2, 0, 0, sync_at);
      body_end = stream[ch].size() - 1;
      stream[ch][body_end].cfgpend = 1'b1;
      stream[ch][body_end].ev_code = `MTK_EV_CONFIG;
      for (int k = 0; k < 6; k++) begin
        sym_t s = idle_symbol(1'b0, ch == 3);
        s.busy    = (ch == 3) ? 1 : 0;
        s.cfgpend = (k == 0);
        s.reacq   = (k == 4);
        s.ev_code = (k == 0) ? ((ch == 3) ? NONE : `MTK_EV_CONFIG) :
                    (k < 4) ? `MTK_EV_REACQ : NONE;
        stream[ch].push_back(s);
      end
    end
    add_idle(1, 3, 1'b0);
    add_idle_searching(3, 130);
    add_idle(3, 3, 1'b0);
    run_streams();
    clear_all();
  endtask

  // Slip in a frame aborts it; clears abort a frame only when discarding
  task automatic test_slip_clear();
    byte unsigned payload[];
    int sync_at;
    int cut;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    random_payload(payload, 6);
    for (int ch = 0; ch < N; ch++) begin
      add_idle(ch, 2, 1'b0);
      add_frame(ch, payload, ch == 3, 1'b0, 6, 0, 0, sync_at);
      cut = sync_at + 8 + 8 * (ch + 1);
      for (int k = cut; k < stream[ch].size(); k++) begin
        stream[ch][k].rec_op = NONE;
        stream[ch][k].ev_code = NONE;
        stream[ch][k].busy = NONE;
      end
      stream[ch] = stream[ch][0:cut];
      if (ch == 0) begin
        stream[ch][cut].slip = 1'b1;
        stream[ch][cut].rec_op = `MTK_FR_ABORT;
        stream[ch][cut].rec_abort = `MTK_ABORT_SLIP;
        stream[ch][cut].ev_code = `MTK_EV_REACQ;
        stream[ch][cut].busy = 0;
      end else begin
        // discard clear on the symbol at the cut, in a frame (CLEAR abort)
        // channel 3 loses the symbol of the clear, its next symbol carries
        // the new GEN only
        stream[ch][cut].clr = (ch != 3);
        stream[ch][cut].discard = (ch != 3);
        stream[ch][cut].gen_step = 1'b1;
        stream[ch][cut].sq = 1'b0;
        stream[ch][cut].rec_op = `MTK_FR_ABORT;
        stream[ch][cut].rec_abort = `MTK_ABORT_CLEAR;
        stream[ch][cut].busy = 0;
      end
      add_idle(ch, 4, 1'b0);
    end
    run_streams();
    // a discard clear outside a frame sends nothing, a slip outside a frame
    // only reacquires
    for (int ch = 0; ch < N; ch++) begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      if (ch == 0) begin
        s.slip = 1'b1;
        s.ev_code = `MTK_EV_REACQ;
      end else begin
        s.clr = 1'b1;
        s.discard = 1'b1;
        s.gen_step = 1'b1;
      end
      s.busy = 0;
      stream[ch].push_back(s);
      add_idle(ch, 2, 1'b0);
    end
    run_streams();
  endtask

  // CONFIG only when not busy; a pending change blocks a new frame
  task automatic test_config();
    byte unsigned payload[];
    int sync_at;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    random_payload(payload, 3);
    // channel 0: change pending through a frame, CONFIG at its end
    add_idle(0, 2, 1'b0);
    add_frame(0, payload, 1'b0, 1'b0, 3, 0, 0, sync_at);
    for (int k = sync_at + 1; k < stream[0].size(); k++) stream[0][k].cfgpend = 1'b1;
    stream[0][stream[0].size()-1].ev_code = `MTK_EV_CONFIG;
    for (int k = 0; k < 3; k++) begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      s.cfgpend = 1'b1;
      s.ev_code = `MTK_EV_CONFIG;
      s.busy = 0;
      stream[0].push_back(s);
    end
    // channel 1: change pending at the sync word, no frame, CONFIG once idle
    add_idle(1, 2, 1'b0);
    add_frame(1, payload, 1'b0, 1'b0, 3, 0, 0, sync_at);
    for (int k = 0; k < stream[1].size(); k++) begin
      stream[1][k].cfgpend = 1'b1;
      stream[1][k].rec_op = NONE;
      stream[1][k].ev_code = stream[1][k].sq ? NONE : `MTK_EV_CONFIG;
      stream[1][k].busy = stream[1][k].sq ? 1 : 0;
    end
    // channel 2: busy in search with squelch open, CONFIG only after the
    // search timeout
    for (int k = 0; k < 130; k++) begin
      sym_t s = idle_symbol(1'b0, k < 128);
      s.cfgpend = 1'b1;
      s.busy = (k < 127) ? 1 : 0;
      s.ev_code = (k < 127) ? NONE : `MTK_EV_CONFIG;
      stream[2].push_back(s);
    end
    // channel 3: no change pending, no event
    add_idle(3, 20, 1'b0);
    run_streams();
    clear_all();
  endtask

  // Reset in the middle of frames and of a symbol, then a symbol in the first
  // cycle after reset
  task automatic test_reset();
    byte unsigned payload[];
    int sync_at;
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, 8, 1);
      random_payload(payload, 20);
      add_idle(ch, 2, 1'b0);
      add_frame(ch, payload, ch == 2, 1'b0, 20, 0, 0, sync_at);
      stream[ch] = stream[ch][0:sync_at+30];
    end
    run_streams();

    @(negedge clk);
    s_valid = 1'b1;
    s_tag[`MTK_TAG_CH] = 0;
    @(negedge clk);
    s_valid = 1'b0;
    rst_n   = 1'b0;
    repeat (5) begin
      @(negedge clk);
      if (fr_valid || ev_valid || st_valid) begin
        $error("seed %0d cycle %0d: output valid in reset", seed, cycles);
        errors++;
      end
    end
    rst_n = 1'b1;
    @(posedge clk);
    if (fr_valid || ev_valid || st_valid) begin
      $error("seed %0d cycle %0d: output from a symbol cut by reset", seed, cycles);
      errors++;
    end

    // init clears, the first in the first cycle after reset
    for (int ch = 0; ch < N; ch++) begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      s.clr = 1'b1;
      s.gen_step = 1'b1;
      s.busy = 0;
      stream[ch].push_back(s);
    end
    run_streams();
    test_good();
  endtask

  // Search timeout at SEARCH_TIMEOUT symbols when the squelch opened the
  // search, and with REACQ at the settled bound when SETTLE did
  task automatic test_search_timeout();
    int wait_symbols;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    wait_symbols = settle_wait(8);
    for (int ch = 0; ch < N; ch += 2) begin
      add_idle(ch, 2 + ch, 1'b0);
      for (int k = 0; k < SEARCH_TIMEOUT; k++) begin
        sym_t s = idle_symbol(k % 3 == 0, 1'b1);
        s.busy = 1;
        stream[ch].push_back(s);
      end
      begin
        sym_t s = idle_symbol(1'b1, 1'b0);
        s.busy = 0;
        stream[ch].push_back(s);
      end
      add_idle(ch, 3, 1'b0);
    end
    for (int ch = 1; ch < N; ch += 2) begin
      add_idle(ch, 2 + ch, 1'b0);
      add_settling(ch, 3, 1'b0, 1'b0);
      for (int k = 0; k < wait_symbols; k++) begin
        sym_t s = idle_symbol(k % 3 == 0, 1'b0);
        s.busy = (k < wait_symbols - 1) ? 1 : 0;
        s.ev_code = (k < wait_symbols - 1) ? NONE : `MTK_EV_REACQ;
        stream[ch].push_back(s);
      end
      add_idle(ch, 3, 1'b0);
    end
    run_streams();
    clear_all();
  endtask

  // REACQ in a search ends it with REACQ_IDLE and only restarts the history
  // without, and changes nothing in a frame
  task automatic test_reacq_search();
    byte unsigned payload[];
    int sync_at;
    for (int ch = 0; ch < N; ch++) set_config(ch, 8, 1);
    random_payload(payload, 4);
    // channel 0: search opened by the squelch
    add_idle(0, 2, 1'b0);
    for (int k = 0; k < 10; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.busy = 1;
      stream[0].push_back(s);
    end
    // channel 1: search opened by SETTLE, whose timeout would reacquire
    add_idle(1, 2, 1'b0);
    for (int k = 0; k < 10; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b0);
      s.settle = (k < 3);
      s.busy   = 1;
      stream[1].push_back(s);
    end
    // channel 2: search with a disable pending, CONFIG once idle
    add_idle(2, 2, 1'b0);
    for (int k = 0; k < 10; k++) begin
      sym_t s = idle_symbol(k % 3 == 0, 1'b1);
      s.cfgpend = 1'b1;
      s.busy    = 1;
      stream[2].push_back(s);
    end
    for (int ch = 0; ch < 3; ch++) begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      s.reacq   = 1'b1;
      s.cfgpend = (ch == 2);
      s.busy    = REACQ_IDLE ? 0 : 1;
      s.ev_code = (ch == 2 && REACQ_IDLE) ? `MTK_EV_CONFIG : NONE;
      stream[ch].push_back(s);
      // Without REACQ_IDLE the search runs on to its timeout
      for (int k = 0; k < (REACQ_IDLE ? SEARCH_TIMEOUT + 8 : 3); k++) begin
        sym_t t = idle_symbol(1'b0, 1'b0);
        t.cfgpend = (ch == 2);
        t.busy    = REACQ_IDLE ? 0 : 1;
        t.ev_code = (ch == 2 && REACQ_IDLE) ? `MTK_EV_CONFIG : NONE;
        stream[ch].push_back(t);
      end
    end
    // channel 3: REACQ inside a frame
    add_idle(3, 2, 1'b0);
    add_frame(3, payload, 1'b0, 1'b0, 4, 0, 0, sync_at);
    stream[3][sync_at+5].reacq = 1'b1;
    stream[3][sync_at+20].reacq = 1'b1;
    add_idle(3, 3, 1'b0);
    run_streams();
    clear_all();
  endtask

  // Back-to-back frames with random settings on every channel
  task automatic test_random(int frames);
    byte unsigned payload[];
    int sync_at;
    int sync_err;
    int length;
    for (int ch = 0; ch < N; ch++) begin
      sync_err = $urandom_range(0, 3);
      set_config(ch, $urandom_range(4, 15), sync_err);
      for (int f = 0; f < frames; f++) begin
        length = $urandom_range(0, 64);
        random_payload(payload, length);
        add_idle(ch, $urandom_range(1, 20), 1'b0);
        add_frame(ch, payload, $urandom_range(0, 1), $urandom_range(0, 3) == 0, length,
                  $urandom_range(0, sync_err), $urandom_range(0, 2), sync_at);
      end
      add_idle(ch, 3, 1'b0);
    end
    run_streams();
  endtask

  // ==========================================================================
  // False starts on random decisions
  // ==========================================================================
  // Expected starts per symbol in search: 2 W(E) / 2^16 x 2^-(R-1), with W the
  // number of windows within E errors of the sync word and outside E errors
  // of the dotting patterns.
  function automatic real start_rate(int dot_run, int sync_err);
    real windows;
    int  r;
    int  e;
    r = (dot_run < 4) ? 4 : dot_run;
    e = (sync_err > 3) ? 3 : sync_err;
    windows = 1.0;
    if (e >= 1) windows += 16.0;
    if (e >= 2) windows += 120.0;
    if (e >= 3) windows += 560.0 - 20.0;
    return 2.0 * windows / 65536.0 / (2.0 ** (r - 1));
  endfunction

  task automatic test_noise(int symbols, int dot_run, int sync_err, int max_starts);
    int   starts           [N];
    int   search           [N];
    bit   in_frame         [N];
    real  expected;
    real  mean_total = 0.0;
    int   total = 0;
    sym_t s;
    for (int ch = 0; ch < N; ch++) begin
      set_config(ch, dot_run, sync_err);
      starts[ch]   = 0;
      search[ch]   = 0;
      in_frame[ch] = 1'b0;
    end
    for (int k = 0; k < symbols / N; k++) begin
      for (int ch = 0; ch < N; ch++) begin
        s = idle_symbol($urandom % 2, 1'b1);
        drive(ch, s);
        idx[ch] = idx[ch] + 4;
        if (!in_frame[ch]) search[ch]++;
        if (seen_rec) begin
          if (seen_op == `MTK_FR_START) begin
            starts[ch]++;
            in_frame[ch] = 1'b1;
          end else if (seen_op == `MTK_FR_END || seen_op == `MTK_FR_ABORT) begin
            in_frame[ch] = 1'b0;
          end
        end
      end
    end
    for (int ch = 0; ch < N; ch++) begin
      total += starts[ch];
      mean_total += start_rate(dot_run, sync_err) * search[ch];
    end
    $display("noise: DOT_RUN %0d SYNC_ERR %0d, %0d symbols, %0d false starts, %0.2f expected",
             dot_run, sync_err, symbols, total, mean_total);
    if (max_starts >= 0) begin
      if (total > max_starts) begin
        $error("seed %0d: %0d false starts, at most %0d allowed (%0.2f expected)", seed, total,
               max_starts, mean_total);
        errors++;
      end
    end else if ((total - mean_total) ** 2 > 16.0 * mean_total + 4.0) begin
      $error("seed %0d: %0d false starts, %0.2f expected, beyond 4 sigma", seed, total, mean_total);
      errors++;
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int symbols;
    int dot_run;
    int sync_err;
    int max_starts;
    int frames;
    seed = $urandom;
    if (!$value$plusargs("mode=%s", mode)) mode = "good";
    if (!$value$plusargs("symbols=%d", symbols)) symbols = 200000;
    if (!$value$plusargs("dot_run=%d", dot_run)) dot_run = 8;
    if (!$value$plusargs("sync_err=%d", sync_err)) sync_err = 1;
    if (!$value$plusargs("max_starts=%d", max_starts)) max_starts = -1;
    if (!$value$plusargs("frames=%d", frames)) frames = 8;
    for (int ch = 0; ch < N; ch++) begin
      position[ch] = 0;
      idx[ch]      = $urandom;
      gen[ch]      = $urandom;
      rate[ch]     = ch % 3;
      header_sel[ch] = (HDR_SEL_LSB >= `MTK_TAG_W) ? $urandom_range((1 << HDR_SEL_W) - 1) : rate[ch];
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every channel starts with an init clear, as after enabling
    for (int ch = 0; ch < N; ch++) begin
      sym_t s = idle_symbol(1'b0, 1'b0);
      s.clr  = 1'b1;
      s.busy = 0;
      stream[ch].push_back(s);
    end
    run_streams();

    case (mode)
      "good":        test_good();
      "inverted":    test_inverted();
      "crc_error":   test_crc_error();
      "length":      test_length();
      "sync_errors": test_sync_errors();
      "dot_run":     test_dot_run();
      "timeout":     test_timeout();
      "slip_clear":  test_slip_clear();
      "config":      test_config();
      "no_lock":     test_no_lock();
      "settle":      test_settle();
      "race":        test_race();
      "noise":       test_noise(symbols, dot_run, sync_err, max_starts);
      "random":      test_random(frames);
      "reset":       test_reset();
      "timeout_set": test_search_timeout();
      "reacq":       test_reacq_search();
      "settled":     test_settled_bounds();
      "edges":       test_settled_edges();
      "owed":        test_owed_reacq();
      "all": begin
        test_good();
        test_inverted();
        test_crc_error();
        test_length();
        test_sync_errors();
        test_dot_run();
        test_timeout();
        test_slip_clear();
        test_config();
        test_no_lock();
        test_settle();
        test_race();
        test_settled_bounds();
        test_settled_edges();
        test_owed_reacq();
      end
      default: begin
        $error("unknown mode %s", mode);
        errors++;
      end
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
