// ============================================================================
// tb_ctx_bank.sv : testbench of the context bank and the RAM wrappers
// ============================================================================

module tb_ctx_bank #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 20,
    parameter ADDR_W = 7
);

  localparam CYCLES = 20000;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg               rst_n;
  reg               rd_en;
  reg  [ADDR_W-1:0] rd_addr;
  wire [ WIDTH-1:0] rd_data;
  reg               wr_en;
  reg  [ADDR_W-1:0] wr_addr;
  reg  [ WIDTH-1:0] wr_data;

  mtk_ctx_bank #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Two-port wrapper of the same shape
  reg               tp_rd_en;
  reg  [ADDR_W-1:0] tp_rd_addr;
  wire [ WIDTH-1:0] tp_rd_data;
  reg               tp_wr_en;
  reg  [ADDR_W-1:0] tp_wr_addr;
  reg  [ WIDTH-1:0] tp_wr_data;

  mtk_sram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_two_port (
      .clk    (clk),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  int unsigned seed;
  int errors = 0;
  longint cyc = 0;
  bit [WIDTH-1:0] bank_model[DEPTH];
  bit [DEPTH-1:0] bank_known;
  bit [WIDTH-1:0] tp_model[DEPTH];
  bit [DEPTH-1:0] tp_known;
  bit bank_pending;
  bit exp_known, tp_exp_known;
  bit [WIDTH-1:0] exp_data, tp_exp_data;
  int reads, tp_reads;
  bit held_read;
  int hit_reads;

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      bank_pending = 0;
    end else begin
      // Read data of the last read, held
      if (exp_known && rd_data !== exp_data) begin
        $error("seed %0d cycle %0d: bank read %h, expected %h", seed, cyc, rd_data, exp_data);
        errors++;
      end
      if (tp_exp_known && tp_rd_data !== tp_exp_data) begin
        $error("seed %0d cycle %0d: two-port read %h, expected %h", seed, cyc, tp_rd_data,
               tp_exp_data);
        errors++;
      end

      // A read sees the rows as they were before this cycle's write
      if (rd_en) begin
        exp_known = bank_known[rd_addr];
        exp_data  = bank_model[rd_addr];
        reads++;
      end
      if (wr_en) begin
        bank_model[wr_addr] = wr_data;
        bank_known[wr_addr] = 1;
      end
      bank_pending = wr_en || (bank_pending && rd_en);

      if (tp_rd_en) begin
        tp_exp_known = tp_known[tp_rd_addr];
        tp_exp_data  = tp_model[tp_rd_addr];
        tp_reads++;
      end
      if (tp_wr_en) begin
        tp_model[tp_wr_addr] = tp_wr_data;
        tp_known[tp_wr_addr] = 1;
      end
    end
  end

  // Random accesses within the rules of each wrapper
  always @(negedge clk) begin
    if (!held_read) begin
      rd_en   <= rst_n && ($urandom_range(0, 2) != 0);
      rd_addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_en   <= 1'b0;
      if (rst_n && $urandom_range(0, 1) == 0) begin
        wr_en   <= 1'b1;
        wr_addr <= ($urandom_range(0, 3) == 0) ? rd_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
        wr_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
      end
    end
    tp_rd_en   <= rst_n && ($urandom_range(0, 1) == 0);
    tp_rd_addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
    tp_wr_en   <= rst_n && ($urandom_range(0, 1) == 0);
    tp_wr_addr <= ADDR_W'($urandom_range(0, DEPTH - 1));
    tp_wr_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
  end

  // Keep the bank's one pending write, and no two-port row collision
  always @(negedge clk) begin
    #1;
    if (!held_read && bank_pending && rd_en && wr_en) begin
      if ($urandom_range(0, 1) == 0) wr_en <= 1'b0;
      else rd_en <= 1'b0;
    end
    if (tp_wr_en && tp_rd_en && tp_wr_addr == tp_rd_addr) tp_rd_en <= 1'b0;
  end

  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $fatal(1, "seed %0d: watchdog at cycle %0d", seed, cyc);
  end

  // One bank cycle of the directed sequence, driven at the falling edge
  task automatic bank_cycle(input bit read, input int read_row, input bit write, input int write_row,
                            input bit [WIDTH-1:0] data);
    rd_en   <= read;
    rd_addr <= ADDR_W'(read_row);
    wr_en   <= write;
    wr_addr <= ADDR_W'(write_row);
    wr_data <= data;
    @(negedge clk);
  endtask

  // Held read data while later writes pass through the buffer
  task automatic run_held_read(int rounds);
    int first;
    int second;
    int other;
    for (int round = 0; round < rounds; round++) begin
      first  = $urandom_range(0, DEPTH - 1);
      second = $urandom_range(0, DEPTH - 1);
      other  = $urandom_range(0, DEPTH - 1);

      // Read of the buffered row, then a second write posted behind it, then
      // the second row on rd_addr without a read. The first read's data must
      // stay on rd_data.
      bank_cycle(0, other, 1, first, WIDTH'({$urandom, $urandom, $urandom, $urandom}));
      bank_cycle(1, first, 0, other, '0);
      hit_reads++;
      bank_cycle(0, other, 1, second, WIDTH'({$urandom, $urandom, $urandom, $urandom}));
      bank_cycle(0, second, 0, other, '0);
      bank_cycle(0, second, 0, other, '0);

      // Read of another row while a write waits in the buffer
      bank_cycle(0, other, 1, second, WIDTH'({$urandom, $urandom, $urandom, $urandom}));
      bank_cycle(1, first, 0, other, '0);
      bank_cycle(0, second, 0, other, '0);
      bank_cycle(0, $urandom_range(0, DEPTH - 1), 0, other, '0);
    end
    rd_en <= 1'b0;
    wr_en <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    seed = $get_initial_random_seed();
    held_read = $test$plusargs("held_read");
    hit_reads = 0;
    rst_n = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    tp_rd_en = 1'b0;
    tp_wr_en = 1'b0;
    bank_known = '0;
    tp_known = '0;
    exp_known = 0;
    tp_exp_known = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (held_read) begin
      run_held_read(CYCLES / 10);
      $display("%0d reads of the buffered row followed by a second write", hit_reads);
      if (hit_reads < CYCLES / 10 || reads < 2 * hit_reads) begin
        $error("seed %0d: too few reads", seed);
        errors++;
      end
    end else begin
      repeat (CYCLES) @(negedge clk);
    end
    $display("%0d x %0d: %0d bank reads, %0d two-port reads", DEPTH, WIDTH, reads, tp_reads);
    if (!held_read && (reads < CYCLES / 3 || tp_reads < CYCLES / 4)) begin
      $error("seed %0d: too few reads", seed);
      errors++;
    end
    if (errors != 0) $fatal(1, "seed %0d: %0d errors", seed, errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
