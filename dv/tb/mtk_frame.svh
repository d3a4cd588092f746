// ============================================================================
// mtk_frame.svh : frame sent over the air or delivered at the output
// ============================================================================
typedef enum int {
  CRC_GOOD,
  CRC_BAD,
  LENGTH_BAD
} mtk_crc_code_e;

class mtk_frame;

  // Header fields
  int              channel;
  int              length;
  bit              crc_err;
  bit              inverted;
  bit              clip;
  int              rate;
  int              freq;
  int              rssi;
  int              snr;
  longint unsigned timestamp;
  byte unsigned    payload[$];

  // Sent frames only
  mtk_crc_code_e   crc_code;
  longint          start_beat;
  longint          sync_end_beat;
  int              epoch;
  bit              matched;

  // Delivered frames only
  longint          end_cycle;

  function string payload_hex();
    string text;
    if (payload.size() == 0) begin
      return "-";
    end
    text = "";
    foreach (payload[k]) begin
      text = {text, $sformatf("%02x", payload[k])};
    end
    return text;
  endfunction

  function void set_payload_hex(string text);
    payload.delete();
    if (text == "-") begin
      return;
    end
    for (int k = 0; k + 1 < text.len(); k += 2) begin
      payload.push_back(8'(text.substr(k, k + 1).atohex()));
    end
  endfunction

  function string describe();
    return $sformatf("ch %0d len %0d crc_err %0d inv %0d rate %0d ts %0d", channel, length, crc_err,
                     inverted, rate, timestamp);
  endfunction

endclass
