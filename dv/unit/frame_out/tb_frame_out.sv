// ============================================================================
// tb_frame_out.sv : frame output test with a reference model
// ============================================================================
module tb_frame_out #(
    parameter NUM_CHANNELS = 8,
    parameter HDR_SEL_W    = 2
);

  localparam N = NUM_CHANNELS;
  localparam PAGES = 2 * N;
  localparam WATCHDOG_CYCLES = 3000000;
  localparam LATENCY_LIMIT = 256;

  localparam [1:0] OP_START = 2'd0;
  localparam [1:0] OP_BYTE = 2'd1;
  localparam [1:0] OP_END = 2'd2;
  localparam [1:0] OP_ABORT = 2'd3;

  // ==========================================================================
  // Clock, reset and bench state
  // ==========================================================================
  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    seed;
  int    errors = 0;
  int    cycle = 0;
  string scenario;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: seed %0d scenario %s stopped at cycle %0d", seed, scenario, cycle);
  end

  function automatic void fail(string what, int channel, longint expected, longint seen);
    errors++;
    $error("seed %0d cycle %0d channel %0d: %s: expected 0x%0h, seen 0x%0h", seed, cycle, channel,
           what, expected, seen);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic [N-1:0] cfg_crc_drop = '0;
  logic         fr_valid = 1'b0;
  logic [6:0]   fr_channel = '0;
  logic [1:0]   fr_op = '0;
  logic [7:0]   fr_byte = '0;
  logic [5:0]   fr_index = '0;
  logic [31:0]  fr_timestamp = '0;
  logic [HDR_SEL_W-1:0] fr_rate = '0;
  logic [7:0]   fr_rssi = '0;
  logic [15:0]  fr_freq = '0;
  logic [7:0]   fr_snr = '0;
  logic [6:0]   fr_length = '0;
  logic [3:0]   fr_flags = '0;
  logic [1:0]   fr_abort = '0;
  wire  [31:0]  m_axis_tdata;
  wire  [3:0]   m_axis_tkeep;
  wire          m_axis_tlast;
  wire          m_axis_tvalid;
  logic         m_axis_tready = 1'b0;
  wire          page_ovr_valid;
  wire  [6:0]   page_ovr_channel;
  wire          crc_fail_valid;
  wire  [6:0]   crc_fail_channel;
  wire          abort_valid;
  wire  [6:0]   abort_channel;
  wire  [1:0]   abort_reason;
  wire          frame_queued_valid;
  wire  [6:0]   frame_queued_channel;
  wire          frame_sent_valid;
  wire          frame_lost_valid;
  wire  [8:0]   queue_level;

  mtk_frame_out #(
      .NUM_CHANNELS(N),
      .HDR_SEL_W   (HDR_SEL_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fr_valid            (fr_valid),
      .fr_channel          (fr_channel),
      .fr_op               (fr_op),
      .fr_byte             (fr_byte),
      .fr_index            (fr_index),
      .fr_timestamp        (fr_timestamp),
      .fr_rate             (fr_rate),
      .fr_rssi             (fr_rssi),
      .fr_freq             (fr_freq),
      .fr_snr              (fr_snr),
      .fr_length           (fr_length),
      .fr_flags            (fr_flags),
      .fr_abort            (fr_abort),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tkeep        (m_axis_tkeep),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .page_ovr_valid      (page_ovr_valid),
      .page_ovr_channel    (page_ovr_channel),
      .crc_fail_valid      (crc_fail_valid),
      .crc_fail_channel    (crc_fail_channel),
      .abort_valid         (abort_valid),
      .abort_channel       (abort_channel),
      .abort_reason        (abort_reason),
      .frame_queued_valid  (frame_queued_valid),
      .frame_queued_channel(frame_queued_channel),
      .frame_sent_valid    (frame_sent_valid),
      .frame_lost_valid    (frame_lost_valid),
      .queue_level         (queue_level)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Records wait in a buffer of two and take effect, oldest first, at the
  // write phase of the slot counter, which is 0 in the first cycle after
  // reset; a page released by the last word of a frame is free for an
  // allocation from the next cycle on. The DROP flag of the END record
  // carries the channel's CRC_DROP.
  typedef struct {
    int              channel;
    int              end_cycle;
    logic [31:0]     words[$];
  } frame_t;

  typedef struct {
    logic [1:0]  op;
    int          channel;
    logic [7:0]  data;
    logic [5:0]  index;
    logic [31:0] timestamp;
    logic [HDR_SEL_W-1:0] rate;
    logic [7:0]  rssi;
    logic [15:0] freq;
    logic [7:0]  snr;
    logic [6:0]  length;
    logic [3:0]  flags;
    logic [1:0]  abort;
    int          arrival;
  } record_t;

  logic [3:0]  phase = '0;
  record_t     pending_q[$];
  int          records_held_max = 0;

  int          pages_used[N];
  bit          owns[N];
  record_t     start_of[N];
  logic [7:0]  bytes_of[N][64];

  frame_t      expected_frames[$];
  int          frames_in_flight = 0;

  // Expected strobes for the next cycle
  bit          exp_page_ovr, exp_crc_fail, exp_abort, exp_queued, exp_lost, exp_sent;
  int          exp_channel;
  logic [1:0]  exp_reason;

  // Totals
  int          count_queued = 0, count_sent = 0, count_lost = 0, count_page_ovr = 0;
  int          count_crc_fail = 0, count_abort = 0, count_crc_err_sent = 0;
  int          max_latency = 0;
  int          latency_frames = 0;
  bit          latency_armed = 0;

  // Output side
  int          word_index = 0;
  int          frames_received = 0;

  function automatic frame_t build_frame(record_t start, record_t last, int channel);
    frame_t frame;
    logic [31:0] word0 = 0;
    logic [31:0] word1 = 0;
    int length = last.length;
    word0[6:0]   = channel;
    word0[14:8]  = length;
    word0[16]    = last.flags[0];
    word0[17]    = start.flags[1];
    word0[18]    = last.flags[2];
    word0[20+:HDR_SEL_W] = start.rate;
    word1[15:0]  = start.freq;
    word1[23:16] = start.rssi;
    word1[31:24] = last.snr;
    frame.channel = channel;
    frame.end_cycle = last.arrival;
    frame.words.push_back(word0);
    frame.words.push_back(word1);
    frame.words.push_back(start.timestamp);
    for (int w = 0; w < (length + 3) / 4; w++) begin
      logic [31:0] word = 0;
      for (int b = 0; b < 4; b++) if (4 * w + b < length) word[8*b+:8] = bytes_of[channel][4*w+b];
      frame.words.push_back(word);
    end
    return frame;
  endfunction

  task automatic model_reset();
    pending_q.delete();
    for (int c = 0; c < N; c++) begin
      pages_used[c] = 0;
      owns[c] = 0;
    end
    expected_frames.delete();
    word_index = 0;
    {exp_page_ovr, exp_crc_fail, exp_abort, exp_queued, exp_lost, exp_sent} = '0;
  endtask

  function automatic void process(record_t r);
    int c = r.channel;
    case (r.op)
      OP_START: begin
        if (pages_used[c] < 2) begin
          pages_used[c]++;
          owns[c] = 1;
          start_of[c] = r;
        end else begin
          owns[c] = 0;
          exp_page_ovr = 1;
          exp_lost = 1;
          count_page_ovr++;
          count_lost++;
        end
      end
      OP_BYTE: begin
        if (owns[c]) bytes_of[c][r.index] = r.data;
      end
      OP_END: begin
        if (owns[c]) begin
          bit bad = r.flags[0];
          if (bad) begin
            exp_crc_fail = 1;
            count_crc_fail++;
          end
          if (!bad || !r.flags[3]) begin
            expected_frames.push_back(build_frame(start_of[c], r, c));
            exp_queued = 1;
            count_queued++;
            if (bad) count_crc_err_sent++;
          end else begin
            pages_used[c]--;
            exp_lost = 1;
            count_lost++;
          end
        end
        owns[c] = 0;
      end
      default: begin
        if (owns[c]) begin
          pages_used[c]--;
          exp_abort = 1;
          exp_reason = r.abort;
          exp_lost = 1;
          count_abort++;
          count_lost++;
        end
        owns[c] = 0;
      end
    endcase
    exp_channel = c;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 4'd15;
      model_reset();
    end else begin
      // Strobes of the previous cycle's record
      if (page_ovr_valid !== exp_page_ovr || crc_fail_valid !== exp_crc_fail ||
          abort_valid !== exp_abort || frame_queued_valid !== exp_queued ||
          frame_lost_valid !== exp_lost || frame_sent_valid !== exp_sent)
        fail("event strobes {ovr,crc,abort,queued,lost,sent}", exp_channel,
             {exp_page_ovr, exp_crc_fail, exp_abort, exp_queued, exp_lost, exp_sent},
             {page_ovr_valid, crc_fail_valid, abort_valid, frame_queued_valid, frame_lost_valid,
              frame_sent_valid});
      if ((page_ovr_valid && page_ovr_channel != exp_channel) ||
          (crc_fail_valid && crc_fail_channel != exp_channel) ||
          (abort_valid && (abort_channel != exp_channel || abort_reason != exp_reason)) ||
          (frame_queued_valid && frame_queued_channel != exp_channel))
        fail("event channel", exp_channel, exp_channel,
             {page_ovr_channel, crc_fail_channel, abort_channel, frame_queued_channel});
      {exp_page_ovr, exp_crc_fail, exp_abort, exp_queued, exp_lost, exp_sent} = '0;

      // Record at the write phase, then the page released by this cycle's last word
      if (pending_q.size() != 0 && phase == 4'd0) begin
        process(pending_q.pop_front());
      end
      if (fr_valid) begin
        record_t pending;
        pending.op = fr_op;
        pending.channel = fr_channel;
        pending.data = fr_byte;
        pending.index = fr_index;
        pending.timestamp = fr_timestamp;
        pending.rate = fr_rate;
        pending.rssi = fr_rssi;
        pending.freq = fr_freq;
        pending.snr = fr_snr;
        pending.length = fr_length;
        pending.flags = fr_flags;
        pending.abort = fr_abort;
        pending.arrival = cycle;
        pending_q.push_back(pending);
        if (pending_q.size() > records_held_max) records_held_max = pending_q.size();
      end
      phase <= phase + 1'b1;

      // Output words
      if (m_axis_tvalid && m_axis_tready) begin
        if (expected_frames.size() == 0) begin
          fail("word with no frame expected", -1, 0, m_axis_tdata);
        end else begin
          automatic frame_t frame = expected_frames[0];
          automatic int last_index = frame.words.size() - 1;
          automatic int length = frame.words[0][14:8];
          automatic logic [3:0] keep = 4'hF;
          if (word_index == last_index && word_index > 2 && length % 4 != 0)
            keep = 4'hF >> (4 - length % 4);
          if (m_axis_tdata !== frame.words[word_index])
            fail($sformatf("word %0d of frame", word_index), frame.channel,
                 frame.words[word_index], m_axis_tdata);
          if (m_axis_tkeep !== keep)
            fail($sformatf("tkeep of word %0d", word_index), frame.channel, keep, m_axis_tkeep);
          if (m_axis_tlast !== (word_index == last_index))
            fail($sformatf("tlast of word %0d", word_index), frame.channel,
                 word_index == last_index, m_axis_tlast);
          if (m_axis_tlast) begin
            automatic int latency = cycle - frame.end_cycle;
            if (latency_armed) begin
              latency_frames++;
              if (latency > max_latency) max_latency = latency;
              if (latency > LATENCY_LIMIT) fail("END to tlast latency", frame.channel, LATENCY_LIMIT, latency);
            end
            void'(expected_frames.pop_front());
            pages_used[frame.channel]--;
            word_index = 0;
            frames_received++;
            exp_sent = 1;
            count_sent++;
          end else begin
            word_index++;
          end
        end
      end

      // One word per clock inside a frame while the sink is ready
      if (word_index > 0 && m_axis_tready && !m_axis_tvalid)
        fail("gap inside a frame with the sink ready", expected_frames[0].channel, 1, 0);

      // Level: queued and not yet sent
      if (queue_level > PAGES) fail("queue level above the page count", -1, PAGES, queue_level);
    end
  end

  // ==========================================================================
  // Record source
  // ==========================================================================
  int last_record_cycle = -100;
  int min_gap = 16;
  int max_extra_gap = 8;
  bit windows = 0;
  int window_start = -100;

  typedef struct {
    bit          open;
    int          length;
    int          sent;
    bit          abort_at_end;
    int          abort_after;
    logic [31:0] timestamp;
  } source_t;

  source_t source[N];

  task automatic send(logic [1:0] op, int channel, logic [7:0] data = 0, logic [5:0] index = 0,
                      logic [6:0] length = 0, logic [3:0] flags = 0);
    int gap = min_gap + $urandom_range(max_extra_gap);
    if (windows) begin
      // One record per window of phases 9 to 8, anywhere inside it, as the
      // synchronizer writes them 1 to 16 clocks after its input at phase 8
      do @(posedge clk); while (u_dut.phase_reg != 4'd8 || cycle < window_start + 16);
      window_start = cycle;
      repeat ($urandom_range(15)) @(posedge clk);
    end else begin
      while (cycle - last_record_cycle < gap) @(posedge clk);
    end
    fr_valid     <= 1'b1;
    fr_channel   <= channel[6:0];
    fr_op        <= op;
    fr_byte      <= data;
    fr_index     <= index;
    fr_timestamp <= $urandom;
    fr_rate      <= (HDR_SEL_W == 2) ? $urandom_range(2) : $urandom;
    fr_rssi      <= $urandom;
    fr_freq      <= $urandom;
    fr_snr       <= $urandom;
    fr_length    <= length;
    fr_flags     <= flags;
    fr_abort     <= $urandom;
    last_record_cycle = cycle;
    @(posedge clk);
    fr_valid <= 1'b0;
    fr_op    <= $urandom;
    fr_byte  <= $urandom;
  endtask

  task automatic send_start(int channel);
    send(OP_START, channel, 0, 0, 0, {2'b00, 1'($urandom), 1'b0});
  endtask

  task automatic send_bytes(int channel, int count, int first = 0);
    for (int k = first; k < first + count; k++) send(OP_BYTE, channel, $urandom, k[5:0]);
  endtask

  task automatic send_end(int channel, int length, bit crc_bad);
    send(OP_END, channel, 0, 0, length[6:0], {cfg_crc_drop[channel], 1'($urandom), 1'($urandom),
                                               crc_bad});
  endtask

  task automatic send_frame(int channel, int length, bit crc_bad);
    send_start(channel);
    send_bytes(channel, length);
    send_end(channel, length, crc_bad);
  endtask

  // Interleaved random frames over a set of channels
  task automatic random_traffic(int frames, int channels, int abort_percent, int bad_percent);
    int started = 0;
    int finished = 0;
    for (int c = 0; c < N; c++) source[c].open = 0;
    while (finished < frames) begin
      int c = $urandom_range(channels - 1);
      if (!source[c].open) begin
        if (started < frames) begin
          send_start(c);
          source[c].open = 1;
          source[c].length = $urandom_range(4) == 0 ? $urandom_range(3) : $urandom_range(64);
          source[c].sent = 0;
          source[c].abort_at_end = $urandom_range(99) < abort_percent;
          source[c].abort_after = $urandom_range(source[c].length);
          started++;
        end
      end else if (source[c].abort_at_end && source[c].sent == source[c].abort_after) begin
        send(OP_ABORT, c);
        source[c].open = 0;
        finished++;
      end else if (source[c].sent < source[c].length) begin
        send(OP_BYTE, c, $urandom, source[c].sent[5:0]);
        source[c].sent++;
      end else begin
        send_end(c, source[c].length, $urandom_range(99) < bad_percent);
        source[c].open = 0;
        finished++;
      end
      if ($urandom_range(20) == 0) cfg_crc_drop[$urandom_range(N - 1)] <= $urandom;
    end
  endtask

  // ==========================================================================
  // Sink
  // ==========================================================================
  int ready_percent = 100;
  bit sink_hold = 0;
  bit sink_window = 0;
  int window_first = 0;
  int window_last = 0;
  int last_tlast_cycle = -1;

  always @(posedge clk) begin
    if (sink_window) m_axis_tready <= (cycle + 1 >= window_first) && (cycle + 1 <= window_last);
    else m_axis_tready <= !sink_hold && ($urandom_range(99) < ready_percent);
    if (m_axis_tvalid && m_axis_tready && m_axis_tlast) last_tlast_cycle <= cycle;
  end

  task automatic drain(int limit = 200000);
    int start = cycle;
    repeat (2) @(posedge clk);
    while ((expected_frames.size() != 0 || pending_q.size() != 0) && cycle - start < limit) @(posedge clk);
    repeat (LATENCY_LIMIT) @(posedge clk);
    if (expected_frames.size() != 0) fail($sformatf("frames never delivered, first ended at cycle %0d, drain from %0d", expected_frames[0].end_cycle, start), expected_frames[0].channel, 0, expected_frames.size());
  endtask

  task automatic expect_equal(string what, int expected, int seen);
    if (expected != seen) fail(what, -1, expected, seen);
  endtask

  task automatic reset_dut(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic run_random();
    for (int round = 0; round < 4; round++) begin
      ready_percent = (round == 0) ? 100 : (round == 1) ? 70 : (round == 2) ? 30 : 5;
      random_traffic(150, N, 15, 25);
    end
    ready_percent = 60;
    drain();
    if (count_page_ovr == 0 && N > 1) $display("note: no page overrun in this run");
    if (count_abort == 0) fail("no abort exercised", -1, 1, 0);
    if (count_crc_fail == 0) fail("no CRC failure exercised", -1, 1, 0);
  endtask

  // Two frames hold both pages, the third is dropped and its records ignored
  task automatic run_overrun();
    int c = $urandom_range(N - 1);
    sink_hold = 1;
    send_frame(c, 9, 0);
    send_frame(c, 64, 0);
    send_start(c);
    send_bytes(c, 5);
    send_end(c, 5, 1);
    send_start(c);
    send(OP_ABORT, c);
    repeat (40) @(posedge clk);
    expect_equal("page overruns", 2, count_page_ovr);
    expect_equal("frames lost", 2, count_lost);
    expect_equal("queue level with both pages queued", 2, queue_level);
    sink_hold = 0;
    drain();
    expect_equal("frames delivered", 2, frames_received);
    // Pages are free again
    send_frame(c, 3, 0);
    drain();
    expect_equal("frames delivered after release", 3, frames_received);
  endtask

  task automatic run_crc_drop();
    int c = $urandom_range(N - 1);
    cfg_crc_drop <= '0;
    cfg_crc_drop[c] <= 1'b1;
    // Dropped frames free their page: more than two in a row with the sink stalled
    sink_hold = 1;
    repeat (4) send_frame(c, $urandom_range(64), 1);
    repeat (40) @(posedge clk);
    expect_equal("queue level after dropped frames", 0, queue_level);
    expect_equal("CRC failures", 4, count_crc_fail);
    expect_equal("frames lost", 4, count_lost);
    // Bad CRC delivered flagged when the policy is off
    cfg_crc_drop[c] <= 1'b0;
    send_frame(c, 17, 1);
    send_frame(c, 0, 0);
    sink_hold = 0;
    drain();
    expect_equal("frames delivered", 2, frames_received);
    expect_equal("flagged frames delivered", 1, count_crc_err_sent);
    expect_equal("CRC failures", 5, count_crc_fail);
    expect_equal("page overruns", 0, count_page_ovr);
  endtask

  task automatic run_abort();
    int c = $urandom_range(N - 1);
    sink_hold = 1;
    repeat (5) begin
      send_start(c);
      send_bytes(c, $urandom_range(64));
      send(OP_ABORT, c);
    end
    send_frame(c, 8, 0);
    send_frame(c, 33, 1);
    repeat (40) @(posedge clk);
    expect_equal("aborts", 5, count_abort);
    expect_equal("page overruns", 0, count_page_ovr);
    expect_equal("queue level", 2, queue_level);
    sink_hold = 0;
    drain();
    expect_equal("frames delivered", 2, frames_received);
  endtask

  // Every page queued, then drained to empty
  task automatic run_queue_full();
    sink_hold = 1;
    for (int k = 0; k < 2; k++)
    for (int c = 0; c < N; c++) send_frame(c, $urandom_range(64), 0);
    repeat (40) @(posedge clk);
    expect_equal("queue level, every page queued", PAGES, queue_level);
    for (int c = 0; c < N; c++) send_frame(c, 4, 0);
    repeat (40) @(posedge clk);
    expect_equal("page overruns with every page queued", N, count_page_ovr);
    sink_hold = 0;
    ready_percent = 50;
    drain();
    expect_equal("frames delivered", PAGES, frames_received);
    expect_equal("queue level when empty", 0, queue_level);
    if (m_axis_tvalid !== 1'b0) fail("tvalid with the queue empty", -1, 0, m_axis_tvalid);
  endtask

  // All channels end their frames in consecutive slots while the sink stalls
  task automatic run_burst();
    int stall_start;
    sink_hold = 1;
    min_gap = 16;
    max_extra_gap = 0;
    for (int c = 0; c < N; c++) begin
      send_start(c);
      send_bytes(c, 2);
    end
    for (int c = 0; c < N; c++) send_bytes(c, 62, 2);
    for (int c = 0; c < N; c++) send_end(c, 64, $urandom_range(3) == 0);
    stall_start = cycle;
    while (cycle - stall_start < 3000) @(posedge clk);
    expect_equal("queue level after the burst", N, queue_level);
    sink_hold = 0;
    ready_percent = 100;
    drain();
    expect_equal("frames delivered", N, frames_received);
    expect_equal("frames sent", N, count_sent);
  endtask

  // The last word of a frame leaves in the cycle before the write phase that
  // allocates for a new frame of the same channel, so free and allocation meet.
  task automatic run_free_alloc();
    for (int k = 0; k < 8; k++) begin
      int c = $urandom_range(N - 1);
      int start_cycle;
      sink_hold = 1;
      send_frame(c, 0, 0);
      send_frame(c, 0, 0);
      repeat (60) @(posedge clk);
      while (phase != 4'd4) @(posedge clk);
      start_cycle = cycle;
      window_first = start_cycle + 9;
      window_last = start_cycle + 11;
      sink_window = 1;
      fr_valid     <= 1'b1;
      fr_channel   <= c[6:0];
      fr_op        <= OP_START;
      fr_timestamp <= $urandom;
      fr_rate      <= (HDR_SEL_W == 2) ? $urandom_range(2) : $urandom;
      fr_rssi      <= $urandom;
      fr_freq      <= $urandom;
      fr_flags     <= $urandom;
      last_record_cycle = cycle;
      @(posedge clk);
      fr_valid <= 1'b0;
      repeat (20) @(posedge clk);
      if (last_tlast_cycle != start_cycle + 11)
        fail("last word placed before the allocating write phase", c, start_cycle + 11, last_tlast_cycle);
      expect_equal("page overruns with free meeting allocation", 0, count_page_ovr);
      send_bytes(c, 3);
      send_end(c, 3, 0);
      sink_window = 0;
      sink_hold = 0;
      drain();
    end
    expect_equal("frames delivered", 24, frames_received);
  endtask

  // Sink always ready, frames spaced so the queue is empty at each END
  task automatic run_latency();
    ready_percent = 100;
    latency_armed = 1;
    for (int k = 0; k < 60; k++) begin
      int c = $urandom_range(N - 1);
      send_frame(c, (k < 10) ? 64 : $urandom_range(64), $urandom_range(3) == 0);
      drain();
    end
    $display("END to tlast latency: at most %0d clocks over %0d frames", max_latency, latency_frames);
    if (latency_frames == 0) fail("no latency measured", -1, 1, 0);
  endtask

  // Reset in mid-traffic, then traffic again
  task automatic run_reset();
    ready_percent = 50;
    fork
      random_traffic(60, N, 10, 20);
      begin
        repeat ($urandom_range(3000, 1500)) @(posedge clk);
      end
    join_any
    disable fork;
    @(posedge clk);
    fr_valid <= 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    if (m_axis_tvalid !== 1'b0) fail("tvalid in reset", -1, 0, m_axis_tvalid);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (queue_level !== 0) fail("queue level after reset", -1, 0, queue_level);
    frames_received = 0;
    random_traffic(80, N, 10, 20);
    drain();
    if (frames_received == 0) fail("no frame after reset", -1, 1, 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    seed = $get_initial_random_seed();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    windows = $test$plusargs("windows");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    case (scenario)
      "random":     run_random();
      "overrun":    run_overrun();
      "crc_drop":   run_crc_drop();
      "abort":      run_abort();
      "queue_full": run_queue_full();
      "burst":      run_burst();
      "latency":    run_latency();
      "free_alloc": run_free_alloc();
      "reset":      run_reset();
      default:      fail($sformatf("unknown scenario %s", scenario), -1, 0, 0);
    endcase
    drain();
    if (queue_level !== 0) fail("queue level at the end", -1, 0, queue_level);
    $display("scenario %s: %0d frames queued, %0d sent, %0d lost, %0d page overruns, %0d CRC failures, %0d aborts",
             scenario, count_queued, count_sent, count_lost, count_page_ovr, count_crc_fail,
             count_abort);
    $display("records held at once: at most %0d", records_held_max);
    if (windows && records_held_max < 2) fail("two records never held at once", -1, 2, records_held_max);
    if (errors != 0) $fatal(1, "seed %0d scenario %s: %0d errors", seed, scenario, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_frame_out_small;
  tb_frame_out #(.NUM_CHANNELS(8)) u_tb ();
endmodule

module tb_frame_out_full;
  tb_frame_out #(.NUM_CHANNELS(128)) u_tb ();
endmodule

module tb_frame_out_code;
  tb_frame_out #(
      .NUM_CHANNELS(8),
      .HDR_SEL_W   (4)
  ) u_tb ();
endmodule
