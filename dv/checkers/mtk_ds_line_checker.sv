// ============================================================================
// mtk_ds_line_checker.sv : assertions of the code search line
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_line_checker #(
    parameter LINE_LAT    = 12,
    parameter WRITE_PHASE = 1,
    parameter READ_PHASE  = 2,
    parameter READS       = 8,
    parameter CH_ADDR_W   = 7,
    parameter ADDR_W      = 11
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_valid,
    input wire [`MTK_DS_TAG_W-1:0] s_tag,
    input wire                     m_valid,
    input wire                     array_en,
    input wire                     array_we,
    input wire [       ADDR_W-1:0] array_addr,
    input wire [8*2*`MTK_DS_Q_W-1:0] array_wmask
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam ROW_SEL_W = 3;
  localparam ROW_SAMPLES = 8;
  localparam SAMPLE_W = 2 * `MTK_DS_Q_W;
  localparam DEPTH = (LINE_LAT > SLOT) ? LINE_LAT : SLOT;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Slot history
  // ==========================================================================
  // Bit k of history is s_valid k cycles ago; writes marks beats with an
  // even j.
  reg  [DEPTH:0] history_reg;
  reg  [DEPTH:0] writes_reg;
  reg  [DEPTH:0] known_reg;
  wire [DEPTH:0] history = {history_reg[DEPTH-1:0], s_valid};
  wire [`MTK_SIDX_W-1:0] s_index = s_tag[`MTK_TAG_SIDX];
  wire [DEPTH:0] writes = {writes_reg[DEPTH-1:0], s_valid && !s_index[0]};
  wire [DEPTH:0] known = {known_reg[DEPTH-1:0], 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      history_reg <= '0;
      writes_reg  <= '0;
      known_reg   <= '0;
    end else begin
      history_reg <= history;
      writes_reg  <= writes;
      known_reg   <= known;
    end
  end

  reg [CH_ADDR_W-1:0] channel_reg;

  always @(posedge clk) begin
    if (s_valid) channel_reg <= s_tag[CH_ADDR_W-1:0];
  end

  // Row and byte of line sample j / 2, sub-line of hypothesis t
  wire [`MTK_SIDX_W-2:0] s_sample = s_index[`MTK_SIDX_W-1:1];
  wire [`MTK_SIDX_W-2:0] s_hypothesis = s_sample - {{(`MTK_SIDX_W - 2) {1'b0}}, !s_index[0]};
  reg  [ROW_SEL_W:0] write_row_reg;
  reg  [ROW_SEL_W-1:0] write_byte_reg;
  reg                read_parity_reg;
  reg  [ROW_SEL_W-1:0] first_row_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      write_row_reg   <= {s_sample[0], s_sample[6:4]};
      write_byte_reg  <= s_sample[3:1];
      read_parity_reg <= s_hypothesis[0];
    end
    if (history[READ_PHASE]) first_row_reg <= array_addr[ROW_SEL_W-1:0];
  end

  // ==========================================================================
  // Input spacing and fixed latency
  // ==========================================================================
  a_input_spacing :
  assert property (s_valid |-> (history_reg[SLOT-2:0] == '0))
  else $error("mtk_ds_line: two beats within %0d cycles at %0t", SLOT, $time);

  a_latency :
  assert property (known[LINE_LAT] |-> (m_valid == history[LINE_LAT]))
  else $error("mtk_ds_line: m_valid not exactly %0d cycles after s_valid at %0t", LINE_LAT, $time);

  a_no_early_output :
  assert property (!known[LINE_LAT] |-> !m_valid)
  else $error("mtk_ds_line: m_valid before any beat at %0t", $time);

  // ==========================================================================
  // Slot phases of the array
  // ==========================================================================
  wire array_write = array_en && array_we;
  wire array_read = array_en && !array_we;

  a_write_phase :
  assert property (array_write == writes[WRITE_PHASE])
  else $error("mtk_ds_line: write outside its phase or missing at %0t", $time);

  a_read_phases :
  assert property (array_read == (|history[READ_PHASE+:READS]))
  else $error("mtk_ds_line: read outside the %0d read phases or missing at %0t", READS, $time);

  a_own_channel :
  assert property (array_en |-> (array_addr[ADDR_W-1-:CH_ADDR_W] == channel_reg))
  else $error("mtk_ds_line: access to another channel's rows at %0t", $time);

  // The eight reads of a slot take the eight rows of one sub-line in turn
  reg [ADDR_W-1:0] previous_addr_reg;

  always @(posedge clk) begin
    previous_addr_reg <= array_addr;
  end

  wire [ROW_SEL_W-1:0] next_row = previous_addr_reg[ROW_SEL_W-1:0] + 1'b1;

  a_read_rows :
  assert property (array_read && !history[READ_PHASE] |->
      (array_addr == {previous_addr_reg[ADDR_W-1:ROW_SEL_W], next_row}))
  else $error("mtk_ds_line: read rows out of turn at %0t", $time);

  a_write_place :
  assert property (array_write |-> (array_addr == {channel_reg, write_row_reg}) &&
      (array_wmask == ({{(ROW_SAMPLES - 1) * SAMPLE_W{1'b0}}, {SAMPLE_W{1'b1}}} << (write_byte_reg * SAMPLE_W))))
  else $error("mtk_ds_line: sample written to the wrong row or byte at %0t", $time);

  a_read_subline :
  assert property (array_read |-> (array_addr[ROW_SEL_W] == read_parity_reg))
  else $error("mtk_ds_line: window read from the other sub-line at %0t", $time);

  a_read_all_rows :
  assert property (history[READ_PHASE+READS] |->
      (previous_addr_reg[ROW_SEL_W-1:0] + 1'b1 == first_row_reg))
  else $error("mtk_ds_line: the reads of a slot missed a row at %0t", $time);

  // ==========================================================================
  // Control known
  // ==========================================================================
  a_control_known :
  assert property (!$isunknown({m_valid, array_en}))
  else $error("mtk_ds_line: unknown m_valid or array enable at %0t", $time);

  a_access_known :
  assert property (array_en |-> !$isunknown({array_we, array_addr}))
  else $error("mtk_ds_line: unknown array access at %0t", $time);

endmodule

bind mtk_ds_line mtk_ds_line_checker #(
    .LINE_LAT   (LINE_LAT),
    .WRITE_PHASE(WRITE_PHASE),
    .READ_PHASE (READ_PHASE),
    .READS      (READS),
    .CH_ADDR_W  (CH_ADDR_W),
    .ADDR_W     (ADDR_W)
) u_ds_line_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_tag     (s_tag),
    .m_valid   (m_valid),
    .array_en  (array_en),
    .array_we  (array_we),
    .array_addr (array_addr),
    .array_wmask(array_wmask)
);
