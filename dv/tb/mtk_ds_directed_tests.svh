// ============================================================================
// mtk_ds_directed_tests.svh : register, code table and reset tests of Mintaka-DS
// ============================================================================
class mtk_ds_directed_tests extends mtk_directed_tests;

  localparam bit [31:0] DS_CFG_MASK   = `MTK_DS_CFG_MASK;
  localparam int        TABLE_WORDS   = 2 * `MTK_DS_CODES;
  localparam bit [31:0] PARAM_FIXED   = 32'h0040_1000;

  bit [31:0] table_shadow[TABLE_WORDS];

  function new(mtk_env env);
    super.new(env);
  endfunction

  static function bit [31:0] ds_cfg_word(bit enable, int code);
    bit [31:0] word;
    word = `MTK_DS_CFG_RESET;
    word[`MTK_DS_CFG_ENABLE] = enable;
    word[`MTK_DS_CFG_CODE] = 4'(code);
    return word;
  endfunction

  static function bit [15:0] table_addr(int word);
    return 16'(`MTK_DS_REG_TABLE + 4 * word);
  endfunction

  static function bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) begin
        old_value[8*b+:8] = data[8*b+:8];
      end
    end
    return old_value;
  endfunction

  // ==========================================================================
  // Reset values of the DS map
  // ==========================================================================
  task ds_reg_reset();
    expect_read(`MTK_REG_ID, `MTK_DS_ID_VALUE, 0, "ID");
    expect_read(`MTK_REG_VERSION, `MTK_DS_VERSION_VALUE, 0, "VERSION");
    expect_read(`MTK_REG_PARAM, PARAM_FIXED | 32'(num_channels & 8'hFF), 0, "PARAM");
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
    for (int w = 0; w < TABLE_WORDS; w++) begin
      expect_read(table_addr(w), 0, 0, $sformatf("code table entry %0d word %0d", w / 2, w % 2));
    end
    for (int c = 0; c < num_channels; c++) begin
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), `MTK_DS_CFG_RESET, 0, "CFG", c);
      expect_read(channel_addr(c, `MTK_REG_CH_CMD), 0, 0, "CMD", c);
      expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 0, 0, "STATUS", c);
      expect_read(channel_addr(c, `MTK_DS_REG_CH_PHASE), 0, 0, "PHASE", c);
      expect_read(channel_addr(c, `MTK_REG_CH_CRC_CNT), 0, 0, "CRC_CNT", c);
      expect_read(channel_addr(c, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT", c);
      expect_read(channel_addr(c, `MTK_REG_CH_ABT_CNT), 0, 0, "ABT_CNT", c);
      expect_read(channel_addr(c, `MTK_DS_REG_CH_NOSYNC), 0, 0, "NOSYNC_CNT", c);
    end
    mtk_report::check_value(-1, "irq after reset", 0, env.irq_level());
  endtask

  // ==========================================================================
  // Access rules of the channel registers
  // ==========================================================================
  task ds_reg_access();
    bit [31:0] shadow[int];
    bit [31:0] data;
    bit [3:0]  strb;
    int        c;

    // Configuration of disabled channels, every field and strobe pattern
    for (int k = 0; k < 64; k++) begin
      c = (k == 0) ? 0 : (k == 1) ? num_channels - 1 : random_channel();
      if (!shadow.exists(c)) begin
        shadow[c] = `MTK_DS_CFG_RESET;
      end
      data = $urandom;
      data[`MTK_DS_CFG_ENABLE] = 1'b0;
      strb = (k < 16) ? 4'hF : 4'($urandom);
      shadow[c] = merge(shadow[c], data, strb) & DS_CFG_MASK;
      expect_write(channel_addr(c, `MTK_REG_CH_CFG), data, 0, "CFG", c, strb);
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), shadow[c], 0, "CFG", c);
      expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 0, 0, "STATUS of a disabled channel", c);
    end

    // Enable: ACTIVE set, SEARCH, PHASE 0, no refusal of any value
    c = random_channel();
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), 32'hFFFF_FFFF, 0, "CFG all ones", c);
    expect_read(channel_addr(c, `MTK_REG_CH_CFG), DS_CFG_MASK, 0, "CFG all ones", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h10, 0, "STATUS after enable", c,
                32'h0000_0079);
    expect_read(channel_addr(c, `MTK_DS_REG_CH_PHASE), 0, 0, "PHASE in SEARCH", c);

    // Write-only command, read-only status and phase, counter clears
    c = random_channel();
    expect_read(channel_addr(c, `MTK_REG_CH_CMD), 0, 0, "CMD", c);
    expect_write(channel_addr(c, `MTK_REG_CH_STATUS), 32'hFFFF_FFFF, 1, "STATUS", c);
    expect_write(channel_addr(c, `MTK_DS_REG_CH_PHASE), 32'hFFFF_FFFF, 1, "PHASE", c);
    expect_write(channel_addr(c, `MTK_REG_CH_CRC_CNT), 32'hFFFF_FFFF, 0, "CRC_CNT clear", c);
    expect_write(channel_addr(c, `MTK_REG_CH_OVR_CNT), 32'hFFFF_FFFE, 0, "OVR_CNT", c);
    expect_write(channel_addr(c, `MTK_REG_CH_ABT_CNT), 32'h0101_0101, 0, "ABT_CNT clear", c);
    expect_write(channel_addr(c, `MTK_DS_REG_CH_NOSYNC), 32'h1, 0, "NOSYNC_CNT clear", c);
    expect_write(channel_addr(c, `MTK_DS_REG_CH_NOSYNC), 32'h1, 0, "NOSYNC_CNT, no strobe", c,
                 4'hE);
    foreach (shadow[k]) begin
      expect_read(channel_addr(k, `MTK_DS_REG_CH_NOSYNC), 0, 0, "NOSYNC_CNT", k);
    end
    expect_read(channel_addr(c, `MTK_REG_CH_CRC_CNT), 0, 0, "CRC_CNT", c);
    expect_read(channel_addr(c, `MTK_REG_CH_ABT_CNT), 0, 0, "ABT_CNT", c);
    expect_read(`MTK_REG_IRQ_STATUS, 0, 0, "IRQ_STATUS");
  endtask

  // ==========================================================================
  // Code table: read back, byte strobes, no strobe, neighbours untouched
  // ==========================================================================
  task table_check(string where);
    for (int w = 0; w < TABLE_WORDS; w++) begin
      expect_read(table_addr(w), table_shadow[w], 0, $sformatf("%s, entry %0d word %0d", where,
                                                               w / 2, w % 2));
    end
  endtask

  task code_table();
    bit [31:0] data;
    bit [3:0]  strb;
    int        w;

    foreach (table_shadow[k]) begin
      table_shadow[k] = 32'h0;
    end

    // Every word, full strobes, then walking ones and zeros in one entry
    for (w = 0; w < TABLE_WORDS; w++) begin
      data = $urandom;
      expect_write(table_addr(w), data, 0, "code table");
      table_shadow[w] = data;
    end
    table_check("after full writes");
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      expect_write(table_addr(5), 32'h1 << bit_index, 0, "walking one");
      expect_read(table_addr(5), 32'h1 << bit_index, 0, "walking one");
      expect_write(table_addr(5), ~(32'h1 << bit_index), 0, "walking zero");
      expect_read(table_addr(5), ~(32'h1 << bit_index), 0, "walking zero");
    end
    table_shadow[5] = ~(32'h1 << 31);

    // Strobes, including none
    for (int k = 0; k < 64; k++) begin
      w    = $urandom_range(TABLE_WORDS - 1);
      data = $urandom;
      strb = (k < 16) ? 4'(k) : 4'($urandom);
      expect_write(table_addr(w), data, 0, "code table with strobes", -1, strb);
      table_shadow[w] = merge(table_shadow[w], data, strb);
      expect_read(table_addr(w), table_shadow[w], 0, "code table with strobes");
    end
    table_check("after strobed writes");

    // Unaligned addresses in the window and the words around it
    for (int b = 1; b < 4; b++) begin
      expect_write(16'(`MTK_DS_REG_TABLE + b), 32'h0, 1, "unaligned code table");
      expect_read(16'(`MTK_DS_REG_TABLE + b), 0, 1, "unaligned code table");
    end
    expect_write(16'(`MTK_DS_REG_TABLE - 4), 32'h0, 1, "below the code table");
    expect_write(16'(`MTK_DS_REG_TABLE_LAST + 4), 32'h0, 1, "above the code table");
    expect_read(16'(`MTK_DS_REG_TABLE - 4), 0, 1, "below the code table");
    expect_read(16'(`MTK_DS_REG_TABLE_LAST + 4), 0, 1, "above the code table");
    table_check("after refused writes");

    // A channel using an entry keeps its configuration over table writes
    expect_write(channel_addr(0, `MTK_REG_CH_CFG), ds_cfg_word(1, 5), 0, "CFG enable", 0);
    slot_beats(0, 8);
    expect_write(table_addr(10), 32'h1234_5678, 0, "entry in use");
    table_shadow[10] = 32'h1234_5678;
    slot_beats(0, 8);
    expect_read(channel_addr(0, `MTK_REG_CH_CFG), ds_cfg_word(1, 5), 0, "CFG after a table write",
                0);
    expect_read(channel_addr(0, `MTK_REG_CH_STATUS), 32'h10, 0, "STATUS after a table write", 0,
                32'h0000_0079);
    table_check("with a channel running");

    // Reset clears every entry
    reset_ctl.pulse(4);
    foreach (table_shadow[k]) begin
      table_shadow[k] = 32'h0;
    end
    table_check("after reset");
  endtask

  // ==========================================================================
  // Unmapped, unaligned and read-only addresses of the DS map
  // ==========================================================================
  task ds_apb_errors();
    bit [15:0] addr;
    bit [31:0] cfg_before;
    int        c;

    // Unmapped global space below and above the code table
    for (addr = 16'h0050; addr < 16'h1000; addr += 16'h0004) begin
      if (addr >= `MTK_DS_REG_TABLE && addr <= `MTK_DS_REG_TABLE_LAST) begin
        continue;
      end
      if (addr < 16'h0100 || addr[7:0] == 8'h00 || addr == 16'h07FC || addr == 16'h0880 ||
          addr == 16'h0FFC || $urandom_range(15) == 0) begin
        expect_read(addr, 0, 1, "unmapped global");
        expect_write(addr, $urandom, 1, "unmapped global");
      end
    end

    // Blocks of absent channels, unaligned channel registers
    expect_write(`MTK_REG_IRQ_ENABLE, 32'h5, 0, "IRQ_ENABLE");
    for (int k = 0; k < 8; k++) begin
      int absent;
      absent = num_channels + ((k == 0) ? 0 : $urandom_range(127));
      addr = 16'(`MTK_REG_CH_BASE + absent * `MTK_REG_CH_STRIDE + $urandom_range(7) * 4);
      expect_read(addr, 0, 1, $sformatf("block of absent channel %0d", absent));
      expect_write(addr, 32'h1, 1, $sformatf("block of absent channel %0d", absent));
    end
    for (int b = 1; b < 4; b++) begin
      c = random_channel();
      read_field(channel_addr(c, `MTK_REG_CH_CFG), cfg_before);
      expect_write(16'(channel_addr(c, `MTK_REG_CH_CFG) + b), 32'h0, 1, "unaligned CFG", c);
      expect_read(16'(channel_addr(c, `MTK_DS_REG_CH_NOSYNC) + b), 0, 1, "unaligned NOSYNC_CNT",
                  c);
      expect_read(channel_addr(c, `MTK_REG_CH_CFG), cfg_before, 0, "CFG after an unaligned write",
                  c);
      expect_read(16'(`MTK_REG_ID + b), 0, 1, "unaligned ID");
    end
    expect_read(16'hFFFC, 0, 1, "top of the address space");
    expect_write(16'hFFFC, 32'h1, 1, "top of the address space");

    // Read-only registers refuse writes and keep their value
    expect_write(`MTK_REG_ID, 32'h0, 1, "ID");
    expect_write(`MTK_REG_VERSION, 32'h0, 1, "VERSION");
    expect_write(`MTK_REG_PARAM, 32'h0, 1, "PARAM");
    expect_write(`MTK_REG_IRQ_STATUS, 32'h7, 1, "IRQ_STATUS");
    expect_write(`MTK_REG_LEVELS, 32'hFFFF_FFFF, 1, "LEVELS");
    expect_write(`MTK_REG_FRAMES_OUT, 32'h1234, 1, "FRAMES_OUT");
    expect_write(`MTK_REG_FRAMES_LOST, 32'h1234, 1, "FRAMES_LOST");
    expect_read(`MTK_REG_ID, `MTK_DS_ID_VALUE, 0, "ID after a write");
    expect_read(`MTK_REG_VERSION, `MTK_DS_VERSION_VALUE, 0, "VERSION after a write");
    expect_read(`MTK_REG_PARAM, PARAM_FIXED | 32'(num_channels & 8'hFF), 0, "PARAM after a write");
    expect_read(`MTK_REG_FRAMES_OUT, 0, 0, "FRAMES_OUT after a write");
    for (int k = 0; k < 8; k++) begin
      c = (k == 0) ? 0 : random_channel();
      expect_write(channel_addr(c, `MTK_REG_CH_STATUS), 32'hFFFF_FFFF, 1, "STATUS", c);
      expect_write(channel_addr(c, `MTK_DS_REG_CH_PHASE), 32'hFFFF_FFFF, 1, "PHASE", c);
      expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 0, 0, "STATUS after a write", c);
      expect_read(channel_addr(c, `MTK_DS_REG_CH_PHASE), 0, 0, "PHASE after a write", c);
    end
    expect_read(`MTK_REG_IRQ_ENABLE, 32'h5, 0, "IRQ_ENABLE at the end");
  endtask

  // ==========================================================================
  // Accesses held over reset and in the first cycle after it
  // ==========================================================================
  task ds_reset_first_cycle();
    bit [31:0] data;
    bit        slverr;
    longint    reset_end;
    longint    write_done;
    longint    beat_done;
    int        first;

    first = 1 % num_channels;

    // A table write and a beat presented in reset wait and complete after it
    fork
      begin
        reset_ctl.pulse(24);
        reset_end = mtk_report::now();
      end
      begin
        reset_ctl.wait_cycles(4);
        fork
          begin
            apb.write(table_addr(3), 32'hA5A5_0F0F, slverr);
            write_done = mtk_report::now();
          end
          begin
            source.send(7'(first), 32'h0000_0001);
            beat_done = mtk_report::now();
          end
        join
      end
    join
    mtk_report::check_value(-1, "pslverr of a write held over reset", 0, slverr);
    mtk_report::check_value(-1, "cycles from reset end to a write held over reset", 8,
                            write_done - reset_end);
    mtk_report::check_value(-1, "cycles from reset end to a beat held over reset", 1,
                            beat_done - reset_end);
    expect_read(table_addr(3), 32'hA5A5_0F0F, 0, "code table written across reset");
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS after a beat of a disabled channel");

    // Traffic, a reset, and a read and a beat in the first cycle after it
    expect_write(channel_addr(first, `MTK_REG_CH_CFG), ds_cfg_word(1, 3), 0, "CFG enable", first);
    noise_beats(first, 1, 300);
    source.burst(7'(first), 300);
    reset_ctl.pulse(3);
    fork
      apb.read(channel_addr(first, `MTK_REG_CH_CFG), data, slverr);
      source.send(7'(first), 32'h0000_0002);
    join
    mtk_report::check_value(first, "CFG in the first cycle after reset", `MTK_DS_CFG_RESET, data);
    mtk_report::check_value(first, "pslverr in the first cycle after reset", 0, slverr);
    expect_read(table_addr(3), 0, 0, "code table after reset");
    expect_read(channel_addr(first, `MTK_REG_CH_OVR_CNT), 0, 0, "OVR_CNT after reset", first);
    expect_read(channel_addr(first, `MTK_DS_REG_CH_NOSYNC), 0, 0, "NOSYNC_CNT after reset", first);
    expect_read(`MTK_REG_LEVELS, 0, 0, "LEVELS after reset");

    // A write in the first cycle enables the channel for the next beats
    reset_ctl.pulse(1);
    fork
      expect_write(channel_addr(first, `MTK_REG_CH_CFG), ds_cfg_word(1, 0), 0, "CFG enable",
                   first);
      source.send(7'(first), 32'h0000_0003);
    join
    expect_read(channel_addr(first, `MTK_REG_CH_STATUS), 32'h10, 0, "STATUS after enable", first,
                32'h0000_0079);
    source.burst(7'(first), 4);
    apb.read_ok(`MTK_REG_LEVELS, data);
    if (data[8:0] < 9'd3 || data[8:0] > 9'd4) begin
      mtk_report::fail(first, "input FIFO level after 4 beats", "3 to 4",
                       $sformatf("%0d", data[8:0]));
    end
  endtask

  // ==========================================================================
  // Disable written in SEARCH takes effect within 264 beats
  // ==========================================================================
  // Fewer than 1,024 beats reach the channel, so its search has made no test
  // yet and the channel is in SEARCH throughout.
  task disable_in_search();
    int c;
    c = 2 % num_channels;
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), ds_cfg_word(1, 3), 0, "CFG enable", c);
    noise_beats(c, 1, 600);
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), ds_cfg_word(0, 3), 0, "CFG disable", c);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h18, 0, "STATUS with the disable pending",
                c, 32'h0000_0079);
    expect_read(channel_addr(c, `MTK_REG_CH_CFG), ds_cfg_word(0, 3), 0, "CFG read back", c);
    noise_beats(c, 1, 264);
    wait_fifo_empty();
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h00, 0, "STATUS 264 beats after the disable",
                c, 32'h0000_0079);
    expect_read(`MTK_REG_FRAMES_LOST, 0, 0, "FRAMES_LOST after a disable in SEARCH");
    expect_read(channel_addr(c, `MTK_DS_REG_CH_NOSYNC), 0, 0, "NOSYNC_CNT", c);

    // Enabled again, the channel runs
    expect_write(channel_addr(c, `MTK_REG_CH_CFG), ds_cfg_word(1, 3), 0, "CFG enable again", c);
    noise_beats(c, 1, 16);
    expect_read(channel_addr(c, `MTK_REG_CH_STATUS), 32'h10, 0, "STATUS after the new enable", c,
                32'h0000_0079);
  endtask

  task run_ds(string name);
    case (name)
      "reg_reset":         ds_reg_reset();
      "reg_access":        ds_reg_access();
      "code_table":        code_table();
      "apb_errors":        ds_apb_errors();
      "reset_first_cycle": ds_reset_first_cycle();
      "disable_in_search": disable_in_search();
      default: mtk_report::fail(-1, "test name", "a Mintaka-DS directed test", name);
    endcase
  endtask

endclass
