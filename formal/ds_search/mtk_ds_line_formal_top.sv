// ============================================================================
// mtk_ds_line_formal_top.sv : slot phases of the search line
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_line_formal_top #(
    parameter NUM_CHANNELS = 2
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_valid,
    input wire [`MTK_DS_TAG_W-1:0] s_tag,
    input wire [  `MTK_FILT_W-1:0] s_mf_i,
    input wire [  `MTK_FILT_W-1:0] s_mf_q
);

  localparam SLOT = `MTK_SLOT_CYCLES;
  localparam SIDX_W = `MTK_SIDX_W;
  localparam LINE_LAT = dut.LINE_LAT;
  localparam WRITE_PHASE = dut.WRITE_PHASE;
  localparam READ_PHASE = dut.READ_PHASE;
  localparam READS = dut.READS;
  localparam CH_ADDR_W = dut.CH_ADDR_W;
  localparam ADDR_W = dut.ADDR_W;
  localparam ROW_SEL_W = dut.ROW_SEL_W;
  localparam ROW_SAMPLES = dut.ROW_SAMPLES;
  localparam SAMPLE_W = dut.SAMPLE_W;
  localparam SPAN = (LINE_LAT > SLOT) ? LINE_LAT : SLOT;

  wire                                      m_valid;
  wire [                 `MTK_DS_TAG_W-1:0] m_tag;
  wire [`MTK_DS_LINE_LEN*2*`MTK_DS_Q_W-1:0] m_window;
  wire                                      started;

  mtk_ds_formal_env #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_env (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_valid),
      .tag    (s_tag),
      .started(started)
  );

  mtk_ds_line #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_tag   (s_tag),
      .s_mf_i  (s_mf_i),
      .s_mf_q  (s_mf_q),
      .m_valid (m_valid),
      .m_tag   (m_tag),
      .m_window(m_window)
  );

  wire [SIDX_W-1:0] s_index = s_tag[`MTK_TAG_SIDX];

  // ==========================================================================
  // Beat history and the beat in its slot
  // ==========================================================================
  reg  [SPAN:1] history_reg;
  reg  [SPAN:1] writes_reg;
  wire [SPAN:0] history = {history_reg, s_valid};
  wire [SPAN:0] writes = {writes_reg, s_valid && !s_index[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      history_reg <= {SPAN{1'b0}};
      writes_reg  <= {SPAN{1'b0}};
    end else begin
      history_reg <= history[SPAN-1:0];
      writes_reg  <= writes[SPAN-1:0];
    end
  end

  // Write row and byte of line sample j / 2, sub-line of hypothesis t
  reg [CH_ADDR_W-1:0] channel_reg;
  reg                 write_parity_reg;
  reg [ROW_SEL_W-1:0] write_row_reg;
  reg [ROW_SEL_W-1:0] write_byte_reg;
  reg                 read_parity_reg;

  wire [SIDX_W-2:0] s_sample = s_index[SIDX_W-1:1];
  wire [SIDX_W-2:0] s_hypothesis = s_sample - {{(SIDX_W - 2) {1'b0}}, !s_index[0]};

  always @(posedge clk) begin
    if (s_valid) begin
      channel_reg      <= s_tag[CH_ADDR_W-1:0];
      write_parity_reg <= s_sample[0];
      write_row_reg    <= s_sample[6:4];
      write_byte_reg   <= s_sample[3:1];
      read_parity_reg  <= s_hypothesis[0];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire                 array_write = dut.array_en && dut.array_we;
  wire                 array_read = dut.array_en && !dut.array_we;
  wire [   ADDR_W-1:0] array_addr = dut.array_addr;
  reg  [ROW_SEL_W-1:0] read_row_reg;
  reg  [ROW_SEL_W-1:0] first_row_reg;
  wire [ROW_SEL_W-1:0] next_row = read_row_reg + 1'b1;

  always @(posedge clk) begin
    read_row_reg <= array_addr[ROW_SEL_W-1:0];
    if (history[READ_PHASE]) first_row_reg <= array_addr[ROW_SEL_W-1:0];
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // fixed latency
      assert (m_valid == history[LINE_LAT]);

      // one write per even-j beat at its phase, to its own row and byte
      assert (array_write == writes[WRITE_PHASE]);
      if (array_write) begin
        assert (array_addr == {channel_reg, write_parity_reg, write_row_reg});
        assert (dut.array_wmask == {{(ROW_SAMPLES - 1) * SAMPLE_W{1'b0}}, {SAMPLE_W{1'b1}}} <<
                (write_byte_reg * SAMPLE_W));
      end

      // eight reads per beat, the rows of its own sub-line in turn
      assert (READS * ROW_SAMPLES == `MTK_DS_LINE_LEN);
      assert (array_read == |history[READ_PHASE+:READS]);
      if (array_read) begin
        assert (array_addr[ADDR_W-1:ROW_SEL_W] == {channel_reg, read_parity_reg});
        if (!history[READ_PHASE]) assert (array_addr[ROW_SEL_W-1:0] == next_row);
      end
      if (history[READ_PHASE+READS]) begin
        assert (next_row == first_row_reg);
      end
    end
  end

endmodule
