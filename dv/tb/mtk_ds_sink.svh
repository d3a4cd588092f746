// ============================================================================
// mtk_ds_sink.svh : frame output sink of Mintaka-DS
// ============================================================================
class mtk_ds_sink extends mtk_axis_sink;

  mtk_ds_scoreboard ds_scoreboard;
  int               header_code;

  localparam bit [31:0] DS_HDR0_MASK = 32'h00F7_7F7F;
  localparam bit [31:0] CODE_BITS    = 32'h00F0_0000;

  function new(virtual mtk_axis_out_if #(32) vif, mtk_ds_scoreboard ds_scoreboard,
               int num_channels);
    super.new(vif, ds_scoreboard, num_channels);
    this.ds_scoreboard = ds_scoreboard;
  endfunction

  // Header word 0 carries CODE where Mintaka-RX has RATE. The code is kept
  // here and the word is passed on without it, so the framing checks of the
  // Mintaka-RX sink apply unchanged.
  virtual function void take_word(bit [31:0] data, bit [3:0] keep, bit last);
    if (words.size() == 0) begin
      if ((data & ~DS_HDR0_MASK) != 0) begin
        mtk_report::fail(data[6:0], "header word 0 reserved bits", "0",
                         $sformatf("0x%08h", data));
      end
      header_code = data[23:20];
      data        = data & ~CODE_BITS;
    end
    super.take_word(data, keep, last);
  endfunction

  virtual function void finish_frame();
    mtk_ds_frame frame;
    frame           = new();
    frame.channel   = words[0][6:0];
    frame.length    = words[0][14:8];
    frame.crc_err   = words[0][16];
    frame.inverted  = words[0][17];
    frame.clip      = words[0][18];
    frame.code      = header_code;
    frame.freq      = (words.size() > 1) ? int'($signed(words[1][15:0])) : 0;
    frame.rssi      = (words.size() > 1) ? int'($signed(words[1][23:16])) : 0;
    frame.snr       = (words.size() > 1) ? int'(words[1][31:24]) : 0;
    frame.timestamp = (words.size() > 2) ? words[2] : 0;
    frame.end_cycle = mtk_report::now();
    for (int k = 0; k < frame.length && 3 + k / 4 < words.size(); k++) begin
      frame.payload.push_back(words[3+k/4][8*(k%4)+:8]);
    end
    words.delete();
    keeps.delete();
    frames_seen++;
    ds_scoreboard.record(frame);
  endfunction

endclass
