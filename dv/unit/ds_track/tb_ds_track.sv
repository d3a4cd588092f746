// ============================================================================
// tb_ds_track.sv : testbench of the DS tracking unit
// ============================================================================
`timescale 1ns / 1ps
`include "mtk_ds_defs.vh"

module tb_ds_track #(
    parameter NUM_CHANNELS = 8
);

  localparam TAG_W = `MTK_DS_TAG_W;
  localparam CH_W = `MTK_CH_W;

  // ==========================================================================
  // Clock and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                             rst_n;
  reg                             s_valid;
  reg  [               TAG_W-1:0] s_tag;
  reg  [         `MTK_SIDE_W-1:0] s_side;
  reg  [         `MTK_FILT_W-1:0] s_mf_i;
  reg  [         `MTK_FILT_W-1:0] s_mf_q;
  reg  [         `MTK_RSSI_W-1:0] s_rssi;
  wire [  `MTK_DS_CODE_SEL_W-1:0] code_rd_sel;
  wire [       `MTK_DS_CHIPS-1:0] code_rd_chips;
  reg                             ho_valid;
  reg  [               TAG_W-1:0] ho_tag;
  reg  [     `MTK_DS_PHASE_W-1:0] ho_phase;
  reg  [       `MTK_DS_BIN_W-1:0] ho_bin;
  reg                             lock_valid;
  reg  [                CH_W-1:0] lock_channel;
  reg                             lock_value;
  reg                             fll_rd_en;
  reg  [                CH_W-1:0] fll_rd_channel;
  wire [         `MTK_FLLH_W-1:0] fll_rd_data;
  wire                            m_valid;
  wire [               TAG_W-1:0] m_tag;
  wire [         `MTK_SIDE_W-1:0] m_side;
  wire [          `MTK_SYM_W-1:0] m_i;
  wire [          `MTK_SYM_W-1:0] m_q;
  wire                            ev_valid;
  wire [                CH_W-1:0] ev_channel;
  wire [           `MTK_EV_W-1:0] ev_code;
  wire [    `MTK_EVENT_TGT_W-1:0] ev_index;
  wire [          `MTK_GEN_W-1:0] ev_gen;
  wire                            ts_valid;
  wire [                CH_W-1:0] ts_channel;
  wire [     `MTK_DS_STATE_W-1:0] ts_state;
  wire [`MTK_DS_CODE_PHASE_W-1:0] ts_phase;
  wire                            ts_nosync;

  mtk_ds_track #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_tag         (s_tag),
      .s_side        (s_side),
      .s_mf_i        (s_mf_i),
      .s_mf_q        (s_mf_q),
      .s_rssi        (s_rssi),
      .code_rd_sel   (code_rd_sel),
      .code_rd_chips (code_rd_chips),
      .ho_valid      (ho_valid),
      .ho_tag        (ho_tag),
      .ho_phase      (ho_phase),
      .ho_bin        (ho_bin),
      .lock_valid    (lock_valid),
      .lock_channel  (lock_channel),
      .lock_value    (lock_value),
      .fll_rd_en     (fll_rd_en),
      .fll_rd_channel(fll_rd_channel),
      .fll_rd_data   (fll_rd_data),
      .m_valid       (m_valid),
      .m_tag         (m_tag),
      .m_side        (m_side),
      .m_i           (m_i),
      .m_q           (m_q),
      .ev_valid      (ev_valid),
      .ev_channel    (ev_channel),
      .ev_code       (ev_code),
      .ev_index      (ev_index),
      .ev_gen        (ev_gen),
      .ts_valid      (ts_valid),
      .ts_channel    (ts_channel),
      .ts_state      (ts_state),
      .ts_phase      (ts_phase),
      .ts_nosync     (ts_nosync)
  );

  // ==========================================================================
  // Code table
  // ==========================================================================
  reg [`MTK_DS_CHIPS-1:0] table_reg[0:`MTK_DS_CODES-1];
  assign code_rd_chips = table_reg[code_rd_sel];

  // ==========================================================================
  // Expected results, events and history rows
  // ==========================================================================
  typedef struct {
    bit [CH_W-1:0]                 channel;
    bit [`MTK_SIDX_W-1:0]          sidx;
    bit [`MTK_SYM_W-1:0]           i;
    bit [`MTK_SYM_W-1:0]           q;
    bit [`MTK_SIDE_W-1:0]          side;
    bit [`MTK_DS_STATE_W-1:0]      state;
    bit [`MTK_DS_CODE_PHASE_W-1:0] phase;
    bit                            nosync;
  } result_t;

  typedef struct {
    bit [CH_W-1:0]             channel;
    bit [`MTK_EVENT_TGT_W-1:0] index;
    bit [`MTK_GEN_W-1:0]       gen;
  } event_t;

  typedef struct {
    bit [CH_W-1:0]        channel;
    bit [`MTK_FLLH_W-1:0] row;
  } history_t;

  result_t results[$];
  event_t events[$];
  history_t rows[$];
  int result_count = 0;
  int event_count = 0;
  int row_count = 0;
  int read_count = 0;
  int symbols = 0;
  int errors = 0;
  string stim_dir;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $error("tb_ds_track: %s at %0t", text, $time);
  endtask

  task automatic read_expected();
    int handle;
    bit [31:0] f[8];
    bit [79:0] wide;
    result_t result;
    event_t event_entry;
    history_t row;
    handle = $fopen({stim_dir, "/codes.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_track: no codes.txt in %s", stim_dir);
    for (int entry = 0; entry < `MTK_DS_CODES; entry++) begin
      void'($fscanf(handle, "%h\n", table_reg[entry]));
    end
    $fclose(handle);
    handle = $fopen({stim_dir, "/results.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_track: no results.txt in %s", stim_dir);
    while ($fscanf(
        handle, "%h %h %h %h %h %h %h %h\n", f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7]
    ) == 8) begin
      result.channel = f[0][CH_W-1:0];
      result.sidx    = f[1][15:0];
      result.i       = f[2][15:0];
      result.q       = f[3][15:0];
      result.side    = f[4][`MTK_SIDE_W-1:0];
      result.state   = f[5][1:0];
      result.phase   = f[6][15:0];
      result.nosync  = f[7][0];
      results.push_back(result);
    end
    $fclose(handle);
    handle = $fopen({stim_dir, "/events.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_track: no events.txt in %s", stim_dir);
    while ($fscanf(
        handle, "%h %h %h\n", f[0], f[1], f[2]
    ) == 3) begin
      event_entry.channel = f[0][CH_W-1:0];
      event_entry.index   = f[1][3:0];
      event_entry.gen     = f[2][3:0];
      events.push_back(event_entry);
    end
    $fclose(handle);
    handle = $fopen({stim_dir, "/history.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_track: no history.txt in %s", stim_dir);
    while ($fscanf(
        handle, "%h %h\n", f[0], wide
    ) == 2) begin
      row.channel = f[0][CH_W-1:0];
      row.row     = wide[`MTK_FLLH_W-1:0];
      rows.push_back(row);
    end
    $fclose(handle);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (result_count >= results.size()) begin
        fail("result past the last expected one");
      end else begin
        result_t e;
        e = results[result_count];
        if ({m_tag[`MTK_TAG_CH], m_tag[`MTK_TAG_SIDX]} !== {e.channel, e.sidx}) begin
          fail($sformatf(
               "result %0d for channel %0d SIDX %0d, expected %0d %0d",
               result_count,
               m_tag[`MTK_TAG_CH],
               m_tag[`MTK_TAG_SIDX],
               e.channel,
               e.sidx
               ));
        end
        if ({m_i, m_q} !== {e.i, e.q}) begin
          fail($sformatf(
               "result %0d symbol %0d %0d, expected %0d %0d",
               result_count,
               $signed(
                   m_i
               ),
               $signed(
                   m_q
               ),
               $signed(
                   e.i
               ),
               $signed(
                   e.q
               )
               ));
        end
        if (m_side !== e.side) begin
          fail($sformatf("result %0d side %h, expected %h", result_count, m_side, e.side));
        end
        if (!ts_valid || ts_channel !== e.channel || ts_state !== e.state ||
            ts_phase !== e.phase || ts_nosync !== e.nosync) begin
          fail($sformatf(
               "result %0d status %0d %h %0d, expected %0d %h %0d",
               result_count,
               ts_state,
               ts_phase,
               ts_nosync,
               e.state,
               e.phase,
               e.nosync
               ));
        end
        symbols += (e.state != `MTK_DS_ST_SEARCH) && (m_tag[`MTK_TAG_CLR] == 1'b0) &&
            (m_tag[`MTK_TAG_REACQ] == 1'b0);
      end
      result_count++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ev_valid) begin
      if (event_count >= events.size()) begin
        fail("event past the last expected one");
      end else if ({ev_channel, ev_index, ev_gen} !==
                   {events[event_count].channel, events[event_count].index,
                    events[event_count].gen} || ev_code !== `MTK_EV_REACQ) begin
        fail($sformatf(
             "event %0d channel %0d index %0d gen %0d", event_count, ev_channel, ev_index, ev_gen));
      end
      event_count++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.u_fll_history.wr_en) begin
      if (row_count >= rows.size()) begin
        fail("history write past the last beat");
      end else if ({dut.u_fll_history.wr_addr, dut.u_fll_history.wr_data} !==
                   {rows[row_count].channel, rows[row_count].row}) begin
        fail($sformatf(
             "history write %0d channel %0d row %h, expected %0d %h",
             row_count,
             dut.u_fll_history.wr_addr,
             dut.u_fll_history.wr_data,
             rows[row_count].channel,
             rows[row_count].row
             ));
      end
      row_count++;
    end
  end

  // Derotator read: the entry of sample n - 3 by its age in the row
  reg read_due_reg = 1'b0;
  reg [1:0] read_expect_reg;
  reg [17:0] read_entry_reg;
  reg [`MTK_SIDX_W-1:0] read_target_reg;

  always @(posedge clk) begin
    if (read_due_reg) begin
      bit [`MTK_SIDX_W-1:0] age;
      bit [17:0] entry;
      age = fll_rd_data[`MTK_FLLH_SIDX] - read_target_reg;
      entry = (age == 0) ? fll_rd_data[`MTK_FLLH_ERR0] :
              (age == 1) ? fll_rd_data[`MTK_FLLH_ERR1] : fll_rd_data[`MTK_FLLH_ERR2];
      if (read_expect_reg == 2'd1 && (age > 2 || entry !== read_entry_reg)) begin
        fail($sformatf(
             "history read age %0d entry %0d, expected %0d",
             age,
             $signed(
                 entry
             ),
             $signed(
                 read_entry_reg
             )
             ));
      end
      read_count++;
    end
  end

  // ==========================================================================
  // Stimulus, one line per timed input
  // ==========================================================================
  initial begin
    int handle;
    byte kind;
    bit [63:0] cycle;
    bit [63:0] now;
    bit [31:0] f[13];
    int reset_left;
    if (!$value$plusargs("stim_dir=%s", stim_dir)) stim_dir = ".";
    read_expected();
    rst_n          = 1'b0;
    s_valid        = 1'b0;
    s_tag          = '0;
    s_side         = '0;
    s_mf_i         = '0;
    s_mf_q         = '0;
    s_rssi         = '0;
    ho_valid       = 1'b0;
    ho_tag         = '0;
    ho_phase       = '0;
    ho_bin         = '0;
    lock_valid     = 1'b0;
    lock_channel   = '0;
    lock_value     = 1'b0;
    fll_rd_en      = 1'b0;
    fll_rd_channel = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    now = 0;
    reset_left = 0;
    handle = $fopen({stim_dir, "/stim.txt"}, "r");
    if (handle == 0) $fatal(1, "tb_ds_track: no stim.txt in %s", stim_dir);
    while ($fscanf(
        handle,
        "%c %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        kind,
        cycle,
        f[0],
        f[1],
        f[2],
        f[3],
        f[4],
        f[5],
        f[6],
        f[7],
        f[8],
        f[9],
        f[10],
        f[11],
        f[12]
    ) == 15) begin
      while (now < cycle) begin
        @(posedge clk);
        s_valid    <= 1'b0;
        ho_valid   <= 1'b0;
        lock_valid <= 1'b0;
        fll_rd_en  <= 1'b0;
        read_due_reg <= fll_rd_en;
        if (reset_left > 0) begin
          reset_left--;
          if (reset_left == 0) rst_n <= 1'b1;
        end
        now++;
      end
      case (kind)
        "B": begin
          s_valid                   <= 1'b1;
          s_tag                     <= '0;
          s_tag[`MTK_TAG_CH]        <= f[0][CH_W-1:0];
          s_tag[`MTK_TAG_IDX]       <= f[1];
          s_tag[`MTK_TAG_SIDX]      <= f[2][15:0];
          s_tag[`MTK_TAG_GEN]       <= f[3][3:0];
          s_tag[`MTK_TAG_CLR]       <= f[4][0];
          s_tag[`MTK_TAG_DISCARD]   <= 1'b0;
          s_tag[`MTK_TAG_REACQ]     <= f[5][0];
          s_tag[`MTK_TAG_TRACK]     <= f[6][0];
          s_tag[`MTK_TAG_DSTROBE]   <= 1'b1;
          s_tag[`MTK_DS_TAG_CODE]   <= f[7][3:0];
          s_tag[`MTK_DS_TAG_THRESH] <= 8'd40;
          s_mf_i                    <= f[8][15:0];
          s_mf_q                    <= f[9][15:0];
          s_side                    <= '0;
          s_side[`MTK_SIDE_CLIP]    <= f[10][0];
          s_side[`MTK_SIDE_FREQ]    <= f[11][15:0];
          s_rssi                    <= f[12][7:0];
        end
        "H": begin
          ho_valid              <= 1'b1;
          ho_tag                <= '0;
          ho_tag[`MTK_TAG_CH]   <= f[0][CH_W-1:0];
          ho_tag[`MTK_TAG_SIDX] <= f[1][15:0];
          ho_tag[`MTK_TAG_GEN]  <= f[2][3:0];
          ho_phase              <= f[3][6:0];
          ho_bin                <= f[4][6:0];
        end
        "Z": begin
          rst_n <= 1'b0;
          reset_left = f[0];
        end
        "L": begin
          lock_valid   <= 1'b1;
          lock_channel <= f[0][CH_W-1:0];
          lock_value   <= f[1][0];
        end
        default: begin
          fll_rd_en       <= 1'b1;
          fll_rd_channel  <= f[0][CH_W-1:0];
          read_expect_reg <= f[1][1:0];
          read_entry_reg  <= f[2][17:0];
          read_target_reg <= f[3][15:0];
        end
      endcase
    end
    $fclose(handle);
    @(posedge clk);
    s_valid    <= 1'b0;
    ho_valid   <= 1'b0;
    lock_valid <= 1'b0;
    fll_rd_en  <= 1'b0;
    read_due_reg <= fll_rd_en;
    @(posedge clk);
    read_due_reg <= 1'b0;
    repeat (64) @(posedge clk);

    if (result_count != results.size()) begin
      fail($sformatf("%0d results for %0d expected", result_count, results.size()));
    end
    if (event_count != events.size()) begin
      fail($sformatf("%0d events for %0d expected", event_count, events.size()));
    end
    if (row_count != rows.size()) begin
      fail($sformatf("%0d history rows for %0d beats", row_count, rows.size()));
    end
    $display(
        "tb_ds_track: %0d results (%0d symbols), %0d events, %0d history rows, %0d reads, %0d errors",
        result_count, symbols, event_count, row_count, read_count, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
