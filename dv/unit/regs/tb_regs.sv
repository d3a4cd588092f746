// ============================================================================
// tb_regs.sv : register unit test against the register header
// ============================================================================
module tb_regs #(
    parameter NUM_CHANNELS = 128
);

  localparam N = NUM_CHANNELS;
  localparam WATCHDOG_CYCLES = 3000000;
  localparam CNT_MAX = 32'hFFFF;
  localparam ABT_MAX = 8'hFF;

  // Access kinds of the header table
  localparam ACC_RO = 0;
  localparam ACC_RW = 1;
  localparam ACC_W1C = 2;
  localparam ACC_WO = 3;
  localparam ACC_RW1C = 4;

  // Frame output event kinds of the bench
  localparam EV_PAGE = 0;
  localparam EV_CRC = 1;
  localparam EV_ABORT = 2;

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
  // Clock, reset, slot phase and bench state
  // ==========================================================================
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic [3:0] phase = 4'd15;
  int         seed;
  int         errors = 0;
  int         cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= rst_n ? phase + 4'd1 : 4'd15;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: seed %0d stopped at cycle %0d", seed, cycle);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;

  logic        cfg_rd_valid = 1'b0;
  logic [ 6:0] cfg_rd_channel = '0;
  wire         cfg_rd_enable;
  wire  [ 1:0] cfg_rd_rate;
  wire         cfg_rd_crc_drop;
  wire  [ 7:0] cfg_rd_sq_level;
  wire  [ 3:0] cfg_rd_sync_err;
  wire  [ 3:0] cfg_rd_dot_run;
  wire         cfg_wr_valid;
  wire  [ 6:0] cfg_wr_channel;
  wire         cfg_wr_enable;
  wire  [ 1:0] cfg_wr_rate;
  wire         clear_req_valid;
  wire  [ 6:0] clear_req_channel;
  wire  [ 6:0] act_rd_channel;
  logic        act_enable      [128];
  logic [ 1:0] act_rate        [128];
  wire         act_rd_enable = act_enable[act_rd_channel];
  wire  [ 1:0] act_rd_rate = act_rate[act_rd_channel];

  logic        st_valid = 1'b0;
  logic [ 6:0] st_channel = '0;
  logic        st_busy = 1'b0;
  logic        st_lock = 1'b0;
  logic        st_squelch = 1'b0;
  logic [ 7:0] st_rssi = '0;
  logic [15:0] st_freq = '0;

  logic        in_ovr_valid = 1'b0;
  logic [ 6:0] in_ovr_channel = '0;
  logic        page_ovr_valid = 1'b0;
  logic [ 6:0] page_ovr_channel = '0;
  logic        crc_fail_valid = 1'b0;
  logic [ 6:0] crc_fail_channel = '0;
  logic        abort_valid = 1'b0;
  logic [ 6:0] abort_channel = '0;
  logic [ 1:0] abort_reason = '0;
  logic        frame_queued_valid = 1'b0;
  logic [ 6:0] frame_queued_channel = '0;
  logic        frame_sent_valid = 1'b0;
  logic        frame_lost_valid = 1'b0;
  logic [ 8:0] in_fifo_level = '0;
  logic [ 8:0] frame_queue_level = '0;
  wire         irq;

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
      .cfg_rd_valid        (cfg_rd_valid),
      .cfg_rd_channel      (cfg_rd_channel),
      .cfg_rd_enable       (cfg_rd_enable),
      .cfg_rd_rate         (cfg_rd_rate),
      .cfg_rd_crc_drop     (cfg_rd_crc_drop),
      .cfg_rd_sq_level     (cfg_rd_sq_level),
      .cfg_rd_sync_err     (cfg_rd_sync_err),
      .cfg_rd_dot_run      (cfg_rd_dot_run),
      .cfg_wr_valid        (cfg_wr_valid),
      .cfg_wr_channel      (cfg_wr_channel),
      .cfg_wr_enable       (cfg_wr_enable),
      .cfg_wr_rate         (cfg_wr_rate),
      .clear_req_valid     (clear_req_valid),
      .clear_req_channel   (clear_req_channel),
      .act_rd_channel      (act_rd_channel),
      .act_rd_enable       (act_rd_enable),
      .act_rd_rate         (act_rd_rate),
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
      .abort_reason        (abort_reason),
      .frame_queued_valid  (frame_queued_valid),
      .frame_queued_channel(frame_queued_channel),
      .frame_sent_valid    (frame_sent_valid),
      .frame_lost_valid    (frame_lost_valid),
      .in_fifo_level       (in_fifo_level),
      .frame_queue_level   (frame_queue_level),
      .irq                 (irq)
  );

  // ==========================================================================
  // Context engine side: enable of a disabled channel, requests seen
  // ==========================================================================
  int clear_seen[128];
  int cfg_wr_seen[128];

  initial begin
    for (int c = 0; c < 128; c++) begin
      act_enable[c] = 1'b0;
      act_rate[c]   = 2'd0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && clear_req_valid) begin
      clear_seen[clear_req_channel] <= clear_seen[clear_req_channel] + 1;
      if (phase != 6 && phase != 14) fail("clear_req_valid phase", clear_req_channel, 6, phase);
    end
    if (rst_n && cfg_wr_valid) begin
      cfg_wr_seen[cfg_wr_channel] <= cfg_wr_seen[cfg_wr_channel] + 1;
      if (phase != 6 && phase != 14) fail("cfg_wr_valid phase", cfg_wr_channel, 6, phase);
      if (cfg_wr_enable && !act_enable[cfg_wr_channel]) begin
        act_enable[cfg_wr_channel] <= 1'b1;
        act_rate[cfg_wr_channel]   <= cfg_wr_rate;
      end
    end
  end

  // ==========================================================================
  // Counter model
  // ==========================================================================
  // Every count is kept exact and saturated when compared. A read or clear
  // whose op is in cycle R covers the strobes up to R - 1, so the model is
  // sampled at the edge that ends the op cycle, before that edge's strobes.
  longint crc_model[128];
  longint ovr_model[128];
  longint abt_model[128][4];
  longint snap_crc;
  longint snap_ovr;
  longint snap_abt[4];
  bit     model_on = 1'b0;

  wire    in_access = psel && penable;
  wire    op_cycle = rst_n && in_access && (phase == 5 || phase == 13);
  wire [6:0] access_channel = paddr[11:5];
  wire    access_block = (paddr[15:12] == 4'h1) && (paddr[1:0] == 2'b00) && (access_channel < N);
  wire    clear_written = pwrite && pwdata[0] && pstrb[0] && access_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 128; c++) begin
        crc_model[c] = 0;
        ovr_model[c] = 0;
        for (int r = 0; r < 4; r++) abt_model[c][r] = 0;
      end
    end else begin
      if (op_cycle && access_block) begin
        snap_crc = crc_model[access_channel];
        snap_ovr = ovr_model[access_channel];
        for (int r = 0; r < 4; r++) snap_abt[r] = abt_model[access_channel][r];
        if (clear_written && paddr[4:0] == 5'h10) crc_model[access_channel] = 0;
        if (clear_written && paddr[4:0] == 5'h14) ovr_model[access_channel] = 0;
        if (pwrite && paddr[4:0] == 5'h18)
          for (int r = 0; r < 4; r++)
          if (pstrb[r] && pwdata[8*r]) abt_model[access_channel][r] = 0;
      end
      if (in_ovr_valid) ovr_model[in_ovr_channel]++;
      if (page_ovr_valid) ovr_model[page_ovr_channel]++;
      if (crc_fail_valid) crc_model[crc_fail_channel]++;
      if (abort_valid) abt_model[abort_channel][abort_reason]++;
    end
  end

  function automatic longint saturate(longint value, longint limit);
    return value > limit ? limit : value;
  endfunction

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

  // Every step starts just after a clock edge, in the cycle that it drives
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_phase(int p);
    while (phase != p[3:0]) tick();
  endtask

  // One transfer, setup phase in the current cycle. Checks the completion
  // cycle: two cycles after the first op phase (5 or 13) of the access phase.
  // Returns in the cycle after completion, with psel low.
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    int expected_waits = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    tick();
    penable = 1'b1;
    begin
      logic [3:0] p = phase;
      while (p != 4'd5 && p != 4'd13) begin
        p++;
        expected_waits++;
      end
      expected_waits += 2;
    end
    while (!pready) begin
      tick();
      waits++;
      if (waits > 20) begin
        fail($sformatf("no completion of 0x%04h", addr), -1, expected_waits, waits);
        break;
      end
    end
    if (waits != expected_waits) fail($sformatf("wait states of 0x%04h", addr), -1, expected_waits, waits);
    rdata = prdata;
    err   = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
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

  // Counters against the model at the read's op cycle
  task automatic check_counts(int channel, string what);
    logic [31:0] rdata;
    logic [31:0] expected;
    rd(mtk_hdr_ch_addr(channel, 'h10), rdata, 1'b0);
    if (rdata !== saturate(snap_crc, CNT_MAX)) fail({what, ": CRC_CNT"}, channel, snap_crc, rdata);
    rd(mtk_hdr_ch_addr(channel, 'h14), rdata, 1'b0);
    if (rdata !== saturate(snap_ovr, CNT_MAX)) fail({what, ": OVR_CNT"}, channel, snap_ovr, rdata);
    rd(mtk_hdr_ch_addr(channel, 'h18), rdata, 1'b0);
    expected = 0;
    for (int r = 0; r < 4; r++) expected[8*r+:8] = saturate(snap_abt[r], ABT_MAX);
    if (rdata !== expected) fail({what, ": ABT_CNT"}, channel, expected, rdata);
  endtask

  // Frame output events, phase 1 only
  task automatic pulse_event(int kind, int channel, int reason = 0);
    wait_phase(1);
    page_ovr_valid   = kind == EV_PAGE;
    page_ovr_channel = channel[6:0];
    crc_fail_valid   = kind == EV_CRC;
    crc_fail_channel = channel[6:0];
    abort_valid      = kind == EV_ABORT;
    abort_channel    = channel[6:0];
    abort_reason     = reason[1:0];
    tick();
    page_ovr_valid = 1'b0;
    crc_fail_valid = 1'b0;
    abort_valid    = 1'b0;
  endtask

  // Input overrun, any phase but 2
  task automatic pulse_in_ovr(int channel);
    if (phase == 4'd2) tick();
    in_ovr_valid   = 1'b1;
    in_ovr_channel = channel[6:0];
    tick();
    in_ovr_valid = 1'b0;
  endtask

  task automatic pulse_queued(int channel);
    frame_queued_valid   = 1'b1;
    frame_queued_channel = channel[6:0];
    tick();
    frame_queued_valid = 1'b0;
  endtask

  task automatic pulse_status(int channel, logic [26:0] fields, int at_phase = 10);
    wait_phase(at_phase);
    st_valid = 1'b1;
    st_channel = channel[6:0];
    {st_busy, st_lock, st_squelch, st_rssi, st_freq} = fields;
    tick();
    st_valid = 1'b0;
  endtask

  // Slot configuration read: request at phase 2, fields back at phase 3
  task automatic slot_cfg(int channel, output logic [31:0] word);
    wait_phase(2);
    cfg_rd_valid   = 1'b1;
    cfg_rd_channel = channel[6:0];
    tick();
    cfg_rd_valid = 1'b0;
    word = 0;
    word[0] = cfg_rd_enable;
    word[2:1] = cfg_rd_rate;
    word[3] = cfg_rd_crc_drop;
    word[15:8] = cfg_rd_sq_level;
    word[19:16] = cfg_rd_sync_err;
    word[23:20] = cfg_rd_dot_run;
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
  int          reg_param;
  int          reg_irq_enable;
  int          reg_irq_status;
  int          reg_levels;
  int          reg_frames_out;
  int          reg_frames_lost;
  int          reg_cfg;

  function automatic int unsigned reg_addr(int index, int channel);
    return reg_per_channel[index] ? mtk_hdr_ch_addr(channel, reg_offset[index]) : reg_offset[index];
  endfunction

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

  function automatic int unsigned hdr_irq_enable();
    return reg_offset[reg_irq_enable];
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = new_value[8*b+:8];
    return result;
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
            // Disabled, so the write changes no channel state
            value = (value & ~hdr("MTK_RX_CFG_RATE_MASK") & ~hdr("MTK_RX_CFG_ENABLE_MASK")) |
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
    int writes_before[128] = cfg_wr_seen;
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
    for (int c = 0; c < N; c++) begin
      if (clear_seen[c] != clears_before[c])
        fail("clear from a refused write", c, clears_before[c], clear_seen[c]);
      if (cfg_wr_seen[c] != writes_before[c])
        fail("cfg_wr_valid from a refused write", c, writes_before[c], cfg_wr_seen[c]);
    end
  endtask

  // CFG under every strobe mix, read back and through the slot configuration
  task automatic check_cfg_strobes();
    int channel = $urandom_range(N - 1);
    int unsigned addr = mtk_hdr_ch_addr(channel, 0);
    logic [31:0] model = cfg_reset;
    logic [31:0] slot_word;
    int unsigned rate_mask = hdr("MTK_RX_CFG_RATE_MASK");
    int unsigned rate_shift = hdr("MTK_RX_CFG_RATE_SHIFT");
    int unsigned en_mask = hdr("MTK_RX_CFG_ENABLE_MASK");
    repeat (200) begin
      logic [31:0] value = $urandom & ~en_mask;
      logic [3:0] strb = $urandom;
      logic [31:0] merged = merge(model, value, strb) & cfg_mask;
      bit refused = strb[0] && (((value & rate_mask) >> rate_shift) == 3);
      int writes_before = cfg_wr_seen[channel];
      wr(addr, value, strb, refused);
      if (!refused) model = merged;
      if (cfg_wr_seen[channel] != writes_before + (strb[0] && !refused))
        fail("cfg_wr_valid of a CFG write", channel, writes_before + (strb[0] && !refused),
             cfg_wr_seen[channel]);
      expect_read(addr, model, $sformatf("CFG after write 0x%08h strobes %b", value, strb), channel);
      slot_cfg(channel, slot_word);
      if (slot_word !== model) fail("slot configuration", channel, model, slot_word);
    end
    wr(addr, cfg_reset, 4'hF, 1'b0);
    // IRQ_ENABLE under strobe 0 only
    wr(hdr_irq_enable(), 32'h7, 4'hE, 1'b0);
    expect_read(hdr_irq_enable(), 0, "IRQ_ENABLE written without strobe 0");
  endtask

  // A CFG write at every phase against the slot configuration read
  task automatic check_cfg_slot_order();
    int channel = $urandom_range(N - 1);
    int unsigned addr = mtk_hdr_ch_addr(channel, 0);
    logic [31:0] slot_word;
    for (int start = 0; start < 16; start++) begin
      logic [31:0] old_value = 32'h0000_3C00 | (start << 16);
      logic [31:0] new_value = 32'h0000_5A00 | (start << 16);
      logic [31:0] expected;
      wr(addr, old_value, 4'hF, 1'b0);
      wait_phase(start);
      // Setup in phase start, access phase from start + 1
      fork
        wr(addr, new_value, 4'hF, 1'b0);
        begin
          wait_phase(2);
          cfg_rd_valid   = 1'b1;
          cfg_rd_channel = channel[6:0];
          tick();
          cfg_rd_valid = 1'b0;
          slot_word = {8'd0, cfg_rd_dot_run, cfg_rd_sync_err, cfg_rd_sq_level, 4'd0,
                       cfg_rd_crc_drop, cfg_rd_rate, cfg_rd_enable};
        end
      join
      // The read sees the write when the write's op cycle comes first
      begin
        int op_offset = 1;
        int read_offset = 0;
        while ((start + op_offset) % 16 != 5 && (start + op_offset) % 16 != 13) op_offset++;
        while ((start + read_offset) % 16 != 2) read_offset++;
        expected = (op_offset < read_offset) ? new_value : old_value;
      end
      if (slot_word !== expected) fail($sformatf("slot configuration, write set up at phase %0d", start),
                                       channel, expected, slot_word);
    end
    wr(addr, cfg_reset, 4'hF, 1'b0);
  endtask

  // RATE 3 refused with no effect on a disabled channel
  task automatic check_rate3();
    int channel = (N > 5) ? 5 : N - 1;
    int unsigned addr = mtk_hdr_ch_addr(channel, 0);
    int writes_before = cfg_wr_seen[channel];
    logic [31:0] slot_word;
    wr(addr, 32'h0081_3C07, 4'hF, 1'b1);
    idle(20);
    if (cfg_wr_seen[channel] != writes_before) fail("cfg_wr_valid of a RATE 3 write", channel, writes_before, cfg_wr_seen[channel]);
    if (act_enable[channel] !== 1'b0) fail("channel enabled by a RATE 3 write", channel, 0, act_enable[channel]);
    expect_read(addr, cfg_reset, "CFG after a RATE 3 write", channel);
    expect_read(mtk_hdr_ch_addr(channel, 8), 0, "STATUS after a RATE 3 write", channel);
    slot_cfg(channel, slot_word);
    if (slot_word !== cfg_reset) fail("slot configuration after a RATE 3 write", channel, cfg_reset, slot_word);
    // RATE 3 without strobe 0 is no error and leaves bytes 0 alone
    wr(addr, 32'h0092_4B07, 4'hE, 1'b0);
    expect_read(addr, 32'h0092_4B00, "CFG after a write without strobe 0", channel);
    wr(addr, cfg_reset, 4'hF, 1'b0);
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

    // Plain increments, each abort reason in its own field
    repeat (count) pulse_event(EV_CRC, channel);
    for (int r = 0; r < 4; r++) repeat (count + r) pulse_event(EV_ABORT, channel, r);
    check_counts(channel, "increments");
    expect_read(abt_addr, {8'(count + 3), 8'(count + 2), 8'(count + 1), 8'(count)}, "ABT_CNT fields", channel);

    // Input and page overrun of one channel in one cycle
    wait_phase(1);
    in_ovr_valid = 1'b1;
    in_ovr_channel = channel[6:0];
    page_ovr_valid = 1'b1;
    page_ovr_channel = channel[6:0];
    tick();
    in_ovr_valid   = 1'b0;
    page_ovr_valid = 1'b0;
    expect_read(ovr_addr, 2, "OVR_CNT after two increments in one cycle", channel);

    // Writes that do not clear
    wr(crc_addr, 32'hFFFF_FFFE, 4'hF, 1'b0);
    wr(crc_addr, 32'h0000_0001, 4'hE, 1'b0);
    wr(abt_addr, 32'hFEFE_FEFE, 4'hF, 1'b0);
    check_counts(channel, "writes that do not clear");

    // One ABT field under its own strobe
    wr(abt_addr, 32'h0101_0101, 4'h2, 1'b0);
    expect_read(abt_addr, {8'(count + 3), 8'(count + 2), 8'd0, 8'(count)}, "ABT_CNT after clearing TIMEOUT", channel);

    // CRC failure at phase 1, clear with its op at phase 5 of the same slot
    pulse_event(EV_CRC, channel);
    wr(crc_addr, 32'h1, 4'h1, 1'b0);
    expect_read(crc_addr, 0, "CRC_CNT cleared in the slot of its increment", channel);

    // Input overrun in the op cycle of the clear counts after it, one cycle
    // earlier is cleared
    for (int offset = 0; offset < 2; offset++) begin
      wait_phase(3);
      fork
        wr(ovr_addr, 32'h1, 4'h1, 1'b0);
        begin
          wait_phase(5 - offset);
          in_ovr_valid   = 1'b1;
          in_ovr_channel = channel[6:0];
          tick();
          in_ovr_valid = 1'b0;
        end
      join
      expect_read(ovr_addr, offset == 0 ? 1 : 0, $sformatf("OVR_CNT after an overrun %0d cycles before the clear op", offset), channel);
    end

    // Saturation of an ABT field and of OVR_CNT
    repeat (258) pulse_event(EV_ABORT, channel, 2);
    check_counts(channel, "ABT_CNT saturated");
    wait_phase(0);
    for (int k = 0; k < 65540 / 15 * 16 + 32; k++) begin
      in_ovr_valid   = (phase != 4'd2);
      in_ovr_channel = channel[6:0];
      tick();
    end
    in_ovr_valid = 1'b0;
    check_counts(channel, "OVR_CNT saturated");
    expect_read(ovr_addr, 32'hFFFF, "OVR_CNT at its maximum", channel);
    wr(ovr_addr, 32'h1, 4'h1, 1'b0);
    wr(crc_addr, 32'h1, 4'h1, 1'b0);
    wr(abt_addr, 32'h0101_0101, 4'hF, 1'b0);
    check_counts(channel, "all cleared");
    expect_read(ovr_addr, 0, "OVR_CNT cleared", channel);
    if (N > 1) check_counts(other, "neighbour");
  endtask

  // Overruns on every cycle but phase 2, on one channel and on all in turn,
  // with reads and clears under the traffic
  task automatic check_overrun_every_beat();
    bit stop = 1'b0;
    fork
      begin
        int k = 0;
        while (!stop) begin
          in_ovr_valid   = (phase != 4'd2);
          in_ovr_channel = (k < 4096) ? 7'(N - 1) : 7'(k % N);
          if (phase == 4'd1 && $urandom_range(3) == 0) begin
            int kind = $urandom_range(2);
            page_ovr_valid   = kind == EV_PAGE;
            crc_fail_valid   = kind == EV_CRC;
            abort_valid      = kind == EV_ABORT;
            page_ovr_channel = 7'($urandom_range(N - 1));
            crc_fail_channel = page_ovr_channel;
            abort_channel    = page_ovr_channel;
            abort_reason     = 2'($urandom);
          end
          tick();
          page_ovr_valid = 1'b0;
          crc_fail_valid = 1'b0;
          abort_valid    = 1'b0;
          k++;
        end
        in_ovr_valid = 1'b0;
      end
      begin
        repeat (60) begin
          int channel = (phase[0]) ? N - 1 : $urandom_range(N - 1);
          if ($urandom_range(3) == 0) begin
            wr(mtk_hdr_ch_addr(channel, 'h10 + 4 * $urandom_range(2)), 32'h0101_0101, 4'hF, 1'b0);
          end
          check_counts(channel, "under overrun traffic");
          idle($urandom_range(40));
        end
        stop = 1'b1;
      end
    join
    tick();
    for (int c = 0; c < N; c++) check_counts(c, "after overrun traffic");
    for (int c = 0; c < N; c++) begin
      wr(mtk_hdr_ch_addr(c, 'h10), 1, 4'h1, 1'b0);
      wr(mtk_hdr_ch_addr(c, 'h14), 1, 4'h1, 1'b0);
      wr(mtk_hdr_ch_addr(c, 'h18), 32'h0101_0101, 4'hF, 1'b0);
    end
  endtask

  task automatic clear_all_pending();
    for (int s = 0; s < 3; s++)
    for (int w = 0; w < 4; w++) wr(mtk_hdr_pend_addr(s, w), 32'hFFFF_FFFF, 4'hF, 1'b0);
  endtask

  task automatic raise(int source, int channel);
    case (source)
      0: pulse_queued(channel);
      1: pulse_event(EV_CRC, channel);
      2: pulse_in_ovr(channel);
      default: pulse_event(EV_PAGE, channel);
    endcase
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
      raise(source, channel);
      expect_read(pend_addr, bit_value, "pending word after event", channel);
      expect_read(reg_offset[reg_irq_status], source_mask[s], "IRQ_STATUS after event", channel);
      idle(2);
      if (irq !== 1'b0) fail("irq with the source masked", channel, 0, irq);

      // Enable, then the registered level follows one cycle after the write
      // takes effect, which is the completion cycle
      wr(hdr_irq_enable(), source_mask[s], 4'hF, 1'b0);
      if (irq !== 1'b1) fail("irq in the cycle after completion of the enable", channel, 1, irq);

      // Clear with the wrong strobe keeps the bit
      wr(pend_addr, bit_value, ~(4'b1 << ((channel % 32) / 8)), 1'b0);
      expect_read(pend_addr, bit_value, "pending bit after clear under another strobe", channel);

      // An event in the op cycle of the clear keeps the bit
      if (source == 0 || source == 2) begin
        wait_phase(3);
        fork
          wr(pend_addr, bit_value, 4'hF, 1'b0);
          begin
            wait_phase(5);
            if (source == 0) pulse_queued(channel);
            else pulse_in_ovr(channel);
          end
        join
        expect_read(pend_addr, bit_value, "pending bit after event meeting clear", channel);
      end

      // Clear
      wr(pend_addr, bit_value, 4'hF, 1'b0);
      expect_read(pend_addr, 0, "pending bit after clear", channel);
      expect_read(reg_offset[reg_irq_status], 0, "IRQ_STATUS after clear", channel);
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

  function automatic logic [31:0] status_word(logic [26:0] fields, int channel, bit written_enable,
                                              logic [1:0] written_rate);
    logic [31:0] word = 0;
    bit active = act_enable[channel];
    logic [1:0] rate = act_rate[channel];
    bit pending = (written_enable != active) || (written_enable && active && written_rate != rate);
    word |= fields[26] ? hdr("MTK_RX_STATUS_BUSY_MASK") : 0;
    word |= fields[25] ? hdr("MTK_RX_STATUS_LOCK_MASK") : 0;
    word |= fields[24] ? hdr("MTK_RX_STATUS_SQ_OPEN_MASK") : 0;
    word |= pending ? hdr("MTK_RX_STATUS_CFG_PEND_MASK") : 0;
    word |= active ? hdr("MTK_RX_STATUS_ACTIVE_MASK") : 0;
    word |= rate << hdr("MTK_RX_STATUS_RATE_SHIFT");
    word |= fields[23:16] << hdr("MTK_RX_STATUS_RSSI_SHIFT");
    word |= fields[15:0] << hdr("MTK_RX_STATUS_FREQ_SHIFT");
    return word;
  endfunction

  task automatic check_status();
    int unsigned en = hdr("MTK_RX_CFG_ENABLE_MASK");
    for (int k = 0; k < 16; k++) begin
      int channel = $urandom_range(N - 1);
      logic [26:0] fields = $urandom;
      bit written_enable = $urandom;
      logic [1:0] written_rate = $urandom_range(2);
      act_enable[channel] = $urandom;
      act_rate[channel] = $urandom_range(2);
      pulse_status(channel, fields);
      wr(mtk_hdr_ch_addr(channel, 0), (cfg_reset & ~en & ~hdr("MTK_RX_CFG_RATE_MASK")) |
         (written_enable ? en : 0) | (written_rate << hdr("MTK_RX_CFG_RATE_SHIFT")), 4'hF, 1'b0);
      // The bench's context engine adopts an enable of a disabled channel
      // in the cycle after the op, before any later read
      expect_read(mtk_hdr_ch_addr(channel, 8), status_word(fields, channel, written_enable, written_rate), "STATUS", channel);
      wr(mtk_hdr_ch_addr(channel, 0), cfg_reset, 4'hF, 1'b0);
      act_enable[channel] = 1'b0;
      act_rate[channel] = 2'd0;
      pulse_status(channel, 0);
    end
  endtask

  // Two status strobes in one slot, at phases 8 and 9
  task automatic check_status_pair();
    for (int k = 0; k < 8; k++) begin
      int first = $urandom_range(N - 1);
      int second = (k < 4) ? first : $urandom_range(N - 1);
      logic [26:0] first_fields = $urandom;
      logic [26:0] second_fields = $urandom;
      pulse_status(first, first_fields, 8);
      pulse_status(second, second_fields, 9);
      // A refresh and a read of STATUS in one slot may come in either order
      idle(16);
      if (second != first) expect_read(mtk_hdr_ch_addr(first, 8), status_word(first_fields, first, 0, 0), "STATUS of the first strobe", first);
      expect_read(mtk_hdr_ch_addr(second, 8), status_word(second_fields, second, 0, 0), "STATUS of the second strobe", second);
      pulse_status(first, 0);
      pulse_status(second, 0);
    end
  endtask

  task automatic check_totals();
    int sent = $urandom_range(40, 1);
    int lost = $urandom_range(40, 1);
    int unsigned levels;
    for (int k = 0; k < sent + lost; k++) begin
      frame_sent_valid = k < sent;
      frame_lost_valid = k < lost;
      tick();
    end
    frame_sent_valid = 1'b0;
    frame_lost_valid = 1'b0;
    expect_read(reg_offset[reg_frames_out], sent, "FRAMES_OUT");
    expect_read(reg_offset[reg_frames_lost], lost, "FRAMES_LOST");
    begin
      logic [8:0] fifo_level = $urandom_range(256);
      logic [8:0] queue_level = $urandom_range(256);
      in_fifo_level = fifo_level;
      frame_queue_level = queue_level;
      levels = (fifo_level << hdr("MTK_RX_LEVELS_IN_FIFO_SHIFT")) |
          (queue_level << hdr("MTK_RX_LEVELS_QUEUE_SHIFT"));
    end
    expect_read(reg_offset[reg_levels], levels, "LEVELS");
    in_fifo_level = 0;
    frame_queue_level = 0;
  endtask

  // A transfer in its access phase through a reset completes at phase 7
  // after reset and takes effect once
  task automatic reset_with_held_write(input int unsigned addr, input int unsigned value,
                                       input int reset_cycles, input int start_phase = -1);
    if (start_phase >= 0) wait_phase(start_phase);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr[15:0];
    pwdata  = value;
    pstrb   = 4'hF;
    tick();
    penable = 1'b1;
    if (start_phase >= 0) idle($urandom_range(8));
    rst_n = 1'b0;
    for (int k = 0; k < reset_cycles; k++) begin
      tick();
      if (pready !== 1'b0) fail("pready during reset", -1, 0, pready);
      if (irq !== 1'b0) fail("irq during reset", -1, 0, irq);
    end
    rst_n = 1'b1;
    tick();
    for (int k = 0; k < 7; k++) begin
      if (pready !== 1'b0) fail($sformatf("pready at phase %0d after reset", phase), -1, 0, pready);
      tick();
    end
    if (pready !== 1'b1 || pslverr !== 1'b0 || phase != 4'd7)
      fail("held write at phase 7 after reset", -1, 1, pready);
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    for (int c = 0; c < 128; c++) begin
      act_enable[c] = 1'b0;
      act_rate[c]   = 2'd0;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] rdata;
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
    tick();
    reset_with_held_write(hdr_irq_enable(), 5, 6);
    expect_read(hdr_irq_enable(), 5, "IRQ_ENABLE written by the transfer held in reset");
    wr(hdr_irq_enable(), 0, 4'hF, 1'b0);

    check_reset_values();
    check_access_types();
    check_cfg_strobes();
    check_cfg_slot_order();
    check_rate3();
    check_clear_command();
    check_unmapped();
    check_counters();
    check_overrun_every_beat();
    check_interrupts();
    check_status();
    check_status_pair();
    check_totals();

    // Reset in mid-traffic, during a CFG write of the last channel
    pulse_event(EV_CRC, 0);
    pulse_queued(N - 1);
    wr(mtk_hdr_ch_addr(0, 0), 32'h0000_3C02, 4'hF, 1'b0);
    reset_with_held_write(mtk_hdr_ch_addr(N - 1, 0), 32'h0081_3C04, 3, 3);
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

    // A fresh access whose setup phase is the first cycle after reset
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    tick();
    rd(16'h0000, rdata, 1'b0);
    if (rdata !== hdr("MTK_RX_ID_VALUE")) fail("ID read starting right after reset", -1, hdr("MTK_RX_ID_VALUE"), rdata);

    // Full-rate reads: one completion every 8 cycles
    begin
      int start;
      start = cycle;
      repeat (16) rd(16'h0000, rdata, 1'b0);
      if (cycle - start > 16 * 8 + 16) fail("cycles of 16 full-rate reads", -1, 16 * 8, cycle - start);
    end

    idle(4);
    if (errors != 0) $fatal(1, "seed %0d: %0d errors", seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_regs_full;
  tb_regs #(.NUM_CHANNELS(128)) u_tb ();
endmodule

module tb_regs_mid;
  tb_regs #(.NUM_CHANNELS(32)) u_tb ();
endmodule

module tb_regs_small;
  tb_regs #(.NUM_CHANNELS(4)) u_tb ();
endmodule
