// ============================================================================
// mtk_ctx_bank_checker.sv : assertions of the context bank
// ============================================================================
module mtk_ctx_bank_checker #(
    parameter ADDR_W = 7
) (
    input wire              clk,
    input wire              rst_n,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    input wire              wr_en,
    input wire              buffer_valid,
    input wire              array_en,
    input wire              array_we
);

  // A write may not arrive while the buffer waits behind a read
  property p_one_write_pending;
    @(posedge clk) disable iff (!rst_n) !(wr_en && buffer_valid && rd_en);
  endproperty
  a_one_write_pending :
  assert property (p_one_write_pending)
  else $error("mtk_ctx_bank: second write pending at %0t", $time);

  // The array sees a read or a drain, never both
  property p_single_access;
    @(posedge clk) disable iff (!rst_n) !(rd_en && array_en && array_we);
  endproperty
  a_single_access :
  assert property (p_single_access)
  else $error("mtk_ctx_bank: array read and written in one cycle at %0t", $time);

  // A buffered write drains in the first cycle without a read
  property p_drain;
    @(posedge clk) disable iff (!rst_n) buffer_valid && !rd_en |-> array_en && array_we;
  endproperty
  a_drain :
  assert property (p_drain)
  else $error("mtk_ctx_bank: buffered write not drained at %0t", $time);

  property p_no_x_controls;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {rd_en, wr_en}
    ) && (!rd_en || !$isunknown(
        rd_addr
    ));
  endproperty
  a_no_x_controls :
  assert property (p_no_x_controls)
  else $error("mtk_ctx_bank: unknown read or write enable at %0t", $time);

endmodule

bind mtk_ctx_bank mtk_ctx_bank_checker #(
    .ADDR_W(ADDR_W)
) u_ctx_bank_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_en       (rd_en),
    .rd_addr     (rd_addr),
    .wr_en       (wr_en),
    .buffer_valid(buffer_valid_reg),
    .array_en    (array_en),
    .array_we    (array_we)
);
