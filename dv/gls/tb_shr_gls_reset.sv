// Reset of the synthesized netlist from unknown state, with control outputs checked for known values.

// The engine by default; the quantizer's run defines GLS_TOP and sets the
// parameters.
`ifndef GLS_TOP
`define GLS_TOP shr_attn
`endif

module tb_shr_gls_reset
  import shr_pkg::*;
#(
    parameter int unsigned AXI_ID_W = ID_W,
    parameter logic [APB_DATA_W-1:0] ID_VALUE = 32'h5348_5241,
    parameter logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000
);

  localparam real CLOCK_PERIOD = 2.5;
  localparam int RESET_CYCLES = 16;
  localparam int RELEASE_CYCLES = 2;  // the synchronizer's flops after rst_n rises
  localparam int IDLE_CYCLES = 200;

  typedef enum int {
    OUT_AWVALID,
    OUT_WVALID,
    OUT_ARVALID,
    OUT_BREADY,
    OUT_RREADY,
    OUT_PREADY,
    OUT_PSLVERR,
    OUT_IRQ,
    OUT_COUNT
  } control_output_e;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;

  // AXI MANAGER
  logic [AXI_ID_W-1:0] m_axi_awid;
  addr_t m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  data_t m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  resp_t m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  addr_t m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  data_t m_axi_rdata;
  resp_t m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  // APB SUBORDINATE
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [APB_ADDR_W-1:0] s_apb_paddr;
  logic [APB_DATA_W-1:0] s_apb_pwdata;
  logic [APB_DATA_W/8-1:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [APB_DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic irq;

  logic [OUT_COUNT-1:0] control_outputs;

  `GLS_TOP dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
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

  assign control_outputs[OUT_AWVALID] = m_axi_awvalid;
  assign control_outputs[OUT_WVALID]  = m_axi_wvalid;
  assign control_outputs[OUT_ARVALID] = m_axi_arvalid;
  assign control_outputs[OUT_BREADY]  = m_axi_bready;
  assign control_outputs[OUT_RREADY]  = m_axi_rready;
  assign control_outputs[OUT_PREADY]  = s_apb_pready;
  assign control_outputs[OUT_PSLVERR] = s_apb_pslverr;
  assign control_outputs[OUT_IRQ]     = irq;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // CHECKS
  // Outputs are sampled at the falling edge, away from the cells' updates.
  // The value check applies while rst_n is low and through the synchronizer's
  // release; after that only known values are required.
  function automatic void check_outputs(string phase, bit expect_low);
    for (int index = 0; index < OUT_COUNT; index++) begin
      control_output_e name;
      name = control_output_e'(index);
      if ($isunknown(control_outputs[index])) begin
        $error("%s, cycle %0d: %s is %b", phase, cycle, name.name(), control_outputs[index]);
        errors++;
      end else if (expect_low && control_outputs[index]) begin
        $error("%s, cycle %0d: %s is high", phase, cycle, name.name());
        errors++;
      end
    end
  endfunction

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] expected, input string name);
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite  <= 1'b0;
    s_apb_paddr   <= address;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    @(negedge clk);
    check_outputs($sformatf("read of %s", name), 1'b0);
    if (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0 || s_apb_prdata !== expected) begin
      $error("read of %s: pready %b pslverr %b prdata %h, expected 1, 0, %h", name, s_apb_pready,
             s_apb_pslverr, s_apb_prdata, expected);
      errors++;
    end
    @(posedge clk);
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
    s_apb_paddr   <= 'x;
  endtask

  // STIMULUS
  // Valid, ready and select inputs are driven, and every payload input is
  // left unknown, as a neighbour may hold any value on a payload that is not
  // valid.
  initial begin
    cycle         = 0;
    errors        = 0;
    rst_n         = 1'b0;

    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_arready = 1'b1;
    m_axi_bvalid  = 1'b0;
    m_axi_rvalid  = 1'b0;
    m_axi_bid     = 'x;
    m_axi_bresp   = 'x;
    m_axi_rid     = 'x;
    m_axi_rdata   = 'x;
    m_axi_rresp   = 'x;
    m_axi_rlast   = 'x;

    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 'x;
    s_apb_paddr   = 'x;
    s_apb_pwdata  = 'x;
    s_apb_pstrb   = 'x;
    s_apb_pprot   = 'x;

    // reset held, outputs known and low after the first edge
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (cycle > 0) check_outputs("in reset", 1'b1);
    end

    // release, then idle
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (RELEASE_CYCLES) begin
      @(negedge clk);
      check_outputs("in the release", 1'b1);
    end
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_outputs("after reset", 1'b0);
    end

    // first accesses
    apb_read(12'h000, ID_VALUE, "ID");
    apb_read(12'h004, VERSION_VALUE, "VERSION");
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_outputs("after the reads", 1'b0);
    end

    if (errors == 0) $display("gls-reset: 1 passed, 0 failed");
    else $display("gls-reset: 0 passed, 1 failed (%0d checks)", errors);
    $finish;
  end

endmodule
