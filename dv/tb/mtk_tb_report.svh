// ============================================================================
// mtk_tb_report.svh : error count and case reports of the testbench
// ============================================================================
class mtk_report;

  static int    errors    = 0;
  static string test_name = "stimulus";
  static int    seed      = 0;
  static int    max_shown = 50;

  // Clock cycles since time 0
  static function longint now();
    return longint'($floor($realtime / CLK_PERIOD_NS));
  endfunction

  // One mismatch, printed as a short case
  static function void fail(int channel, string what, string expected, string seen);
    longint cycle;
    cycle = now();
    errors++;
    if (errors <= max_shown) begin
      $error("%s seed %0d channel %0d cycle %0d: %s expected %s seen %s", test_name, seed, channel,
             cycle, what, expected, seen);
    end
  endfunction

  static function void check_value(int channel, string what, longint expected, longint seen);
    if (expected != seen) begin
      fail(channel, what, $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
    end
  endfunction

  static function void note(string text);
    $display("[cycle %0d] %s", now(), text);
  endfunction

endclass
