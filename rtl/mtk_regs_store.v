// ============================================================================
// mtk_regs_store.v : per-channel register RAM and its op pipeline
// ============================================================================
`include "mtk_defs.vh"

module mtk_regs_store #(
    parameter NUM_CHANNELS = 128
) (
    input wire clk,
    input wire rst_n,

    input  wire                 apb_access,
    input  wire                 apb_row,
    input  wire [`MTK_CH_W-1:0] apb_channel,
    input  wire                 apb_write,
    input  wire                 apb_sel_cfg,
    input  wire                 apb_sel_status,
    input  wire                 apb_sel_crc_cnt,
    input  wire                 apb_sel_ovr_cnt,
    input  wire                 apb_sel_abt_cnt,
    // Bits outside the CFG fields and the clear bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         31:0] apb_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          3:0] apb_wstrb,
    output wire                 apb_op,
    output reg  [         31:0] apb_rdata,

    input  wire                   cfg_rd_valid,
    // Channel bits above the array depth are unused at small counts
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `MTK_CH_W-1:0] cfg_rd_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   cfg_rd_enable,
    output wire [`MTK_RATE_W-1:0] cfg_rd_rate,
    output wire                   cfg_rd_crc_drop,
    output wire [            7:0] cfg_rd_sq_level,
    output wire [            3:0] cfg_rd_sync_err,
    output wire [            3:0] cfg_rd_dot_run,
    output wire                   cfg_wr_valid,
    output wire [  `MTK_CH_W-1:0] cfg_wr_channel,
    output wire                   cfg_wr_enable,
    output wire [`MTK_RATE_W-1:0] cfg_wr_rate,
    output wire [  `MTK_CH_W-1:0] act_rd_channel,
    input  wire                   act_rd_enable,
    input  wire [`MTK_RATE_W-1:0] act_rd_rate,

    input wire                   st_valid,
    // Channel bits above the array depth are unused at small counts
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `MTK_CH_W-1:0] st_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   st_busy,
    input wire                   st_lock,
    input wire                   st_squelch,
    input wire [`MTK_RSSI_W-1:0] st_rssi,
    input wire [`MTK_FREQ_W-1:0] st_freq,

    input wire                    in_ovr_valid,
    input wire [   `MTK_CH_W-1:0] in_ovr_channel,
    input wire                    page_ovr_valid,
    // Channel bits above the array depth are unused at small counts
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `MTK_CH_W-1:0] page_ovr_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    crc_fail_valid,
    // Channel bits above the array depth are unused at small counts
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `MTK_CH_W-1:0] crc_fail_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    abort_valid,
    // Channel bits above the array depth are unused at small counts
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `MTK_CH_W-1:0] abort_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`MTK_ABORT_W-1:0] abort_reason
);

  localparam N = NUM_CHANNELS;
  localparam ADDR_W = (N > 1) ? $clog2(N) : 1;
  localparam ROW_W = `MTK_ROW_W;
  localparam CNT_W = `MTK_CNT_W;
  localparam ABT_W = `MTK_ABT_CNT_W;
  localparam DEFER_W = `MTK_OVR_DEFER_W;
  localparam ST_W = 3 + `MTK_RSSI_W + `MTK_FREQ_W;

  localparam [31:0] CFG_RESET = `MTK_CFG_RESET;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [ABT_W-1:0] ABT_MAX = {ABT_W{1'b1}};

  // Op kinds
  localparam [2:0] OP_SWEEP = 3'd0;
  localparam [2:0] OP_CFG = 3'd1;
  localparam [2:0] OP_EVENT = 3'd2;
  localparam [2:0] OP_APB = 3'd3;
  localparam [2:0] OP_STATUS = 3'd4;

  // Frame output event kinds
  localparam [1:0] EV_PAGE_OVR = 2'd0;
  localparam [1:0] EV_CRC = 2'd1;
  localparam [1:0] EV_ABORT = 2'd2;

  // Reset row, the CFG fields in the low 20 bits and all else zero
  localparam [ROW_W-1:0] ROW_RESET = {
    {(ROW_W - 20) {1'b0}},
    CFG_RESET[`MTK_CFG_DOT_RUN],
    CFG_RESET[`MTK_CFG_SYNC_ERR],
    CFG_RESET[`MTK_CFG_SQ_LEVEL],
    CFG_RESET[`MTK_CFG_CRC_DROP],
    CFG_RESET[`MTK_CFG_RATE],
    CFG_RESET[`MTK_CFG_ENABLE]
  };

  function [CNT_W-1:0] add_saturate;
    input [CNT_W-1:0] count;
    input [DEFER_W-1:0] increment;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(CNT_W + 1 - DEFER_W) {1'b0}}, increment};
      add_saturate = sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  // Held at 15 in reset, so phase 0 is the first cycle after the edge that
  // samples rst_n high
  reg [`MTK_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`MTK_PHASE_W{1'b1}};
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  wire phase_cfg = (phase_reg == 4'd2);
  wire phase_event = (phase_reg == 4'd3);
  wire phase_apb = (phase_reg == 4'd5) || (phase_reg == 4'd13);
  wire phase_status = (phase_reg == 4'd7) || (phase_reg == 4'd15);
  wire phase_sweep = !phase_cfg && !phase_event && !phase_apb && !phase_status;

  // ==========================================================================
  // Frame output event holding register
  // ==========================================================================
  reg                    event_valid_reg;
  reg [     ADDR_W-1:0] event_channel_reg;
  reg [            1:0] event_kind_reg;
  reg [`MTK_ABORT_W-1:0] event_reason_reg;

  wire event_take = phase_event && event_valid_reg;
  wire event_load = page_ovr_valid || crc_fail_valid || abort_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 1'b0;
    end else if (event_load) begin
      event_valid_reg <= 1'b1;
    end else if (event_take) begin
      event_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (page_ovr_valid) begin
      event_channel_reg <= page_ovr_channel[ADDR_W-1:0];
      event_kind_reg    <= EV_PAGE_OVR;
    end else if (crc_fail_valid) begin
      event_channel_reg <= crc_fail_channel[ADDR_W-1:0];
      event_kind_reg    <= EV_CRC;
    end else if (abort_valid) begin
      event_channel_reg <= abort_channel[ADDR_W-1:0];
      event_kind_reg    <= EV_ABORT;
    end
    if (abort_valid) begin
      event_reason_reg <= abort_reason;
    end
  end

  // ==========================================================================
  // Status holding store, two entries, oldest at entry 0
  // ==========================================================================
  reg  [       1:0] status_count_reg;
  reg  [ADDR_W-1:0] status_channel0_reg;
  reg  [ADDR_W-1:0] status_channel1_reg;
  reg  [  ST_W-1:0] status_data0_reg;
  reg  [  ST_W-1:0] status_data1_reg;

  wire [  ST_W-1:0] status_in = {st_busy, st_lock, st_squelch, st_rssi, st_freq};
  wire              status_take = phase_status && (status_count_reg != 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      status_count_reg <= 2'd0;
    end else begin
      status_count_reg <= status_count_reg + {1'b0, st_valid} - {1'b0, status_take};
    end
  end

  always @(posedge clk) begin
    if (status_take) begin
      status_channel0_reg <= status_channel1_reg;
      status_data0_reg    <= status_data1_reg;
    end
    if (st_valid) begin
      if (status_count_reg == 2'd0 || (status_count_reg == 2'd1 && status_take)) begin
        status_channel0_reg <= st_channel[ADDR_W-1:0];
        status_data0_reg    <= status_in;
      end else begin
        status_channel1_reg <= st_channel[ADDR_W-1:0];
        status_data1_reg    <= status_in;
      end
    end
  end

  // ==========================================================================
  // Deferred input overruns and sweep pointer
  // ==========================================================================
  reg  [ DEFER_W-1:0] defer_reg       [0:N-1];
  reg  [  ADDR_W-1:0] sweep_ptr_reg;

  wire [  ADDR_W-1:0] apb_index = apb_channel[ADDR_W-1:0];
  wire [  ADDR_W-1:0] defer_channel = phase_sweep ? sweep_ptr_reg : apb_index;
  wire [ DEFER_W-1:0] defer_count = defer_reg[defer_channel];
  // A counter clear writes bit 0 under strobe 0
  wire                apb_clear = apb_write && apb_wdata[0] && apb_wstrb[0];
  wire                ovr_clear = apb_op && apb_clear && apb_sel_ovr_cnt;
  wire                defer_take = phase_sweep || ovr_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_ptr_reg <= {ADDR_W{1'b0}};
    end else if (phase_sweep) begin
      sweep_ptr_reg <= sweep_ptr_reg + 1'b1;
    end
  end

  genvar c;
  generate
    for (c = 0; c < N; c = c + 1) begin : g_defer
      wire take_here = defer_take && (defer_channel == c);
      wire strobe_here = in_ovr_valid && (in_ovr_channel == c);

      always @(posedge clk) begin
        if (!rst_n) begin
          defer_reg[c] <= {DEFER_W{1'b0}};
        end else if (take_here) begin
          defer_reg[c] <= {{(DEFER_W - 1) {1'b0}}, strobe_here};
        end else if (strobe_here) begin
          defer_reg[c] <= defer_reg[c] + 1'b1;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Op of the cycle, R
  // ==========================================================================
  assign apb_op = apb_access && phase_apb;
  assign act_rd_channel = apb_channel;

  reg              op_valid;
  reg [       2:0] op_kind;
  reg [ADDR_W-1:0] op_channel;

  always @(*) begin
    op_valid   = 1'b0;
    op_kind    = OP_SWEEP;
    op_channel = sweep_ptr_reg;
    if (phase_sweep) begin
      op_valid = (defer_count != {DEFER_W{1'b0}});
    end
    if (phase_cfg) begin
      op_valid   = cfg_rd_valid;
      op_kind    = OP_CFG;
      op_channel = cfg_rd_channel[ADDR_W-1:0];
    end
    if (phase_event) begin
      op_valid   = event_valid_reg;
      op_kind    = OP_EVENT;
      op_channel = event_channel_reg;
    end
    if (phase_apb) begin
      op_valid   = apb_op && apb_row;
      op_kind    = OP_APB;
      op_channel = apb_index;
    end
    if (phase_status) begin
      op_valid   = status_take;
      op_kind    = OP_STATUS;
      op_channel = status_channel0_reg;
    end
  end

  // ==========================================================================
  // Register RAM
  // ==========================================================================
  reg                 write_valid_reg;
  reg                 write_en_reg;
  reg  [  ADDR_W-1:0] write_channel_reg;
  reg  [   ROW_W-1:0] write_row_reg;
  wire [   ROW_W-1:0] ram_rd_data;

  // The row written in R is taken from the second forwarding register, so its
  // read is dropped to keep the macro clear of a same-row collision.
  wire ram_rd_en = op_valid && !(write_en_reg && (write_channel_reg == op_channel));

  mtk_sram_2p #(
      .DEPTH (N),
      .WIDTH (ROW_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_en_reg),
      .wr_addr(write_channel_reg),
      .wr_data(write_row_reg),
      .rd_en  (ram_rd_en),
      .rd_addr(op_channel),
      .rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Op registers, R + 1
  // ==========================================================================
  reg                   merge_valid_reg;
  reg [            2:0] merge_kind_reg;
  reg [   ADDR_W-1:0] merge_channel_reg;
  reg [  DEFER_W-1:0] merge_defer_reg;
  reg [            1:0] merge_event_reg;
  reg [`MTK_ABORT_W-1:0] merge_reason_reg;
  reg [       ST_W-1:0] merge_status_reg;
  reg                   merge_act_enable_reg;
  reg [`MTK_RATE_W-1:0] merge_act_rate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_valid_reg <= 1'b0;
    end else begin
      merge_valid_reg <= op_valid;
    end
  end

  always @(posedge clk) begin
    merge_kind_reg       <= op_kind;
    merge_channel_reg    <= op_channel;
    merge_defer_reg      <= defer_count;
    merge_event_reg      <= event_kind_reg;
    merge_reason_reg     <= event_reason_reg;
    merge_status_reg     <= status_data0_reg;
    merge_act_enable_reg <= act_rd_enable;
    merge_act_rate_reg   <= act_rd_rate;
  end

  // ==========================================================================
  // Row of the op, forwarded or read
  // ==========================================================================
  reg              previous_valid_reg;
  reg [ADDR_W-1:0] previous_channel_reg;
  reg [ ROW_W-1:0] previous_row_reg;
  reg [     N-1:0] row_valid_reg;

  wire hit_write = write_valid_reg && (write_channel_reg == merge_channel_reg);
  wire hit_previous = previous_valid_reg && (previous_channel_reg == merge_channel_reg);
  wire row_written = row_valid_reg[merge_channel_reg];

  reg [ROW_W-1:0] row;

  always @(*) begin
    if (hit_write) begin
      row = write_row_reg;
    end else if (hit_previous) begin
      row = previous_row_reg;
    end else if (row_written) begin
      row = ram_rd_data;
    end else begin
      row = ROW_RESET;
    end
  end

  // ==========================================================================
  // Merge
  // ==========================================================================
  // The APB data and selects come straight from the transfer registers, which
  // hold the transfer until it completes in R + 2.
  wire merge_apb = merge_valid_reg && (merge_kind_reg == OP_APB);
  wire [CNT_W-1:0] row_ovr = row[`MTK_ROW_OVR_CNT];
  wire [CNT_W-1:0] row_crc = row[`MTK_ROW_CRC_CNT];
  wire [ABT_W-1:0] row_abt = row[`MTK_ROW_ABT_LSB+ABT_W*merge_reason_reg+:ABT_W];

  // ABT_CNT field k is cleared by bit 8k under strobe k
  wire [4*ABT_W-1:0] abt_clear = {
    {ABT_W{apb_wstrb[3] && apb_wdata[24]}},
    {ABT_W{apb_wstrb[2] && apb_wdata[16]}},
    {ABT_W{apb_wstrb[1] && apb_wdata[8]}},
    {ABT_W{apb_wstrb[0] && apb_wdata[0]}}
  };

  reg [ROW_W-1:0] row_next;
  reg             row_changed;

  always @(*) begin
    row_next    = row;
    row_changed = 1'b0;
    case (merge_kind_reg)
      OP_SWEEP: begin
        row_next[`MTK_ROW_OVR_CNT] = add_saturate(row_ovr, merge_defer_reg);
        row_changed                = 1'b1;
      end
      OP_EVENT: begin
        row_changed = 1'b1;
        if (merge_event_reg == EV_PAGE_OVR) begin
          row_next[`MTK_ROW_OVR_CNT] = add_saturate(row_ovr, {{(DEFER_W - 1) {1'b0}}, 1'b1});
        end else if (merge_event_reg == EV_CRC) begin
          row_next[`MTK_ROW_CRC_CNT] = add_saturate(row_crc, {{(DEFER_W - 1) {1'b0}}, 1'b1});
        end else if (row_abt != ABT_MAX) begin
          row_next[`MTK_ROW_ABT_LSB+ABT_W*merge_reason_reg+:ABT_W] = row_abt + 1'b1;
        end
      end
      OP_STATUS: begin
        {row_next[`MTK_ROW_BUSY], row_next[`MTK_ROW_LOCK], row_next[`MTK_ROW_SQ],
         row_next[`MTK_ROW_RSSI], row_next[`MTK_ROW_FREQ]} = merge_status_reg;
        row_changed = 1'b1;
      end
      OP_APB: begin
        if (apb_write && apb_sel_cfg) begin
          if (apb_wstrb[0]) begin
            row_next[`MTK_ROW_ENABLE]   = apb_wdata[`MTK_CFG_ENABLE];
            row_next[`MTK_ROW_RATE]     = apb_wdata[`MTK_CFG_RATE];
            row_next[`MTK_ROW_CRC_DROP] = apb_wdata[`MTK_CFG_CRC_DROP];
          end
          if (apb_wstrb[1]) begin
            row_next[`MTK_ROW_SQ_LEVEL] = apb_wdata[`MTK_CFG_SQ_LEVEL];
          end
          if (apb_wstrb[2]) begin
            row_next[`MTK_ROW_SYNC_ERR] = apb_wdata[`MTK_CFG_SYNC_ERR];
            row_next[`MTK_ROW_DOT_RUN]  = apb_wdata[`MTK_CFG_DOT_RUN];
          end
          row_changed = 1'b1;
        end
        if (apb_clear && apb_sel_crc_cnt) begin
          row_next[`MTK_ROW_CRC_CNT] = {CNT_W{1'b0}};
          row_changed                = 1'b1;
        end
        if (apb_clear && apb_sel_ovr_cnt) begin
          row_next[`MTK_ROW_OVR_CNT] = {CNT_W{1'b0}};
          row_changed                = 1'b1;
        end
        if (apb_write && apb_sel_abt_cnt) begin
          row_next[`MTK_ROW_ABT_LSB+:4*ABT_W] = row[`MTK_ROW_ABT_LSB+:4*ABT_W] & ~abt_clear;
          row_changed                          = 1'b1;
        end
      end
      default: begin
        row_changed = 1'b0;
      end
    endcase
  end

  // ==========================================================================
  // Write stage, R + 2, and the second forwarding register
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg    <= 1'b0;
      write_en_reg       <= 1'b0;
      previous_valid_reg <= 1'b0;
    end else begin
      write_valid_reg    <= merge_valid_reg;
      write_en_reg       <= merge_valid_reg && row_changed;
      previous_valid_reg <= write_valid_reg;
    end
  end

  always @(posedge clk) begin
    write_channel_reg    <= merge_channel_reg;
    write_row_reg        <= row_next;
    previous_channel_reg <= write_channel_reg;
    previous_row_reg     <= write_row_reg;
  end

  generate
    for (c = 0; c < N; c = c + 1) begin : g_row_valid
      always @(posedge clk) begin
        if (!rst_n) begin
          row_valid_reg[c] <= 1'b0;
        end else if (write_en_reg && (write_channel_reg == c)) begin
          row_valid_reg[c] <= 1'b1;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Slot configuration and written CFG
  // ==========================================================================
  assign cfg_rd_enable   = row[`MTK_ROW_ENABLE];
  assign cfg_rd_rate     = row[`MTK_ROW_RATE];
  assign cfg_rd_crc_drop = row[`MTK_ROW_CRC_DROP];
  assign cfg_rd_sq_level = row[`MTK_ROW_SQ_LEVEL];
  assign cfg_rd_sync_err = row[`MTK_ROW_SYNC_ERR];
  assign cfg_rd_dot_run  = row[`MTK_ROW_DOT_RUN];

  assign cfg_wr_valid = merge_apb && apb_write && apb_sel_cfg && apb_wstrb[0];
  assign cfg_wr_channel = apb_channel;
  assign cfg_wr_enable = apb_wdata[`MTK_CFG_ENABLE];
  assign cfg_wr_rate = apb_wdata[`MTK_CFG_RATE];

  // ==========================================================================
  // Read word, R + 1
  // ==========================================================================
  wire written_enable = row[`MTK_ROW_ENABLE];
  wire [`MTK_RATE_W-1:0] written_rate = row[`MTK_ROW_RATE];
  wire cfg_pending = (written_enable != merge_act_enable_reg) ||
      (written_enable && merge_act_enable_reg && (written_rate != merge_act_rate_reg));

  always @(*) begin
    apb_rdata = 32'd0;
    if (apb_sel_cfg) begin
      apb_rdata[`MTK_CFG_ENABLE]   = row[`MTK_ROW_ENABLE];
      apb_rdata[`MTK_CFG_RATE]     = row[`MTK_ROW_RATE];
      apb_rdata[`MTK_CFG_CRC_DROP] = row[`MTK_ROW_CRC_DROP];
      apb_rdata[`MTK_CFG_SQ_LEVEL] = row[`MTK_ROW_SQ_LEVEL];
      apb_rdata[`MTK_CFG_SYNC_ERR] = row[`MTK_ROW_SYNC_ERR];
      apb_rdata[`MTK_CFG_DOT_RUN]  = row[`MTK_ROW_DOT_RUN];
    end
    if (apb_sel_status) begin
      apb_rdata[`MTK_ST_BUSY]    = row[`MTK_ROW_BUSY];
      apb_rdata[`MTK_ST_LOCK]    = row[`MTK_ROW_LOCK];
      apb_rdata[`MTK_ST_SQ]      = row[`MTK_ROW_SQ];
      apb_rdata[`MTK_ST_CFGPEND] = cfg_pending;
      apb_rdata[`MTK_ST_ACTIVE]  = merge_act_enable_reg;
      apb_rdata[`MTK_ST_RATE]    = merge_act_rate_reg;
      apb_rdata[`MTK_ST_RSSI]    = row[`MTK_ROW_RSSI];
      apb_rdata[`MTK_ST_FREQ]    = row[`MTK_ROW_FREQ];
    end
    if (apb_sel_crc_cnt) begin
      apb_rdata[CNT_W-1:0] = row_crc;
    end
    if (apb_sel_ovr_cnt) begin
      apb_rdata[CNT_W-1:0] = add_saturate(row_ovr, merge_defer_reg);
    end
    if (apb_sel_abt_cnt) begin
      apb_rdata = row[`MTK_ROW_ABT_LSB+:4*ABT_W];
    end
  end

endmodule
