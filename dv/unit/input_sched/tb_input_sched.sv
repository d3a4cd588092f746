// ============================================================================
// tb_input_sched.sv : testbench of the input scheduler
// ============================================================================

module tb_input_sched #(
    parameter NUM_CHANNELS = 8
);

  localparam N = NUM_CHANNELS;
  localparam DEPTH = 256;
  localparam SLOT = 16;
  localparam WATCHDOG_CYCLES = 200000;

  // ==========================================================================
  // Clock, reset and device
  // ==========================================================================
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg          rst_n;
  reg  [ 31:0] s_axis_tdata;
  reg  [  6:0] s_axis_tuser;
  reg          s_axis_tvalid;
  wire         s_axis_tready;
  reg  [N-1:0] act_enable;
  reg          slot_pop;
  wire         beat_valid;
  wire [  6:0] beat_channel;
  wire [ 23:0] beat_data;
  wire         ovr_valid;
  wire [  6:0] ovr_channel;
  wire [  8:0] fifo_level;

  mtk_input_sched #(
      .NUM_CHANNELS(N)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .act_enable   (act_enable),
      .slot_pop     (slot_pop),
      .beat_valid   (beat_valid),
      .beat_channel (beat_channel),
      .beat_data    (beat_data),
      .ovr_valid    (ovr_valid),
      .ovr_channel  (ovr_channel),
      .fifo_level   (fifo_level)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;

  // Entry: serial[63:32], channel[30:24], I[23:12], Q[11:0]
  longint unsigned model_queue[$];
  int unsigned serial[N];
  bit [N-1:0] prev_enable;
  bit popped_d1;
  longint unsigned popped_entry_d1;
  bit exp_beat_valid;
  bit [6:0] exp_beat_channel;
  bit [23:0] exp_beat_data;
  bit exp_ovr_valid;
  bit [6:0] exp_ovr_channel;
  bit rst_d1;

  int beats_sent, beats_accepted, beats_issued, beats_overrun, beats_dropped_late;
  int slot_beats;

  function automatic longint unsigned pack(int unsigned ser, bit [6:0] ch, bit [31:0] data);
    return {ser, 1'b0, ch, data[11:0], data[27:16]};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_queue.delete();
      prev_enable = '0;
      popped_d1 = 0;
      exp_beat_valid = 0;
      exp_ovr_valid = 0;
      if (s_axis_tready !== 1'b0) begin
        $error("seed %0d cycle %0d: tready %b in reset, expected 0", seed, cycle, s_axis_tready);
        errors++;
      end
    end else begin
      bit ok, full, pop;
      int count;

      // Ready
      if (s_axis_tready !== (rst_d1 ? 1'b1 : 1'b0)) begin
        $error("seed %0d cycle %0d: tready %b, expected %b", seed, cycle, s_axis_tready, rst_d1);
        errors++;
      end

      // Enable serials, as seen in this cycle
      for (int c = 0; c < N; c++) begin
        if (act_enable[c] && !prev_enable[c]) serial[c]++;
      end
      prev_enable = act_enable;

      // Outputs of this cycle
      if (beat_valid !== exp_beat_valid ||
          (exp_beat_valid && (beat_channel !== exp_beat_channel || beat_data !== exp_beat_data))) begin
        $error("seed %0d cycle %0d: beat %b ch %0d data %h, expected %b ch %0d data %h", seed,
               cycle, beat_valid, beat_channel, beat_data, exp_beat_valid, exp_beat_channel,
               exp_beat_data);
        errors++;
      end
      if (ovr_valid !== exp_ovr_valid || (exp_ovr_valid && ovr_channel !== exp_ovr_channel)) begin
        $error("seed %0d cycle %0d: ovr %b ch %0d, expected %b ch %0d", seed, cycle, ovr_valid,
               ovr_channel, exp_ovr_valid, exp_ovr_channel);
        errors++;
      end
      if (fifo_level !== model_queue.size()) begin
        $error("seed %0d cycle %0d: level %0d, expected %0d", seed, cycle, fifo_level,
               model_queue.size());
        errors++;
      end
      if (beat_valid === 1'b1) beats_issued++;

      // Popped beat checked again
      exp_beat_valid = 0;
      if (popped_d1) begin
        bit [6:0] ch;
        ch = popped_entry_d1[30:24];
        // The design keeps the enable count modulo 2, which is exact when a
        // channel is disabled only by the commit of one of its own beats.
        // Random toggling here can break that, so the model follows it.
        if (act_enable[ch] && serial[ch][0] == popped_entry_d1[32]) begin
          exp_beat_valid = 1;
          exp_beat_channel = ch;
          exp_beat_data = popped_entry_d1[23:0];
        end else begin
          beats_dropped_late++;
        end
      end

      // Transfer and pop
      count = model_queue.size();
      full = (count == DEPTH);
      pop = slot_pop && count > 0;
      exp_ovr_valid = 0;
      if (s_axis_tvalid && s_axis_tready) begin
        beats_sent++;
        ok = (s_axis_tuser < N) && act_enable[s_axis_tuser];
        if (ok && full) begin
          exp_ovr_valid   = 1;
          exp_ovr_channel = s_axis_tuser;
          beats_overrun++;
        end else if (ok) begin
          model_queue.push_back(pack(serial[s_axis_tuser], s_axis_tuser, s_axis_tdata));
          beats_accepted++;
        end
      end
      popped_d1 = pop;
      if (pop) begin
        popped_entry_d1 = model_queue.pop_front();
      end
    end
    rst_d1 <= rst_n;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int slot_count;
  bit pop_enable;

  // Pops one beat per slot, as the context engine does
  always @(negedge clk) begin
    if (!rst_n || !pop_enable) begin
      slot_count <= 0;
      slot_pop   <= 1'b0;
    end else begin
      slot_count <= (slot_count + 1) % SLOT;
      slot_pop   <= (slot_count == SLOT - 1);
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One beat per cycle while tready is high
  task automatic send(bit [6:0] ch);
    s_axis_tvalid = 1'b1;
    s_axis_tuser  = ch;
    s_axis_tdata  = $urandom;
    @(posedge clk);
    while (!s_axis_tready) @(posedge clk);
    @(negedge clk);
    s_axis_tvalid = 1'b0;
  endtask

  task automatic burst(int beats, bit any_channel);
    for (int b = 0; b < beats; b++) begin
      s_axis_tvalid = 1'b1;
      s_axis_tuser  = any_channel ? 7'($urandom_range(0, 127)) : 7'($urandom_range(0, N - 1));
      s_axis_tdata  = $urandom;
      @(negedge clk);
    end
    s_axis_tvalid = 1'b0;
  endtask

  task automatic drain();
    while (model_queue.size() != 0) @(negedge clk);
    idle(SLOT + 4);
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  // Reset: ready low in reset, a beat in the first cycle after it
  task automatic scenario_reset();
    act_enable = '1;
    do_reset(5);
    s_axis_tvalid = 1'b1;
    s_axis_tuser  = 0;
    s_axis_tdata  = 32'h0ABC_0123;
    @(negedge clk);
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    pop_enable = 1;
    burst(40, 0);
    idle(7);
    do_reset(3);
    if (fifo_level !== 0) begin
      $error("seed %0d cycle %0d: level %0d after reset", seed, cycle, fifo_level);
      errors++;
    end
    burst(20, 0);
    drain();
  endtask

  // Bursts of 128 beats, one per slot leaves
  task automatic scenario_burst();
    act_enable = '1;
    pop_enable = 1;
    for (int k = 0; k < 4; k++) begin
      burst(128, 0);
      drain();
    end
    if (beats_overrun != 0) begin
      $error("seed %0d: %0d overruns in 128-beat bursts", seed, beats_overrun);
      errors++;
    end
  endtask

  // Overrun: a FIFO held full drops and reports new beats
  task automatic scenario_full();
    act_enable = '1;
    pop_enable = 0;
    burst(DEPTH + 40, 0);
    pop_enable = 1;
    burst(300, 0);
    drain();
    if (beats_overrun == 0) begin
      $error("seed %0d: no overrun reported", seed);
      errors++;
    end
  endtask

  // Disabled channels: at transfer, at pop, and disabled then enabled again
  task automatic scenario_disabled();
    act_enable = '0;
    for (int c = 0; c < N; c += 2) act_enable[c] = 1'b1;
    pop_enable = 0;
    burst(120, 1);
    act_enable[0] = 1'b0;
    idle(3);
    act_enable[0] = 1'b1;
    act_enable[2%N] = 1'b0;
    pop_enable = 1;
    drain();
    act_enable = '1;
    burst(60, 1);
    drain();
  endtask

  // Random traffic, enables toggling
  task automatic scenario_random();
    act_enable = N'($urandom);
    pop_enable = 1;
    for (int k = 0; k < 60; k++) begin
      case ($urandom_range(
          0, 5
      ))
        0: burst($urandom_range(1, 200), 1);
        1: idle($urandom_range(1, 300));
        2: act_enable[$urandom_range(0, N-1)] ^= 1'b1;
        3: begin
          pop_enable = 0;
          burst($urandom_range(100, 300), 0);
          pop_enable = 1;
        end
        4:
        for (int b = 0; b < 50; b++) begin
          s_axis_tvalid = $urandom_range(0, 1);
          s_axis_tuser  = 7'($urandom_range(0, N));
          s_axis_tdata  = $urandom;
          if ($urandom_range(0, 9) == 0) act_enable[$urandom_range(0, N-1)] ^= 1'b1;
          @(negedge clk);
        end
        default: do_reset($urandom_range(1, 3));
      endcase
      s_axis_tvalid = 1'b0;
    end
    act_enable = '1;
    drain();
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "seed %0d: watchdog after %0d cycles", seed, WATCHDOG_CYCLES);
  end

  initial begin
    string scenario;
    seed = $get_initial_random_seed();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tuser = 0;
    s_axis_tdata = 0;
    act_enable = '0;
    pop_enable = 0;
    for (int c = 0; c < N; c++) serial[c] = 0;
    @(negedge clk);
    do_reset(4);

    case (scenario)
      "reset":    scenario_reset();
      "burst":    scenario_burst();
      "full":     scenario_full();
      "disabled": scenario_disabled();
      default:    scenario_random();
    endcase

    $display("scenario %s: %0d sent, %0d accepted, %0d issued, %0d overrun, %0d dropped at pop",
             scenario, beats_sent, beats_accepted, beats_issued, beats_overrun, beats_dropped_late);
    if (errors != 0) $fatal(1, "seed %0d: %0d errors", seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
