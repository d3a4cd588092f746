// ============================================================================
// mtk_apb_driver.svh : APB4 requester
// ============================================================================
class mtk_apb_driver;

  virtual mtk_apb_if vif;
  int                max_wait = 64;
  bit                busy;

  // Cycles of the last transfer, counted as by mtk_report::now()
  longint            setup_cycle;
  longint            complete_cycle;
  int                wait_states;

  function new(virtual mtk_apb_if vif);
    this.vif = vif;
  endfunction

  task idle();
    vif.cb.psel    <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite  <= 1'b0;
  endtask

  // Setup phase in the current cycle, access phase in the next. Returns at the
  // edge that completes the transfer, so transfers can follow back to back.
  task transfer(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
    int waits;

    // Threads that share the bus take turns, each starting on a clock edge
    while (busy) begin
      @(vif.cb);
    end
    busy = 1'b1;
    vif.cb.psel    <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite  <= write;
    vif.cb.paddr   <= addr;
    vif.cb.pwdata  <= write ? wdata : $urandom;
    vif.cb.pstrb   <= write ? strb : 4'h0;
    vif.cb.pprot   <= 3'($urandom);
    @(vif.cb);
    setup_cycle = mtk_report::now();
    vif.cb.penable <= 1'b1;
    waits = 0;
    do begin
      @(vif.cb);
      waits++;
    end while (!vif.cb.pready && waits < max_wait);
    complete_cycle = mtk_report::now();
    wait_states    = waits - 1;
    if (!vif.cb.pready) begin
      mtk_report::fail(-1, $sformatf("pready at 0x%04h", addr), "1", "0");
    end
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.cb.psel    <= 1'b0;
    vif.cb.penable <= 1'b0;
    busy = 1'b0;
  endtask

  task write(input bit [15:0] addr, input bit [31:0] data, output bit slverr,
             input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task read(input bit [15:0] addr, output bit [31:0] data, output bit slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // Write that must complete without an error
  task write_ok(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    bit slverr;
    write(addr, data, slverr, strb);
    if (slverr) begin
      mtk_report::fail(-1, $sformatf("pslverr of write 0x%08h to 0x%04h", data,
                                                        addr), "0", "1");
    end
  endtask

  // Read that must complete without an error
  task read_ok(input bit [15:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) begin
      mtk_report::fail(-1, $sformatf("pslverr of read at 0x%04h", addr), "0",
                       "1");
    end
  endtask

endclass
