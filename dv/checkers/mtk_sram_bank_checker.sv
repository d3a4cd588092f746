// ============================================================================
// mtk_sram_bank_checker.sv : assertions of the two-port RAM wrapper
// ============================================================================
module mtk_sram_2p_checker #(
    parameter ADDR_W = 8
) (
    input wire              clk,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr
);

  // The macros leave a read of the row being written undefined
  property p_no_collision;
    @(posedge clk) wr_en && rd_en |-> wr_addr != rd_addr;
  endproperty
  a_no_collision :
  assert property (p_no_collision)
  else $error("mtk_sram_2p: read and write of row %0d in one cycle at %0t", rd_addr, $time);

endmodule

bind mtk_sram_2p mtk_sram_2p_checker #(
    .ADDR_W(ADDR_W)
) u_sram_2p_checker (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
