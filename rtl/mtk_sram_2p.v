// ============================================================================
// mtk_sram_2p.v : two-port RAM wrapper, flip-flops or SRAM macros
// ============================================================================
module mtk_sram_2p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // ==========================================================================
  // Implementation choice
  // ==========================================================================
  localparam FLOP_LIMIT_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_LIMIT_BITS);

  // Smallest macro depth that holds DEPTH, then the narrowest width of that
  // depth that holds WIDTH, or the widest one tiled.
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 64) ? 32 :
                           (WIDTH <= 8 && MACRO_DEPTH != 1024) ? 8 :
                           (WIDTH <= 16) ? 16 : 32;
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
      wire [FLOP_AW+ADDR_W-1:0] wr_addr_wide = {{FLOP_AW{1'b0}}, wr_addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [FLOP_AW-1:0] wr_addr_index = wr_addr_wide[FLOP_AW-1:0];
      // Address bits above the array depth are unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [FLOP_AW+ADDR_W-1:0] rd_addr_wide = {{FLOP_AW{1'b0}}, rd_addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [FLOP_AW-1:0] rd_addr_index = rd_addr_wide[FLOP_AW-1:0];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          memory_reg[wr_addr_index] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= memory_reg[rd_addr_index];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      // ======================================================================
      // Macro tiles
      // ======================================================================
      // Upper address bits beyond the array are unused when DEPTH is not a
      // power of two of the macro depth.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MACRO_AW+ROW_W+ADDR_W-1:0] wr_addr_wide = {{(MACRO_AW + ROW_W) {1'b0}}, wr_addr};
      wire [MACRO_AW+ROW_W+ADDR_W-1:0] rd_addr_wide = {{(MACRO_AW + ROW_W) {1'b0}}, rd_addr};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_AW-1:0] macro_wr_addr = wr_addr_wide[MACRO_AW-1:0];
      wire [MACRO_AW-1:0] macro_rd_addr = rd_addr_wide[MACRO_AW-1:0];
      wire [ROW_W-1:0] wr_row = wr_addr_wide[MACRO_AW+:ROW_W];
      wire [ROW_W-1:0] rd_row = rd_addr_wide[MACRO_AW+:ROW_W];
      wire [PAD_W-1:0] wdata_pad;
      wire [ROW_SLOTS*PAD_W-1:0] rdata_all;
      reg [ROW_W-1:0] rd_row_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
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
      assign rd_data = rdata_pad[WIDTH-1:0];

      assign wdata_pad[WIDTH-1:0] = wr_data;
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire                   tile_wr_men = wr_en && (wr_row == row);
          wire                   tile_rd_men = rd_en && (rd_row == row);
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rdata;
          // The write port never reads
          /* verilator lint_off UNUSEDSIGNAL */
          wire [MACRO_WIDTH-1:0] tile_wr_dout;
          /* verilator lint_on UNUSEDSIGNAL */

          assign rdata_all[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

          if (MACRO_DEPTH == 64 && MACRO_WIDTH == 32) begin : g_64x32
            RM_IHPSG13_2P_64x32_c2 u_macro (
                .A_CLK (clk),
                .A_MEN (tile_wr_men),
                .A_WEN (tile_wr_men),
                .A_REN (1'b0),
                .A_ADDR(macro_wr_addr),
                .A_DIN (tile_wdata),
                .A_DLY (1'b1),
                .A_DOUT(tile_wr_dout),
                .B_CLK (clk),
                .B_MEN (tile_rd_men),
                .B_WEN (1'b0),
                .B_REN (tile_rd_men),
                .B_ADDR(macro_rd_addr),
                .B_DIN (32'd0),
                .B_DLY (1'b1),
                .B_DOUT(tile_rdata)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 8) begin : g_256x8
            RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({8{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (8'd0),
                .A_BIST_BM  (8'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (8'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (8'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(8'd0),
                .B_BIST_DIN (8'd0),
                .B_BIST_BM  (8'd0)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
            RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({16{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (16'd0),
                .A_BIST_BM  (16'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (16'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (16'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(8'd0),
                .B_BIST_DIN (16'd0),
                .B_BIST_BM  (16'd0)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({32{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(8'd0),
                .A_BIST_DIN (32'd0),
                .A_BIST_BM  (32'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (32'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (32'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(8'd0),
                .B_BIST_DIN (32'd0),
                .B_BIST_BM  (32'd0)
            );
          end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
            RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({8{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(9'd0),
                .A_BIST_DIN (8'd0),
                .A_BIST_BM  (8'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (8'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (8'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(9'd0),
                .B_BIST_DIN (8'd0),
                .B_BIST_BM  (8'd0)
            );
          end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
            RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({16{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(9'd0),
                .A_BIST_DIN (16'd0),
                .A_BIST_BM  (16'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (16'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (16'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(9'd0),
                .B_BIST_DIN (16'd0),
                .B_BIST_BM  (16'd0)
            );
          end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({32{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(9'd0),
                .A_BIST_DIN (32'd0),
                .A_BIST_BM  (32'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (32'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (32'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(9'd0),
                .B_BIST_DIN (32'd0),
                .B_BIST_BM  (32'd0)
            );
          end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
            RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({16{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(10'd0),
                .A_BIST_DIN (16'd0),
                .A_BIST_BM  (16'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (16'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (16'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(10'd0),
                .B_BIST_DIN (16'd0),
                .B_BIST_BM  (16'd0)
            );
          end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (tile_wr_men),
                .A_WEN      (tile_wr_men),
                .A_REN      (1'b0),
                .A_ADDR     (macro_wr_addr),
                .A_DIN      (tile_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_wr_dout),
                .A_BM       ({32{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR(10'd0),
                .A_BIST_DIN (32'd0),
                .A_BIST_BM  (32'd0),
                .B_CLK      (clk),
                .B_MEN      (tile_rd_men),
                .B_WEN      (1'b0),
                .B_REN      (tile_rd_men),
                .B_ADDR     (macro_rd_addr),
                .B_DIN      (32'd0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_rdata),
                .B_BM       (32'd0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR(10'd0),
                .B_BIST_DIN (32'd0),
                .B_BIST_BM  (32'd0)
            );
          end
        end
      end

    end
  endgenerate

endmodule
