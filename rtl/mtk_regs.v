// ============================================================================
// mtk_regs.v : APB4 register file, counters and interrupts
// ============================================================================
`include "mtk_defs.vh"

module mtk_regs #(
    parameter NUM_CHANNELS = 128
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

    output wire [            NUM_CHANNELS-1:0] cfg_enable,
    output wire [NUM_CHANNELS*`MTK_RATE_W-1:0] cfg_rate,
    output wire [            NUM_CHANNELS-1:0] cfg_crc_drop,
    output wire [          NUM_CHANNELS*8-1:0] cfg_sq_level,
    output wire [          NUM_CHANNELS*4-1:0] cfg_sync_err,
    output wire [          NUM_CHANNELS*4-1:0] cfg_dot_run,
    output wire                                clear_req_valid,
    output wire [               `MTK_CH_W-1:0] clear_req_channel,
    input  wire [            NUM_CHANNELS-1:0] act_enable,
    input  wire [NUM_CHANNELS*`MTK_RATE_W-1:0] act_rate,

    input wire                   st_valid,
    input wire [  `MTK_CH_W-1:0] st_channel,
    input wire                   st_busy,
    input wire                   st_lock,
    input wire                   st_squelch,
    input wire [`MTK_RSSI_W-1:0] st_rssi,
    input wire [`MTK_FREQ_W-1:0] st_freq,

    input wire                 in_ovr_valid,
    input wire [`MTK_CH_W-1:0] in_ovr_channel,
    input wire                 page_ovr_valid,
    input wire [`MTK_CH_W-1:0] page_ovr_channel,
    input wire                 crc_fail_valid,
    input wire [`MTK_CH_W-1:0] crc_fail_channel,
    input wire                 abort_valid,
    input wire [`MTK_CH_W-1:0] abort_channel,
    input wire                 frame_queued_valid,
    input wire [`MTK_CH_W-1:0] frame_queued_channel,
    input wire                 frame_sent_valid,
    input wire                 frame_lost_valid,

    input wire [`MTK_FIFO_LEVEL_W-1:0] in_fifo_level,
    input wire [`MTK_FIFO_LEVEL_W-1:0] frame_queue_level,

    output wire irq
);

  localparam N = NUM_CHANNELS;
  localparam CH_IDX_W = $clog2(N);
  localparam MAX_CHANNELS = 1 << `MTK_CH_W;
  localparam CNT_W = `MTK_CNT_W;

  localparam [3:0] PAGE_GLOBAL = 4'h0;
  localparam [3:0] PAGE_CHANNEL = 4'h1;
  localparam [`MTK_APB_ADDR_W-1:0] REG_FRAME_PEND = `MTK_REG_FRAME_PEND;
  localparam [`MTK_APB_ADDR_W-1:0] REG_CRC_PEND = `MTK_REG_CRC_PEND;
  localparam [`MTK_APB_ADDR_W-1:0] REG_OVR_PEND = `MTK_REG_OVR_PEND;
  localparam [31:0] PARAM_VALUE = N;

  // ==========================================================================
  // Transfer control
  // ==========================================================================
  // Ready rises in the first cycle after reset, so a transfer started during
  // reset waits in its access phase.
  reg ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
    end
  end

  // Gated by the reset itself as well, so a reset that arrives during an access
  // holds it from its first cycle.
  wire access = s_apb_psel && s_apb_penable && ready_reg && rst_n;

  // ==========================================================================
  // Address decode, setup phase
  // ==========================================================================
  wire [`MTK_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire aligned = (addr[1:0] == 2'b00);
  wire global_page = (addr[15:12] == PAGE_GLOBAL) && aligned;
  wire channel_page = (addr[15:12] == PAGE_CHANNEL) && aligned;
  wire [1:0] pend_word = addr[3:2];

  wire sel_id = aligned && (addr == `MTK_REG_ID);
  wire sel_version = aligned && (addr == `MTK_REG_VERSION);
  wire sel_param = aligned && (addr == `MTK_REG_PARAM);
  wire sel_irq_enable = aligned && (addr == `MTK_REG_IRQ_ENABLE);
  wire sel_irq_status = aligned && (addr == `MTK_REG_IRQ_STATUS);
  wire sel_levels = aligned && (addr == `MTK_REG_LEVELS);
  wire sel_frames_out = aligned && (addr == `MTK_REG_FRAMES_OUT);
  wire sel_frames_lost = aligned && (addr == `MTK_REG_FRAMES_LOST);
  wire sel_frame_pend = global_page && (addr[11:4] == REG_FRAME_PEND[11:4]);
  wire sel_crc_pend = global_page && (addr[11:4] == REG_CRC_PEND[11:4]);
  wire sel_ovr_pend = global_page && (addr[11:4] == REG_OVR_PEND[11:4]);

  // Channel block, unmapped for channel numbers of NUM_CHANNELS and above
  wire [`MTK_CH_W-1:0] addr_channel = addr[11:5];
  wire [4:0] addr_offset = addr[4:0];
  wire channel_present = ({1'b0, addr_channel} < N[`MTK_CH_W:0]);
  wire channel_block = channel_page && channel_present;
  wire [CH_IDX_W-1:0] channel = addr_channel[CH_IDX_W-1:0];

  wire sel_cfg = channel_block && (addr_offset == `MTK_REG_CH_CFG);
  wire sel_cmd = channel_block && (addr_offset == `MTK_REG_CH_CMD);
  wire sel_status = channel_block && (addr_offset == `MTK_REG_CH_STATUS);
  wire sel_crc_cnt = channel_block && (addr_offset == `MTK_REG_CH_CRC_CNT);
  wire sel_ovr_cnt = channel_block && (addr_offset == `MTK_REG_CH_OVR_CNT);
  wire sel_abt_cnt = channel_block && (addr_offset == `MTK_REG_CH_ABT_CNT);

  wire mapped = sel_id || sel_version || sel_param || sel_irq_enable || sel_irq_status ||
      sel_levels || sel_frames_out || sel_frames_lost || sel_frame_pend || sel_crc_pend ||
      sel_ovr_pend || sel_cfg || sel_cmd || sel_status || sel_crc_cnt || sel_ovr_cnt ||
      sel_abt_cnt;
  wire read_only = sel_id || sel_version || sel_param || sel_irq_status || sel_levels ||
      sel_frames_out || sel_frames_lost || sel_status;
  wire bad_rate = sel_cfg && s_apb_pstrb[0] && (s_apb_pwdata[`MTK_CFG_RATE] == 2'd3);
  wire error = !mapped || (s_apb_pwrite && (read_only || bad_rate));

  // ==========================================================================
  // Transfer registers
  // ==========================================================================
  // Loaded in every cycle of psel, so they hold the setup phase, or the last
  // cycle of an access held over reset, when the access completes. The
  // protocol keeps address, direction, data and strobes stable until then.
  reg error_reg;
  reg write_reg;
  reg sel_irq_enable_reg;
  reg sel_frame_pend_reg;
  reg sel_crc_pend_reg;
  reg sel_ovr_pend_reg;
  reg sel_cfg_reg;
  reg sel_cmd_reg;
  reg sel_crc_cnt_reg;
  reg sel_ovr_cnt_reg;
  reg sel_abt_cnt_reg;
  reg [1:0] pend_word_reg;
  reg [`MTK_CH_W-1:0] channel_reg;
  reg [31:0] wdata_reg;
  reg [3:0] wstrb_reg;
  reg [31:0] rdata_reg;
  reg [31:0] read_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg          <= 1'b0;
      write_reg          <= 1'b0;
      sel_irq_enable_reg <= 1'b0;
      sel_frame_pend_reg <= 1'b0;
      sel_crc_pend_reg   <= 1'b0;
      sel_ovr_pend_reg   <= 1'b0;
      sel_cfg_reg        <= 1'b0;
      sel_cmd_reg        <= 1'b0;
      sel_crc_cnt_reg    <= 1'b0;
      sel_ovr_cnt_reg    <= 1'b0;
      sel_abt_cnt_reg    <= 1'b0;
      pend_word_reg      <= 2'd0;
      channel_reg        <= {`MTK_CH_W{1'b0}};
      wdata_reg          <= 32'd0;
      wstrb_reg          <= 4'd0;
      rdata_reg          <= 32'd0;
    end else if (s_apb_psel) begin
      error_reg          <= error;
      write_reg          <= s_apb_pwrite && !error;
      sel_irq_enable_reg <= sel_irq_enable;
      sel_frame_pend_reg <= sel_frame_pend;
      sel_crc_pend_reg   <= sel_crc_pend;
      sel_ovr_pend_reg   <= sel_ovr_pend;
      sel_cfg_reg        <= sel_cfg;
      sel_cmd_reg        <= sel_cmd;
      sel_crc_cnt_reg    <= sel_crc_cnt;
      sel_ovr_cnt_reg    <= sel_ovr_cnt;
      sel_abt_cnt_reg    <= sel_abt_cnt;
      pend_word_reg      <= pend_word;
      channel_reg        <= addr_channel;
      wdata_reg          <= s_apb_pwdata;
      wstrb_reg          <= s_apb_pstrb;
      rdata_reg          <= s_apb_pwrite ? 32'd0 : read_word;
    end
  end

  wire write = access && write_reg;

  // Written bits, each under its byte strobe
  wire [31:0] strobe_bits = {
    {8{wstrb_reg[3]}}, {8{wstrb_reg[2]}}, {8{wstrb_reg[1]}}, {8{wstrb_reg[0]}}
  };
  wire [31:0] ones_written = wdata_reg & strobe_bits;
  wire counter_clear = write && ones_written[0];

  // ==========================================================================
  // Channel events
  // ==========================================================================
  // Decoded over all channel numbers; only the low NUM_CHANNELS bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_CHANNELS-1:0] one = {{(MAX_CHANNELS - 1) {1'b0}}, 1'b1};
  wire [MAX_CHANNELS-1:0] st_select = st_valid ? (one << st_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] in_ovr_event = in_ovr_valid ? (one << in_ovr_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] page_ovr_event = page_ovr_valid ? (one << page_ovr_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] crc_event = crc_fail_valid ? (one << crc_fail_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] abt_event = abort_valid ? (one << abort_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] frame_event = frame_queued_valid ? (one << frame_queued_channel) : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] channel_select = one << channel_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Per-channel registers
  // ==========================================================================
  wire [N*32-1:0] cfg_words;
  wire [N*32-1:0] status_words;
  wire [N*CNT_W-1:0] crc_counts;
  wire [N*CNT_W-1:0] ovr_counts;
  wire [N*CNT_W-1:0] abt_counts;
  wire [N-1:0] crc_clears;
  wire [N-1:0] ovr_clears;
  wire [N-1:0] abt_clears;

  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_channel
      wire here = channel_select[c];

      assign crc_clears[c] = counter_clear && sel_crc_cnt_reg && here;
      assign ovr_clears[c] = counter_clear && sel_ovr_cnt_reg && here;
      assign abt_clears[c] = counter_clear && sel_abt_cnt_reg && here;

      mtk_regs_channel u_channel (
          .clk         (clk),
          .rst_n       (rst_n),
          .cfg_write   (write && sel_cfg_reg && here),
          .crc_clear   (crc_clears[c]),
          .ovr_clear   (ovr_clears[c]),
          .abt_clear   (abt_clears[c]),
          .wdata       (wdata_reg),
          .wstrb       (wstrb_reg),
          .st_valid    (st_select[c]),
          .st_busy     (st_busy),
          .st_lock     (st_lock),
          .st_squelch  (st_squelch),
          .st_rssi     (st_rssi),
          .st_freq     (st_freq),
          .act_enable  (act_enable[c]),
          .act_rate    (act_rate[c*`MTK_RATE_W+:`MTK_RATE_W]),
          .crc_inc     (crc_event[c]),
          .ovr_inc     ({1'b0, in_ovr_event[c]} + {1'b0, page_ovr_event[c]}),
          .abt_inc     (abt_event[c]),
          .cfg_enable  (cfg_enable[c]),
          .cfg_rate    (cfg_rate[c*`MTK_RATE_W+:`MTK_RATE_W]),
          .cfg_crc_drop(cfg_crc_drop[c]),
          .cfg_sq_level(cfg_sq_level[c*8+:8]),
          .cfg_sync_err(cfg_sync_err[c*4+:4]),
          .cfg_dot_run (cfg_dot_run[c*4+:4]),
          .cfg_word    (cfg_words[c*32+:32]),
          .status_word (status_words[c*32+:32]),
          .crc_count   (crc_counts[c*CNT_W+:CNT_W]),
          .ovr_count   (ovr_counts[c*CNT_W+:CNT_W]),
          .abt_count   (abt_counts[c*CNT_W+:CNT_W])
      );
    end
  endgenerate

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
      clear_req_valid_reg <= write && sel_cmd_reg && ones_written[0];
      if (write && sel_cmd_reg) begin
        clear_req_channel_reg <= channel_reg;
      end
    end
  end

  assign clear_req_valid   = clear_req_valid_reg;
  assign clear_req_channel = clear_req_channel_reg;

  // ==========================================================================
  // Interrupt pending bits
  // ==========================================================================
  reg [N-1:0] frame_pend_reg;
  reg [N-1:0] crc_pend_reg;
  reg [N-1:0] ovr_pend_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAX_CHANNELS-1:0] pend_clear = {{(MAX_CHANNELS - 32) {1'b0}}, ones_written} << {pend_word_reg, 5'd0};
  wire [MAX_CHANNELS-1:0] frame_pend_clear = (write && sel_frame_pend_reg) ? pend_clear : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] crc_pend_clear = (write && sel_crc_pend_reg) ? pend_clear : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] ovr_pend_clear = (write && sel_ovr_pend_reg) ? pend_clear : {MAX_CHANNELS{1'b0}};
  wire [MAX_CHANNELS-1:0] ovr_event = in_ovr_event | page_ovr_event;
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
      if (write && sel_irq_enable_reg && wstrb_reg[0]) begin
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
  // Read data
  // ==========================================================================
  wire [MAX_CHANNELS-1:0] frame_pend_all = {{(MAX_CHANNELS - N) {1'b0}}, frame_pend_reg};
  wire [MAX_CHANNELS-1:0] crc_pend_all = {{(MAX_CHANNELS - N) {1'b0}}, crc_pend_reg};
  wire [MAX_CHANNELS-1:0] ovr_pend_all = {{(MAX_CHANNELS - N) {1'b0}}, ovr_pend_reg};

  always @(*) begin
    read_word = 32'd0;
    if (sel_id) begin
      read_word = `MTK_ID_VALUE;
    end
    if (sel_version) begin
      read_word = `MTK_VERSION_VALUE;
    end
    if (sel_param) begin
      read_word = PARAM_VALUE;
    end
    if (sel_irq_enable) begin
      read_word = {{(32 - `MTK_IRQ_W) {1'b0}}, irq_enable_reg};
    end
    if (sel_irq_status) begin
      read_word = {{(32 - `MTK_IRQ_W) {1'b0}}, irq_status};
    end
    if (sel_levels) begin
      read_word = {7'd0, frame_queue_level, 7'd0, in_fifo_level};
    end
    if (sel_frames_out) begin
      read_word = frames_out_reg;
    end
    if (sel_frames_lost) begin
      read_word = frames_lost_reg;
    end
    if (sel_frame_pend) begin
      read_word = frame_pend_all[pend_word*32+:32];
    end
    if (sel_crc_pend) begin
      read_word = crc_pend_all[pend_word*32+:32];
    end
    if (sel_ovr_pend) begin
      read_word = ovr_pend_all[pend_word*32+:32];
    end
    if (sel_cfg) begin
      read_word = cfg_words[channel*32+:32];
    end
    if (sel_status) begin
      read_word = status_words[channel*32+:32];
    end
    if (sel_crc_cnt) begin
      read_word = {{(32 - CNT_W) {1'b0}}, crc_counts[channel*CNT_W+:CNT_W]};
    end
    if (sel_ovr_cnt) begin
      read_word = {{(32 - CNT_W) {1'b0}}, ovr_counts[channel*CNT_W+:CNT_W]};
    end
    if (sel_abt_cnt) begin
      read_word = {{(32 - CNT_W) {1'b0}}, abt_counts[channel*CNT_W+:CNT_W]};
    end
  end

  assign s_apb_pready  = access;
  assign s_apb_pslverr = access && error_reg;
  assign s_apb_prdata  = access ? rdata_reg : 32'd0;

endmodule
