// ============================================================================
// mtk_frame_out_checker.sv : frame output stream and page ownership checks
// ============================================================================
module mtk_frame_out_checker #(
    parameter NUM_CHANNELS = 128
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 fr_valid,
    input logic                 rec_valid,
    input logic                 rec_spare_valid,
    input logic                 rec_take,
    input logic [3:0]           phase,
    input logic                 page_ovr_valid,
    input logic                 crc_fail_valid,
    input logic                 abort_valid,
    input logic [31:0]          m_axis_tdata,
    input logic [3:0]           m_axis_tkeep,
    input logic                 m_axis_tlast,
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic                 alloc_valid,
    input logic [$clog2(NUM_CHANNELS):0] alloc_page_id,
    input logic                 release_valid,
    input logic                 push_valid,
    input logic                 write_byte,
    input logic [$clog2(NUM_CHANNELS):0] owned_page_id,
    input logic                 reader_free_valid,
    input logic [$clog2(NUM_CHANNELS):0] reader_free_page_id,
    input logic                 queue_pop,
    input logic                 queue_empty
);

  localparam PAGE_ID_W = $clog2(NUM_CHANNELS) + 1;
  localparam PAGES = 2 * NUM_CHANNELS;

  // ==========================================================================
  // Shadow page ownership
  // ==========================================================================
  logic [PAGES-1:0] filling;
  logic [PAGES-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= '0;
      queued  <= '0;
    end else begin
      if (alloc_valid) filling[alloc_page_id] <= 1'b1;
      if (release_valid) filling[owned_page_id] <= 1'b0;
      if (push_valid) begin
        filling[owned_page_id] <= 1'b0;
        queued[owned_page_id]  <= 1'b1;
      end
      if (reader_free_valid) queued[reader_free_page_id] <= 1'b0;
    end
  end

  // ==========================================================================
  // AXI4-Stream
  // ==========================================================================
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(m_axis_tdata) &&
      $stable(m_axis_tkeep) && $stable(m_axis_tlast))
  else $error("frame_out: stream output changed while stalled");

  a_axis_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("frame_out: tvalid high in reset");

  // ==========================================================================
  // Records
  // ==========================================================================
  a_record_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && rec_spare_valid |-> rec_take)
  else $error("frame_out: record arrived with both entries of the buffer full");

  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) rec_spare_valid |-> rec_valid)
  else $error("frame_out: spare entry without a head entry");

  a_event_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_ovr_valid || crc_fail_valid || abort_valid |-> phase == 4'd1)
  else $error("frame_out: overrun, CRC or abort strobe at phase %0d", phase);

  a_event_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({page_ovr_valid, crc_fail_valid, abort_valid}))
  else $error("frame_out: two of the overrun, CRC and abort strobes in one cycle");

  // ==========================================================================
  // Page ownership
  // ==========================================================================
  a_alloc_free_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> (!filling[alloc_page_id] && !queued[alloc_page_id]) ||
      (reader_free_valid && reader_free_page_id == alloc_page_id))
  else $error("frame_out: page %0d allocated while in use", alloc_page_id);

  a_write_owned_page :
  assert property (@(posedge clk) disable iff (!rst_n) write_byte |-> filling[owned_page_id])
  else $error("frame_out: byte written to page %0d not owned by a frame", owned_page_id);

  a_release_owned_page :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> filling[owned_page_id])
  else $error("frame_out: page %0d freed twice", owned_page_id);

  a_push_owned_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> filling[owned_page_id] && !queued[owned_page_id])
  else $error("frame_out: page %0d queued without a frame", owned_page_id);

  a_send_queued_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_free_valid |-> queued[reader_free_page_id])
  else $error("frame_out: page %0d sent twice or never queued", reader_free_page_id);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty)
  else $error("frame_out: frame queue popped while empty");

endmodule

bind mtk_frame_out mtk_frame_out_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_frame_out_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .fr_valid           (fr_valid),
    .rec_valid          (rec_valid_reg),
    .rec_spare_valid    (rec_spare_valid_reg),
    .rec_take           (rec_take),
    .phase              (phase_reg),
    .page_ovr_valid     (page_ovr_valid),
    .crc_fail_valid     (crc_fail_valid),
    .abort_valid        (abort_valid),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tkeep       (m_axis_tkeep),
    .m_axis_tlast       (m_axis_tlast),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .alloc_valid        (alloc_valid),
    .alloc_page_id      (alloc_page_id),
    .release_valid      (release_valid),
    .push_valid         (push_valid),
    .write_byte         (write_byte),
    .owned_page_id      (owned_page_id),
    .reader_free_valid  (reader_free_valid),
    .reader_free_page_id(reader_free_page_id),
    .queue_pop          (queue_pop),
    .queue_empty        (queue_empty)
);
