// ============================================================================
// tb_ds_regs.sv : register unit test of the DS map against its model
// ============================================================================
module tb_ds_regs #(
    parameter NUM_CHANNELS = 128
);

  localparam N = NUM_CHANNELS;
  localparam WATCHDOG_CYCLES = 4000000;

  // Access kinds of the header table
  localparam ACC_RO = 0;
  localparam ACC_RW = 1;
  localparam ACC_W1C = 2;
  localparam ACC_WO = 3;
  localparam ACC_RW1C = 4;

  // Register map of the DS datasheet, section 10
  localparam [31:0] ID_VALUE = 32'h4D54_4B44;
  localparam [31:0] VERSION_VALUE = 32'h0000_0001;
  localparam [31:0] PARAM_VALUE = 32'h0040_1000 + N;
  localparam [31:0] CFG_RESET = 32'h0081_2F00;
  localparam [31:0] CFG_MASK = 32'h00FF_FFF9;
  localparam [15:0] TABLE_BASE = 16'h0800;
  localparam [15:0] TABLE_LAST = 16'h087C;
  localparam CNT_MAX = 32'hFFFF;
  localparam ABT_MAX = 8'hFF;

  import "DPI-C" function int mtk_ds_hdr_reg_count();
  import "DPI-C" function void mtk_ds_hdr_reg(
    input int index,
    output int unsigned offset,
    output int access,
    output int unsigned reset_value,
    output int unsigned mask,
    output int per_channel
  );
  import "DPI-C" function int mtk_ds_hdr_const(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned mtk_ds_hdr_ch_addr(
    input int channel,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned mtk_ds_hdr_code_addr(
    input int entry,
    input int high
  );
  import "DPI-C" function int unsigned mtk_ds_hdr_pend_addr(
    input int source,
    input int word
  );
  import "DPI-C" function int mtk_ds_hdr_reg_index(input string name);

  // ==========================================================================
  // Clock, reset and slot phase
  // ==========================================================================
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic [3:0] phase = 4'd15;
  int         seed;
  int         errors = 0;
  longint     cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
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
  wire  [ 3:0] cfg_rd_code;
  wire         cfg_wr_valid;
  wire  [ 6:0] cfg_wr_channel;
  wire         cfg_wr_enable;
  wire  [ 1:0] cfg_wr_rate;
  wire         clear_req_valid;
  wire  [ 6:0] clear_req_channel;
  wire  [ 6:0] act_rd_channel;
  logic        act_enable        [128];
  wire         act_rd_enable = act_enable[act_rd_channel];
  wire  [ 1:0] act_rd_rate = 2'd0;

  logic        st_valid = 1'b0;
  logic [ 6:0] st_channel = '0;
  logic        st_busy = 1'b0;
  logic        st_lock = 1'b0;
  logic        st_squelch = 1'b0;
  logic [ 7:0] st_rssi = '0;
  logic [15:0] st_freq = '0;

  logic [ 3:0] code_search_sel = '0;
  logic [ 3:0] code_track_sel = '0;
  wire  [63:0] code_search_chips;
  wire  [63:0] code_track_chips;
  logic        ts_valid = 1'b0;
  logic [ 6:0] ts_channel = '0;
  logic [ 1:0] ts_state = '0;
  logic [15:0] ts_phase = '0;
  logic        ts_nosync = 1'b0;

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
      .NUM_CHANNELS(N),
      .DS_MAP      (1)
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
      .cfg_rd_code         (cfg_rd_code),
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
      .code_search_sel     (code_search_sel),
      .code_track_sel      (code_track_sel),
      .code_search_chips   (code_search_chips),
      .code_track_chips    (code_track_chips),
      .ts_valid            (ts_valid),
      .ts_channel          (ts_channel),
      .ts_state            (ts_state),
      .ts_phase            (ts_phase),
      .ts_nosync           (ts_nosync),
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
  // Register model
  // ==========================================================================
  // Every access is served at its op cycle, so the model is updated at the
  // edge that ends that cycle, after the read word of the access is taken.
  logic   [31:0] m_cfg       [128];
  logic   [63:0] m_table     [16];
  logic   [ 7:0] m_gen       [16];
  logic   [ 7:0] m_tgen      [128];
  longint        m_nosync    [128];
  logic   [ 1:0] m_state     [128];
  logic   [15:0] m_phase     [128];
  logic   [26:0] m_status    [128];
  longint        m_crc       [128];
  longint        m_ovr       [128];
  longint        m_abt       [128][4];
  logic   [N-1:0] m_pend     [3];
  logic   [ 2:0] m_irq_enable;
  logic   [31:0] m_frames_out;
  logic   [31:0] m_frames_lost;

  // Held status strobes, written at phase 7 or 15, and tracking status,
  // written at phase 9
  logic   [33:0] st_queue    [$];
  bit            ts_held;
  logic   [ 6:0] ts_held_channel;
  logic   [18:0] ts_held_fields;

  // Read word of the last op and the clear requests due
  logic   [31:0] snap_rdata;
  bit            snap_err;
  int            clear_due   [longint];
  int            clears_seen [128];
  int            table_clears[128];
  bit            cfg_check;
  logic   [ 6:0] cfg_check_channel;
  logic   [31:0] cfg_check_word;

  function automatic longint saturate(longint value, longint limit);
    return value > limit ? limit : value;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = new_value[8*b+:8];
    return result;
  endfunction

  function automatic bit in_table(logic [15:0] addr);
    return addr >= TABLE_BASE && addr <= TABLE_LAST;
  endfunction

  function automatic logic [31:0] status_of(int c);
    logic [31:0] word = 0;
    word[0] = m_status[c][26];
    word[1] = m_status[c][25];
    word[3] = m_cfg[c][0] != act_enable[c];
    word[4] = act_enable[c];
    word[6:5] = m_state[c];
    word[15:8] = m_status[c][23:16];
    word[31:16] = m_status[c][15:0];
    return word;
  endfunction

  // Read word and error of an access, from the model as it stands
  task automatic model_read(input logic [15:0] addr, input bit write, output logic [31:0] word,
                            output bit err);
    int c = addr[11:5];
    bit channel_block = addr[15:12] == 4'h1 && c < N;
    bit read_only = 0;
    bit found = 1;
    word = 0;
    if (addr[1:0] != 0) begin
      found = 0;
    end else if (addr[15:12] == 4'h0) begin
      case (addr)
        16'h000: begin word = ID_VALUE; read_only = 1; end
        16'h004: begin word = VERSION_VALUE; read_only = 1; end
        16'h008: begin word = PARAM_VALUE; read_only = 1; end
        16'h00C: word = m_irq_enable;
        16'h010: begin word = {|m_pend[2], |m_pend[1], |m_pend[0]}; read_only = 1; end
        16'h014: begin word = {7'd0, frame_queue_level, 7'd0, in_fifo_level}; read_only = 1; end
        16'h018: begin word = m_frames_out; read_only = 1; end
        16'h01C: begin word = m_frames_lost; read_only = 1; end
        default: begin
          if (addr >= 16'h020 && addr < 16'h050) begin
            logic [127:0] bits = 0;
            bits[N-1:0] = m_pend[(addr - 16'h020) >> 4];
            word = bits[addr[3:2]*32+:32];
          end else if (in_table(addr)) begin
            word = m_table[addr[6:3]][addr[2]*32+:32];
          end else begin
            found = 0;
          end
        end
      endcase
    end else if (channel_block) begin
      case (addr[4:0])
        5'h00: word = m_cfg[c];
        5'h04: word = 0;
        5'h08: begin word = status_of(c); read_only = 1; end
        5'h0C: begin word = m_phase[c]; read_only = 1; end
        5'h10: word = saturate(m_crc[c], CNT_MAX);
        5'h14: word = saturate(m_ovr[c], CNT_MAX);
        5'h18: for (int r = 0; r < 4; r++) word[8*r+:8] = saturate(m_abt[c][r], ABT_MAX);
        default: word = saturate(m_nosync[c], CNT_MAX);
      endcase
    end else begin
      found = 0;
    end
    err = !found || (write && read_only);
    if (write || err) word = 0;
  endtask

  // Effect of a write at its op cycle
  task automatic model_write(input logic [15:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb);
    int c = addr[11:5];
    logic [31:0] ones = 0;
    for (int b = 0; b < 4; b++) if (strb[b]) ones[8*b+:8] = wdata[8*b+:8];
    if (addr[15:12] == 4'h0) begin
      if (addr == 16'h00C && strb[0]) m_irq_enable = wdata[2:0];
      if (addr >= 16'h020 && addr < 16'h050) begin
        logic [127:0] bits = 0;
        bits[addr[3:2]*32+:32] = ones;
        m_pend[(addr - 16'h020) >> 4] &= ~bits[N-1:0];
      end
      if (in_table(addr) && strb != 0) begin
        int e = addr[6:3];
        logic [31:0] half = m_table[e][addr[2]*32+:32];
        m_table[e][addr[2]*32+:32] = merge(half, wdata, strb);
        m_gen[e]++;
      end
    end else begin
      case (addr[4:0])
        5'h00: begin
          logic [31:0] old_value = m_cfg[c];
          logic [31:0] new_value = merge(old_value, wdata, strb) & CFG_MASK;
          m_cfg[c] = new_value;
          if (strb[0]) begin
            bit code_change = act_enable[c] && new_value[7:4] != old_value[7:4];
            bit enabling = !act_enable[c] && new_value[0];
            if (code_change || enabling) m_tgen[c] = m_gen[new_value[7:4]];
            if (code_change) clear_due[cycle+1] = c;
          end
        end
        5'h04: if (ones[0]) clear_due[cycle+1] = c;
        5'h10: if (ones[0]) m_crc[c] = 0;
        5'h14: if (ones[0]) m_ovr[c] = 0;
        5'h18: for (int r = 0; r < 4; r++) if (ones[8*r]) m_abt[c][r] = 0;
        5'h1C: if (ones[0]) m_nosync[c] = 0;
        default: ;
      endcase
    end
  endtask

  task automatic model_reset();
    for (int c = 0; c < 128; c++) begin
      m_cfg[c] = CFG_RESET;
      m_tgen[c] = 0;
      m_nosync[c] = 0;
      m_state[c] = 0;
      m_phase[c] = 0;
      m_status[c] = 0;
      m_crc[c] = 0;
      m_ovr[c] = 0;
      for (int r = 0; r < 4; r++) m_abt[c][r] = 0;
      act_enable[c] = 1'b0;
    end
    for (int e = 0; e < 16; e++) begin
      m_table[e] = 0;
      m_gen[e] = 0;
    end
    for (int s = 0; s < 3; s++) m_pend[s] = 0;
    m_irq_enable = 0;
    m_frames_out = 0;
    m_frames_lost = 0;
    st_queue.delete();
    ts_held = 0;
    clear_due.delete();
    cfg_check = 0;
  endtask

  wire op_cycle = rst_n && psel && penable && (phase == 5 || phase == 13);

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      model_reset();
    end else begin
      // Ports of this cycle against the model
      if (clear_req_valid !== clear_due.exists(cycle)) begin
        fail("clear_req_valid", clear_due.exists(cycle) ? clear_due[cycle] : clear_req_channel,
             clear_due.exists(cycle), clear_req_valid);
      end else if (clear_req_valid && clear_req_channel !== clear_due[cycle]) begin
        fail("clear_req_channel", clear_due[cycle], clear_due[cycle], clear_req_channel);
      end
      if (clear_req_valid) begin
        clears_seen[clear_req_channel]++;
        if (phase == 3) table_clears[clear_req_channel]++;
      end
      clear_due.delete(cycle);
      if (cfg_check) begin
        logic [31:0] word;
        word = {8'd0, cfg_rd_dot_run, cfg_rd_sync_err, cfg_rd_sq_level, cfg_rd_code,
                cfg_rd_crc_drop, cfg_rd_rate, cfg_rd_enable};
        if (word !== cfg_check_word) fail("slot configuration", cfg_check_channel, cfg_check_word, word);
        cfg_check = 0;
      end
      if (code_search_chips !== m_table[code_search_sel])
        fail("search chips", code_search_sel, m_table[code_search_sel], code_search_chips);
      if (code_track_chips !== m_table[code_track_sel])
        fail("tracking chips", code_track_sel, m_table[code_track_sel], code_track_chips);
      if (cfg_wr_valid && cfg_wr_rate !== 2'd0) fail("cfg_wr_rate", cfg_wr_channel, 0, cfg_wr_rate);
      if (cfg_wr_valid && cfg_wr_enable && !act_enable[cfg_wr_channel]) act_enable[cfg_wr_channel] = 1'b1;

      // APB op
      if (op_cycle) begin
        model_read(paddr, pwrite, snap_rdata, snap_err);
        if (pwrite && !snap_err) model_write(paddr, pwdata, pstrb);
      end

      // Slot configuration read, returned at phase 3
      if (cfg_rd_valid) begin
        int c;
        logic [3:0] code;
        c = cfg_rd_channel;
        code = m_cfg[c][7:4];
        cfg_check = 1;
        cfg_check_channel = cfg_rd_channel;
        cfg_check_word = m_cfg[c] & ~32'h6;
        if (m_tgen[c] != m_gen[code]) begin
          clear_due[cycle+1] = c;
          m_tgen[c] = m_gen[code];
        end
      end

      // Status refresh and tracking status
      if ((phase == 7 || phase == 15) && st_queue.size() != 0) begin
        logic [33:0] entry;
        entry = st_queue.pop_front();
        m_status[entry[33:27]] = entry[26:0];
      end
      if (st_valid) st_queue.push_back({st_channel, st_busy, st_lock, st_squelch, st_rssi, st_freq});
      if (phase == 9 && ts_held) begin
        m_state[ts_held_channel] = ts_held_fields[18:17];
        m_phase[ts_held_channel] = ts_held_fields[16:1];
        m_nosync[ts_held_channel] += ts_held_fields[0];
        ts_held = 0;
      end
      if (ts_valid) begin
        if (phase != 8) fail("bench ts_valid off phase 8", ts_channel, 8, phase);
        ts_held = 1;
        ts_held_channel = ts_channel;
        ts_held_fields = {ts_state, ts_phase, ts_nosync};
      end

      // Counters, pending bits and totals
      if (in_ovr_valid) m_ovr[in_ovr_channel]++;
      if (page_ovr_valid) m_ovr[page_ovr_channel]++;
      if (crc_fail_valid) m_crc[crc_fail_channel]++;
      if (abort_valid) m_abt[abort_channel][abort_reason]++;
      if (frame_queued_valid) m_pend[0][frame_queued_channel] = 1'b1;
      if (crc_fail_valid) m_pend[1][crc_fail_channel] = 1'b1;
      if (in_ovr_valid) m_pend[2][in_ovr_channel] = 1'b1;
      if (page_ovr_valid) m_pend[2][page_ovr_channel] = 1'b1;
      if (frame_sent_valid) m_frames_out++;
      if (frame_lost_valid) m_frames_lost++;
    end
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
    if (mtk_ds_hdr_const(name, value) == 0) begin
      errors++;
      $error("seed %0d: header constant %s missing", seed, name);
    end
    return value;
  endfunction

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

  // One transfer, setup phase in the current cycle. The completion cycle,
  // the read data and the error come from the model.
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
    if (rdata !== snap_rdata) fail($sformatf("read data of 0x%04h", addr), addr[11:5], snap_rdata, rdata);
    if (err !== snap_err) fail($sformatf("pslverr of 0x%04h", addr), addr[11:5], snap_err, err);
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] wdata, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, wdata, strb, rdata, err);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] rdata);
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, rdata, err);
  endtask

  // A read whose value is also stated by the case itself
  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected, string what,
                             int channel = -1);
    logic [31:0] rdata;
    rd(addr, rdata);
    if (rdata !== expected) fail($sformatf("%s at 0x%04h", what, addr), channel, expected, rdata);
  endtask

  function automatic logic [15:0] cfg_addr(int channel);
    return 16'(mtk_ds_hdr_ch_addr(channel, 'h00));
  endfunction

  function automatic logic [15:0] code_addr(int entry, int high);
    return 16'(mtk_ds_hdr_code_addr(entry, high));
  endfunction

  // Slot configuration read of one channel at phase 2, checked at phase 3
  task automatic slot_read(int channel);
    wait_phase(2);
    cfg_rd_valid   = 1'b1;
    cfg_rd_channel = channel[6:0];
    tick();
    cfg_rd_valid = 1'b0;
  endtask

  // Table clears of a channel raised by the next slot read
  task automatic expect_table_clear(int channel, int expected, string what);
    int count_before = table_clears[channel];
    slot_read(channel);
    tick();
    if (table_clears[channel] - count_before != expected) fail(what, channel, expected, table_clears[channel] - count_before);
  endtask

  task automatic pulse_ts(int channel, logic [1:0] state, logic [15:0] code_phase, bit nosync);
    wait_phase(8);
    ts_valid   = 1'b1;
    ts_channel = channel[6:0];
    ts_state   = state;
    ts_phase   = code_phase;
    ts_nosync  = nosync;
    tick();
    ts_valid = 1'b0;
  endtask

  task automatic pulse_status(int channel, logic [26:0] fields);
    wait_phase(10);
    st_valid = 1'b1;
    st_channel = channel[6:0];
    {st_busy, st_lock, st_squelch, st_rssi, st_freq} = fields;
    tick();
    st_valid = 1'b0;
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

  function automatic int unsigned reg_addr(int index, int channel);
    return reg_per_channel[index] ? mtk_ds_hdr_ch_addr(channel, reg_offset[index]) : reg_offset[index];
  endfunction

  function automatic int lookup(string name);
    int index = mtk_ds_hdr_reg_index(name);
    if (index < 0) begin
      errors++;
      $error("seed %0d: register %s missing from the header table", seed, name);
      index = 0;
    end
    return index;
  endfunction

  // Header constants against the datasheet values of the model
  task automatic check_header();
    if (hdr("MTK_DS_ID_VALUE") != ID_VALUE) fail("header ID", -1, ID_VALUE, hdr("MTK_DS_ID_VALUE"));
    if (hdr("MTK_DS_VERSION_VALUE") != VERSION_VALUE) fail("header VERSION", -1, VERSION_VALUE, hdr("MTK_DS_VERSION_VALUE"));
    if (hdr("MTK_DS_CFG_RESET") != CFG_RESET) fail("header CFG reset", -1, CFG_RESET, hdr("MTK_DS_CFG_RESET"));
    if (hdr("MTK_DS_REG_TABLE") != TABLE_BASE) fail("header table base", -1, TABLE_BASE, hdr("MTK_DS_REG_TABLE"));
    if (hdr("MTK_DS_CODES") != 16 || hdr("MTK_DS_CHIPS") != 64) fail("header code table size", -1, 16, hdr("MTK_DS_CODES"));
    if (reg_mask[lookup("CFG")] != CFG_MASK) fail("header CFG fields", -1, CFG_MASK, reg_mask[lookup("CFG")]);
    if (code_addr(15, 1) != TABLE_LAST) fail("header last table word", -1, TABLE_LAST, code_addr(15, 1));
    if (mtk_ds_hdr_ch_addr(N - 1, 'h1C) != 16'h1000 + 32 * (N - 1) + 16'h1C)
      fail("header channel address", N - 1, 16'h1000 + 32 * (N - 1) + 16'h1C, mtk_ds_hdr_ch_addr(N - 1, 'h1C));
    if (((PARAM_VALUE >> hdr("MTK_DS_PARAM_CODES_SHIFT")) & 'hFF) != 16 ||
        ((PARAM_VALUE >> hdr("MTK_DS_PARAM_CHIPS_SHIFT")) & 'hFF) != 64)
      fail("header PARAM fields", -1, PARAM_VALUE, hdr("MTK_DS_PARAM_CODES_SHIFT"));
    if (hdr("MTK_DS_STATUS_STATE_MASK") != 32'h60) fail("header STATE field", -1, 32'h60, hdr("MTK_DS_STATUS_STATE_MASK"));
    if (hdr("MTK_DS_STATE_FRAME") != 3) fail("header FRAME state", -1, 3, hdr("MTK_DS_STATE_FRAME"));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Every register of the header at its reset value, and the code table zero
  task automatic check_reset_values();
    logic [31:0] rdata;
    for (int i = 0; i < reg_count; i++) begin
      int unsigned expected = reg_offset[i] == 'h008 && !reg_per_channel[i] ? PARAM_VALUE : reg_reset[i];
      if (reg_per_channel[i]) begin
        for (int c = 0; c < N; c++) expect_read(reg_addr(i, c), expected, "reset value", c);
      end else begin
        expect_read(reg_addr(i, 0), expected, "reset value");
      end
    end
    for (int e = 0; e < 16; e++) begin
      expect_read(code_addr(e, 0), hdr("MTK_DS_CODE_RESET"), "code table after reset", e);
      expect_read(code_addr(e, 1), hdr("MTK_DS_CODE_RESET"), "code table after reset", e);
    end
  endtask

  // Access kind and field mask of every header register
  task automatic check_access_types();
    logic [31:0] rdata;
    for (int i = 0; i < reg_count; i++) begin
      int channel = reg_per_channel[i] ? $urandom_range(N - 1) : 0;
      int unsigned addr = reg_addr(i, channel);
      logic [31:0] previous;
      rd(addr, previous);
      case (reg_access[i])
        ACC_RO: begin
          wr(addr, ~previous);
          expect_read(addr, previous, "read-only register after refused write", channel);
        end
        ACC_RW: begin
          // ENABLE stays 0, so the write changes no channel state
          logic [31:0] value = reg_per_channel[i] ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
          wr(addr, value);
          expect_read(addr, value & reg_mask[i], "read-write register", channel);
          wr(addr, reg_reset[i]);
        end
        ACC_W1C: wr(addr, 32'hFFFF_FFFF);
        ACC_WO: expect_read(addr, 0, "write-only register", channel);
        ACC_RW1C: begin
          wr(addr, 32'hFFFF_FFFF);
          expect_read(addr, 0, "counter after clear", channel);
        end
        default: fail("access kind", channel, 0, reg_access[i]);
      endcase
    end
  endtask

  // Unmapped, unaligned and absent addresses, checked by the model
  task automatic check_unmapped();
    logic [31:0] rdata;
    for (int a = 0; a < 'h1000; a += 4) begin
      logic [31:0] word;
      bit err;
      model_read(a[15:0], 1'b0, word, err);
      if (err) begin
        rd(a[15:0], rdata);
        wr(a[15:0], 32'hFFFF_FFFF);
      end
    end
    for (int c = N; c < 128; c += (c < N + 4) ? 1 : 17) begin
      for (int off = 0; off < 32; off += 4) begin
        rd(16'h1000 + 32 * c + off, rdata);
        wr(16'h1000 + 32 * c + off, 32'h0000_0011);
      end
    end
    repeat (32) begin
      int unsigned addr = $urandom_range('hFFFF, 'h2000) & ~3;
      rd(addr[15:0], rdata);
      wr(addr[15:0], 32'hFFFF_FFFF);
    end
    for (int b = 1; b < 4; b++) begin
      rd(code_addr(3, 1) + b, rdata);
      wr(code_addr(3, 1) + b, 32'hFFFF_FFFF);
      rd(cfg_addr(0) + 16'h1C + b, rdata);
      wr(cfg_addr(0) + b, 32'h0000_0011);
    end
    expect_read(code_addr(3, 1), 0, "code table after refused writes", 3);
  endtask

  // CFG under every strobe mix on a disabled channel, no value refused
  task automatic check_cfg_strobes();
    int channel = $urandom_range(N - 1);
    logic [31:0] model = CFG_RESET;
    repeat (120) begin
      logic [31:0] value = $urandom & ~32'h1;
      logic [3:0] strb = $urandom;
      model = merge(model, value, strb) & CFG_MASK;
      wr(cfg_addr(channel), value, strb);
      expect_read(cfg_addr(channel), model, $sformatf("CFG after 0x%08h under %b", value, strb), channel);
      slot_read(channel);
    end
    wr(cfg_addr(channel), 32'hFFFF_FFF6);
    expect_read(cfg_addr(channel), 32'h00FF_FFF0, "CFG with RATE 3, accepted", channel);
    wr(cfg_addr(channel), CFG_RESET);
  endtask

  // Code table words under strobes, the generation and both read ports
  task automatic check_table();
    logic [63:0] model[16];
    for (int e = 0; e < 16; e++) model[e] = 0;
    repeat (200) begin
      int e = $urandom_range(15);
      int high = $urandom_range(1);
      logic [31:0] value = $urandom;
      logic [3:0] strb = $urandom;
      model[e][high*32+:32] = merge(model[e][high*32+:32], value, strb);
      wr(code_addr(e, high), value, strb);
      expect_read(code_addr(e, high), model[e][high*32+:32], "code word", e);
    end
    for (int e = 0; e < 16; e++) begin
      code_search_sel = e;
      code_track_sel  = 15 - e;
      tick();
      if (code_search_chips !== model[e]) fail("search port", e, model[e], code_search_chips);
      if (code_track_chips !== model[15-e]) fail("tracking port", 15 - e, model[15-e], code_track_chips);
    end
  endtask

  // Generation compare at the slot read and the clears of CFG writes
  task automatic check_generations();
    int channel = $urandom_range(N - 1);
    int other = (channel + 1) % N;
    int entry = $urandom_range(15);
    int entry2 = (entry + 5) % 16;
    int count_before;

    // Enable with CODE = entry loads the generation, so no table clear
    wr(code_addr(entry, 0), 32'h1234_5678);
    wr(cfg_addr(channel), CFG_RESET | 32'h1 | (entry << 4));
    if (act_enable[channel] !== 1'b1) fail("enable seen", channel, 1, act_enable[channel]);
    expect_table_clear(channel, 0, "table clear after an enable");

    // One write, one clear at phase 3 of the next slot read, none after
    wr(code_addr(entry, 1), 32'h0000_0001, 4'h1);
    expect_table_clear(channel, 1, "table clear after a write");
    expect_table_clear(channel, 0, "second read after a table clear");

    // Two writes before the read give one clear
    wr(code_addr(entry, 0), 32'hFFFF_FFFF);
    wr(code_addr(entry, 1), 32'hFFFF_FFFF);
    expect_table_clear(channel, 1, "two writes before one read");

    // All strobes low changes nothing
    wr(code_addr(entry, 0), 32'h0, 4'h0);
    expect_table_clear(channel, 0, "write with no strobe");

    // A write to another entry does not clear
    wr(code_addr(entry2, 0), 32'h5);
    expect_table_clear(channel, 0, "write to another entry");

    // CFG write changing neither CODE nor ENABLE keeps the pending clear
    wr(code_addr(entry, 0), 32'h7);
    wr(cfg_addr(channel), CFG_RESET | 32'h1 | (entry << 4) | 32'h0000_3000);
    expect_table_clear(channel, 1, "pending table clear after a plain CFG write");

    // CODE change clears at phase 6 or 14 and loads the generation of the
    // new entry, written before it
    wr(code_addr(entry2, 1), 32'h9);
    count_before = clears_seen[channel];
    wr(cfg_addr(channel), CFG_RESET | 32'h1 | (entry2 << 4));
    if (clears_seen[channel] != count_before + 1) fail("CODE change clear", channel, count_before + 1, clears_seen[channel]);
    expect_table_clear(channel, 0, "CODE change after a table write");

    // CODE change, then a write to the new entry before the beat: the read
    // raises its request, which meets the clearing commit
    wr(cfg_addr(channel), CFG_RESET | 32'h1 | (entry << 4));
    wr(code_addr(entry, 1), 32'hA);
    expect_table_clear(channel, 1, "table write after a CODE change");

    // Table write, then a CODE change away from it: no request
    wr(code_addr(entry, 1), 32'hB);
    wr(cfg_addr(channel), CFG_RESET | 32'h1 | (entry2 << 4));
    expect_table_clear(channel, 0, "table write before a CODE change away");

    // A CODE change on a disabled channel does not clear; its enable loads
    // the generation of the written entry
    act_enable[other] = 1'b0;
    wr(cfg_addr(other), CFG_RESET | (entry << 4));
    count_before = clears_seen[other];
    wr(cfg_addr(other), CFG_RESET | (entry2 << 4));
    if (clears_seen[other] != count_before) fail("CODE change of a disabled channel", other, count_before, clears_seen[other]);
    wr(code_addr(entry2, 0), 32'hC);
    wr(cfg_addr(other), CFG_RESET | 32'h1 | (entry << 4));
    if (clears_seen[other] != count_before) fail("CODE change with ENABLE 0 to 1", other, count_before, clears_seen[other]);
    expect_table_clear(other, 0, "enable with a new CODE");

    // CMD.CLEAR and a table write before the beat: the store raises both
    wr(code_addr(entry, 0), 32'hD);
    count_before = clears_seen[other];
    wr(mtk_ds_hdr_ch_addr(other, 'h04), 32'h1);
    if (clears_seen[other] != count_before + 1) fail("clear command", other, count_before + 1, clears_seen[other]);
    expect_table_clear(other, 1, "table write with a clear command");

    // 255 writes are seen, 256 wrap the generation
    repeat (255) wr(code_addr(entry, 0), 32'h1, 4'h1);
    expect_table_clear(other, 1, "255 writes");
    repeat (256) wr(code_addr(entry, 0), 32'h1, 4'h1);
    expect_table_clear(other, 0, "256 writes, the software rule");

    act_enable[channel] = 1'b0;
    act_enable[other] = 1'b0;
    wr(cfg_addr(channel), CFG_RESET);
    wr(cfg_addr(other), CFG_RESET);
  endtask

  // A table write at every phase against the slot read of one channel
  task automatic check_table_slot_order();
    int channel = $urandom_range(N - 1);
    int entry = $urandom_range(15);
    wr(cfg_addr(channel), CFG_RESET | 32'h1 | (entry << 4));
    slot_read(channel);
    for (int start = 0; start < 16; start++) begin
      int count_before = table_clears[channel];
      int op_offset = 1;
      int read_offset = 0;
      bit seen;
      wait_phase(start);
      while ((start + op_offset) % 16 != 5 && (start + op_offset) % 16 != 13) op_offset++;
      while ((start + read_offset) % 16 != 2) read_offset++;
      fork
        wr(code_addr(entry, 0), start);
        slot_read(channel);
      join
      idle(2);
      // An op at phase 13 of the slot before the read is seen by it, an op
      // at phase 5 of the read's slot by the next read
      seen = op_offset < read_offset;
      if (table_clears[channel] - count_before != int'(seen))
        fail($sformatf("table write set up at phase %0d against the read", start), channel, seen,
             table_clears[channel] - count_before);
      expect_table_clear(channel, int'(!seen), "read after the race");
    end
    act_enable[channel] = 1'b0;
    wr(cfg_addr(channel), CFG_RESET);
  endtask

  // STATE, PHASE and NOSYNC_CNT from the tracking status at phase 9
  task automatic check_tracking_status();
    int channel = $urandom_range(N - 1);
    logic [15:0] nosync_addr = 16'(mtk_ds_hdr_ch_addr(channel, 'h1C));
    logic [15:0] phase_addr = 16'(mtk_ds_hdr_ch_addr(channel, 'h0C));
    logic [15:0] status_addr = 16'(mtk_ds_hdr_ch_addr(channel, 'h08));
    logic [26:0] fields = $urandom;

    pulse_ts(channel, 2'd2, 16'hBEEF, 1'b1);
    pulse_status(channel, fields);
    idle(16);
    expect_read(phase_addr, 32'h0000_BEEF, "PHASE", channel);
    expect_read(nosync_addr, 1, "NOSYNC_CNT after one", channel);
    expect_read(status_addr, {fields[15:0], fields[23:16], 1'b0, 2'd2, act_enable[channel],
                              act_enable[channel] != m_cfg[channel][0], 1'b0, fields[25], fields[26]},
                "STATUS", channel);
    repeat (5) pulse_ts(channel, 2'd0, 16'h0, 1'b1);
    pulse_ts(channel, 2'd1, 16'h0102, 1'b0);
    idle(16);
    expect_read(nosync_addr, 6, "NOSYNC_CNT after six", channel);
    expect_read(status_addr, status_of(channel), "STATUS with PULL_IN", channel);

    // Increment at phase 9 against a clear at phase 5 and at phase 13 of
    // the same slot
    wait_phase(3);
    fork
      wr(nosync_addr, 32'h1, 4'h1);
      pulse_ts(channel, 2'd0, 16'h0, 1'b1);
    join
    expect_read(nosync_addr, 1, "NOSYNC_CNT, clear at phase 5 before the increment", channel);
    wait_phase(7);
    fork
      pulse_ts(channel, 2'd0, 16'h0, 1'b1);
      begin
        wait_phase(11);
        wr(nosync_addr, 32'h1, 4'h1);
      end
    join
    expect_read(nosync_addr, 0, "NOSYNC_CNT, clear at phase 13 after the increment", channel);

    // Clear only by bit 0 under strobe 0
    pulse_ts(channel, 2'd0, 16'h0, 1'b1);
    wr(nosync_addr, 32'h1, 4'hE);
    wr(nosync_addr, 32'hFFFF_FFFE, 4'hF);
    expect_read(nosync_addr, 1, "NOSYNC_CNT after writes that do not clear", channel);

    // Saturation at 0xFFFF
    for (int k = 0; k < 65540; k++) begin
      wait_phase(8);
      ts_valid   = 1'b1;
      ts_channel = channel[6:0];
      ts_nosync  = 1'b1;
      tick();
      ts_valid = 1'b0;
    end
    idle(16);
    expect_read(nosync_addr, 32'hFFFF, "NOSYNC_CNT saturated", channel);
    wr(nosync_addr, 32'h1, 4'h1);
    expect_read(nosync_addr, 0, "NOSYNC_CNT cleared", channel);
  endtask

  // Mixed traffic on a few entries and channels, every read and request
  // checked by the model
  task automatic random_traffic(int accesses);
    bit stop = 0;
    int span = (N < 6) ? N : 6;
    fork
      begin
        while (!stop) begin
          code_search_sel = $urandom_range(3);
          code_track_sel = $urandom_range(3);
          if (phase == 4'd2 && $urandom_range(2) == 0) begin
            cfg_rd_valid   = 1'b1;
            cfg_rd_channel = $urandom_range(span - 1);
          end else begin
            cfg_rd_valid = 1'b0;
          end
          ts_valid = phase == 4'd8 && $urandom_range(2) == 0;
          ts_channel = $urandom_range(span - 1);
          ts_state = $urandom;
          ts_phase = $urandom;
          ts_nosync = $urandom;
          st_valid = phase == 4'd10 && $urandom_range(2) == 0;
          st_channel = $urandom_range(span - 1);
          {st_busy, st_lock, st_squelch, st_rssi, st_freq} = $urandom;
          in_ovr_valid = phase != 4'd2 && $urandom_range(7) == 0;
          in_ovr_channel = $urandom_range(span - 1);
          crc_fail_valid = phase == 4'd1 && $urandom_range(3) == 0;
          crc_fail_channel = $urandom_range(span - 1);
          frame_queued_valid = $urandom_range(15) == 0;
          frame_queued_channel = $urandom_range(span - 1);
          tick();
        end
        cfg_rd_valid = 1'b0;
        ts_valid = 1'b0;
        st_valid = 1'b0;
        in_ovr_valid = 1'b0;
        crc_fail_valid = 1'b0;
        frame_queued_valid = 1'b0;
      end
      begin
        for (int k = 0; k < accesses; k++) begin
          int c = $urandom_range(span - 1);
          int pick = $urandom_range(99);
          logic [31:0] rdata;
          idle($urandom_range(3));
          if (pick < 25) begin
            wr(code_addr($urandom_range(3), $urandom_range(1)), $urandom, $urandom);
          end else if (pick < 45) begin
            wr(cfg_addr(c), $urandom & 32'hFFFF_FF3F, $urandom_range(3) == 0 ? 4'($urandom) : 4'hF);
          end else if (pick < 50) begin
            wr(16'(mtk_ds_hdr_ch_addr(c, 'h04)), $urandom, $urandom);
          end else if (pick < 55) begin
            wr(16'(mtk_ds_hdr_ch_addr(c, 'h10 + 4 * $urandom_range(3))), $urandom, $urandom);
          end else if (pick < 58) begin
            // The context engine's commit of a disable
            if (!m_cfg[c][0]) act_enable[c] = 1'b0;
          end else if (pick < 80) begin
            rd(16'(mtk_ds_hdr_ch_addr(c, 4 * $urandom_range(7))), rdata);
          end else begin
            rd(code_addr($urandom_range(3), $urandom_range(1)), rdata);
          end
        end
        stop = 1;
      end
    join
    idle(32);
  endtask

  // A transfer held through a reset completes at phase 7 after it
  task automatic reset_with_held_write(input logic [15:0] addr, input logic [31:0] value,
                                       input int reset_cycles);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = value;
    pstrb   = 4'hF;
    tick();
    penable = 1'b1;
    idle($urandom_range(8));
    rst_n = 1'b0;
    for (int k = 0; k < reset_cycles; k++) begin
      tick();
      if (pready !== 1'b0) fail("pready during reset", -1, 0, pready);
      if (clear_req_valid !== 1'b0) fail("clear request during reset", -1, 0, clear_req_valid);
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
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] rdata;
    seed = $get_initial_random_seed();
    reg_count = mtk_ds_hdr_reg_count();
    for (int i = 0; i < reg_count; i++)
      mtk_ds_hdr_reg(i, reg_offset[i], reg_access[i], reg_reset[i], reg_mask[i], reg_per_channel[i]);
    check_header();

    // Held transfer across the first reset
    tick();
    reset_with_held_write(code_addr(2, 1), 32'hCAFE_F00D, 5);
    expect_read(code_addr(2, 1), 32'hCAFE_F00D, "code word written by the transfer held in reset", 2);
    wr(code_addr(2, 1), 32'h0);

    check_reset_values();
    check_access_types();
    check_unmapped();
    check_cfg_strobes();
    check_table();
    check_generations();
    check_table_slot_order();
    check_tracking_status();
    random_traffic(N < 8 ? 1500 : 3000);

    // Reset in mid-traffic with a table entry in use and a clear pending
    wr(cfg_addr(0), CFG_RESET | 32'h1 | (4 << 4));
    wr(code_addr(4, 0), 32'h1111_2222);
    pulse_ts(0, 2'd3, 16'h4444, 1'b1);
    reset_with_held_write(cfg_addr(N - 1), 32'h0000_2871, 3);
    for (int e = 0; e < 16; e++) expect_read(code_addr(e, 0), 0, "code table after reset", e);
    expect_read(cfg_addr(0), CFG_RESET, "CFG after reset");
    expect_read(16'(mtk_ds_hdr_ch_addr(0, 'h1C)), 0, "NOSYNC_CNT after reset");
    expect_read(16'(mtk_ds_hdr_ch_addr(0, 'h08)), 0, "STATUS after reset");
    expect_read(cfg_addr(N - 1), 32'h0000_2871, "CFG written by the held transfer", N - 1);
    expect_table_clear(0, 0, "slot read after reset");
    expect_table_clear(N - 1, 0, "slot read of the channel enabled after reset");

    // A fresh access whose setup phase is the first cycle after reset
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    tick();
    rd(16'h0000, rdata);
    if (rdata !== ID_VALUE) fail("ID read right after reset", -1, ID_VALUE, rdata);

    idle(4);
    $display("table clears %0d, requests %0d", table_clears.sum(), clears_seen.sum());
    if (errors != 0) $fatal(1, "seed %0d: %0d errors", seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_ds_regs_full;
  tb_ds_regs #(.NUM_CHANNELS(128)) u_tb ();
endmodule

module tb_ds_regs_mid;
  tb_ds_regs #(.NUM_CHANNELS(32)) u_tb ();
endmodule

module tb_ds_regs_small;
  tb_ds_regs #(.NUM_CHANNELS(4)) u_tb ();
endmodule
