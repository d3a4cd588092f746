// ============================================================================
// tb_ds_top.sv : top-level testbench of Mintaka-DS
// ============================================================================
`timescale 1ns / 1ps

module tb_ds_top #(
    parameter NUM_CHANNELS = 128
);

  import mtk_tb_pkg::*;

  // ==========================================================================
  // Clock, reset and buses
  // ==========================================================================
  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  end

  mtk_reset_if reset_if (.clk(clk));

  mtk_axis_in_if #(
      .DATA_W(32),
      .USER_W(7)
  ) in_if (
      .clk  (clk),
      .rst_n(reset_if.rst_n)
  );

  mtk_axis_out_if #(
      .DATA_W(32)
  ) out_if (
      .clk  (clk),
      .rst_n(reset_if.rst_n)
  );

  mtk_apb_if #(
      .ADDR_W(16)
  ) apb_if (
      .clk  (clk),
      .rst_n(reset_if.rst_n)
  );

  // ==========================================================================
  // Design
  // ==========================================================================
  mtk_ds_top #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (reset_if.rst_n),
      .s_axis_tdata (in_if.tdata),
      .s_axis_tuser (in_if.tuser),
      .s_axis_tvalid(in_if.tvalid),
      .s_axis_tready(in_if.tready),
      .m_axis_tdata (out_if.tdata),
      .m_axis_tkeep (out_if.tkeep),
      .m_axis_tlast (out_if.tlast),
      .m_axis_tvalid(out_if.tvalid),
      .m_axis_tready(out_if.tready),
      .s_apb_psel   (apb_if.psel),
      .s_apb_penable(apb_if.penable),
      .s_apb_pwrite (apb_if.pwrite),
      .s_apb_paddr  (apb_if.paddr),
      .s_apb_pwdata (apb_if.pwdata),
      .s_apb_pstrb  (apb_if.pstrb),
      .s_apb_pprot  (apb_if.pprot),
      .s_apb_prdata (apb_if.prdata),
      .s_apb_pready (apb_if.pready),
      .s_apb_pslverr(apb_if.pslverr),
      .irq          (apb_if.irq)
  );

  // ==========================================================================
  // Protocol checkers of the ports
  // ==========================================================================
  mtk_axis_checker #(
      .DATA_W           (32),
      .USER_W           (7),
      .DESIGN_IS_SOURCE (0),
      .READY_AFTER_RESET(1),
      .CHECK_KEEP       (0)
  ) u_axis_in_checker (
      .clk   (clk),
      .rst_n (reset_if.rst_n),
      .tdata (in_if.tdata),
      .tuser (in_if.tuser),
      .tkeep (4'hF),
      .tlast (1'b0),
      .tvalid(in_if.tvalid),
      .tready(in_if.tready)
  );

  mtk_axis_checker #(
      .DATA_W           (32),
      .USER_W           (1),
      .DESIGN_IS_SOURCE (1),
      .READY_AFTER_RESET(0),
      .CHECK_KEEP       (1)
  ) u_axis_out_checker (
      .clk   (clk),
      .rst_n (reset_if.rst_n),
      .tdata (out_if.tdata),
      .tuser (1'b0),
      .tkeep (out_if.tkeep),
      .tlast (out_if.tlast),
      .tvalid(out_if.tvalid),
      .tready(out_if.tready)
  );

  mtk_apb_checker #(
      .ADDR_W(16)
  ) u_apb_checker (
      .clk    (clk),
      .rst_n  (reset_if.rst_n),
      .psel   (apb_if.psel),
      .penable(apb_if.penable),
      .pwrite (apb_if.pwrite),
      .paddr  (apb_if.paddr),
      .pwdata (apb_if.pwdata),
      .pstrb  (apb_if.pstrb),
      .prdata (apb_if.prdata),
      .pready (apb_if.pready),
      .pslverr(apb_if.pslverr),
      .irq    (apb_if.irq)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  localparam longint DIRECTED_LIMIT = 64'd4_000_000;
  localparam longint STIMULUS_LIMIT = 64'd2_000_000_000;
  localparam int     RESET_CYCLES   = 16;

  mtk_ds_env            env;
  mtk_ds_directed_tests directed;

  initial begin
    string test_name;
    string stim_dir;
    int    seed;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "stimulus";
    end
    if (!$value$plusargs("stim_dir=%s", stim_dir)) begin
      stim_dir = "";
    end
    // Reports take the seed from a plusarg where the tool cannot give it
`ifdef VERILATOR
    if ($value$plusargs("seed=%d", seed)) begin
      mtk_report::seed = seed;
    end
`else
    mtk_report::seed = $get_initial_random_seed();
`endif
    mtk_report::test_name = test_name;

    env = new(reset_if, in_if, out_if, apb_if, NUM_CHANNELS);
    env.read_plusargs();
    env.idle_buses();
    directed = new(env);

    if (test_name == "stimulus") begin
      if (stim_dir == "") begin
        $fatal(1, "stimulus test without +stim_dir");
      end
      env.prepare_stimulus(stim_dir);
    end

    fork
      env.watchdog(env.watchdog_limit((test_name == "stimulus") ? STIMULUS_LIMIT :
                                                                   DIRECTED_LIMIT));
      env.sink.run();
    join_none

    env.reset_ctl.wait_cycles(RESET_CYCLES);
    env.reset_ctl.pulse(1);

    if (test_name == "stimulus") begin
      env.run_stimulus(stim_dir);
    end else begin
      directed.run_ds(test_name);
    end
    env.reset_ctl.wait_cycles(4);

    if (mtk_report::errors != 0) begin
      $fatal(1, "%s: %0d errors", test_name, mtk_report::errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
