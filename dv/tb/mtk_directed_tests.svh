// ============================================================================
// mtk_directed_tests.svh : register, reset, overrun and interrupt tests
// ============================================================================
typedef class mtk_reg_tests;

class mtk_directed_tests;

  mtk_env         env;
  mtk_apb_driver  apb;
  mtk_axis_source source;
  mtk_reset_ctl   reset_ctl;
  int             num_channels;

  localparam bit [31:0] CFG_MASK      = 32'h00FF_FF0F;
  localparam int        OVR_TOLERANCE = 3;

  function new(mtk_env env);
    this.env          = env;
    this.apb          = env.apb;
    this.source       = env.source;
    this.reset_ctl    = env.reset_ctl;
    this.num_channels = env.num_channels;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  static function bit [15:0] channel_addr(int channel, bit [4:0] offset);
    return 16'(`MTK_REG_CH_BASE + channel * `MTK_REG_CH_STRIDE + offset);
  endfunction

  static function bit [31:0] cfg_word(bit enable, int rate);
    bit [31:0] word;
    word = `MTK_CFG_RESET;
    word[`MTK_CFG_ENABLE] = enable;
    word[`MTK_CFG_RATE] = 2'(rate);
    return word;
  endfunction

  // Read with a known result and error flag
  task expect_read(bit [15:0] addr, bit [31:0] expected, bit slverr_expected, string what,
                   int channel = -1, bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] data;
    bit        slverr;
    apb.read(addr, data, slverr);
    mtk_report::check_value(channel, $sformatf("%s read at 0x%04h", what, addr),
                            expected & mask, data & mask);
    mtk_report::check_value(channel, $sformatf("%s pslverr of read at 0x%04h", what, addr),
                            slverr_expected, slverr);
  endtask

  task expect_write(bit [15:0] addr, bit [31:0] data, bit slverr_expected, string what,
                    int channel = -1, bit [3:0] strb = 4'hF);
    bit slverr;
    apb.write(addr, data, slverr, strb);
    mtk_report::check_value(channel, $sformatf("%s pslverr of write 0x%08h strobes 0x%0h at 0x%04h",
                                               what, data, strb, addr), slverr_expected, slverr);
  endtask

  task read_field(bit [15:0] addr, output bit [31:0] data);
    apb.read_ok(addr, data);
  endtask

  task check_irq(bit expected, string what);
    reset_ctl.wait_cycles(2);
    mtk_report::check_value(-1, {"irq ", what}, expected, env.irq_level());
  endtask

  task wait_fifo_empty();
    bit [31:0] levels;
    int        polls;
    polls = 0;
    do begin
      reset_ctl.wait_cycles(64);
      apb.read_ok(`MTK_REG_LEVELS, levels);
      polls++;
    end while (levels[8:0] != 0 && polls < 200);
    mtk_report::check_value(-1, "input FIFO level after drain", 0, levels[8:0]);
  endtask

  // Zero-valued beats of one channel at the nominal slot rate
  task slot_beats(int channel, int count);
    repeat (count) begin
      source.send(7'(channel), 32'h0);
      source.idle(`MTK_SLOT_CYCLES - 1);
    end
  endtask

  // Random small beats on several channels, one per slot
  task noise_beats(int first, int channels, int count);
    for (int k = 0; k < count; k++) begin
      bit [11:0] i_value;
      bit [11:0] q_value;
      i_value = 12'($signed($urandom_range(400)) - 200);
      q_value = 12'($signed($urandom_range(400)) - 200);
      source.send(7'(first + k % channels), {4'h0, q_value, 4'h0, i_value});
      source.idle(`MTK_SLOT_CYCLES - 1);
    end
  endtask

  function int random_channel();
    return $urandom_range(num_channels - 1);
  endfunction

  // ==========================================================================
  // Reset values of every register
  // ==========================================================================
  task reg_reset();
    bit [31:0] expected_param;
    expected_param = 32'(num_channels & 8'hFF);
    expect_read(`MTK_REG_ID, `MTK_ID_VALUE, 0, "ID");
    expect_read(`MTK_REG_VERSION, `MTK_VERSION_VALUE, 0, "VERSION");
    expect_read(`MTK_REG_PARAM, expected_param, 0, "PARAM", -1, 32'h0000_00FF);
    expect_read(`MTK_REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE");
    expect_read(`MTK_REG_IRQ_STATUS, 0, 0, "IRQ_STATUS");
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS");
    expect_read(`MTK_REG_FRAMES_OUT, 0, 0, "FRAMES_OUT");
    expect_read(`MTK_REG_FRAMES_LOST, 0, 0, "FRAMES_LOST");
    for (int w = 0; w < 4; w++) begin
      expect_read(16'(`MTK_REG_FRAME_PEND + 4 * w), 0, 0, "FRAME_PEND");
      expect_read(16'(`MTK_REG_CRC_PEND + 4 * w), 0, 0, "CRC_PEND");
      expect_read(16'(`MTK_REG_OVR_PEND + 4 * w), 0, 0, "OVR_PEND");
    end
    for (int c = 0; c < num_channels; c++) begin
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), `MTK_CFG_RESET, 0, "CFG", c);
      expect_read(channel_addr(c, `MTK_REG_CH_CMD), 0, 0, "CMD", c);
      expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 0, 0, "STATUS", c);
      expect_read(channel_addr(c, `MTK_REG_CH_CRC_CNT), 0, 0, "CRC_CNT", c);
      expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT", c);
      expect_read(channel_addr(c, `MTK_REG_CH_ABT_CNT), 0, 0, "ABT_CNT", c);
    end
    mtk_report::check_value(-1, "irq after reset", 0, env.irq_level());
  endtask

  // ==========================================================================
  // Read and write access, byte strobes
  // ==========================================================================
  task reg_access();
    bit [31:0] shadow[int];
    bit [31:0] data;
    bit [31:0] merged;
    bit [3:0]  strb;
    int        c;

    // Interrupt enables, with every strobe pattern
    shadow[0] = 0;
    for (int k = 0; k < 32; k++) begin
      data = $urandom;
      strb = 4'(k % 16);
      expect_write(`MTK_REG_IRQ_ENABLE, data, 0, "IRQ_ENABLE", -1, strb);
      if (strb[0]) begin
        shadow[0][2:0] = data[2:0];
      end
      expect_read(`MTK_REG_IRQ_ENABLE, shadow[0], 0, "IRQ_ENABLE");
    end

    // Channel configuration, disabled channels only, so nothing is pending
    for (int k = 0; k < 64; k++) begin
      c = (k == 0) ? 0 : (k == 1) ? num_channels - 1 : random_channel();
      if (!shadow.exists(c + 1)) begin
        shadow[c+1] = `MTK_CFG_RESET;
      end
      data = $urandom;
      data[`MTK_CFG_ENABLE] = 1'b0;
      if (data[`MTK_CFG_RATE] == 2'd3) begin
        data[`MTK_CFG_RATE] = 2'd2;
      end
      strb = (k < 16) ? 4'hF : 4'($urandom);
      merged = shadow[c+1];
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) begin
          merged[8*b+:8] = data[8*b+:8];
        end
      end
      shadow[c+1] = merged & CFG_MASK;
      expect_write(channel_addr(c, `MTK_REG_CH_CFG), data, 0, "CFG", c, strb);
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), shadow[c+1], 0, "CFG", c);
      expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 0, 0, "STATUS of a disabled channel", c,
                  32'h0000_001F);
    end

    // RATE 3 is refused and changes no field
    c = random_channel();
    read_field(channel_addr(c, `MTK_REG_CH_CFG), merged);
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), 32'h00F7_7706, 1, "CFG with RATE 3", c);
    expect_read(channel_addr(c, `MTK_REG_CH_CFG), merged, 0, "CFG after a refused write", c);

    // Enable takes effect at once
    c = random_channel();
    for (int rate = 0; rate < 3; rate++) begin
      int ch;
      ch = (c + rate) % num_channels;
      expect_write(channel_addr(ch, `MTK_REG_CH_CFG), cfg_word(1, rate), 0, "CFG enable", ch);
      expect_read(channel_addr(ch, `MTK_REG_CH_STATUS), 32'(rate << 5) | 32'h10, 0,
                  "STATUS after enable", ch, 32'h0000_0078);
    end

    // Write-only, write-one-to-clear and counters
    c = random_channel();
    expect_read(channel_addr(c, `MTK_REG_CH_CMD), 0, 0, "CMD", c);
    expect_write(channel_addr(c, `MTK_REG_CH_CRC_CNT), 32'hFFFF_FFFF, 0, "CRC_CNT clear", c);
    expect_write(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'hFFFF_FFFE, 0, "OVR_CNT", c);
    expect_write(channel_addr(c, `MTK_REG_CH_ABT_CNT), 32'h1, 0, "ABT_CNT clear", c, 4'h0);
    expect_read(channel_addr(c, `MTK_REG_CH_CRC_CNT), 0, 0, "CRC_CNT", c);
    expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT", c);
    expect_read(channel_addr(c, `MTK_REG_CH_ABT_CNT), 0, 0, "ABT_CNT", c);
    for (int w = 0; w < 4; w++) begin
      expect_write(16'(`MTK_REG_FRAME_PEND + 4 * w), 32'hFFFF_FFFF, 0, "FRAME_PEND clear");
      expect_write(16'(`MTK_REG_CRC_PEND + 4 * w), 32'hFFFF_FFFF, 0, "CRC_PEND clear");
      expect_write(16'(`MTK_REG_OVR_PEND + 4 * w), 32'hFFFF_FFFF, 0, "OVR_PEND clear");
    end
    expect_read(`MTK_REG_IRQ_STATUS, 0, 0, "IRQ_STATUS");
  endtask

  // ==========================================================================
  // Unmapped, unaligned and read-only addresses
  // ==========================================================================
  task apb_errors();
    bit [15:0] addr;
    bit [31:0] cfg_before;
    int        c;
    bit [15:0] read_only[$];

    // Unmapped global space
    for (addr = 16'h0050; addr < 16'h1000; addr += 16'h0004) begin
      if (addr < 16'h0100 || addr[7:0] == 8'h00 || addr == 16'h0FFC || $urandom_range(15) == 0)
      begin
        expect_read(addr, 0, 1, "unmapped global");
        expect_write(addr, $urandom, 1, "unmapped global");
      end
    end

    // Holes in the channel blocks and blocks of absent channels
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h5, 0, "IRQ_ENABLE");
    for (int k = 0; k < 16; k++) begin
      c = (k == 0) ? num_channels - 1 : random_channel();
      read_field(channel_addr(c, `MTK_REG_CH_CFG), cfg_before);
      expect_read(channel_addr(c, 5'h0C), 0, 1, "unmapped channel offset 0x0C", c);
      expect_write(channel_addr(c, 5'h0C), 32'h0000_0001, 1, "unmapped channel offset 0x0C", c);
      expect_read(channel_addr(c, 5'h1C), 0, 1, "unmapped channel offset 0x1C", c);
      expect_write(channel_addr(c, 5'h1C), 32'h0000_0001, 1, "unmapped channel offset 0x1C", c);
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), cfg_before, 0, "CFG after unmapped writes",
                  c);
    end
    for (int k = 0; k < 8; k++) begin
      int absent;
      absent = num_channels + ((k == 0) ? 0 : $urandom_range(127));
      addr = 16'(`MTK_REG_CH_BASE + absent * `MTK_REG_CH_STRIDE + $urandom_range(7) * 4);
      expect_read(addr, 0, 1, $sformatf("block of absent channel %0d", absent));
      expect_write(addr, 32'h1, 1, $sformatf("block of absent channel %0d", absent));
    end
    expect_read(16'hFFFC, 0, 1, "top of the address space");
    expect_write(16'hFFFC, 32'h1, 1, "top of the address space");

    // Unaligned addresses, with the aligned register unchanged
    for (int b = 1; b < 4; b++) begin
      expect_read(16'(`MTK_REG_ID + b), 0, 1, "unaligned ID");
      expect_write(16'(`MTK_REG_IRQ_ENABLE + b), 32'h0, 1, "unaligned IRQ_ENABLE");
      expect_read(`MTK_REG_IRQ_ENABLE, 32'h5, 0, "IRQ_ENABLE after unaligned writes");
      c = random_channel();
      read_field(channel_addr(c, `MTK_REG_CH_CFG), cfg_before);
      expect_write(16'(channel_addr(c, `MTK_REG_CH_CFG) + b), 32'h0000_0000, 1, "unaligned CFG",
                   c);
      expect_read(16'(channel_addr(c, `MTK_REG_CH_CFG) + b), 0, 1, "unaligned CFG", c);
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), cfg_before, 0,
                  "CFG after an unaligned write", c);
    end

    // Read-only registers refuse writes and keep their value
    expect_write(`MTK_REG_ID, 32'h0, 1, "ID");
    expect_write(`MTK_REG_VERSION, 32'h0, 1, "VERSION");
    expect_write(`MTK_REG_PARAM, 32'h0, 1, "PARAM");
    expect_write(`MTK_REG_IRQ_STATUS, 32'h7, 1, "IRQ_STATUS");
    expect_write(`MTK_REG_LEVELS, 32'hFFFF_FFFF, 1, "LEVELS");
    expect_write(`MTK_REG_FRAMES_OUT, 32'h1234, 1, "FRAMES_OUT");
    expect_write(`MTK_REG_FRAMES_LOST, 32'h1234, 1, "FRAMES_LOST");
    expect_read(`MTK_REG_ID, `MTK_ID_VALUE, 0, "ID after a write");
    expect_read(`MTK_REG_VERSION, `MTK_VERSION_VALUE, 0, "VERSION after a write");
    expect_read(`MTK_REG_PARAM, 32'(num_channels & 8'hFF), 0, "PARAM after a write", -1,
                32'h0000_00FF);
    expect_read(`MTK_REG_IRQ_STATUS, 0, 0, "IRQ_STATUS after a write");
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS after a write");
    expect_read(`MTK_REG_FRAMES_OUT, 0, 0, "FRAMES_OUT after a write");
    expect_read(`MTK_REG_FRAMES_LOST, 0, 0, "FRAMES_LOST after a write");
    for (int k = 0; k < 8; k++) begin
      c = (k == 0) ? 0 : random_channel();
      expect_write(channel_addr(c, `MTK_REG_CH_STATUS), 32'hFFFF_FFFF, 1, "STATUS", c);
      expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 0, 0, "STATUS after a write", c);
    end

    // Write-only command reads 0 without error, the protection bits are ignored
    expect_read(channel_addr(0, `MTK_REG_CH_CMD), 0, 0, "CMD");
    expect_read(`MTK_REG_IRQ_ENABLE, 32'h5, 0, "IRQ_ENABLE at the end");
  endtask

  // ==========================================================================
  // Access in the first cycle after reset, transfers held over reset
  // ==========================================================================
  task reset_first_cycle();
    bit [31:0] data;
    bit        slverr;
    longint    reset_end;
    longint    write_done;
    longint    beat_done;
    int        first;
    int        second;

    first  = 1 % num_channels;
    second = (first + 1) % num_channels;

    // A write and a beat presented in reset wait and complete after it
    fork
      begin
        reset_ctl.pulse(24);
        reset_end = mtk_report::now();
      end
      begin
        reset_ctl.wait_cycles(4);
        fork
          begin
            apb.write(`MTK_REG_IRQ_ENABLE, 32'h6, slverr);
            write_done = mtk_report::now();
          end
          begin
            source.send(7'd1, 32'h0000_0001);
            beat_done = mtk_report::now();
          end
        join
      end
    join
    mtk_report::check_value(-1, "pslverr of a write held over reset", 0, slverr);

    // The held write is carried out as if its access phase began in the first
    // cycle after reset (phase 0), so it completes at phase 7. The held beat is
    // transferred in that first cycle.
    reset_ctl.wait_cycles(2);
    mtk_report::check_value(-1, "cycles from reset end to a write held over reset", 8,
                            write_done - reset_end);
    mtk_report::check_value(-1, "cycles from reset end to a beat held over reset", 1,
                            beat_done - reset_end);
    expect_read(`MTK_REG_IRQ_ENABLE, 32'h6, 0, "IRQ_ENABLE written across reset");
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS after a beat of a disabled channel");

    // Enable a channel, then reset and access in the first cycle after
    expect_write(channel_addr(first, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", first);
    source.burst(7'(first), 300);
    reset_ctl.pulse(3);
    fork
      apb.read(channel_addr(first, `MTK_REG_CH_CFG), data, slverr);
      source.send(7'(first), 32'h0000_0002);
    join
    mtk_report::check_value(first, "CFG in the first cycle after reset", `MTK_CFG_RESET, data);
    mtk_report::check_value(first, "pslverr in the first cycle after reset", 0, slverr);
    expect_read(channel_addr(first, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT after reset", first);
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS after reset");
    expect_read(`MTK_REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE after reset");

    // A write in the first cycle, then a beat of the channel it enables
    reset_ctl.pulse(1);
    fork
      expect_write(channel_addr(second, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", second);
      source.send(7'(second), 32'h0000_0003);
    join
    expect_read(channel_addr(second, `MTK_REG_CH_STATUS), 32'h10, 0, "STATUS after enable", second,
                32'h0000_0010);
    source.burst(7'(second), 4);
    apb.read_ok(`MTK_REG_LEVELS, data);
    if (data[8:0] < 9'd3 || data[8:0] > 9'd4) begin
      mtk_report::fail(second, "input FIFO level after 4 beats", "3 to 4", $sformatf("%0d", data[8:0]));
    end
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  task reset_traffic();
    bit [31:0] data;
    bit        slverr;
    int        channels;
    channels = (num_channels < 8) ? num_channels : 8;
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE");
    for (int c = 0; c < channels; c++) begin
      expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, c % 3), 0, "CFG enable", c);
    end
    noise_beats(0, channels, 400);
    source.burst(7'(2 % channels), 400);
    check_irq(1, "after an overrun");

    // Reset while the FIFO is full and a beat is offered. The beat held over
    // reset is transferred in the first cycle after it, with an APB access.
    fork
      source.burst(7'(3 % channels), 200);
      begin
        reset_ctl.wait_cycles(100);
        reset_ctl.pulse(5);
        apb.read(`MTK_REG_LEVELS, data, slverr);
        mtk_report::check_value(-1, "LEVELS in the first cycle after reset", 0, data);
        mtk_report::check_value(-1, "pslverr in the first cycle after reset", 0, slverr);
      end
    join

    // Everything holds its reset value
    expect_read(`MTK_REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE after reset");
    expect_read(`MTK_REG_IRQ_STATUS, 0, 0, "IRQ_STATUS after reset");
    expect_read(`MTK_REG_FRAMES_OUT, 0, 0, "FRAMES_OUT after reset");
    expect_read(`MTK_REG_FRAMES_LOST, 0, 0, "FRAMES_LOST after reset");
    for (int w = 0; w < 4; w++) begin
      expect_read(16'(`MTK_REG_OVR_PEND + 4 * w), 0, 0, "OVR_PEND after reset");
    end
    for (int c = 0; c < channels; c++) begin
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), `MTK_CFG_RESET, 0, "CFG after reset", c);
      expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 0, 0, "STATUS after reset", c,
                  32'h0000_007F);
      expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT after reset", c);
    end
    check_irq(0, "after reset");

    // The block runs again
    for (int c = 0; c < channels; c++) begin
      expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", c);
    end
    noise_beats(0, channels, 200);
    wait_fifo_empty();
    for (int c = 0; c < channels; c++) begin
      expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT at the slot rate", c);
    end
  endtask

  // ==========================================================================
  // Input overrun, counter saturation and clear
  // ==========================================================================
  task ovr_saturate();
    bit [31:0] count;
    bit [31:0] levels;
    int        c;
    int        other;
    longint    beats;
    longint    expected;

    c     = random_channel();
    other = (c + 1) % num_channels;
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", c);

    // Beats of a disabled channel and of absent channels are neither kept nor counted
    source.burst(7'(other), 400);
    if (num_channels < 128) begin
      source.burst(7'(num_channels), 400);
    end
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS after beats of disabled channels", -1,
                32'h0000_01FF);
    expect_read(channel_addr(other, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT of a disabled channel",
                other);

    // 300 beats back to back: the FIFO takes 256 plus those that left meanwhile
    beats = 300;
    source.burst(7'(c), beats);
    apb.read_ok(`MTK_REG_LEVELS, levels);
    if (levels[8:0] < 9'd250 || levels[8:0] > 9'd256) begin
      mtk_report::fail(c, "input FIFO level after an overrun", "250 to 256",
                       $sformatf("%0d", levels[8:0]));
    end
    read_field(channel_addr(c, `MTK_REG_CH_OVR_CNT), count);
    expected = beats - `MTK_FIFO_DEPTH - beats / `MTK_SLOT_CYCLES;
    if (longint'(count) < expected - OVR_TOLERANCE || longint'(count) > expected + OVR_TOLERANCE)
    begin
      mtk_report::fail(c, "OVR_CNT after 300 back-to-back beats", $sformatf("%0d +- %0d",
                                                                         expected, OVR_TOLERANCE),
                       $sformatf("%0d", count));
    end
    read_field(`MTK_REG_OVR_PEND + 4 * (c / 32), levels);
    mtk_report::check_value(c, "OVR_PEND bit", 1, levels[c%32]);
    expect_read(channel_addr(other, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT of another channel",
                other);

    // Saturation at 0xFFFF
    wait_fifo_empty();
    beats = 80000;
    source.burst(7'(c), beats);
    expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'hFFFF, 0, "OVR_CNT saturated", c);
    source.burst(7'(c), 100);
    expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'hFFFF, 0, "OVR_CNT held at saturation",
                c);

    // Clear: bit 0 under strobe 0 only
    wait_fifo_empty();
    expect_write(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'hFFFF_FFFE, 0, "OVR_CNT bit 0 low", c);
    expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'hFFFF, 0, "OVR_CNT kept", c);
    expect_write(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'h1, 0, "OVR_CNT strobe 0 low", c, 4'hE);
    expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'hFFFF, 0, "OVR_CNT kept", c);
    expect_write(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'h1, 0, "OVR_CNT clear", c, 4'h1);
    expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT cleared", c);

    // Clear while an overrun happens on nearly every cycle
    fork
      source.burst(7'(c), 2000);
      begin
        longint cleared;
        longint span;
        reset_ctl.wait_cycles(1000);
        expect_write(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'h1, 0, "OVR_CNT clear", c);
        cleared = apb.complete_cycle;
        read_field(channel_addr(c, `MTK_REG_CH_OVR_CNT), count);

        // The read counts the beats transferred from C - 3 of the clear to
        // C - 4 of the read. One beat a slot finds room.
        span = apb.complete_cycle - cleared;
        if (longint'(count) > span || longint'(count) < span - span / `MTK_SLOT_CYCLES - 1) begin
          mtk_report::fail(c, "OVR_CNT just after a clear under overrun",
                           $sformatf("%0d to %0d", span - span / `MTK_SLOT_CYCLES - 1, span),
                           $sformatf("%0d", count));
        end
      end
    join
    read_field(channel_addr(c, `MTK_REG_CH_OVR_CNT), count);
    if (count < 800 || count > 1000) begin
      mtk_report::fail(c, "OVR_CNT after the rest of the burst", "800 to 1000",
                       $sformatf("%0d", count));
    end
    wait_fifo_empty();
  endtask

  // ==========================================================================
  // Interrupt raise, mask and clear
  // ==========================================================================
  task irq_test();
    int        first;
    int        second;
    bit [31:0] data;

    first  = $urandom_range((num_channels > 32) ? 31 : num_channels - 1);
    second = num_channels - 1 - $urandom_range((num_channels > 32) ? 31 : 0);
    if (second == first) begin
      second = (first + 1) % num_channels;
    end
    expect_write(channel_addr(first, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", first);
    expect_write(channel_addr(second, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", second);

    // Raised while masked
    source.burst(7'(first), 300);
    expect_read(`MTK_REG_IRQ_STATUS, 32'h4, 0, "IRQ_STATUS after an overrun");
    expect_read(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), 32'(1) << (first % 32), 0,
                "OVR_PEND word", first);
    check_irq(0, "with overrun masked");
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h3, 0, "IRQ_ENABLE frame and CRC");
    check_irq(0, "with frame and CRC enabled");
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h4, 0, "IRQ_ENABLE overrun");
    check_irq(1, "with overrun enabled");
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h0, 0, "IRQ_ENABLE none");
    check_irq(0, "masked again");
    expect_read(`MTK_REG_IRQ_STATUS, 32'h4, 0, "IRQ_STATUS whatever the mask");
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h7, 0, "IRQ_ENABLE all");
    check_irq(1, "with all enabled");
    wait_fifo_empty();

    // A second channel in another pending word
    source.burst(7'(second), 300);
    wait_fifo_empty();
    expect_read(16'(`MTK_REG_OVR_PEND + 4 * (second / 32)), ((second / 32) == (first / 32)) ?
                ((32'(1) << (first % 32)) | (32'(1) << (second % 32))) : (32'(1) << (second % 32)),
                0, "OVR_PEND word", second);

    // Writes of 0, and of 1 to other bits or sources, change nothing
    expect_write(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), 32'h0, 0, "OVR_PEND write of 0");
    expect_write(16'(`MTK_REG_FRAME_PEND + 4 * (first / 32)), 32'(1) << (first % 32), 0,
                 "FRAME_PEND clear");
    expect_write(16'(`MTK_REG_CRC_PEND + 4 * (first / 32)), 32'(1) << (first % 32), 0,
                 "CRC_PEND clear");
    read_field(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), data);
    mtk_report::check_value(first, "OVR_PEND bit after other writes", 1, data[first%32]);

    // Clear one channel: the other keeps the line high
    expect_write(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), 32'(1) << (first % 32), 0,
                 "OVR_PEND clear", first);
    read_field(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), data);
    mtk_report::check_value(first, "OVR_PEND bit after clear", 0, data[first%32]);
    expect_read(`MTK_REG_IRQ_STATUS, 32'h4, 0, "IRQ_STATUS with one channel pending");
    check_irq(1, "with one channel pending");
    expect_write(16'(`MTK_REG_OVR_PEND + 4 * (second / 32)), 32'(1) << (second % 32), 0,
                 "OVR_PEND clear", second);
    expect_read(`MTK_REG_IRQ_STATUS, 32'h0, 0, "IRQ_STATUS after clears");
    check_irq(0, "after clears");

    // A clear that meets a new event leaves the bit set
    fork
      source.burst(7'(first), 1200);
      begin
        reset_ctl.wait_cycles(600);
        expect_write(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), 32'(1) << (first % 32), 0,
                     "OVR_PEND clear under overrun", first);
      end
    join
    read_field(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), data);
    mtk_report::check_value(first, "OVR_PEND bit cleared under overrun", 1, data[first%32]);
    check_irq(1, "after a clear under overrun");
    wait_fifo_empty();
    expect_write(16'(`MTK_REG_OVR_PEND + 4 * (first / 32)), 32'(1) << (first % 32), 0,
                 "OVR_PEND clear", first);
    check_irq(0, "at the end");
  endtask

  // ==========================================================================
  // Pending configuration seen in STATUS
  // ==========================================================================
  task poll_commit(int c, int max_beats, int min_beats, string what);
    bit [31:0] status;
    int        beats;
    beats = 0;
    forever begin
      slot_beats(c, 1);
      beats++;
      reset_ctl.wait_cycles(96);
      read_field(channel_addr(c, `MTK_REG_CH_STATUS), status);
      if (!status[`MTK_ST_CFGPEND]) begin
        break;
      end
      if (beats >= max_beats) begin
        mtk_report::fail(c, $sformatf("CFG_PEND of %s after %0d beats", what, beats), "0", "1");
        return;
      end
    end
    if (beats < min_beats) begin
      mtk_report::fail(c, $sformatf("beats before %s takes effect", what), $sformatf(">= %0d",
                                                                                   min_beats),
                       $sformatf("%0d", beats));
    end
  endtask

  task cfg_pending();
    int c;
    c = random_channel();

    // Enable at rate 1 takes effect at once. Beats follow, so that the pending
    // changes below meet a running channel.
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 1), 0, "CFG enable", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h30, 0, "STATUS after enable", c,
                32'h0000_0078);
    slot_beats(c, 32);

    // A rate change waits while no beat arrives
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 2), 0, "CFG rate 2", c);
    expect_read(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 2), 0, "CFG read-back", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h38, 0, "STATUS with a rate pending", c,
                32'h0000_0078);
    reset_ctl.wait_cycles(2000);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h38, 0,
                "STATUS with no beats since the change", c, 32'h0000_0078);

    // Writing back the values in effect cancels it
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 1), 0, "CFG back to rate 1", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h30, 0, "STATUS after a cancel", c,
                32'h0000_0078);

    // Other fields take effect with no pending state
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 1) ^ 32'h0055_5008, 0,
                 "CFG other fields", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h30, 0, "STATUS after other fields", c,
                32'h0000_0078);

    // The latest of two writes is the one applied
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 2), 0, "CFG rate 2", c);
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG rate 0", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h38, 0, "STATUS with rate 0 pending", c,
                32'h0000_0078);
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 3), 1, "CFG rate 3", c);
    poll_commit(c, 40, 8, "a rate change");
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h10, 0, "STATUS after the change", c,
                32'h0000_0078);

    // Disable waits the same way, then beats are discarded
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(0, 0), 0, "CFG disable", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h18, 0, "STATUS with disable pending", c,
                32'h0000_0078);
    poll_commit(c, 40, 8, "a disable");
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h00, 0, "STATUS after disable", c,
                32'h0000_0078);
    source.burst(7'(c), 300);
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS after beats of a disabled channel", -1,
                32'h0000_01FF);
    expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT of a disabled channel", c);

    // Enable at rate 2 takes effect at once
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 2), 0, "CFG enable at rate 2", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h50, 0, "STATUS after enable", c,
                32'h0000_0078);
  endtask

  // ==========================================================================
  // Clear command
  // ==========================================================================
  task clear_test();
    int c;
    int d;
    c = random_channel();
    d = (c + 1 + $urandom_range(num_channels - 2)) % num_channels;

    // A clear of a disabled channel has no effect
    expect_write(channel_addr(d, `MTK_REG_CH_CMD), 32'h1, 0, "CMD clear of a disabled channel", d);
    slot_beats(d, 4);
    expect_read(channel_addr(d, `MTK_REG_CH_STATUS), 0, 0, "STATUS of a disabled channel", d);
    expect_read(channel_addr(d, `MTK_REG_CH_CFG), `MTK_CFG_RESET, 0, "CFG of a disabled channel",
                d);

    // A clear applies a pending rate at the next beat
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 0), 0, "CFG enable", c);
    slot_beats(c, 20);
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(1, 2), 0, "CFG rate 2", c);
    expect_write(channel_addr(c, `MTK_REG_CH_CMD), 32'h0, 0, "CMD without CLEAR", c);
    expect_write(channel_addr(c, `MTK_REG_CH_CMD), 32'h1, 0, "CMD clear", c);
    expect_write(channel_addr(c, `MTK_REG_CH_CMD), 32'h1, 0, "CMD second clear", c);
    reset_ctl.wait_cycles(500);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h18, 0,
                "STATUS with clear and rate pending, no beat", c, 32'h0000_0078);
    slot_beats(c, 1);
    reset_ctl.wait_cycles(200);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h50, 0, "STATUS one beat after a clear",
                c, 32'h0000_0078);

    // A clear applies a pending disable
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), cfg_word(0, 2), 0, "CFG disable", c);
    expect_write(channel_addr(c, `MTK_REG_CH_CMD), 32'h1, 0, "CMD clear", c);
    slot_beats(c, 1);
    reset_ctl.wait_cycles(200);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h40, 0, "STATUS after clear and disable",
                c, 32'h0000_0078);

    // With no frame in progress a clear aborts nothing
    expect_read(channel_addr(c, `MTK_REG_CH_ABT_CNT), 0, 0, "ABT_CNT", c);
    expect_read(`MTK_REG_FRAMES_LOST, 0, 0, "FRAMES_LOST");
    expect_read(channel_addr(c, `MTK_REG_CH_CMD), 0, 0, "CMD", c);
  endtask

  // ==========================================================================
  // Random accesses against a register model
  // ==========================================================================
  function bit [31:0] read_only_value(bit [15:0] addr);
    case (addr)
      `MTK_REG_ID:      return `MTK_ID_VALUE;
      `MTK_REG_VERSION: return `MTK_VERSION_VALUE;
      `MTK_REG_PARAM:   return 32'(num_channels & 8'hFF);
      default:          return 32'h0;
    endcase
  endfunction

  task reg_random(int count);
    mtk_reg_item item;
    bit [31:0]   cfg_model[int];
    bit [31:0]   irq_enable_model;
    bit [31:0]   expected;
    bit [31:0]   mask;
    bit          error_expected;
    bit [31:0]   data;
    bit          slverr;
    int          kinds[mtk_reg_kind_e];

    item             = new(num_channels);
    irq_enable_model = 0;
    repeat (count) begin
      if (!item.randomize()) begin
        mtk_report::fail(-1, "randomization of a register access", "success", "failure");
        return;
      end
      kinds[item.kind]++;
      if (!cfg_model.exists(item.channel)) begin
        cfg_model[item.channel] = `MTK_CFG_RESET;
      end
      mask           = 32'hFFFF_FFFF;
      error_expected = 1'b0;
      expected       = 32'h0;
      case (item.kind)
        REG_CFG: begin
          if (item.write && item.strb[0] && item.data[`MTK_CFG_RATE] == 2'd3) begin
            error_expected = 1'b1;
          end else if (item.write) begin
            for (int b = 0; b < 4; b++) begin
              if (item.strb[b]) begin
                cfg_model[item.channel][8*b+:8] = item.data[8*b+:8];
              end
            end
            cfg_model[item.channel] &= CFG_MASK;
          end
          expected = cfg_model[item.channel];
        end
        REG_IRQ_ENABLE: begin
          if (item.write && item.strb[0]) begin
            irq_enable_model[2:0] = item.data[2:0];
          end
          expected = irq_enable_model;
        end
        REG_READ_ONLY: begin
          error_expected = item.write;
          expected       = read_only_value(item.addr);
          if (item.addr == `MTK_REG_PARAM) begin
            mask = 32'h0000_00FF;
          end else if (item.addr >= `MTK_REG_CH_BASE) begin
            mask = 32'h0000_001F;
          end
        end
        REG_UNMAPPED, REG_UNALIGNED: error_expected = 1'b1;
        default: ;
      endcase

      if (item.write) begin
        apb.write(item.addr, item.data, slverr, item.strb);
      end else begin
        apb.read(item.addr, data, slverr);
        mtk_report::check_value(item.channel, $sformatf("%s read at 0x%04h", item.kind.name(),
                                                        item.addr), expected & mask, data & mask);
      end
      mtk_report::check_value(item.channel, $sformatf("%s pslverr of %s at 0x%04h",
                                                      item.kind.name(), item.write ? "write" :
                                                      "read", item.addr), error_expected, slverr);
    end

    // Final read-back of every channel touched
    foreach (cfg_model[c]) begin
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), cfg_model[c], 0, "CFG at the end", c);
    end
    expect_read(`MTK_REG_IRQ_ENABLE, irq_enable_model, 0, "IRQ_ENABLE at the end");
    foreach (kinds[k]) begin
      mtk_report::note($sformatf("reg_random: %0d accesses of kind %s", kinds[k], k.name()));
    end
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================
  task run(string name);
    case (name)
      "reg_reset":         reg_reset();
      "reg_access":        reg_access();
      "reg_random":        reg_random(600);
      "apb_errors":        apb_errors();
      "reset_first_cycle": reset_first_cycle();
      "reset_traffic":     reset_traffic();
      "ovr_saturate":      ovr_saturate();
      "irq":               irq_test();
      "cfg_pending":       cfg_pending();
      "clear":             clear_test();
      default:             run_other(name);
    endcase
  endtask

  task run_other(string name);
    mtk_reg_tests other;
    bit           known;
    other = new(env);
    other.run_named(name, known);
    if (!known) begin
      mtk_report::fail(-1, "test name", "a listed test", name);
    end
  endtask

endclass

`include "mtk_reg_tests.svh"
