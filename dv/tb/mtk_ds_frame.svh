// ============================================================================
// mtk_ds_frame.svh : frame delivered by Mintaka-DS
// ============================================================================
class mtk_ds_frame extends mtk_frame;

  int code;

  // One line of received.txt, in the column order of the Mintaka-RX results
  function string line();
    return $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %s %0d", channel, length, crc_err,
                     inverted, clip, code, freq, rssi, snr, timestamp, payload_hex(), epoch);
  endfunction

endclass
