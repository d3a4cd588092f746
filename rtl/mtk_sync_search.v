// ============================================================================
// mtk_sync_search.v : dotting run and sync word search
// ============================================================================
`include "mtk_defs.vh"

module mtk_sync_search #(
    parameter HIST_W = 18
) (
    input  wire [HIST_W-1:0] hist,
    input  wire [       3:0] run,
    input  wire [HIST_W-1:0] dots,
    input  wire              data_bit,
    input  wire [       3:0] dot_run,
    input  wire [       3:0] sync_err,
    output wire [  HIST_W:0] hist_next,
    output wire [       3:0] run_next,
    output wire [  HIST_W:0] dots_next,
    output wire [       3:0] run_needed,
    output wire              dotting,
    output wire              hit_normal,
    output wire              hit_inverted
);

  // ==========================================================================
  // Limits
  // ==========================================================================
  localparam SYNC_W = 16;
  localparam SLACK = 2;
  localparam [3:0] DOT_RUN_MIN = 4'd4;
  localparam [3:0] SYNC_ERR_MAX = 4'd3;
  localparam [SYNC_W-1:0] DOT_PATTERN = 16'h5555;

  assign run_needed = (dot_run < DOT_RUN_MIN) ? DOT_RUN_MIN : dot_run;
  wire [3:0] errors_allowed = (sync_err > SYNC_ERR_MAX) ? SYNC_ERR_MAX : sync_err;

  // ==========================================================================
  // Decision history and alternation run
  // ==========================================================================
  wire alternates = (data_bit != hist[0]);

  assign hist_next = {hist, data_bit};
  assign run_next  = !alternates ? 4'd1 : (&run) ? run : run + 4'd1;
  assign dotting   = (run_next >= run_needed);
  assign dots_next = {dots, dotting};

  // ==========================================================================
  // Window distances to the sync word and the dotting pattern
  // ==========================================================================
  wire    [SYNC_W-1:0] window = hist_next[SYNC_W-1:0];
  wire    [SYNC_W-1:0] sync_diff = window ^ `MTK_SYNC_WORD;
  wire    [SYNC_W-1:0] dot_diff = window ^ DOT_PATTERN;
  reg     [       4:0] sync_distance;
  reg     [       4:0] dot_distance;
  integer              position;

  always @(*) begin
    sync_distance = 5'd0;
    dot_distance  = 5'd0;
    for (position = 0; position < SYNC_W; position = position + 1) begin
      sync_distance = sync_distance + {4'd0, sync_diff[position]};
      dot_distance  = dot_distance + {4'd0, dot_diff[position]};
    end
  end

  wire    [4:0] limit = {1'b0, errors_allowed};
  wire          near_normal = (sync_distance <= limit);
  wire          near_inverted = ((5'd16 - sync_distance) <= limit);
  wire          near_dots = (dot_distance <= limit) || ((5'd16 - dot_distance) <= limit);

  // ==========================================================================
  // Run before the window
  // ==========================================================================
  // The run must end 16 to 18 symbols back, on the bit that the preamble has
  // there for the polarity of the match. The slack lets one of the last two
  // preamble bits be wrong.
  reg           qualified_normal;
  reg           qualified_inverted;
  integer       back;

  always @(*) begin
    qualified_normal   = 1'b0;
    qualified_inverted = 1'b0;
    for (back = SYNC_W; back <= SYNC_W + SLACK; back = back + 1) begin
      if (dots_next[back] && (hist_next[back] == back[0])) begin
        qualified_normal = 1'b1;
      end
      if (dots_next[back] && (hist_next[back] != back[0])) begin
        qualified_inverted = 1'b1;
      end
    end
  end

  assign hit_normal   = near_normal && qualified_normal && !near_dots;
  assign hit_inverted = near_inverted && qualified_inverted && !near_dots;

endmodule
