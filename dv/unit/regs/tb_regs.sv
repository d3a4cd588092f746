// ============================================================================
// tb_regs.sv : register file test against the register header
// ============================================================================
module tb_regs #(
    parameter NUM_CHANNELS = 128
);

  localparam N = NUM_CHANNELS;
  localparam WATCHDOG_CYCLES = 400000;

  // Access kinds of the header table
  localparam ACC_RO = 0;
  localparam ACC_RW = 1;
  localparam ACC_W1C = 2;
  localparam ACC_WO = 3;
  localparam ACC_RW1C = 4;

  import "DPI-C" function int mtk_hdr_reg_count();
  import "DPI-C" function void mtk_hdr_reg(
    input int index,
    output int unsigned offset,
    output int access,
    output int unsigned reset_value,
    output int unsigned mask,
    output int per_channel
  );
  import "DPI-C" function int mtk_hdr_const(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned mtk_hdr_ch_addr(
    input int channel,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned mtk_hdr_pend_addr(
    input int source,
    input int word
  );
  import "DPI-C" function int unsigned mtk_hdr_pend_bit(input int channel);
  import "DPI-C" function int mtk_hdr_pend_word(input int channel);
  import "DPI-C" function int mtk_hdr_reg_index(input string name);

  // ==========================================================================
  // Clock, reset and bench state
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   seed;
  int   errors = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: seed %0d stopped at cycle %0d", seed, cycle);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                 psel = 1'b0;
  logic                 penable = 1'b0;
  logic                 pwrite = 1'b0;
  logic [15:0]          paddr = '0;
  logic [31:0]          pwdata = '0;
  logic [3:0]           pstrb = '0;
  logic [2:0]           pprot = '0;
  wire  [31:0]          prdata;
  wire                  pready;
  wire                  pslverr;

  wire  [N-1:0]         cfg_enable;
  wire  [2*N-1:0]       cfg_rate;
  wire  [N-1:0]         cfg_crc_drop;
  wire  [8*N-1:0]       cfg_sq_level;
  wire  [4*N-1:0]       cfg_sync_err;
  wire  [4*N-1:0]       cfg_dot_run;
  wire                  clear_req_valid;
  wire  [6:0]           clear_req_channel;
  logic [N-1:0]         act_enable = '0;
  logic [2*N-1:0]       act_rate = '0;

  logic                 st_valid = 1'b0;
  logic [6:0]           st_channel = '0;
  logic                 st_busy = 1'b0;
  logic                 st_lock = 1'b0;
  logic                 st_squelch = 1'b0;
  logic [7:0]           st_rssi = '0;
  logic [15:0]          st_freq = '0;

  // Event strobes, driven directly or raised during the next access phase
  logic                 in_ovr_drive = 1'b0;
  logic [6:0]           in_ovr_channel = '0;
  logic                 page_ovr_drive = 1'b0;
  logic [6:0]           page_ovr_channel = '0;
  logic                 crc_drive = 1'b0;
  logic [6:0]           crc_fail_channel = '0;
  logic                 abort_drive = 1'b0;
  logic [6:0]           abort_channel = '0;
  logic                 queued_drive = 1'b0;
  logic [6:0]           frame_queued_channel = '0;
  logic                 frame_sent_valid = 1'b0;
  logic                 frame_lost_valid = 1'b0;
  logic [8:0]           in_fifo_level = '0;
  logic [8:0]           frame_queue_level = '0;
  wire                  irq;

  logic                 inject_in_ovr = 1'b0;
  logic                 inject_page_ovr = 1'b0;
  logic                 inject_crc = 1'b0;
  logic                 inject_abort = 1'b0;
  logic                 inject_queued = 1'b0;
  wire                  in_access = psel && penable;

  wire in_ovr_valid = in_ovr_drive || (inject_in_ovr && in_access);
  wire page_ovr_valid = page_ovr_drive || (inject_page_ovr && in_access);
  wire crc_fail_valid = crc_drive || (inject_crc && in_access);
  wire abort_valid = abort_drive || (inject_abort && in_access);
  wire frame_queued_valid = queued_drive || (inject_queued && in_access);

  mtk_regs #(
      .NUM_CHANNELS(N)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_apb_psel          (psel),
      .s_apb_penable       (penable),
      .s_apb_pwrite        (pwrite),
      .s_apb_paddr         (paddr),
      .s_apb_pwdata        (pwdata),
      .s_apb_pstrb         (pstrb),
      .s_apb_pprot         (pprot),
      .s_apb_prdata        (prdata),
      .s_apb_pready        (pready),
      .s_apb_pslverr       (pslverr),
      .cfg_enable          (cfg_enable),
      .cfg_rate            (cfg_rate),
      .cfg_crc_drop        (cfg_crc_drop),
      .cfg_sq_level        (cfg_sq_level),
      .cfg_sync_err        (cfg_sync_err),
      .cfg_dot_run         (cfg_dot_run),
      .clear_req_valid     (clear_req_valid),
      .clear_req_channel   (clear_req_channel),
      .act_enable          (act_enable),
      .act_rate            (act_rate),
      .st_valid            (st_valid),
      .st_channel          (st_channel),
      .st_busy             (st_busy),
      .st_lock             (st_lock),
      .st_squelch          (st_squelch),
      .st_rssi             (st_rssi),
      .st_freq             (st_freq),
      .in_ovr_valid        (in_ovr_valid),
      .in_ovr_channel      (in_ovr_channel),
      .page_ovr_valid      (page_ovr_valid),
      .page_ovr_channel    (page_ovr_channel),
      .crc_fail_valid      (crc_fail_valid),
      .crc_fail_channel    (crc_fail_channel),
      .abort_valid         (abort_valid),
      .abort_channel       (abort_channel),
      .frame_queued_valid  (frame_queued_valid),
      .frame_queued_channel(frame_queued_channel),
      .frame_sent_valid    (frame_sent_valid),
      .frame_lost_valid    (frame_lost_valid),
      .in_fifo_level       (in_fifo_level),
      .frame_queue_level   (frame_queue_level),
      .irq                 (irq)
  );

  // Clear requests seen, by channel
  int clear_seen[128];

  always @(posedge clk) begin
    if (clear_req_valid) clear_seen[clear_req_channel] <= clear_seen[clear_req_channel] + 1;
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void fail(string what, int channel, longint expected, longint seen);
    errors++;
    $error("seed %0d cycle %0d channel %0d: %s: expected 0x%0h, seen 0x%0h", seed, cycle,
           channel, what, expected, seen);
  endfunction

  function automatic int unsigned hdr(string name);
    int unsigned value;
    if (mtk_hdr_const(name, value) == 0) begin
      errors++;
      $error("seed %0d: header constant %s missing", seed, name);
    end
    return value;
  endfunction

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                    input bit expect_error);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, wdata, strb, rdata, err);
    if (err != expect_error) fail($sformatf("pslverr of write to 0x%04h", addr), -1,
                                  expect_error, err);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] rdata, input bit expect_error);
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, err);
    if (err != expect_error) fail($sformatf("pslverr of read of 0x%04h", addr), -1,
                                  expect_error, err);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected, string what,
                             int channel = -1);
    logic [31:0] rdata;
    rd(addr, rdata, 1'b0);
    if (rdata !== expected) fail($sformatf("%s at 0x%04h", what, addr), channel, expected, rdata);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // One-cycle strobes driven from the clock edge
  task automatic pulse_crc(int channel);
    @(posedge clk);
    crc_drive <= 1'b1;
    crc_fail_channel <= channel[6:0];
    @(posedge clk);
    crc_drive <= 1'b0;
  endtask

  task automatic pulse_ovr(int in_channel, int page_channel);
    @(posedge clk);
    in_ovr_drive <= in_channel >= 0;
    in_ovr_channel <= in_channel[6:0];
    page_ovr_drive <= page_channel >= 0;
    page_ovr_channel <= page_channel[6:0];
    @(posedge clk);
    in_ovr_drive   <= 1'b0;
    page_ovr_drive <= 1'b0;
  endtask

  task automatic pulse_abort(int channel);
    @(posedge clk);
    abort_drive <= 1'b1;
    abort_channel <= channel[6:0];
    @(posedge clk);
    abort_drive <= 1'b0;
  endtask

  task automatic pulse_queued(int channel);
    @(posedge clk);
    queued_drive <= 1'b1;
    frame_queued_channel <= channel[6:0];
    @(posedge clk);
    queued_drive <= 1'b0;
  endtask

  // ==========================================================================
  // Header table
  // ==========================================================================
  int          reg_count;
  int unsigned reg_offset[64];
  int          reg_access[64];
  int unsigned reg_reset[64];
  int unsigned reg_mask[64];
  int          reg_per_channel[64];
  int unsigned cfg_mask;
  int unsigned cfg_reset;

  function automatic int unsigned reg_addr(int index, int channel);
    return reg_per_channel[index] ? mtk_hdr_ch_addr(channel, reg_offset[index]) : reg_offset[index];
  endfunction

  int reg_param;
  int reg_irq_enable;
  int reg_irq_status;
  int reg_levels;
  int reg_frames_out;
  int reg_frames_lost;
  int reg_cfg;

  function automatic int unsigned reset_of(int index);
    return index == reg_param ? N : reg_reset[index];
  endfunction

  function automatic int lookup(string name);
    int index = mtk_hdr_reg_index(name);
    if (index < 0) begin
      errors++;
      $error("seed %0d: register %s missing from the header table", seed, name);
      index = 0;
    end
    return index;
  endfunction

  function automatic bit mapped(logic [15:0] addr);
    if (addr[1:0] != 0) return 0;
    for (int i = 0; i < reg_count; i++) begin
      if (!reg_per_channel[i] && addr == reg_offset[i]) return 1;
      if (reg_per_channel[i]) begin
        for (int c = 0; c < N; c++) if (addr == mtk_hdr_ch_addr(c, reg_offset[i])) return 1;
      end
    end
    return 0;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic check_reset_values();
    for (int i = 0; i < reg_count; i++) begin
      if (reg_per_channel[i]) begin
        for (int c = 0; c < N; c++)
        expect_read(reg_addr(i, c), reg_access[i] == ACC_WO ? 32'd0 : reset_of(i), "reset value", c);
      end else begin
        expect_read(reg_addr(i, 0), reset_of(i), "reset value");
      end
    end
  endtask

  task automatic check_access_types();
    logic [31:0] rdata;
    for (int i = 0; i < reg_count; i++) begin
      int channel = reg_per_channel[i] ? $urandom_range(N - 1) : 0;
      int unsigned addr = reg_addr(i, channel);
      int unsigned value = $urandom;
      case (reg_access[i])
        ACC_RO: begin
          rd(addr, rdata, 1'b0);
          wr(addr, ~rdata, 4'hF, 1'b1);
          expect_read(addr, rdata, "read-only register after refused write", channel);
        end
        ACC_RW: begin
          if (reg_per_channel[i]) begin
            value = (value & ~hdr("MTK_RX_CFG_RATE_MASK")) |
                ($urandom_range(2) << hdr("MTK_RX_CFG_RATE_SHIFT"));
          end
          wr(addr, value, 4'hF, 1'b0);
          expect_read(addr, value & reg_mask[i], "read-write register", channel);
          wr(addr, reset_of(i), 4'hF, 1'b0);
          expect_read(addr, reset_of(i), "read-write register restored", channel);
        end
        ACC_W1C: begin
          wr(addr, 32'hFFFF_FFFF, 4'hF, 1'b0);
          expect_read(addr, 32'd0, "write-one-to-clear register", channel);
        end
        ACC_WO: begin
          expect_read(addr, 32'd0, "write-only register", channel);
        end
        ACC_RW1C: begin
          wr(addr, 32'hFFFF_FFFF, 4'hF, 1'b0);
          expect_read(addr, 32'd0, "counter after clear", channel);
        end
        default: fail("access kind", channel, 0, reg_access[i]);
      endcase
    end
  endtask

  task automatic check_unmapped();
    logic [31:0] rdata;
    int clears_before[128] = clear_seen;
    // Whole global page
    for (int a = 0; a < 'h1000; a += 4) begin
      if (!mapped(a[15:0])) begin
        rd(a[15:0], rdata, 1'b1);
        if (rdata !== 0) fail($sformatf("read data of unmapped 0x%04h", a), -1, 0, rdata);
        wr(a[15:0], 32'hFFFF_FFFF, 4'hF, 1'b1);
      end
    end
    // Holes of the channel blocks and absent channels
    for (int c = 0; c < 128; c++) begin
      for (int off = 0; off < 32; off += 4) begin
        int unsigned addr = mtk_hdr_ch_addr(c, off);
        if (!mapped(addr[15:0])) begin
          rd(addr[15:0], rdata, 1'b1);
          if (rdata !== 0) fail($sformatf("read data of unmapped 0x%04h", addr), c, 0, rdata);
          wr(addr[15:0], 32'h0000_0003, 4'hF, 1'b1);
        end
      end
    end
    // Above the channel blocks
    repeat (64) begin
      int unsigned addr = $urandom_range('hFFFF, 'h2000) & ~3;
      rd(addr[15:0], rdata, 1'b1);
      wr(addr[15:0], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    // Unaligned addresses of every register
    for (int i = 0; i < reg_count; i++) begin
      for (int b = 1; b < 4; b++) begin
        int unsigned addr = reg_addr(i, 0) + b;
        rd(addr[15:0], rdata, 1'b1);
        if (rdata !== 0) fail($sformatf("read data of unaligned 0x%04h", addr), -1, 0, rdata);
        wr(addr[15:0], 32'h00FF_FF01, 4'hF, 1'b1);
      end
    end
    // Nothing written by the refused writes
    for (int c = 0; c < N; c++) expect_read(mtk_hdr_ch_addr(c, 0), cfg_reset, "CFG after refused writes", c);
    expect_read(hdr_irq_enable(), 0, "IRQ_ENABLE after refused writes");
    for (int c = 0; c < N; c++)
    if (clear_seen[c] != clears_before[c])
      fail("clear from a refused write", c, clears_before[c], clear_seen[c]);
  endtask

  function automatic int unsigned hdr_irq_enable();
    return reg_offset[reg_irq_enable];
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = new_value[8*b+:8];
    return result;
  endfunction

  task automatic check_cfg_strobes();
    int channel = $urandom_range(N - 1);
    int unsigned addr = mtk_hdr_ch_addr(channel, 0);
    logic [31:0] model = cfg_reset;
    int unsigned rate_mask = hdr("MTK_RX_CFG_RATE_MASK");
    int unsigned rate_shift = hdr("MTK_RX_CFG_RATE_SHIFT");
    repeat (200) begin
      logic [31:0] value = $urandom;
      logic [3:0] strb = $urandom;
      logic [31:0] merged = merge(model, value, strb) & cfg_mask;
      bit refused = strb[0] && (((value & rate_mask) >> rate_shift) == 3);
      wr(addr, value, strb, refused);
      if (!refused) model = merged;
      expect_read(addr, model, $sformatf("CFG after write 0x%08h strobes %b", value, strb), channel);
      // Flat configuration vectors
      if (cfg_enable[channel] !== model[hdr("MTK_RX_CFG_ENABLE_SHIFT")] ||
          cfg_rate[2*channel+:2] !== 2'((model & rate_mask) >> rate_shift) ||
          cfg_crc_drop[channel] !== model[hdr("MTK_RX_CFG_CRC_DROP_SHIFT")] ||
          cfg_sq_level[8*channel+:8] !== 8'(model >> hdr("MTK_RX_CFG_SQ_LEVEL_SHIFT")) ||
          cfg_sync_err[4*channel+:4] !== 4'(model >> hdr("MTK_RX_CFG_SYNC_ERR_SHIFT")) ||
          cfg_dot_run[4*channel+:4] !== 4'(model >> hdr("MTK_RX_CFG_DOT_RUN_SHIFT")))
        fail("configuration outputs", channel, model, {
             cfg_dot_run[4*channel+:4], cfg_sync_err[4*channel+:4], cfg_sq_level[8*channel+:8],
             cfg_crc_drop[channel], cfg_rate[2*channel+:2], cfg_enable[channel]});
    end
    wr(addr, cfg_reset, 4'hF, 1'b0);
    // IRQ_ENABLE under strobe 0 only
    wr(hdr_irq_enable(), 32'h7, 4'hE, 1'b0);
    expect_read(hdr_irq_enable(), 0, "IRQ_ENABLE written without strobe 0");
  endtask

  task automatic check_clear_command();
    for (int k = 0; k < 8; k++) begin
      int channel = $urandom_range(N - 1);
      int count_before = clear_seen[channel];
      wr(mtk_hdr_ch_addr(channel, 4), 32'h0000_0000, 4'hF, 1'b0);
      wr(mtk_hdr_ch_addr(channel, 4), 32'h0000_0001, 4'hE, 1'b0);
      idle(2);
      if (clear_seen[channel] != count_before) fail("clear without CLEAR under strobe 0", channel, count_before, clear_seen[channel]);
      wr(mtk_hdr_ch_addr(channel, 4), 32'hFFFF_FFFF, 4'hF, 1'b0);
      idle(2);
      if (clear_seen[channel] != count_before + 1) fail("clear request", channel, count_before + 1, clear_seen[channel]);
    end
  endtask

  task automatic check_counters();
    int channel = $urandom_range(N - 1);
    int other = (channel + 1) % N;
    int unsigned crc_addr = mtk_hdr_ch_addr(channel, 'h10);
    int unsigned ovr_addr = mtk_hdr_ch_addr(channel, 'h14);
    int unsigned abt_addr = mtk_hdr_ch_addr(channel, 'h18);
    int count = $urandom_range(20, 5);

    // Plain increments
    repeat (count) pulse_crc(channel);
    repeat (count) pulse_abort(channel);
    expect_read(crc_addr, count, "CRC_CNT", channel);
    expect_read(abt_addr, count, "ABT_CNT", channel);

    // Two overrun increments of one channel in one cycle
    pulse_ovr(channel, channel);
    expect_read(ovr_addr, 2, "OVR_CNT after two increments in one cycle", channel);
    if (N > 1) begin
      pulse_ovr(channel, other);
      expect_read(ovr_addr, 3, "OVR_CNT with the other increment elsewhere", channel);
      expect_read(mtk_hdr_ch_addr(other, 'h14), 1, "OVR_CNT of the other channel", other);
    end

    // Clear refused without bit 0 or strobe 0
    wr(crc_addr, 32'hFFFF_FFFE, 4'hF, 1'b0);
    wr(crc_addr, 32'h0000_0001, 4'hE, 1'b0);
    expect_read(crc_addr, count, "CRC_CNT after writes that do not clear", channel);

    // Increment meeting a clear
    crc_fail_channel <= channel[6:0];
    inject_crc <= 1'b1;
    wr(crc_addr, 32'h1, 4'h1, 1'b0);
    inject_crc <= 1'b0;
    expect_read(crc_addr, 1, "CRC_CNT after increment meeting clear", channel);
    abort_channel <= channel[6:0];
    inject_abort <= 1'b1;
    wr(abt_addr, 32'h1, 4'h1, 1'b0);
    inject_abort <= 1'b0;
    expect_read(abt_addr, 1, "ABT_CNT after increment meeting clear", channel);
    in_ovr_channel <= channel[6:0];
    page_ovr_channel <= channel[6:0];
    inject_in_ovr <= 1'b1;
    inject_page_ovr <= 1'b1;
    wr(ovr_addr, 32'h1, 4'h1, 1'b0);
    inject_in_ovr <= 1'b0;
    inject_page_ovr <= 1'b0;
    expect_read(ovr_addr, 2, "OVR_CNT after two increments meeting clear", channel);

    // Saturation
    @(posedge clk);
    crc_drive <= 1'b1;
    crc_fail_channel <= channel[6:0];
    repeat (65540) @(posedge clk);
    crc_drive <= 1'b0;
    expect_read(crc_addr, 32'hFFFF, "CRC_CNT saturated", channel);
    pulse_crc(channel);
    expect_read(crc_addr, 32'hFFFF, "CRC_CNT held at its maximum", channel);
    @(posedge clk);
    in_ovr_drive <= 1'b1;
    in_ovr_channel <= channel[6:0];
    repeat (65533) @(posedge clk);
    in_ovr_drive <= 1'b0;
    expect_read(ovr_addr, 32'hFFFF, "OVR_CNT at its maximum", channel);
    wr(ovr_addr, 32'h1, 4'h1, 1'b0);
    @(posedge clk);
    in_ovr_drive <= 1'b1;
    repeat (65534) @(posedge clk);
    in_ovr_drive <= 1'b0;
    expect_read(ovr_addr, 32'hFFFE, "OVR_CNT one below its maximum", channel);
    pulse_ovr(channel, channel);
    expect_read(ovr_addr, 32'hFFFF, "OVR_CNT saturated by a double increment", channel);
    wr(crc_addr, 32'h1, 4'h1, 1'b0);
    wr(ovr_addr, 32'h1, 4'h1, 1'b0);
    wr(abt_addr, 32'h1, 4'h1, 1'b0);
    expect_read(crc_addr, 0, "CRC_CNT cleared", channel);
    expect_read(ovr_addr, 0, "OVR_CNT cleared", channel);
    expect_read(abt_addr, 0, "ABT_CNT cleared", channel);
    if (N > 1) wr(mtk_hdr_ch_addr(other, 'h14), 32'h1, 4'h1, 1'b0);
  endtask

  task automatic clear_all_pending();
    for (int s = 0; s < 3; s++)
    for (int w = 0; w < 4; w++) wr(mtk_hdr_pend_addr(s, w), 32'hFFFF_FFFF, 4'hF, 1'b0);
  endtask

  task automatic check_interrupts();
    int unsigned source_mask[3];
    clear_all_pending();
    source_mask[0] = hdr("MTK_RX_IRQ_FRAME_MASK");
    source_mask[1] = hdr("MTK_RX_IRQ_CRC_MASK");
    source_mask[2] = hdr("MTK_RX_IRQ_OVR_MASK");
    for (int source = 0; source < 4; source++) begin
      int channel = $urandom_range(N - 1);
      int s = (source == 3) ? 2 : source;
      int unsigned pend_addr = mtk_hdr_pend_addr(s, mtk_hdr_pend_word(channel));
      int unsigned bit_value = mtk_hdr_pend_bit(channel);

      // Raise with the source masked
      wr(hdr_irq_enable(), ~source_mask[s] & 7, 4'hF, 1'b0);
      case (source)
        0: pulse_queued(channel);
        1: pulse_crc(channel);
        2: pulse_ovr(channel, -1);
        default: pulse_ovr(-1, channel);
      endcase
      expect_read(pend_addr, bit_value, "pending word after event", channel);
      expect_read(reg_offset[reg_irq_status], source_mask[s], "IRQ_STATUS after event", channel);
      idle(2);
      if (irq !== 1'b0) fail("irq with the source masked", channel, 0, irq);

      // Enable, then the registered level follows
      wr(hdr_irq_enable(), source_mask[s], 4'hF, 1'b0);
      @(posedge clk);
      if (irq !== 1'b0) fail("irq in the cycle after the enable write", channel, 0, irq);
      @(posedge clk);
      if (irq !== 1'b1) fail("irq with the source enabled", channel, 1, irq);

      // Clear with the wrong strobe keeps the bit
      wr(pend_addr, bit_value, ~(4'b1 << ((channel % 32) / 8)), 1'b0);
      expect_read(pend_addr, bit_value, "pending bit after clear under another strobe", channel);

      // Event meeting its clear keeps the bit
      frame_queued_channel <= channel[6:0];
      crc_fail_channel <= channel[6:0];
      in_ovr_channel <= channel[6:0];
      page_ovr_channel <= channel[6:0];
      case (source)
        0: inject_queued = 1'b1;
        1: inject_crc = 1'b1;
        2: inject_in_ovr = 1'b1;
        default: inject_page_ovr = 1'b1;
      endcase
      wr(pend_addr, bit_value, 4'hF, 1'b0);
      inject_queued <= 1'b0;
      inject_crc <= 1'b0;
      inject_in_ovr <= 1'b0;
      inject_page_ovr <= 1'b0;
      expect_read(pend_addr, bit_value, "pending bit after event meeting clear", channel);

      // Clear
      wr(pend_addr, bit_value, 4'hF, 1'b0);
      expect_read(pend_addr, 0, "pending bit after clear", channel);
      expect_read(reg_offset[reg_irq_status], 0, "IRQ_STATUS after clear", channel);
      idle(2);
      if (irq !== 1'b0) fail("irq after clear", channel, 0, irq);
    end
    // Every channel's bit lands in its own word and position
    for (int c = 0; c < N; c++) begin
      pulse_queued(c);
      expect_read(mtk_hdr_pend_addr(0, mtk_hdr_pend_word(c)), mtk_hdr_pend_bit(c), "FRAME_PEND bit", c);
      wr(mtk_hdr_pend_addr(0, mtk_hdr_pend_word(c)), 32'hFFFF_FFFF, 4'hF, 1'b0);
    end
    clear_all_pending();
    wr(hdr_irq_enable(), 0, 4'hF, 1'b0);
    for (int c = 0; c < N; c++) begin
      wr(mtk_hdr_ch_addr(c, 'h10), 1, 4'h1, 1'b0);
      wr(mtk_hdr_ch_addr(c, 'h14), 1, 4'h1, 1'b0);
    end
  endtask

  task automatic check_status();
    int unsigned en = hdr("MTK_RX_CFG_ENABLE_MASK");
    for (int k = 0; k < 16; k++) begin
      int channel = $urandom_range(N - 1);
      logic [31:0] expected = 0;
      logic [7:0] rssi = $urandom;
      logic [15:0] freq = $urandom;
      bit busy = $urandom;
      bit lock = $urandom;
      bit sq = $urandom;
      bit written_enable = $urandom;
      bit active = $urandom;
      logic [1:0] written_rate = $urandom_range(2);
      logic [1:0] active_rate = $urandom_range(2);
      bit pending;
      @(posedge clk);
      st_valid <= 1'b1;
      st_channel <= channel[6:0];
      st_busy <= busy;
      st_lock <= lock;
      st_squelch <= sq;
      st_rssi <= rssi;
      st_freq <= freq;
      act_enable[channel] <= active;
      act_rate[2*channel+:2] <= active_rate;
      @(posedge clk);
      st_valid <= 1'b0;
      st_busy <= 1'b0;
      st_rssi <= 8'h00;
      wr(mtk_hdr_ch_addr(channel, 0), (cfg_reset & ~en & ~hdr("MTK_RX_CFG_RATE_MASK")) |
         (written_enable ? en : 0) | (written_rate << hdr("MTK_RX_CFG_RATE_SHIFT")), 4'hF, 1'b0);
      // A written ENABLE of a disabled channel is in effect at once: the
      // context engine adopts it at the next edge, before the read samples.
      if (!active && written_enable) begin
        active = 1'b1;
        active_rate = written_rate;
      end
      pending = (written_enable != active) || (written_enable && active && written_rate != active_rate);
      expected |= busy ? hdr("MTK_RX_STATUS_BUSY_MASK") : 0;
      expected |= lock ? hdr("MTK_RX_STATUS_LOCK_MASK") : 0;
      expected |= sq ? hdr("MTK_RX_STATUS_SQ_OPEN_MASK") : 0;
      expected |= pending ? hdr("MTK_RX_STATUS_CFG_PEND_MASK") : 0;
      expected |= active ? hdr("MTK_RX_STATUS_ACTIVE_MASK") : 0;
      expected |= active_rate << hdr("MTK_RX_STATUS_RATE_SHIFT");
      expected |= rssi << hdr("MTK_RX_STATUS_RSSI_SHIFT");
      expected |= freq << hdr("MTK_RX_STATUS_FREQ_SHIFT");
      expect_read(mtk_hdr_ch_addr(channel, 8), expected, "STATUS", channel);
      wr(mtk_hdr_ch_addr(channel, 0), cfg_reset, 4'hF, 1'b0);
      act_enable[channel] <= 1'b0;
      act_rate[2*channel+:2] <= 2'd0;
    end
  endtask

  task automatic check_totals();
    int sent = $urandom_range(40, 1);
    int lost = $urandom_range(40, 1);
    int unsigned levels;
    for (int k = 0; k < sent + lost; k++) begin
      @(posedge clk);
      frame_sent_valid <= k < sent;
      frame_lost_valid <= k < lost;
    end
    @(posedge clk);
    frame_sent_valid <= 1'b0;
    frame_lost_valid <= 1'b0;
    expect_read(reg_offset[reg_frames_out], sent, "FRAMES_OUT");
    expect_read(reg_offset[reg_frames_lost], lost, "FRAMES_LOST");
    begin
      logic [8:0] fifo_level = $urandom_range(256);
      logic [8:0] queue_level = $urandom_range(256);
      in_fifo_level <= fifo_level;
      frame_queue_level <= queue_level;
      levels = (fifo_level << hdr("MTK_RX_LEVELS_IN_FIFO_SHIFT")) |
          (queue_level << hdr("MTK_RX_LEVELS_QUEUE_SHIFT"));
    end
    expect_read(reg_offset[reg_levels], levels, "LEVELS");
    in_fifo_level <= 0;
    frame_queue_level <= 0;
  endtask

  // Reset ends at an edge that samples rst_n high; the transfer already in its
  // access phase completes in the very next cycle.
  task automatic reset_with_held_write(input int unsigned addr, input int unsigned value,
                                       input int reset_cycles);
    @(posedge clk);
    rst_n   <= 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= addr[15:0];
    pwdata  <= value;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    repeat (reset_cycles) begin
      @(posedge clk);
      if (pready !== 1'b0) fail("pready during reset", -1, 0, pready);
      if (irq !== 1'b0) fail("irq during reset", -1, 0, irq);
    end
    rst_n <= 1'b1;
    @(posedge clk);
    if (pready !== 1'b0) fail("pready in the cycle that ends reset", -1, 0, pready);
    @(posedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0) fail("held write in the first cycle after reset", -1, 1, pready);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] rdata;
    bit err;
    seed = $get_initial_random_seed();

    reg_count = mtk_hdr_reg_count();
    for (int i = 0; i < reg_count; i++)
      mtk_hdr_reg(i, reg_offset[i], reg_access[i], reg_reset[i], reg_mask[i], reg_per_channel[i]);
    reg_param = lookup("PARAM");
    reg_irq_enable = lookup("IRQ_ENABLE");
    reg_irq_status = lookup("IRQ_STATUS");
    reg_levels = lookup("LEVELS");
    reg_frames_out = lookup("FRAMES_OUT");
    reg_frames_lost = lookup("FRAMES_LOST");
    reg_cfg = lookup("CFG");
    cfg_reset = reg_reset[reg_cfg];
    cfg_mask = reg_mask[reg_cfg];

    // Held transfer across the first reset
    reset_with_held_write(hdr_irq_enable(), 5, 6);
    expect_read(hdr_irq_enable(), 5, "IRQ_ENABLE written by the transfer held in reset");
    wr(hdr_irq_enable(), 0, 4'hF, 1'b0);

    check_reset_values();
    check_access_types();
    check_cfg_strobes();
    check_clear_command();
    check_unmapped();
    check_counters();
    check_interrupts();
    check_status();
    check_totals();

    // Reset in mid-traffic: state set up, then reset during an access
    pulse_crc(0);
    pulse_queued(N - 1);
    wr(mtk_hdr_ch_addr(0, 0), 32'h0000_3C03, 4'hF, 1'b0);
    reset_with_held_write(mtk_hdr_ch_addr(N - 1, 0), 32'h0081_3C04, 3);
    for (int i = 0; i < reg_count; i++) begin
      if (reg_per_channel[i] && reg_offset[i] == 0) begin
        for (int c = 0; c < N; c++)
        expect_read(reg_addr(i, c), c == N - 1 ? 32'h0081_3C04 : cfg_reset, "CFG after reset", c);
      end else if (reg_per_channel[i]) begin
        for (int c = 0; c < N; c++)
        expect_read(reg_addr(i, c), reg_access[i] == ACC_WO ? 32'd0 : reset_of(i), "value after reset", c);
      end else begin
        expect_read(reg_addr(i, 0), reset_of(i), "value after reset");
      end
    end

    // A fresh access starting in the first cycle after reset
    @(posedge clk);
    rst_n <= 1'b0;
    idle(3);
    rst_n <= 1'b1;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= 16'h0000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    if (pready !== 1'b1 || prdata !== hdr("MTK_RX_ID_VALUE") || pslverr !== 1'b0)
      fail("ID read starting right after reset", -1, hdr("MTK_RX_ID_VALUE"), prdata);
    psel    <= 1'b0;
    penable <= 1'b0;
    rd(16'h0000, rdata, 1'b0);

    idle(4);
    if (errors != 0) $fatal(1, "seed %0d: %0d errors", seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_regs_full;
  tb_regs #(.NUM_CHANNELS(128)) u_tb ();
endmodule

module tb_regs_small;
  tb_regs #(.NUM_CHANNELS(4)) u_tb ();
endmodule
