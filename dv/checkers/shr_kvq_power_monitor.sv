// Unit clocks of the quantizer against its port traffic, and the conversion lanes' operand loads.

// Counts that the quantizer's top-level tests read between jobs and at the end.
package shr_kvq_power_pkg;

  longint unsigned unit_edges[4];  // rising edges of each unit clock out of reset
  longint unsigned operand_loads;  // quantizer edges that load lane operands
  longint unsigned valid_words;  // quantizer edges with a valid word for the lanes
  int wake_latency_max;  // edges from a posting write to clocks that tick on every edge
  int sleep_latency_max;  // edges from the last R beat or B to the first edge without a tick
  longint unsigned wakes;  // posting writes that found the clocks stopped
  longint unsigned sleeps;  // quiet periods that began with a transfer
  longint unsigned misses;  // edges that broke the wake or sleep rule
  int halt_latency_max;  // edges from the last R beat or B of a halt to stopped clocks
  longint unsigned halts;  // halts whose stop was timed

  function automatic longint unsigned all_unit_edges();
    longint unsigned total;
    total = 0;
    foreach (unit_edges[unit]) total += unit_edges[unit];
    return total;
  endfunction

endpackage

module shr_kvq_power_monitor
  import shr_kvq_pkg::*;
#(
    parameter int WAKE_LATENCY  = 2,
    parameter int SLEEP_LATENCY = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [KVQ_GATED_UNITS-1:0] unit_clk,
    input logic [KVQ_GATED_UNITS-1:0] fe_top_clock_enable,
    input logic                       operand_load,
    input logic                       word_valid,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [               39:0] m_axi_araddr,
    input logic [                6:0] m_axi_arid,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic [                6:0] m_axi_rid,
    input logic [                1:0] m_axi_rresp,
    input logic                       m_axi_rlast,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [               39:0] m_axi_awaddr,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic                       m_axi_wlast,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic [                1:0] m_axi_bresp,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [               11:0] s_apb_paddr,
    input logic [               31:0] s_apb_pwdata,
    input logic [               31:0] s_apb_prdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr
);

  localparam int DESCRIPTOR_ID = 64;
  localparam int PRINT_LIMIT = 20;

  // Every rising edge of a gated clock counts, a glitch between edges of the
  // free clock too. Edges in reset are left out, as the clocks run then.
  for (genvar unit = 0; unit < KVQ_GATED_UNITS; unit++) begin : g_unit_edges
    initial shr_kvq_power_pkg::unit_edges[unit] = 0;
    always @(posedge unit_clk[unit]) if (rst_n === 1'b1) shr_kvq_power_pkg::unit_edges[unit]++;
  end

  initial begin
    shr_kvq_power_pkg::operand_loads = 0;
    shr_kvq_power_pkg::valid_words   = 0;
    shr_kvq_power_pkg::misses        = 0;
  end

  always @(posedge unit_clk[KVQ_UNIT_QUANT]) begin
    if (rst_n === 1'b1) begin
      if (operand_load === 1'b1) shr_kvq_power_pkg::operand_loads++;
      if (word_valid === 1'b1) shr_kvq_power_pkg::valid_words++;
    end
  end

  // FAILURES
  // The shared core returns its findings so that they are raised here, as the
  // test rule counts assertion failures by the checker file that raised them.
  int printed = 0;

  function automatic void fail(input string what);
    if (printed < PRINT_LIMIT) $error("power: %s", what);
    printed++;
    shr_kvq_power_pkg::misses++;
  endfunction

  // SHARED CHECKS
  shr_power_core #(
      .UNITS        (KVQ_GATED_UNITS),
      .ID_W         (7),
      .ADDR_W       (40),
      .APB_ADDR_W   (12),
      .APB_DATA_W   (32),
      .WAKE_LATENCY (WAKE_LATENCY),
      .SLEEP_LATENCY(SLEEP_LATENCY),
      .DESCRIPTOR_ID(DESCRIPTOR_ID)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .unit_clk     (unit_clk),
      .clock_enable (fe_top_clock_enable),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arid   (m_axi_arid),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // The tests report the stop as the first edge without a tick, counted from
  // the edge after the last R beat or B.
  always @(negedge clk) begin
    u_core.check_edge();
    while (u_core.messages.size() != 0) fail(u_core.messages.pop_front());

    shr_kvq_power_pkg::wake_latency_max = u_core.wake_latency_max;
    shr_kvq_power_pkg::wakes = u_core.wakes;
    shr_kvq_power_pkg::sleep_latency_max = u_core.settle_latency_max;
    shr_kvq_power_pkg::sleeps = u_core.settles;
    shr_kvq_power_pkg::halt_latency_max = u_core.halt_latency_max;
    shr_kvq_power_pkg::halts = u_core.halts;
  end

endmodule

bind shr_kvq shr_kvq_power_monitor u_power_monitor (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .unit_clk           (unit_clk),
    .fe_top_clock_enable(fe_top_clock_enable),
    .operand_load       (u_quant.operand_load_s1),
    .word_valid         (u_quant.word_valid_s1),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arid         (m_axi_arid),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_bresp        (m_axi_bresp),
    .s_apb_psel         (s_apb_psel),
    .s_apb_penable      (s_apb_penable),
    .s_apb_pwrite       (s_apb_pwrite),
    .s_apb_paddr        (s_apb_paddr),
    .s_apb_pwdata       (s_apb_pwdata),
    .s_apb_prdata       (s_apb_prdata),
    .s_apb_pready       (s_apb_pready),
    .s_apb_pslverr      (s_apb_pslverr)
);
