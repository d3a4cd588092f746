// ============================================================================
// mtk_sram_1p.v : single-port RAM wrapper, flip-flops or SRAM macros
// ============================================================================
module mtk_sram_1p #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 32,
    parameter ADDR_W     = 8,
    parameter FLOP_LIMIT = 4096
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask,
    output wire [ WIDTH-1:0] rdata
);

  // ==========================================================================
  // Implementation choice
  // ==========================================================================
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_LIMIT);

  // Smallest macro depth that holds DEPTH, then the narrowest width of that
  // depth that holds WIDTH, or the widest one tiled.
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 :
                           (DEPTH <= 256) ? 256 :
                           (DEPTH <= 512) ? 512 :
                           (DEPTH <= 1024) ? 1024 :
                           (DEPTH <= 2048) ? 2048 : 4096;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 64 || MACRO_DEPTH == 2048) ? 64 :
                           (WIDTH <= 8) ? 8 :
                           (WIDTH <= 16) ? 16 :
                           (MACRO_DEPTH == 4096) ? 16 :
                           (WIDTH <= 32) ? 32 :
                           (WIDTH <= 48 && MACRO_DEPTH == 256) ? 48 : 64;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ROW_SLOTS = 1 << ROW_W;
  localparam PAD_W = COLS * MACRO_WIDTH;
  localparam FLOP_AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_ROWS = 1 << FLOP_AW;

  generate
    if (USE_FLOPS) begin : g_flops

      // ======================================================================
      // Flip-flop array, contents not reset
      // ======================================================================
      reg [WIDTH-1:0] memory_reg[0:FLOP_ROWS-1];
      // Address bits above the array depth are unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FLOP_AW+ADDR_W-1:0] addr_wide = {{FLOP_AW{1'b0}}, addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [FLOP_AW-1:0] addr_index = addr_wide[FLOP_AW-1:0];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          memory_reg[addr_index] <= (memory_reg[addr_index] & ~wmask) | (wdata & wmask);
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          rdata_reg <= memory_reg[addr_index];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      // ======================================================================
      // Macro tiles
      // ======================================================================
      // Upper address bits beyond the array are unused when DEPTH is not a
      // power of two of the macro depth.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MACRO_AW+ROW_W+ADDR_W-1:0] addr_wide = {{(MACRO_AW + ROW_W) {1'b0}}, addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_AW-1:0] macro_addr = addr_wide[MACRO_AW-1:0];
      wire [ROW_W-1:0] row_sel = addr_wide[MACRO_AW+:ROW_W];
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] wmask_pad;
      wire [ROW_SLOTS*PAD_W-1:0] rdata_all;
      reg [ROW_W-1:0] rd_row_reg;

      always @(posedge clk) begin
        if (en && !we) begin
          rd_row_reg <= row_sel;
        end
      end

      // Padding columns beyond WIDTH are read but never used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rdata_pad = rdata_all[rd_row_reg*PAD_W+:PAD_W];

      // Row slots past the last macro row read as zero
      if (ROW_SLOTS > ROWS) begin : g_row_fill
        assign rdata_all[ROW_SLOTS*PAD_W-1:ROWS*PAD_W] = {((ROW_SLOTS - ROWS) * PAD_W) {1'b0}};
      end
      /* verilator lint_on UNUSEDSIGNAL */
      assign rdata = rdata_pad[WIDTH-1:0];

      assign wdata_pad[WIDTH-1:0] = wdata;
      assign wmask_pad[WIDTH-1:0] = wmask;
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
        assign wmask_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire                   tile_men = en && (row_sel == row);
          wire                   tile_wen = we;
          wire                   tile_ren = !we;
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_wmask = wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;

          assign rdata_all[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

          if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
            RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(6'd0),
                .A_BIST_DIN (64'd0),
                .A_BIST_BM  (64'd0)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 8) begin : g_256x8
            RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (8'd0),
                .A_BIST_BM  (8'd0)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
            RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (16'd0),
                .A_BIST_BM  (16'd0)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
            RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (32'd0),
                .A_BIST_BM  (32'd0)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 48) begin : g_256x48
            RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (48'd0),
                .A_BIST_BM  (48'd0)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
            RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (64'd0),
                .A_BIST_BM  (64'd0)
            );
          end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
            RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(9'd0),
                .A_BIST_DIN (8'd0),
                .A_BIST_BM  (8'd0)
            );
          end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
            RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(9'd0),
                .A_BIST_DIN (16'd0),
                .A_BIST_BM  (16'd0)
            );
          end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(9'd0),
                .A_BIST_DIN (32'd0),
                .A_BIST_BM  (32'd0)
            );
          end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 64) begin : g_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(9'd0),
                .A_BIST_DIN (64'd0),
                .A_BIST_BM  (64'd0)
            );
          end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 8) begin : g_1024x8
            RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(10'd0),
                .A_BIST_DIN (8'd0),
                .A_BIST_BM  (8'd0)
            );
          end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
            RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(10'd0),
                .A_BIST_DIN (16'd0),
                .A_BIST_BM  (16'd0)
            );
          end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(10'd0),
                .A_BIST_DIN (32'd0),
                .A_BIST_BM  (32'd0)
            );
          end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 64) begin : g_1024x64
            RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(10'd0),
                .A_BIST_DIN (64'd0),
                .A_BIST_BM  (64'd0)
            );
          end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 64) begin : g_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(11'd0),
                .A_BIST_DIN (64'd0),
                .A_BIST_BM  (64'd0)
            );
          end else if (MACRO_DEPTH == 4096 && MACRO_WIDTH == 8) begin : g_4096x8
            RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(12'd0),
                .A_BIST_DIN (8'd0),
                .A_BIST_BM  (8'd0)
            );
          end else if (MACRO_DEPTH == 4096 && MACRO_WIDTH == 16) begin : g_4096x16
            RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (macro_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_rdata),
                .A_BM       (tile_wmask),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(12'd0),
                .A_BIST_DIN (16'd0),
                .A_BIST_BM  (16'd0)
            );
          end
        end
      end

    end
  endgenerate

endmodule
