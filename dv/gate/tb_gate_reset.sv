// ============================================================================
// tb_gate_reset.sv : netlist leaves reset from an unknown state
// ============================================================================
`timescale 1ns / 1ps

module tb_gate_reset;

  localparam real CLK_PERIOD_NS = 12.716;
  localparam int  RESET_CYCLES  = 16;
  localparam int  IDLE_CYCLES   = 200;
  localparam      ID_VALUE      = 32'h4D54_4B52;

  // ==========================================================================
  // Clock and ports
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  logic [31:0] s_axis_tdata;
  logic [ 6:0] s_axis_tuser;
  logic        s_axis_tvalid;
  wire         s_axis_tready;
  wire  [31:0] m_axis_tdata;
  wire  [ 3:0] m_axis_tkeep;
  wire         m_axis_tlast;
  wire         m_axis_tvalid;
  logic        m_axis_tready;
  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [15:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [ 3:0] s_apb_pstrb;
  logic [ 2:0] s_apb_pprot;
  wire  [31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  wire         irq;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  end

  // The netlist is built at the layout's channel count, so no parameter
  mtk_rx_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors = 0;

  wire [9:0] control = {
    s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tkeep, s_apb_pready, s_apb_pslverr, irq
  };

  task automatic check_known(input string when);
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) begin
        $error("%s: control output unknown: tready=%b tvalid=%b tlast=%b tkeep=%b pready=%b pslverr=%b irq=%b",
               when, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tkeep, s_apb_pready,
               s_apb_pslverr, irq);
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] id;
    int          wait_cycles;
    logic        ready_seen;

    // Inputs idle, every register and RAM of the netlist unknown
    rst_n         = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    s_axis_tvalid = 1'b0;
    m_axis_tready = 1'b1;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    #1 check_known("last reset cycle");
    rst_n = 1'b1;

    // Idle after reset
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #1 check_known("idle after reset");
    end

    // One register read
    s_apb_psel  = 1'b1;
    s_apb_paddr = 16'h0000;
    @(posedge clk);
    #1 s_apb_penable = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      #1 check_known("register read");
      wait_cycles++;
    end while (s_apb_pready !== 1'b1 && wait_cycles < 16);

    // The transfer completes at the next edge, with PREADY sampled high
    id         = s_apb_prdata;
    ready_seen = s_apb_pready;
    @(posedge clk);
    #1 s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    if (ready_seen !== 1'b1) begin
      errors++;
      $error("register read not completed in %0d cycles", wait_cycles);
    end else if (id !== ID_VALUE) begin
      errors++;
      $error("ID register read 0x%08h, expected 0x%08h", id, ID_VALUE);
    end

    repeat (20) begin
      @(posedge clk);
      #1 check_known("after register read");
    end

    if (errors == 0) begin
      $display("TEST PASSED: every control output known after reset, ID 0x%08h", id);
    end else begin
      $display("TEST FAILED: %0d checks with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
