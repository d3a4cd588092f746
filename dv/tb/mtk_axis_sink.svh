// ============================================================================
// mtk_axis_sink.svh : frame output sink with backpressure
// ============================================================================
class mtk_axis_sink;

  virtual mtk_axis_out_if #(32) vif;
  mtk_scoreboard               scoreboard;
  int                          num_channels;

  // Backpressure
  real                         ready_prob = 1.0;
  longint                      stall_at   = -1;
  longint                      stall_len  = 0;

  // Frame under assembly
  bit [31:0]                   words[$];
  bit [3:0]                    keeps[$];
  longint                      frames_seen;
  longint                      words_seen;
  longint                      last_word_cycle;

  localparam bit [31:0] HDR0_MASK = 32'h0037_7F7F;

  function new(virtual mtk_axis_out_if #(32) vif, mtk_scoreboard scoreboard, int num_channels);
    this.vif          = vif;
    this.scoreboard   = scoreboard;
    this.num_channels = num_channels;
  endfunction

  function bit ready_draw(longint cycle, bit offered);
    // A stall of no given time starts at the first word offered
    if (stall_at < 0 && stall_len > 0 && offered) begin
      stall_at = cycle;
    end
    if (stall_at >= 0 && cycle >= stall_at && cycle < stall_at + stall_len) begin
      return 1'b0;
    end
    if (ready_prob >= 1.0) begin
      return 1'b1;
    end
    return ($urandom_range(9999) < int'(ready_prob * 10000.0));
  endfunction

  task run();
    bit ready_prev;
    ready_prev = 1'b0;
    vif.sink_cb.tready <= 1'b0;
    forever begin
      @(vif.sink_cb);
      if (!vif.sink_cb.rst_n) begin
        if (words.size() != 0) begin
          mtk_report::note($sformatf("sink: partial frame of %0d words cut by reset", words.size()));
        end
        words.delete();
        keeps.delete();
      end else if (ready_prev && vif.sink_cb.tvalid) begin
        take_word(vif.sink_cb.tdata, vif.sink_cb.tkeep, vif.sink_cb.tlast);
      end
      ready_prev = ready_draw(mtk_report::now(), vif.sink_cb.tvalid && vif.sink_cb.rst_n);
      vif.sink_cb.tready <= ready_prev;
    end
  endtask

  virtual function void take_word(bit [31:0] data, bit [3:0] keep, bit last);
    int        index;
    int        length;
    int        total;
    int        tail;
    bit [3:0]  keep_expected;
    bit [31:0] byte_mask;

    index = words.size();
    words.push_back(data);
    keeps.push_back(keep);
    words_seen++;
    last_word_cycle = mtk_report::now();

    length = words[0][14:8];
    total  = 3 + (length + 3) / 4;
    tail   = length % 4;

    if (index == 0) begin
      if ((data & ~HDR0_MASK) != 0) begin
        mtk_report::fail(data[6:0], "header word 0 reserved bits", "0", $sformatf("0x%08h", data));
      end
      if (length > `MTK_MAX_LEN) begin
        mtk_report::fail(data[6:0], "header LENGTH", "<= 64", $sformatf("%0d", length));
      end
      if (data[6:0] >= num_channels) begin
        mtk_report::fail(data[6:0], "header CHANNEL", $sformatf("< %0d", num_channels),
                         $sformatf("%0d", data[6:0]));
      end
      if (data[21:20] == 2'd3) begin
        mtk_report::fail(data[6:0], "header RATE", "0 to 2", "3");
      end
    end

    keep_expected = 4'hF;
    if (index == total - 1 && index >= 3 && tail != 0) begin
      keep_expected = 4'((1 << tail) - 1);
    end
    if (index < total && keep != keep_expected) begin
      mtk_report::fail(words[0][6:0], $sformatf("tkeep of word %0d of a %0d-byte frame", index,
                                                length), $sformatf("0x%0h", keep_expected),
                       $sformatf("0x%0h", keep));
    end
    byte_mask = {{8{keep_expected[3]}}, {8{keep_expected[2]}}, {8{keep_expected[1]}},
                 {8{keep_expected[0]}}};
    if (index < total && (data & ~byte_mask) != 0) begin
      mtk_report::fail(words[0][6:0], $sformatf("invalid bytes of word %0d", index), "0",
                       $sformatf("0x%08h", data));
    end
    if (last != (index == total - 1)) begin
      mtk_report::fail(words[0][6:0], $sformatf("tlast of word %0d of a %0d-byte frame", index,
                                                length), $sformatf("%0d", index == total - 1),
                       $sformatf("%0d", last));
    end

    if (last) begin
      finish_frame();
    end
  endfunction

  virtual function void finish_frame();
    mtk_frame frame;
    int       length;
    frame           = new();
    frame.channel   = words[0][6:0];
    frame.length    = words[0][14:8];
    frame.crc_err   = words[0][16];
    frame.inverted  = words[0][17];
    frame.clip      = words[0][18];
    frame.rate      = words[0][21:20];
    frame.freq      = (words.size() > 1) ? int'($signed(words[1][15:0])) : 0;
    frame.rssi      = (words.size() > 1) ? int'($signed(words[1][23:16])) : 0;
    frame.snr       = (words.size() > 1) ? int'(words[1][31:24]) : 0;
    frame.timestamp = (words.size() > 2) ? words[2] : 0;
    frame.end_cycle = mtk_report::now();
    length          = frame.length;
    for (int k = 0; k < length && 3 + k / 4 < words.size(); k++) begin
      frame.payload.push_back(words[3+k/4][8*(k%4)+:8]);
    end
    words.delete();
    keeps.delete();
    frames_seen++;
    scoreboard.observe(frame);
  endfunction

endclass
