// Top-level testbench of the top-p sampler.
module tb_shr_topp;

  import shr_topp_tb_pkg::*;

  localparam real CLOCK_PERIOD = 2.5;

  logic clk;
  longint unsigned cycle_limit;

  shr_apb_if apb_if (.clk(clk));
  shr_axi_if axi_if (
      .clk  (clk),
      .rst_n(apb_if.rst_n)
  );

  // CLOCK AND CYCLE COUNT
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial axi_if.cycle = 0;
  always @(posedge clk) axi_if.cycle <= axi_if.cycle + 1;

  // DESIGN
  shr_topp dut (
      .clk          (clk),
      .rst_n        (apb_if.rst_n),
      .m_axi_awid   (axi_if.awid),
      .m_axi_awaddr (axi_if.awaddr),
      .m_axi_awlen  (axi_if.awlen),
      .m_axi_awsize (axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awcache(axi_if.awcache),
      .m_axi_awprot (axi_if.awprot),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_wdata  (axi_if.wdata),
      .m_axi_wstrb  (axi_if.wstrb),
      .m_axi_wlast  (axi_if.wlast),
      .m_axi_wvalid (axi_if.wvalid),
      .m_axi_wready (axi_if.wready),
      .m_axi_bid    (axi_if.bid),
      .m_axi_bresp  (axi_if.bresp),
      .m_axi_bvalid (axi_if.bvalid),
      .m_axi_bready (axi_if.bready),
      .m_axi_arid   (axi_if.arid),
      .m_axi_araddr (axi_if.araddr),
      .m_axi_arlen  (axi_if.arlen),
      .m_axi_arsize (axi_if.arsize),
      .m_axi_arburst(axi_if.arburst),
      .m_axi_arcache(axi_if.arcache),
      .m_axi_arprot (axi_if.arprot),
      .m_axi_arvalid(axi_if.arvalid),
      .m_axi_arready(axi_if.arready),
      .m_axi_rid    (axi_if.rid),
      .m_axi_rdata  (axi_if.rdata),
      .m_axi_rresp  (axi_if.rresp),
      .m_axi_rlast  (axi_if.rlast),
      .m_axi_rvalid (axi_if.rvalid),
      .m_axi_rready (axi_if.rready),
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

  // TEST
  initial begin
    string name;
    longint unsigned seed;
    shr_topp_env env;
    shr_topp_tests tests;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env   = new(axi_if, apb_if, name, seed);
    tests = new(env);
    tests.run(name);
  end

  // WAVEFORM DUMP
  // +VCD=file dumps the design's ports and top-level nets, +VCD_DEPTH=n takes
  // n levels of the hierarchy (0 for all), +VCD_START=c with +VCD_CYCLES=n
  // dumps only that window of cycles, and +VCD_AFTER_QUIET=q counts c from the
  // end of the first q cycles in a row, after the first write response, with
  // no AXI valid and no APB select.
  initial begin
    string vcd_file;
    int vcd_depth;
    longint unsigned vcd_start;
    longint unsigned vcd_cycles;
    int vcd_quiet;
    if ($value$plusargs("VCD=%s", vcd_file)) begin
      if (!$value$plusargs("VCD_DEPTH=%d", vcd_depth)) vcd_depth = 1;
      if (!$value$plusargs("VCD_START=%d", vcd_start)) vcd_start = 0;
      $dumpfile(vcd_file);
      if ($value$plusargs("VCD_AFTER_QUIET=%d", vcd_quiet)) begin
        int quiet;
        quiet = 0;
        @(posedge clk iff (axi_if.bvalid && axi_if.bready));
        while (quiet < vcd_quiet) begin
          @(posedge clk);
          if (axi_if.arvalid || axi_if.awvalid || axi_if.wvalid || axi_if.rvalid || axi_if.bvalid ||
              apb_if.psel)
            quiet = 0;
          else quiet++;
        end
        vcd_start += axi_if.cycle;
      end
      wait (axi_if.cycle == vcd_start);
      $dumpvars(vcd_depth, dut);
      if ($value$plusargs("VCD_CYCLES=%d", vcd_cycles)) begin
        wait (axi_if.cycle == vcd_start + vcd_cycles);
        $dumpoff;
      end
    end
  end

  // Cycle watchdog for the whole run.
  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("MAX_CYCLES=%d", cycle_limit)) cycle_limit = 3_000_000;
    wait (axi_if.cycle == cycle_limit);
    $error("cycle watchdog: %0d cycles without the test ending", cycle_limit);
    $display("topp-%s: 0 passed, 1 failed", name);
    $finish;
  end

endmodule
