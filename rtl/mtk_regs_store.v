// ============================================================================
// mtk_regs_store.v : per-channel register RAM and its op pipeline
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_regs_store #(
    parameter NUM_CHANNELS = 128,
    parameter DS_MAP       = 0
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
    input  wire                 apb_sel_phase,
    input  wire                 apb_sel_nosync,
    // Bits outside the CFG fields and the clear bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         31:0] apb_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          3:0] apb_wstrb,
    output wire                 apb_op,
    output wire [         31:0] apb_rdata,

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
    output wire [            3:0] cfg_rd_code,
    output wire                   cfg_wr_valid,
    output wire [  `MTK_CH_W-1:0] cfg_wr_channel,
    output wire                   cfg_wr_enable,
    output wire [`MTK_RATE_W-1:0] cfg_wr_rate,
    output wire [  `MTK_CH_W-1:0] act_rd_channel,
    input  wire                   act_rd_enable,
    input  wire [`MTK_RATE_W-1:0] act_rd_rate,

    // Table-write and CODE-change clear requests, DS map only
    output wire                 clear_valid,
    output wire [`MTK_CH_W-1:0] clear_channel,
    // Write generations of the code table entries, DS map only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MTK_DS_CODES*`MTK_DS_TGEN_W-1:0] code_gen,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Tracking status, DS map only
    input wire                                ts_valid,
    // Channel bits above the array depth are unused at small counts
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [               `MTK_CH_W-1:0] ts_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [          `MTK_DS_STATE_W-1:0] ts_state,
    input wire [`MTK_DS_CODE_PHASE_W-1:0] ts_phase,
    input wire                                ts_nosync,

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
  localparam DS = (DS_MAP != 0);
  localparam ADDR_W = (N > 1) ? $clog2(N) : 1;
  localparam ROW_W = DS ? `MTK_DS_RAM_W : `MTK_ROW_W;
  localparam TGEN_W = `MTK_DS_TGEN_W;
  localparam TRACK_W = `MTK_DS_STATE_W + `MTK_DS_CODE_PHASE_W + 1;
  localparam CNT_W = `MTK_CNT_W;
  localparam ABT_W = `MTK_ABT_CNT_W;
  localparam DEFER_W = `MTK_OVR_DEFER_W;
  localparam ST_W = 3 + `MTK_RSSI_W + `MTK_FREQ_W;

  // The DS reset has RATE 0 and CODE 0, and THRESH sits where SQ_LEVEL does
  localparam [31:0] CFG_RESET = DS ? `MTK_DS_CFG_RESET : `MTK_CFG_RESET;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [ABT_W-1:0] ABT_MAX = {ABT_W{1'b1}};

  // Op kinds
  localparam [2:0] OP_SWEEP = 3'd0;
  localparam [2:0] OP_CFG = 3'd1;
  localparam [2:0] OP_EVENT = 3'd2;
  localparam [2:0] OP_APB = 3'd3;
  localparam [2:0] OP_STATUS = 3'd4;
  localparam [2:0] OP_TRACK = 3'd5;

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
  wire phase_track = DS && (phase_reg == 4'd9);
  wire phase_sweep = !phase_cfg && !phase_event && !phase_apb && !phase_status && !phase_track;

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
  // Tracking status holding register
  // ==========================================================================
  reg                track_valid_reg;
  reg [ ADDR_W-1:0] track_channel_reg;
  reg [TRACK_W-1:0] track_data_reg;

  wire track_take = phase_track && track_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_valid_reg <= 1'b0;
    end else if (ts_valid) begin
      track_valid_reg <= 1'b1;
    end else if (track_take) begin
      track_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ts_valid) begin
      track_channel_reg <= ts_channel[ADDR_W-1:0];
      track_data_reg    <= {ts_state, ts_phase, ts_nosync};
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
    if (phase_track) begin
      op_valid   = track_take;
      op_kind    = OP_TRACK;
      op_channel = track_channel_reg;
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
  // Read by the DS map only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [    TRACK_W-1:0] merge_track_reg;
  /* verilator lint_on UNUSEDSIGNAL */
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
    merge_track_reg      <= track_data_reg;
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

  reg [ROW_W-1:0] row_base_next;
  reg             base_changed;

  always @(*) begin
    row_base_next = row;
    base_changed  = 1'b0;
    case (merge_kind_reg)
      OP_SWEEP: begin
        row_base_next[`MTK_ROW_OVR_CNT] = add_saturate(row_ovr, merge_defer_reg);
        base_changed                    = 1'b1;
      end
      OP_EVENT: begin
        base_changed = 1'b1;
        if (merge_event_reg == EV_PAGE_OVR) begin
          row_base_next[`MTK_ROW_OVR_CNT] = add_saturate(row_ovr, {{(DEFER_W - 1) {1'b0}}, 1'b1});
        end else if (merge_event_reg == EV_CRC) begin
          row_base_next[`MTK_ROW_CRC_CNT] = add_saturate(row_crc, {{(DEFER_W - 1) {1'b0}}, 1'b1});
        end else if (row_abt != ABT_MAX) begin
          row_base_next[`MTK_ROW_ABT_LSB+ABT_W*merge_reason_reg+:ABT_W] = row_abt + 1'b1;
        end
      end
      OP_STATUS: begin
        {row_base_next[`MTK_ROW_BUSY], row_base_next[`MTK_ROW_LOCK], row_base_next[`MTK_ROW_SQ],
         row_base_next[`MTK_ROW_RSSI], row_base_next[`MTK_ROW_FREQ]} = merge_status_reg;
        base_changed = 1'b1;
      end
      OP_APB: begin
        if (apb_write && apb_sel_cfg) begin
          if (apb_wstrb[0]) begin
            row_base_next[`MTK_ROW_ENABLE]   = apb_wdata[`MTK_CFG_ENABLE];
            row_base_next[`MTK_ROW_RATE]     = DS ? 2'd0 : apb_wdata[`MTK_CFG_RATE];
            row_base_next[`MTK_ROW_CRC_DROP] = apb_wdata[`MTK_CFG_CRC_DROP];
          end
          if (apb_wstrb[1]) begin
            row_base_next[`MTK_ROW_SQ_LEVEL] = apb_wdata[`MTK_CFG_SQ_LEVEL];
          end
          if (apb_wstrb[2]) begin
            row_base_next[`MTK_ROW_SYNC_ERR] = apb_wdata[`MTK_CFG_SYNC_ERR];
            row_base_next[`MTK_ROW_DOT_RUN]  = apb_wdata[`MTK_CFG_DOT_RUN];
          end
          base_changed = 1'b1;
        end
        if (apb_clear && apb_sel_crc_cnt) begin
          row_base_next[`MTK_ROW_CRC_CNT] = {CNT_W{1'b0}};
          base_changed                    = 1'b1;
        end
        if (apb_clear && apb_sel_ovr_cnt) begin
          row_base_next[`MTK_ROW_OVR_CNT] = {CNT_W{1'b0}};
          base_changed                    = 1'b1;
        end
        if (apb_write && apb_sel_abt_cnt) begin
          row_base_next[`MTK_ROW_ABT_LSB+:4*ABT_W] = row[`MTK_ROW_ABT_LSB+:4*ABT_W] & ~abt_clear;
          base_changed                             = 1'b1;
        end
      end
      default: begin
        base_changed = 1'b0;
      end
    endcase
  end

  // ==========================================================================
  // DS fields: code entry, table generation, tracking status
  // ==========================================================================
  reg  [ROW_W-1:0] row_next;
  reg              row_changed;
  wire [     31:0] ds_rdata;
  wire [      3:0] row_code;
  wire             table_clear;
  wire             code_clear;

  generate
    if (DS) begin : g_ds
      localparam SEL_W = `MTK_DS_CODE_SEL_W;
      localparam CODE_PHASE_W = `MTK_DS_CODE_PHASE_W;

      wire [       SEL_W-1:0] written_code = apb_wdata[`MTK_DS_CFG_CODE];
      wire [      TGEN_W-1:0] row_tgen = row[`MTK_DS_RAM_TGEN];
      wire [      TGEN_W-1:0] row_code_gen = code_gen[row_code*TGEN_W+:TGEN_W];
      wire [      TGEN_W-1:0] written_code_gen = code_gen[written_code*TGEN_W+:TGEN_W];
      wire [ CNT_W-1:0] row_nosync = row[`MTK_DS_RAM_NOSYNC];

      wire [`MTK_DS_STATE_W-1:0] track_state = merge_track_reg[TRACK_W-1-:`MTK_DS_STATE_W];
      wire [   CODE_PHASE_W-1:0] track_phase = merge_track_reg[CODE_PHASE_W:1];
      wire                       track_nosync = merge_track_reg[0];

      // A CFG write loads TGEN only when it clears the channel itself
      wire cfg_write0 = merge_apb && apb_write && apb_sel_cfg && apb_wstrb[0];
      wire code_changed = (written_code != row_code);
      wire enabling = !merge_act_enable_reg && apb_wdata[`MTK_DS_CFG_ENABLE];
      wire clearing_write = cfg_write0 && ((merge_act_enable_reg && code_changed) || enabling);
      wire nosync_clear = merge_apb && apb_clear && apb_sel_nosync;

      assign row_code    = row[`MTK_DS_RAM_CODE];
      assign table_clear = merge_valid_reg && (merge_kind_reg == OP_CFG) && (row_tgen != row_code_gen);
      assign code_clear  = cfg_write0 && merge_act_enable_reg && code_changed;

      always @(*) begin
        row_next    = row_base_next;
        row_changed = base_changed;
        if (table_clear) begin
          row_next[`MTK_DS_RAM_TGEN] = row_code_gen;
          row_changed                = 1'b1;
        end
        if (merge_kind_reg == OP_TRACK) begin
          row_next[`MTK_DS_RAM_STATE]  = track_state;
          row_next[`MTK_DS_RAM_PHASE]  = track_phase;
          row_next[`MTK_DS_RAM_NOSYNC] = add_saturate(row_nosync, {{(DEFER_W - 1) {1'b0}}, track_nosync});
          row_changed                  = 1'b1;
        end
        if (cfg_write0) begin
          row_next[`MTK_DS_RAM_CODE] = written_code;
        end
        if (clearing_write) begin
          row_next[`MTK_DS_RAM_TGEN] = written_code_gen;
        end
        if (nosync_clear) begin
          row_next[`MTK_DS_RAM_NOSYNC] = {CNT_W{1'b0}};
          row_changed                  = 1'b1;
        end
      end

      // Read word of the registers that differ from Mintaka-RX
      reg [31:0] word;

      always @(*) begin
        word = 32'd0;
        if (apb_sel_cfg) begin
          word[`MTK_DS_CFG_ENABLE]   = row[`MTK_ROW_ENABLE];
          word[`MTK_DS_CFG_CRC_DROP] = row[`MTK_ROW_CRC_DROP];
          word[`MTK_DS_CFG_CODE]     = row_code;
          word[`MTK_DS_CFG_THRESH]   = row[`MTK_ROW_SQ_LEVEL];
          word[`MTK_DS_CFG_SYNC_ERR] = row[`MTK_ROW_SYNC_ERR];
          word[`MTK_DS_CFG_DOT_RUN]  = row[`MTK_ROW_DOT_RUN];
        end
        if (apb_sel_status) begin
          word[`MTK_DS_STATUS_BUSY]    = row[`MTK_ROW_BUSY];
          word[`MTK_DS_STATUS_LOCK]    = row[`MTK_ROW_LOCK];
          word[`MTK_DS_STATUS_CFGPEND] = merge_act_enable_reg != row[`MTK_ROW_ENABLE];
          word[`MTK_DS_STATUS_ACTIVE]  = merge_act_enable_reg;
          word[`MTK_DS_STATUS_STATE]   = row[`MTK_DS_RAM_STATE];
          word[`MTK_DS_STATUS_RSSI]    = row[`MTK_ROW_RSSI];
          word[`MTK_DS_STATUS_FREQ]    = row[`MTK_ROW_FREQ];
        end
        if (apb_sel_phase) begin
          word[CODE_PHASE_W-1:0] = row[`MTK_DS_RAM_PHASE];
        end
        if (apb_sel_nosync) begin
          word[CNT_W-1:0] = row_nosync;
        end
      end

      assign ds_rdata = word;
    end else begin : g_rx
      always @(*) begin
        row_next    = row_base_next;
        row_changed = base_changed;
      end

      assign ds_rdata    = 32'd0;
      assign row_code    = 4'd0;
      assign table_clear = 1'b0;
      assign code_clear  = 1'b0;
    end
  endgenerate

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
  assign cfg_rd_code     = row_code;

  assign cfg_wr_valid = merge_apb && apb_write && apb_sel_cfg && apb_wstrb[0];
  assign cfg_wr_channel = apb_channel;
  assign cfg_wr_enable = apb_wdata[`MTK_CFG_ENABLE];
  assign cfg_wr_rate = DS ? 2'd0 : apb_wdata[`MTK_CFG_RATE];

  // ==========================================================================
  // Clear requests, R + 1
  // ==========================================================================
  // The table-write request comes at phase 3, in the commit of the beat whose
  // read found it, and the CODE-change request at phase 6 or 14.
  reg [`MTK_CH_W-1:0] read_channel_reg;

  always @(posedge clk) begin
    if (cfg_rd_valid) begin
      read_channel_reg <= cfg_rd_channel;
    end
  end

  assign clear_valid   = table_clear || code_clear;
  assign clear_channel = table_clear ? read_channel_reg : apb_channel;

  // ==========================================================================
  // Read word, R + 1
  // ==========================================================================
  wire written_enable = row[`MTK_ROW_ENABLE];
  wire [`MTK_RATE_W-1:0] written_rate = row[`MTK_ROW_RATE];
  wire cfg_pending = (written_enable != merge_act_enable_reg) ||
      (written_enable && merge_act_enable_reg && (written_rate != merge_act_rate_reg));

  reg [31:0] rx_rdata;

  always @(*) begin
    rx_rdata = 32'd0;
    if (apb_sel_cfg) begin
      rx_rdata[`MTK_CFG_ENABLE]   = row[`MTK_ROW_ENABLE];
      rx_rdata[`MTK_CFG_RATE]     = row[`MTK_ROW_RATE];
      rx_rdata[`MTK_CFG_CRC_DROP] = row[`MTK_ROW_CRC_DROP];
      rx_rdata[`MTK_CFG_SQ_LEVEL] = row[`MTK_ROW_SQ_LEVEL];
      rx_rdata[`MTK_CFG_SYNC_ERR] = row[`MTK_ROW_SYNC_ERR];
      rx_rdata[`MTK_CFG_DOT_RUN]  = row[`MTK_ROW_DOT_RUN];
    end
    if (apb_sel_status) begin
      rx_rdata[`MTK_ST_BUSY]    = row[`MTK_ROW_BUSY];
      rx_rdata[`MTK_ST_LOCK]    = row[`MTK_ROW_LOCK];
      rx_rdata[`MTK_ST_SQ]      = row[`MTK_ROW_SQ];
      rx_rdata[`MTK_ST_CFGPEND] = cfg_pending;
      rx_rdata[`MTK_ST_ACTIVE]  = merge_act_enable_reg;
      rx_rdata[`MTK_ST_RATE]    = merge_act_rate_reg;
      rx_rdata[`MTK_ST_RSSI]    = row[`MTK_ROW_RSSI];
      rx_rdata[`MTK_ST_FREQ]    = row[`MTK_ROW_FREQ];
    end
    if (apb_sel_crc_cnt) begin
      rx_rdata[CNT_W-1:0] = row_crc;
    end
    if (apb_sel_ovr_cnt) begin
      rx_rdata[CNT_W-1:0] = add_saturate(row_ovr, merge_defer_reg);
    end
    if (apb_sel_abt_cnt) begin
      rx_rdata = row[`MTK_ROW_ABT_LSB+:4*ABT_W];
    end
  end

  // The DS word replaces CFG and STATUS and adds PHASE and NOSYNC_CNT
  wire ds_word = DS && (apb_sel_cfg || apb_sel_status || apb_sel_phase || apb_sel_nosync);

  assign apb_rdata = ds_word ? ds_rdata : rx_rdata;

endmodule
