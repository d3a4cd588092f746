// ============================================================================
// mtk_regs.v : APB4 register file, counters and interrupts
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_regs #(
    parameter NUM_CHANNELS = 128,
    parameter DS_MAP       = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`MTK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    // Protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    input  wire                   cfg_rd_valid,
    input  wire [  `MTK_CH_W-1:0] cfg_rd_channel,
    output wire                   cfg_rd_enable,
    output wire [`MTK_RATE_W-1:0] cfg_rd_rate,
    output wire                   cfg_rd_crc_drop,
    output wire [            7:0] cfg_rd_sq_level,
    output wire [            3:0] cfg_rd_sync_err,
    output wire [            3:0] cfg_rd_dot_run,
    output wire [            3:0] cfg_rd_code,
    output wire                   cfg_wr_valid,
    output wire [  `MTK_CH_W-1:0] cfg_wr_channel,
    output wire                   cfg_wr_enable,
    output wire [`MTK_RATE_W-1:0] cfg_wr_rate,
    output wire                   clear_req_valid,
    output wire [  `MTK_CH_W-1:0] clear_req_channel,
    output wire [  `MTK_CH_W-1:0] act_rd_channel,
    input  wire                   act_rd_enable,
    input  wire [`MTK_RATE_W-1:0] act_rd_rate,

    input wire                   st_valid,
    input wire [  `MTK_CH_W-1:0] st_channel,
    input wire                   st_busy,
    input wire                   st_lock,
    input wire                   st_squelch,
    input wire [`MTK_RSSI_W-1:0] st_rssi,
    input wire [`MTK_FREQ_W-1:0] st_freq,

    // Code table read ports and tracking status, DS map only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `MTK_DS_CODE_SEL_W-1:0] code_search_sel,
    input  wire [   `MTK_DS_CODE_SEL_W-1:0] code_track_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [       `MTK_DS_CHIPS-1:0] code_search_chips,
    output wire [       `MTK_DS_CHIPS-1:0] code_track_chips,
    input  wire                            ts_valid,
    input  wire [            `MTK_CH_W-1:0] ts_channel,
    input  wire [      `MTK_DS_STATE_W-1:0] ts_state,
    input  wire [`MTK_DS_CODE_PHASE_W-1:0] ts_phase,
    input  wire                            ts_nosync,

    input wire                    in_ovr_valid,
    input wire [   `MTK_CH_W-1:0] in_ovr_channel,
    input wire                    page_ovr_valid,
    input wire [   `MTK_CH_W-1:0] page_ovr_channel,
    input wire                    crc_fail_valid,
    input wire [   `MTK_CH_W-1:0] crc_fail_channel,
    input wire                    abort_valid,
    input wire [   `MTK_CH_W-1:0] abort_channel,
    input wire [`MTK_ABORT_W-1:0] abort_reason,
    input wire                    frame_queued_valid,
    input wire [   `MTK_CH_W-1:0] frame_queued_channel,
    input wire                    frame_sent_valid,
    input wire                    frame_lost_valid,

    input wire [`MTK_FIFO_LEVEL_W-1:0] in_fifo_level,
    input wire [`MTK_FIFO_LEVEL_W-1:0] frame_queue_level,

    output wire irq
);

  localparam N = NUM_CHANNELS;
  localparam DS = (DS_MAP != 0);
  localparam MAX_CHANNELS = 1 << `MTK_CH_W;
  localparam CODES = `MTK_DS_CODES;
  localparam CHIPS = `MTK_DS_CHIPS;
  localparam TGEN_W = `MTK_DS_TGEN_W;

  localparam [3:0] PAGE_GLOBAL = 4'h0;
  localparam [3:0] PAGE_CHANNEL = 4'h1;
  localparam [`MTK_APB_ADDR_W-1:0] REG_FRAME_PEND = `MTK_REG_FRAME_PEND;
  localparam [`MTK_APB_ADDR_W-1:0] REG_CRC_PEND = `MTK_REG_CRC_PEND;
  localparam [`MTK_APB_ADDR_W-1:0] REG_OVR_PEND = `MTK_REG_OVR_PEND;
  localparam [7:0] PARAM_CHANNELS = N;
  localparam [7:0] PARAM_CODES = CODES;
  localparam [7:0] PARAM_CHIPS = CHIPS;
  localparam [31:0] ID_VALUE = DS ? `MTK_DS_ID_VALUE : `MTK_ID_VALUE;
  localparam [31:0] VERSION_VALUE = DS ? `MTK_DS_VERSION_VALUE : `MTK_VERSION_VALUE;
  localparam [31:0] PARAM_VALUE = DS ? {8'd0, PARAM_CHIPS, PARAM_CODES, PARAM_CHANNELS} : N;
  localparam [`MTK_APB_ADDR_W-1:0] REG_TABLE = `MTK_DS_REG_TABLE;
  localparam [4:0] REG_CH_PHASE = `MTK_DS_REG_CH_PHASE;
  localparam [4:0] REG_CH_NOSYNC = `MTK_DS_REG_CH_NOSYNC;

  // ==========================================================================
  // Transfer registers
  // ==========================================================================
  // Loaded in every cycle of psel. The protocol keeps the transfer stable
  // until it completes, so they hold it from the first cycle of the access
  // phase, and from the first cycle after a reset that the transfer waited in.
  reg                       write_reg;
  reg [`MTK_APB_ADDR_W-1:0] addr_reg;
  reg [               31:0] wdata_reg;
  reg [                3:0] wstrb_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
      addr_reg  <= {`MTK_APB_ADDR_W{1'b0}};
      wdata_reg <= 32'd0;
      wstrb_reg <= 4'd0;
    end else if (s_apb_psel) begin
      write_reg <= s_apb_pwrite;
      addr_reg  <= s_apb_paddr;
      wdata_reg <= s_apb_pwdata;
      wstrb_reg <= s_apb_pstrb;
    end
  end

  wire access = s_apb_psel && s_apb_penable && rst_n;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire aligned = (addr_reg[1:0] == 2'b00);
  wire global_page = (addr_reg[15:12] == PAGE_GLOBAL) && aligned;
  wire channel_page = (addr_reg[15:12] == PAGE_CHANNEL) && aligned;
  wire [1:0] pend_word = addr_reg[3:2];

  wire sel_id = aligned && (addr_reg == `MTK_REG_ID);
  wire sel_version = aligned && (addr_reg == `MTK_REG_VERSION);
  wire sel_param = aligned && (addr_reg == `MTK_REG_PARAM);
  wire sel_irq_enable = aligned && (addr_reg == `MTK_REG_IRQ_ENABLE);
  wire sel_irq_status = aligned && (addr_reg == `MTK_REG_IRQ_STATUS);
  wire sel_levels = aligned && (addr_reg == `MTK_REG_LEVELS);
  wire sel_frames_out = aligned && (addr_reg == `MTK_REG_FRAMES_OUT);
  wire sel_frames_lost = aligned && (addr_reg == `MTK_REG_FRAMES_LOST);
  wire sel_frame_pend = global_page && (addr_reg[11:4] == REG_FRAME_PEND[11:4]);
  wire sel_crc_pend = global_page && (addr_reg[11:4] == REG_CRC_PEND[11:4]);
  wire sel_ovr_pend = global_page && (addr_reg[11:4] == REG_OVR_PEND[11:4]);

  // Channel block, unmapped for channel numbers of NUM_CHANNELS and above
  wire [`MTK_CH_W-1:0] addr_channel = addr_reg[11:5];
  wire [4:0] addr_offset = addr_reg[4:0];
  wire channel_present = ({1'b0, addr_channel} < N[`MTK_CH_W:0]);
  wire channel_block = channel_page && channel_present;

  wire sel_cfg = channel_block && (addr_offset == `MTK_REG_CH_CFG);
  wire sel_cmd = channel_block && (addr_offset == `MTK_REG_CH_CMD);
  wire sel_status = channel_block && (addr_offset == `MTK_REG_CH_STATUS);
  wire sel_crc_cnt = channel_block && (addr_offset == `MTK_REG_CH_CRC_CNT);
  wire sel_ovr_cnt = channel_block && (addr_offset == `MTK_REG_CH_OVR_CNT);
  wire sel_abt_cnt = channel_block && (addr_offset == `MTK_REG_CH_ABT_CNT);
  wire sel_phase = DS && channel_block && (addr_offset == REG_CH_PHASE);
  wire sel_nosync = DS && channel_block && (addr_offset == REG_CH_NOSYNC);
  wire sel_row = sel_cfg || sel_status || sel_crc_cnt || sel_ovr_cnt || sel_abt_cnt ||
      sel_phase || sel_nosync;

  // Code table, two words per entry from 0x800 to 0x87C
  wire sel_table = DS && global_page && (addr_reg[11:7] == REG_TABLE[11:7]);
  // Read by the DS map only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_DS_CODE_SEL_W-1:0] table_entry = addr_reg[6:3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire table_high = addr_reg[2];

  wire mapped = sel_id || sel_version || sel_param || sel_irq_enable || sel_irq_status ||
      sel_levels || sel_frames_out || sel_frames_lost || sel_frame_pend || sel_crc_pend ||
      sel_ovr_pend || sel_row || sel_cmd || sel_table;
  wire read_only = sel_id || sel_version || sel_param || sel_irq_status || sel_levels ||
      sel_frames_out || sel_frames_lost || sel_status || sel_phase;
  // The DS map refuses no CFG value
  wire bad_rate = !DS && sel_cfg && wstrb_reg[0] && (wdata_reg[`MTK_CFG_RATE] == 2'd3);
  wire error = !mapped || (write_reg && (read_only || bad_rate));
  wire write_ok = write_reg && !error;

  // Written bits, each under its byte strobe
  wire [31:0] strobe_bits = {
    {8{wstrb_reg[3]}}, {8{wstrb_reg[2]}}, {8{wstrb_reg[1]}}, {8{wstrb_reg[0]}}
  };
  wire [31:0] ones_written = wdata_reg & strobe_bits;

  // ==========================================================================
  // Register store
  // ==========================================================================
  wire                      apb_op;
  wire [              31:0] row_rdata;
  wire                      store_clear_valid;
  wire [     `MTK_CH_W-1:0] store_clear_channel;
  wire [CODES*TGEN_W-1:0] code_gen;

  mtk_regs_store #(
      .NUM_CHANNELS(N),
      .DS_MAP      (DS_MAP)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_access      (access),
      .apb_row         (sel_row && !error),
      .apb_channel     (addr_channel),
      .apb_write       (write_ok),
      .apb_sel_cfg     (sel_cfg),
      .apb_sel_status  (sel_status),
      .apb_sel_crc_cnt (sel_crc_cnt),
      .apb_sel_ovr_cnt (sel_ovr_cnt),
      .apb_sel_abt_cnt (sel_abt_cnt),
      .apb_sel_phase   (sel_phase),
      .apb_sel_nosync  (sel_nosync),
      .apb_wdata       (wdata_reg),
      .apb_wstrb       (wstrb_reg),
      .apb_op          (apb_op),
      .apb_rdata       (row_rdata),
      .cfg_rd_valid    (cfg_rd_valid),
      .cfg_rd_channel  (cfg_rd_channel),
      .cfg_rd_enable   (cfg_rd_enable),
      .cfg_rd_rate     (cfg_rd_rate),
      .cfg_rd_crc_drop (cfg_rd_crc_drop),
      .cfg_rd_sq_level (cfg_rd_sq_level),
      .cfg_rd_sync_err (cfg_rd_sync_err),
      .cfg_rd_dot_run  (cfg_rd_dot_run),
      .cfg_rd_code     (cfg_rd_code),
      .cfg_wr_valid    (cfg_wr_valid),
      .cfg_wr_channel  (cfg_wr_channel),
      .cfg_wr_enable   (cfg_wr_enable),
      .cfg_wr_rate     (cfg_wr_rate),
      .act_rd_channel  (act_rd_channel),
      .act_rd_enable   (act_rd_enable),
      .act_rd_rate     (act_rd_rate),
      .clear_valid     (store_clear_valid),
      .clear_channel   (store_clear_channel),
      .code_gen        (code_gen),
      .st_valid        (st_valid),
      .st_channel      (st_channel),
      .st_busy         (st_busy),
      .st_lock         (st_lock),
      .st_squelch      (st_squelch),
      .st_rssi         (st_rssi),
      .st_freq         (st_freq),
      .ts_valid        (ts_valid),
      .ts_channel      (ts_channel),
      .ts_state        (ts_state),
      .ts_phase        (ts_phase),
      .ts_nosync       (ts_nosync),
      .in_ovr_valid    (in_ovr_valid),
      .in_ovr_channel  (in_ovr_channel),
      .page_ovr_valid  (page_ovr_valid),
      .page_ovr_channel(page_ovr_channel),
      .crc_fail_valid  (crc_fail_valid),
      .crc_fail_channel(crc_fail_channel),
      .abort_valid     (abort_valid),
      .abort_channel   (abort_channel),
      .abort_reason    (abort_reason)
  );

  wire write_op = apb_op && write_ok;

  // ==========================================================================
  // Clear command
  // ==========================================================================
  reg                 clear_req_valid_reg;
  reg [`MTK_CH_W-1:0] clear_req_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_req_valid_reg   <= 1'b0;
      clear_req_channel_reg <= {`MTK_CH_W{1'b0}};
    end else begin
      clear_req_valid_reg <= write_op && sel_cmd && ones_written[0];
      if (write_op && sel_cmd) begin
        clear_req_channel_reg <= addr_channel;
      end
    end
  end

  // A CMD.CLEAR and a request of the store never fall in one cycle
  assign clear_req_valid   = clear_req_valid_reg || store_clear_valid;
  assign clear_req_channel = store_clear_valid ? store_clear_channel : clear_req_channel_reg;

  // ==========================================================================
  // Code table and write generations
  // ==========================================================================
  wire [CHIPS-1:0] table_word;

  generate
    if (DS) begin : g_table
      reg  [ CHIPS-1:0] chips_reg[0:CODES-1];
      reg  [TGEN_W-1:0] gen_reg  [0:CODES-1];

      // Write of one 32-bit half under its byte strobes, from the cycle after
      // the op
      wire [      63:0] half_strobes = table_high ? {strobe_bits, 32'd0} : {32'd0, strobe_bits};
      wire [      63:0] half_data = {wdata_reg, wdata_reg};
      wire              table_write = write_op && sel_table && (wstrb_reg != 4'd0);

      genvar e;
      for (e = 0; e < CODES; e = e + 1) begin : g_entry
        always @(posedge clk) begin
          if (!rst_n) begin
            chips_reg[e] <= {CHIPS{1'b0}};
            gen_reg[e]   <= {TGEN_W{1'b0}};
          end else if (table_write && (table_entry == e)) begin
            chips_reg[e] <= (chips_reg[e] & ~half_strobes) | (half_data & half_strobes);
            gen_reg[e]   <= gen_reg[e] + 1'b1;
          end
        end

        assign code_gen[e*TGEN_W+:TGEN_W] = gen_reg[e];
      end

      assign table_word        = chips_reg[table_entry];
      assign code_search_chips = chips_reg[code_search_sel];
      assign code_track_chips  = chips_reg[code_track_sel];
    end else begin : g_no_table
      assign table_word        = {CHIPS{1'b0}};
      assign code_gen          = {(CODES * TGEN_W) {1'b0}};
      assign code_search_chips = {CHIPS{1'b0}};
      assign code_track_chips  = {CHIPS{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Interrupt pending bits
  // ==========================================================================
  reg [N-1:0] frame_pend_reg;
  reg [N-1:0] crc_pend_reg;
  reg [N-1:0] ovr_pend_reg;

  // Decoded over all channel numbers; only the low NUM_CHANNELS bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_CHANNELS-1:0] one = {{(MAX_CHANNELS - 1) {1'b0}}, 1'b1};
  wire [MAX_CHANNELS-1:0] frame_event = frame_queued_valid ? (one << frame_queued_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] crc_event = crc_fail_valid ? (one << crc_fail_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] in_ovr_event = in_ovr_valid ? (one << in_ovr_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] page_ovr_event = page_ovr_valid ? (one << page_ovr_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] ovr_event = in_ovr_event | page_ovr_event;
  wire [MAX_CHANNELS-1:0] pend_clear = {{(MAX_CHANNELS - 32) {1'b0}}, ones_written} << {pend_word, 5'd0};
  wire [MAX_CHANNELS-1:0] frame_pend_clear = (write_op && sel_frame_pend) ? pend_clear : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] crc_pend_clear = (write_op && sel_crc_pend) ? pend_clear : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] ovr_pend_clear = (write_op && sel_ovr_pend) ? pend_clear : {MAX_CHANNELS{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_pend_reg <= {N{1'b0}};
      crc_pend_reg   <= {N{1'b0}};
      ovr_pend_reg   <= {N{1'b0}};
    end else begin
      frame_pend_reg <= (frame_pend_reg & ~frame_pend_clear[N-1:0]) | frame_event[N-1:0];
      crc_pend_reg   <= (crc_pend_reg & ~crc_pend_clear[N-1:0]) | crc_event[N-1:0];
      ovr_pend_reg   <= (ovr_pend_reg & ~ovr_pend_clear[N-1:0]) | ovr_event[N-1:0];
    end
  end

  reg  [`MTK_IRQ_W-1:0] irq_enable_reg;
  reg                   irq_reg;
  wire [`MTK_IRQ_W-1:0] irq_status;

  assign irq_status[`MTK_IRQ_FRAME] = |frame_pend_reg;
  assign irq_status[`MTK_IRQ_CRC]   = |crc_pend_reg;
  assign irq_status[`MTK_IRQ_OVR]   = |ovr_pend_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= {`MTK_IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      if (write_op && sel_irq_enable && wstrb_reg[0]) begin
        irq_enable_reg <= wdata_reg[`MTK_IRQ_W-1:0];
      end
      irq_reg <= |(irq_status & irq_enable_reg);
    end
  end

  assign irq = irq_reg && rst_n;

  // ==========================================================================
  // Frame totals
  // ==========================================================================
  reg [31:0] frames_out_reg;
  reg [31:0] frames_lost_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frames_out_reg  <= 32'd0;
      frames_lost_reg <= 32'd0;
    end else begin
      frames_out_reg  <= frames_out_reg + {31'd0, frame_sent_valid};
      frames_lost_reg <= frames_lost_reg + {31'd0, frame_lost_valid};
    end
  end

  // ==========================================================================
  // Global read word, op cycle
  // ==========================================================================
  wire [MAX_CHANNELS-1:0] frame_pend_all = {{(MAX_CHANNELS - N) {1'b0}}, frame_pend_reg};
  wire [MAX_CHANNELS-1:0] crc_pend_all = {{(MAX_CHANNELS - N) {1'b0}}, crc_pend_reg};
  wire [MAX_CHANNELS-1:0] ovr_pend_all = {{(MAX_CHANNELS - N) {1'b0}}, ovr_pend_reg};

  reg [31:0] global_word;

  always @(*) begin
    global_word = 32'd0;
    if (sel_id) begin
      global_word = ID_VALUE;
    end
    if (sel_version) begin
      global_word = VERSION_VALUE;
    end
    if (sel_param) begin
      global_word = PARAM_VALUE;
    end
    if (sel_irq_enable) begin
      global_word = {{(32 - `MTK_IRQ_W) {1'b0}}, irq_enable_reg};
    end
    if (sel_irq_status) begin
      global_word = {{(32 - `MTK_IRQ_W) {1'b0}}, irq_status};
    end
    if (sel_levels) begin
      global_word = {7'd0, frame_queue_level, 7'd0, in_fifo_level};
    end
    if (sel_frames_out) begin
      global_word = frames_out_reg;
    end
    if (sel_frames_lost) begin
      global_word = frames_lost_reg;
    end
    if (sel_frame_pend) begin
      global_word = frame_pend_all[pend_word*32+:32];
    end
    if (sel_crc_pend) begin
      global_word = crc_pend_all[pend_word*32+:32];
    end
    if (sel_ovr_pend) begin
      global_word = ovr_pend_all[pend_word*32+:32];
    end
    if (sel_table) begin
      global_word = table_high ? table_word[63:32] : table_word[31:0];
    end
  end

  // ==========================================================================
  // Completion, R + 2
  // ==========================================================================
  reg        merge_reg;
  reg        done_reg;
  reg [31:0] global_word_reg;
  reg [31:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_reg       <= 1'b0;
      done_reg        <= 1'b0;
      global_word_reg <= 32'd0;
      rdata_reg       <= 32'd0;
    end else begin
      merge_reg <= apb_op;
      done_reg  <= merge_reg;
      if (apb_op) begin
        global_word_reg <= global_word;
      end
      if (merge_reg) begin
        rdata_reg <= (write_reg || error) ? 32'd0 : sel_row ? row_rdata : global_word_reg;
      end
    end
  end

  assign s_apb_pready  = done_reg && rst_n;
  assign s_apb_pslverr = s_apb_pready && error;
  assign s_apb_prdata  = s_apb_pready ? rdata_reg : 32'd0;

endmodule
