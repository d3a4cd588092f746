// ============================================================================
// mtk_regs_channel.v : configuration, status and counters of one channel
// ============================================================================
`include "mtk_defs.vh"

module mtk_regs_channel (
    input wire clk,
    input wire rst_n,

    input wire        cfg_write,
    input wire        crc_clear,
    input wire        ovr_clear,
    input wire        abt_clear,
    // Bits and bytes outside the CFG fields are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] wdata,
    input wire [ 3:0] wstrb,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                   st_valid,
    input wire                   st_busy,
    input wire                   st_lock,
    input wire                   st_squelch,
    input wire [`MTK_RSSI_W-1:0] st_rssi,
    input wire [`MTK_FREQ_W-1:0] st_freq,
    input wire                   act_enable,
    input wire [`MTK_RATE_W-1:0] act_rate,

    input wire       crc_inc,
    input wire [1:0] ovr_inc,
    input wire       abt_inc,

    output wire                   cfg_enable,
    output wire [`MTK_RATE_W-1:0] cfg_rate,
    output wire                   cfg_crc_drop,
    output wire [            7:0] cfg_sq_level,
    output wire [            3:0] cfg_sync_err,
    output wire [            3:0] cfg_dot_run,

    output reg  [          31:0] cfg_word,
    output reg  [          31:0] status_word,
    output wire [`MTK_CNT_W-1:0] crc_count,
    output wire [`MTK_CNT_W-1:0] ovr_count,
    output wire [`MTK_CNT_W-1:0] abt_count
);

  localparam [31:0] CFG_RESET = `MTK_CFG_RESET;
  localparam [`MTK_CNT_W-1:0] CNT_MAX = {`MTK_CNT_W{1'b1}};

  // ==========================================================================
  // Configuration
  // ==========================================================================
  reg                   enable_reg;
  reg [`MTK_RATE_W-1:0] rate_reg;
  reg                   crc_drop_reg;
  reg [            7:0] sq_level_reg;
  reg [            3:0] sync_err_reg;
  reg [            3:0] dot_run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg   <= CFG_RESET[`MTK_CFG_ENABLE];
      rate_reg     <= CFG_RESET[`MTK_CFG_RATE];
      crc_drop_reg <= CFG_RESET[`MTK_CFG_CRC_DROP];
      sq_level_reg <= CFG_RESET[`MTK_CFG_SQ_LEVEL];
      sync_err_reg <= CFG_RESET[`MTK_CFG_SYNC_ERR];
      dot_run_reg  <= CFG_RESET[`MTK_CFG_DOT_RUN];
    end else if (cfg_write) begin
      if (wstrb[0]) begin
        enable_reg   <= wdata[`MTK_CFG_ENABLE];
        rate_reg     <= wdata[`MTK_CFG_RATE];
        crc_drop_reg <= wdata[`MTK_CFG_CRC_DROP];
      end
      if (wstrb[1]) begin
        sq_level_reg <= wdata[`MTK_CFG_SQ_LEVEL];
      end
      if (wstrb[2]) begin
        sync_err_reg <= wdata[`MTK_CFG_SYNC_ERR];
        dot_run_reg  <= wdata[`MTK_CFG_DOT_RUN];
      end
    end
  end

  assign cfg_enable   = enable_reg;
  assign cfg_rate     = rate_reg;
  assign cfg_crc_drop = crc_drop_reg;
  assign cfg_sq_level = sq_level_reg;
  assign cfg_sync_err = sync_err_reg;
  assign cfg_dot_run  = dot_run_reg;

  always @(*) begin
    cfg_word                    = 32'd0;
    cfg_word[`MTK_CFG_ENABLE]   = enable_reg;
    cfg_word[`MTK_CFG_RATE]     = rate_reg;
    cfg_word[`MTK_CFG_CRC_DROP] = crc_drop_reg;
    cfg_word[`MTK_CFG_SQ_LEVEL] = sq_level_reg;
    cfg_word[`MTK_CFG_SYNC_ERR] = sync_err_reg;
    cfg_word[`MTK_CFG_DOT_RUN]  = dot_run_reg;
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  reg                   busy_reg;
  reg                   lock_reg;
  reg                   squelch_reg;
  reg [`MTK_RSSI_W-1:0] rssi_reg;
  reg [`MTK_FREQ_W-1:0] freq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg    <= 1'b0;
      lock_reg    <= 1'b0;
      squelch_reg <= 1'b0;
      rssi_reg    <= {`MTK_RSSI_W{1'b0}};
      freq_reg    <= {`MTK_FREQ_W{1'b0}};
    end else if (st_valid) begin
      busy_reg    <= st_busy;
      lock_reg    <= st_lock;
      squelch_reg <= st_squelch;
      rssi_reg    <= st_rssi;
      freq_reg    <= st_freq;
    end
  end

  // The context engine adopts a written ENABLE of a disabled channel at the
  // next edge. A read samples in its setup phase, so the adoption is shown
  // here already, to keep it visible to a read that directly follows the write.
  wire adopt = !act_enable && enable_reg;
  wire active = act_enable || enable_reg;
  wire [`MTK_RATE_W-1:0] active_rate = adopt ? rate_reg : act_rate;
  wire cfg_pending = (enable_reg != active) || (enable_reg && active && (rate_reg != active_rate));

  always @(*) begin
    status_word                  = 32'd0;
    status_word[`MTK_ST_BUSY]    = busy_reg;
    status_word[`MTK_ST_LOCK]    = lock_reg;
    status_word[`MTK_ST_SQ]      = squelch_reg;
    status_word[`MTK_ST_CFGPEND] = cfg_pending;
    status_word[`MTK_ST_ACTIVE]  = active;
    status_word[`MTK_ST_RATE]    = active_rate;
    status_word[`MTK_ST_RSSI]    = rssi_reg;
    status_word[`MTK_ST_FREQ]    = freq_reg;
  end

  // ==========================================================================
  // Saturating counters
  // ==========================================================================
  // A clear meeting an increment leaves the increment.
  function [`MTK_CNT_W-1:0] count_next;
    input [`MTK_CNT_W-1:0] count;
    input [1:0] increment;
    input clear;
    reg [`MTK_CNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(`MTK_CNT_W - 1) {1'b0}}, increment};
      if (clear) begin
        count_next = {{(`MTK_CNT_W - 2) {1'b0}}, increment};
      end else if (sum[`MTK_CNT_W]) begin
        count_next = CNT_MAX;
      end else begin
        count_next = sum[`MTK_CNT_W-1:0];
      end
    end
  endfunction

  reg [`MTK_CNT_W-1:0] crc_count_reg;
  reg [`MTK_CNT_W-1:0] ovr_count_reg;
  reg [`MTK_CNT_W-1:0] abt_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      crc_count_reg <= {`MTK_CNT_W{1'b0}};
      ovr_count_reg <= {`MTK_CNT_W{1'b0}};
      abt_count_reg <= {`MTK_CNT_W{1'b0}};
    end else begin
      crc_count_reg <= count_next(crc_count_reg, {1'b0, crc_inc}, crc_clear);
      ovr_count_reg <= count_next(ovr_count_reg, ovr_inc, ovr_clear);
      abt_count_reg <= count_next(abt_count_reg, {1'b0, abt_inc}, abt_clear);
    end
  end

  assign crc_count = crc_count_reg;
  assign ovr_count = ovr_count_reg;
  assign abt_count = abt_count_reg;

endmodule
