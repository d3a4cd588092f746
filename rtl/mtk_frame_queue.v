// ============================================================================
// mtk_frame_queue.v : frame descriptor queue in completion order
// ============================================================================
module mtk_frame_queue #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 25,
    parameter ADDR_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_valid,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop_valid,
    output wire [WIDTH-1:0] pop_data,
    output wire             empty,
    output wire [ ADDR_W:0] count
);

  // ==========================================================================
  // Pointers and count
  // ==========================================================================
  reg  [ADDR_W-1:0] head_reg;
  reg  [ADDR_W-1:0] tail_reg;
  reg  [  ADDR_W:0] count_reg;

  wire [ADDR_W-1:0] last_index = DEPTH[ADDR_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {ADDR_W{1'b0}};
      tail_reg  <= {ADDR_W{1'b0}};
      count_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push_valid) begin
        tail_reg <= (tail_reg == last_index) ? {ADDR_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop_valid) begin
        head_reg <= (head_reg == last_index) ? {ADDR_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg <= count_reg + {{ADDR_W{1'b0}}, push_valid} - {{ADDR_W{1'b0}}, pop_valid};
    end
  end

  assign empty = (count_reg == {(ADDR_W + 1) {1'b0}});
  assign count = count_reg;

  // ==========================================================================
  // Storage
  // ==========================================================================
  // A pop is only issued on a non-empty queue, and a push only while fewer
  // than DEPTH entries are held, so the two ports never meet on one row.
  mtk_sram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(tail_reg),
      .wr_data(push_data),
      .rd_en  (pop_valid),
      .rd_addr(head_reg),
      .rd_data(pop_data)
  );

endmodule
