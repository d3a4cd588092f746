// ============================================================================
// mtk_ctx_bank.v : context bank with a posted write buffer
// ============================================================================
module mtk_ctx_bank #(
    parameter DEPTH      = 128,
    parameter WIDTH      = 32,
    parameter ADDR_W     = 7,
    parameter FLOP_LIMIT = 4096
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // ==========================================================================
  // Posted write buffer
  // ==========================================================================
  reg               buffer_valid_reg;
  reg  [ADDR_W-1:0] buffer_addr_reg;
  reg  [ WIDTH-1:0] buffer_data_reg;

  wire              buffer_hit = buffer_valid_reg && (buffer_addr_reg == rd_addr);
  wire              drain = buffer_valid_reg && !rd_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid_reg <= 1'b0;
    end else if (wr_en) begin
      buffer_valid_reg <= 1'b1;
    end else if (drain) begin
      buffer_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      buffer_addr_reg <= wr_addr;
      buffer_data_reg <= wr_data;
    end
  end

  // ==========================================================================
  // Array, one access per cycle
  // ==========================================================================
  wire              array_en = rd_en || drain;
  wire              array_we = !rd_en;
  wire [ADDR_W-1:0] array_addr = rd_en ? rd_addr : buffer_addr_reg;
  wire [ WIDTH-1:0] array_rdata;

  mtk_sram_1p #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ADDR_W    (ADDR_W),
      .FLOP_LIMIT(FLOP_LIMIT)
  ) u_array (
      .clk  (clk),
      .en   (array_en),
      .we   (array_we),
      .addr (array_addr),
      .wdata(buffer_data_reg),
      .wmask({WIDTH{1'b1}}),
      .rdata(array_rdata)
  );

  // ==========================================================================
  // Read data, bypass from the buffer
  // ==========================================================================
  reg             bypass_reg;
  reg [WIDTH-1:0] bypass_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_reg <= 1'b0;
    end else if (rd_en) begin
      bypass_reg <= buffer_hit;
    end
  end

  always @(posedge clk) begin
    if (rd_en && buffer_hit) begin
      bypass_data_reg <= buffer_data_reg;
    end
  end

  assign rd_data = bypass_reg ? bypass_data_reg : array_rdata;

endmodule
