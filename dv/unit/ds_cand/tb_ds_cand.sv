// ============================================================================
// tb_ds_cand.sv : testbench of the code search candidate unit
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_ds_defs.vh"

module tb_ds_cand #(
    parameter NUM_CHANNELS = 8
);

  localparam LANES = `MTK_DS_LANES;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam POWER_W = `MTK_DS_POWER_W;
  localparam ROW_W = `MTK_DS_ROW_W;
  localparam ADDR_W = $clog2(NUM_CHANNELS);

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                                rst_n;
  reg                                s_start;
  reg  [        `MTK_DS_TAG_W-1:0]   s_tag;
  reg  [     `MTK_DS_ENERGY_W-1:0]   s_energy;
  reg  [                LANES-1:0]   s_bin_valid;
  reg  [          LANES*BIN_W-1:0]   s_bin_index;
  reg  [        LANES*POWER_W-1:0]   s_bin_power;
  wire                               m_valid;
  wire [        `MTK_DS_TAG_W-1:0]   m_tag;
  wire                               m_searching;
  wire                               m_det;
  wire [      `MTK_DS_PHASE_W-1:0]   m_det_phase;
  wire [        `MTK_DS_BIN_W-1:0]   m_det_bin;
  wire [        `MTK_DS_SUM_W-1:0]   m_det_sum;
  wire [      `MTK_DS_LOOKS_W-1:0]   m_det_looks;
  wire [      `MTK_DS_FLOOR_W-1:0]   m_det_floor;

  mtk_ds_cand #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_start    (s_start),
      .s_tag      (s_tag),
      .s_energy   (s_energy),
      .s_bin_valid(s_bin_valid),
      .s_bin_index(s_bin_index),
      .s_bin_power(s_bin_power),
      .m_valid    (m_valid),
      .m_tag      (m_tag),
      .m_searching(m_searching),
      .m_det      (m_det),
      .m_det_phase(m_det_phase),
      .m_det_bin  (m_det_bin),
      .m_det_sum  (m_det_sum),
      .m_det_looks(m_det_looks),
      .m_det_floor(m_det_floor)
  );

  // ==========================================================================
  // Expected rows and outputs
  // ==========================================================================
  typedef struct {
    bit [ADDR_W-1:0] channel;
    bit [ROW_W-1:0]  row;
    bit              searching;
    bit              det;
    bit [6:0]        phase;
    bit [6:0]        bin;
    bit [18:0]       sum;
    bit [2:0]        looks;
    bit [19:0]       floor;
  } expect_t;

  expect_t expected[$];
  int writes = 0;
  int outputs = 0;
  int detections = 0;
  int errors = 0;
  string stim_dir;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $error("tb_ds_cand: %s at %0t", text, $time);
  endtask

  task automatic read_expected();
    int handle;
    expect_t entry;
    bit [31:0] channel;
    handle = $fopen({stim_dir, "/expect.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_cand: no expect.txt in %s", stim_dir);
    while ($fscanf(handle, "%h %h %h %h %h %h %h %h %h\n", channel, entry.row, entry.searching,
                   entry.det, entry.phase, entry.bin, entry.sum, entry.looks, entry.floor) == 9) begin
      entry.channel = channel[ADDR_W-1:0];
      expected.push_back(entry);
    end
    $fclose(handle);
  endtask

  // Row writes of the bank, in beat order
  always @(posedge clk) begin
    if (rst_n && dut.u_bank.wr_en) begin
      if (writes >= expected.size()) begin
        fail("row write past the last beat");
      end else begin
        if (dut.u_bank.wr_addr !== expected[writes].channel) begin
          fail($sformatf("beat %0d written to channel %0d, expected %0d", writes,
                         dut.u_bank.wr_addr, expected[writes].channel));
        end
        if (dut.u_bank.wr_data !== expected[writes].row) begin
          fail($sformatf("beat %0d row\n  got      %h\n  expected %h", writes,
                         dut.u_bank.wr_data, expected[writes].row));
        end
      end
      writes++;
    end
  end

  // Search outputs
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (outputs < expected.size()) begin
        expect_t entry;
        entry = expected[outputs];
        if (m_searching !== entry.searching) fail($sformatf("beat %0d searching", outputs));
        if (m_det !== entry.det) fail($sformatf("beat %0d det %0d", outputs, m_det));
        if ({m_det_phase, m_det_bin, m_det_sum, m_det_looks, m_det_floor} !==
            {entry.phase, entry.bin, entry.sum, entry.looks, entry.floor}) begin
          fail($sformatf("beat %0d handoff %0d %0d %0d %0d %0d", outputs, m_det_phase,
                         $signed(m_det_bin), m_det_sum, m_det_looks, m_det_floor));
        end
        if (m_tag[ADDR_W-1:0] !== entry.channel) fail($sformatf("beat %0d tag", outputs));
        detections += m_det;
      end
      outputs++;
    end
  end

  // ==========================================================================
  // Stimulus, one line per cycle
  // ==========================================================================
  initial begin
    int handle;
    bit [31:0] start;
    bit [`MTK_DS_TAG_W-1:0] tag;
    bit [31:0] energy;
    bit [31:0] valid;
    bit [31:0] index[LANES];
    bit [31:0] power[LANES];
    if (!$value$plusargs("stim_dir=%s", stim_dir)) stim_dir = ".";
    read_expected();
    rst_n       = 1'b0;
    s_start     = 1'b0;
    s_tag       = '0;
    s_energy    = '0;
    s_bin_valid = '0;
    s_bin_index = '0;
    s_bin_power = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    handle = $fopen({stim_dir, "/stim.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_cand: no stim.txt in %s", stim_dir);
    while ($fscanf(handle, "%h %h %h %h %h %h %h %h %h %h %h %h\n", start, tag, energy, valid,
                   index[0], index[1], index[2], index[3], power[0], power[1], power[2],
                   power[3]) == 12) begin
      s_start     <= start[0];
      s_tag       <= tag;
      s_energy    <= energy[`MTK_DS_ENERGY_W-1:0];
      s_bin_valid <= valid[LANES-1:0];
      for (int lane = 0; lane < LANES; lane++) begin
        s_bin_index[lane*BIN_W+:BIN_W]     <= index[lane][BIN_W-1:0];
        s_bin_power[lane*POWER_W+:POWER_W] <= power[lane][POWER_W-1:0];
      end
      @(posedge clk);
    end
    $fclose(handle);
    s_start     <= 1'b0;
    s_bin_valid <= '0;
    repeat (64) @(posedge clk);

    if (writes != expected.size()) fail($sformatf("%0d row writes for %0d beats", writes, expected.size()));
    if (outputs != expected.size()) fail($sformatf("%0d outputs for %0d beats", outputs, expected.size()));
    $display("tb_ds_cand: %0d beats, %0d rows compared, %0d detections, %0d errors",
             expected.size(), writes, detections, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
