// ============================================================================
// mtk_frame_cover.sv : functional coverage of delivered frames
// ============================================================================
module mtk_frame_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] tdata,
    input logic        tlast,
    input logic        tvalid,
    input logic        tready
);

  logic       header;
  logic [6:0] channel;
  logic [6:0] length;
  logic       crc_err;
  logic       inverted;
  logic       clip;
  logic [1:0] rate;

  // First word of every frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header <= 1'b1;
    end else if (tvalid && tready) begin
      header <= tlast;
    end
  end

  assign channel  = tdata[6:0];
  assign length   = tdata[14:8];
  assign crc_err  = tdata[16];
  assign inverted = tdata[17];
  assign clip     = tdata[18];
  assign rate     = tdata[21:20];

  covergroup frame_cg @(posedge clk iff (rst_n && tvalid && tready && header));
    cp_length : coverpoint length {
      bins empty   = {0};
      bins short[] = {[1 : 3]};
      bins middle  = {[4 : 63]};
      bins full    = {64};
    }
    cp_tail : coverpoint length[1:0];
    cp_rate : coverpoint rate {
      bins r9600 = {0};
      bins r4800 = {1};
      bins r2400 = {2};
    }
    cp_crc_err : coverpoint crc_err;
    cp_inverted : coverpoint inverted;
    cp_clip : coverpoint clip;
    cp_channel : coverpoint channel {
      bins first = {0};
      bins low   = {[1 : 63]};
      bins high  = {[64 : 126]};
      bins last  = {127};
    }
    x_rate_inverted : cross cp_rate, cp_inverted;
  endgroup

  frame_cg frame_coverage = new();

endmodule
