// ============================================================================
// mtk_input_sched.v : input FIFO and slot pop of the sample stream
// ============================================================================
`include "mtk_defs.vh"

// Bits [15:12] and [31:28] of the sample word are ignored
/* verilator lint_off UNUSEDSIGNAL */
module mtk_input_sched #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [                 31:0] s_axis_tdata,
    input  wire [        `MTK_CH_W-1:0] s_axis_tuser,
    input  wire                         s_axis_tvalid,
    output wire                         s_axis_tready,
    input  wire [     NUM_CHANNELS-1:0] act_enable,
    input  wire                         slot_pop,
    output wire                         beat_valid,
    output wire [        `MTK_CH_W-1:0] beat_channel,
    output wire [      2*`MTK_IN_W-1:0] beat_data,
    output wire                         ovr_valid,
    output wire [        `MTK_CH_W-1:0] ovr_channel,
    output wire [`MTK_FIFO_LEVEL_W-1:0] fifo_level
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam N = NUM_CHANNELS;
  localparam CH_SPAN = 1 << `MTK_CH_W;
  localparam [`MTK_CH_W:0] CH_LIMIT = N[`MTK_CH_W:0];
  localparam DATA_W = 2 * `MTK_IN_W;
  localparam ENTRY_W = 1 + `MTK_CH_W + DATA_W;
  localparam DEPTH = `MTK_FIFO_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = `MTK_FIFO_LEVEL_W;

  // FIFO entry fields
  localparam ENTRY_EPOCH = DATA_W + `MTK_CH_W;
  localparam ENTRY_CH_LSB = DATA_W;

  // ==========================================================================
  // Ready, high from the cycle after reset ends
  // ==========================================================================
  reg tready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tready_reg <= 1'b0;
    end else begin
      tready_reg <= 1'b1;
    end
  end

  // Ready drops with rst_n in the same cycle, so no beat is taken at the
  // edge that starts a reset.
  assign s_axis_tready = tready_reg && rst_n;

  // ==========================================================================
  // Enable epochs
  // ==========================================================================
  // Every enable of a channel flips its epoch bit. A beat carries the bit of
  // its transfer, so a beat that waited through a disable and a new enable is
  // still recognized at pop.
  reg  [N-1:0] enable_prev_reg;
  reg  [N-1:0] epoch_reg;
  wire [N-1:0] epoch_now = epoch_reg ^ (act_enable & ~enable_prev_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_prev_reg <= {N{1'b0}};
      epoch_reg       <= {N{1'b0}};
    end else begin
      enable_prev_reg <= act_enable;
      epoch_reg       <= epoch_now;
    end
  end

  // Channel-indexed views over the whole channel number range
  wire [CH_SPAN-1:0] enable_wide;
  wire [CH_SPAN-1:0] epoch_now_wide;

  generate
    if (N < CH_SPAN) begin : g_narrow
      assign enable_wide = {{(CH_SPAN - N) {1'b0}}, act_enable};
      assign epoch_now_wide = {{(CH_SPAN - N) {1'b0}}, epoch_now};
    end else begin : g_full
      assign enable_wide = act_enable;
      assign epoch_now_wide = epoch_now;
    end
  endgenerate

  // ==========================================================================
  // Transfer, the fate of a beat is decided in its transfer cycle
  // ==========================================================================
  wire               in_range = ({1'b0, s_axis_tuser} < CH_LIMIT);
  wire               transfer = s_axis_tvalid && s_axis_tready;
  wire               transfer_ok = transfer && in_range && enable_wide[s_axis_tuser];

  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [LEVEL_W-1:0] level_reg;

  wire               full = (level_reg == DEPTH);
  wire               empty = (level_reg == {LEVEL_W{1'b0}});
  wire               push = transfer_ok && !full;
  wire               overrun = transfer_ok && full;
  wire               pop = slot_pop && !empty;

  // ==========================================================================
  // FIFO pointers and level
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop && !push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  assign fifo_level = level_reg;

  // ==========================================================================
  // Overrun report
  // ==========================================================================
  reg                 ovr_valid_reg;
  reg [`MTK_CH_W-1:0] ovr_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ovr_valid_reg <= 1'b0;
    end else begin
      ovr_valid_reg <= overrun;
    end
  end

  always @(posedge clk) begin
    if (overrun) begin
      ovr_channel_reg <= s_axis_tuser;
    end
  end

  assign ovr_valid   = ovr_valid_reg;
  assign ovr_channel = ovr_channel_reg;

  // ==========================================================================
  // FIFO array
  // ==========================================================================
  // Pointers meet only when the FIFO is empty (no pop) or full (no push), so
  // the array never sees a read and a write of one row.
  wire [ENTRY_W-1:0] fifo_rd_data;
  wire [ENTRY_W-1:0] fifo_wr_data = {
    epoch_now_wide[s_axis_tuser],
    s_axis_tuser,
    s_axis_tdata[`MTK_IN_I_LSB+:`MTK_IN_W],
    s_axis_tdata[`MTK_IN_Q_LSB+:`MTK_IN_W]
  };

  mtk_sram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(PTR_W)
  ) u_fifo (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(fifo_wr_data),
      .rd_en  (pop),
      .rd_addr(rd_ptr_reg),
      .rd_data(fifo_rd_data)
  );

  // ==========================================================================
  // Pop stage, enable checked again
  // ==========================================================================
  reg pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_reg <= 1'b0;
    end else begin
      pop_reg <= pop;
    end
  end

  wire [ENTRY_W-1:0] rd_word = fifo_rd_data;
  wire [`MTK_CH_W-1:0] rd_channel = rd_word[ENTRY_CH_LSB+:`MTK_CH_W];
  wire rd_epoch = rd_word[ENTRY_EPOCH];
  wire rd_live = enable_wide[rd_channel] && (epoch_now_wide[rd_channel] == rd_epoch);

  reg beat_valid_reg;
  reg [`MTK_CH_W-1:0] beat_channel_reg;
  reg [DATA_W-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= pop_reg && rd_live;
    end
  end

  always @(posedge clk) begin
    if (pop_reg) begin
      beat_channel_reg <= rd_channel;
      beat_data_reg    <= rd_word[DATA_W-1:0];
    end
  end

  assign beat_valid   = beat_valid_reg;
  assign beat_channel = beat_channel_reg;
  assign beat_data    = beat_data_reg;

endmodule
