// Unit clocks against port traffic, STATUS.ASLEEP and the multiply array's operand loads.

// Counts that the top-level tests read at the end of a job or a run.
package shr_power_pkg;

  longint unsigned cycle;  // clock edges since time zero
  longint unsigned unit_edges;  // edges on which any unit clock ticked
  longint unsigned idle_cycles;  // edges checked as idle
  longint unsigned idle_toggles;  // unit clock edges on idle edges
  longint unsigned asleep_toggles;  // unit clock edges after STATUS read ASLEEP = 1
  longint unsigned operand_loads;  // array edges that load lane operands
  longint unsigned array_beats;  // QUERY, SUMMARY, KEY and VALUE beats taken by the array
  int wake_latency_max;  // edges from a posted descriptor to running clocks
  int sleep_latency_max;  // edges from the last transfer of the last job to stopped clocks
  int halt_latency_max;  // edges from the last R beat or B of a halt to stopped clocks
  longint unsigned halts;  // halts whose stop was timed
  int idle_halt_bound;  // a test's stop bound for a descriptor-error halt with no job in flight, 0 for none
  longint unsigned reads_issued;  // AR transfers since time zero
  int reads_outstanding;
  int writes_outstanding;  // bursts begun on AW or W whose B is not taken
  bit write_half_sent;  // a W burst has some of its beats accepted
  longint unsigned doorbell_edge;  // edge of the last accepted DESC_TAIL write
  longint unsigned completion_aw_edges[$];
  longint unsigned completion_b_edges[$];

endpackage

module shr_power_monitor
  import shr_pkg::*;
#(
    parameter int WAKE_LATENCY  = 2,
    parameter int SLEEP_LATENCY = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic   [GATED_UNITS-1:0] unit_clk,
    input logic   [GATED_UNITS-1:0] fe_top_clock_enable,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input addr_t                    m_axi_araddr,
    input logic   [       ID_W-1:0] m_axi_arid,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic   [       ID_W-1:0] m_axi_rid,
    input resp_t                    m_axi_rresp,
    input logic                     m_axi_rlast,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input addr_t                    m_axi_awaddr,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic                     m_axi_wlast,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input resp_t                    m_axi_bresp,
    input logic                     s_apb_psel,
    input logic                     s_apb_penable,
    input logic                     s_apb_pwrite,
    input logic   [ APB_ADDR_W-1:0] s_apb_paddr,
    input logic   [ APB_DATA_W-1:0] s_apb_pwdata,
    input logic   [ APB_DATA_W-1:0] s_apb_prdata,
    input logic                     s_apb_pready,
    input logic                     s_apb_pslverr,
    input logic                     irq,
    // the multiply array as its bound checker sees it
    input logic                     array_clk,
    input logic                     array_rst_n,
    input logic   [      HEADS-1:0] array_head_load,
    input logic                     array_beat_valid,
    input logic                     array_beat_ready,
    input class_e                   array_beat_class
);

  localparam int PRINT_LIMIT = 20;

  // FAILURES
  // The shared core returns its findings so that they are raised here, as the
  // test rule counts assertion failures by the checker file that raised them.
  int printed = 0;

  function automatic void fail(input string what);
    if (printed < PRINT_LIMIT) $error("power: %s", what);
    printed++;
  endfunction

  // SHARED CHECKS
  shr_power_core #(
      .UNITS        (GATED_UNITS),
      .ID_W         (ID_W),
      .ADDR_W       (ADDR_W),
      .APB_ADDR_W   (APB_ADDR_W),
      .APB_DATA_W   (APB_DATA_W),
      .WAKE_LATENCY (WAKE_LATENCY),
      .SLEEP_LATENCY(SLEEP_LATENCY),
      .DESCRIPTOR_ID(-1)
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

  initial begin
    shr_power_pkg::operand_loads = 0;
    shr_power_pkg::array_beats   = 0;
  end

  // Runs half a cycle after the edge, once every unit clock edge of it has
  // been counted, and publishes the counts for the tests.
  always @(negedge clk) begin
    u_core.idle_halt_bound = shr_power_pkg::idle_halt_bound != 0 ?
        shr_power_pkg::idle_halt_bound : SLEEP_LATENCY;
    u_core.check_edge();
    while (u_core.messages.size() != 0) fail(u_core.messages.pop_front());

    shr_power_pkg::cycle = u_core.cycle;
    shr_power_pkg::unit_edges = u_core.unit_edges;
    shr_power_pkg::idle_cycles = u_core.idle_cycles;
    shr_power_pkg::idle_toggles = u_core.idle_toggles;
    shr_power_pkg::asleep_toggles = u_core.asleep_toggles;
    shr_power_pkg::wake_latency_max = u_core.wake_latency_max;
    shr_power_pkg::sleep_latency_max = u_core.sleep_latency_max;
    shr_power_pkg::halt_latency_max = u_core.halt_latency_max;
    shr_power_pkg::halts = u_core.halts;
    shr_power_pkg::reads_issued = u_core.reads_issued;
    shr_power_pkg::reads_outstanding = u_core.reads_outstanding;
    shr_power_pkg::writes_outstanding = u_core.writes_outstanding;
    shr_power_pkg::write_half_sent = u_core.write_half_sent;
    shr_power_pkg::doorbell_edge = u_core.doorbell_edge;
    while (shr_power_pkg::completion_aw_edges.size() < u_core.completion_aw_edges.size()) begin
      shr_power_pkg::completion_aw_edges.push_back(
          u_core.completion_aw_edges[shr_power_pkg::completion_aw_edges.size()]);
    end
    while (shr_power_pkg::completion_b_edges.size() < u_core.completion_b_edges.size()) begin
      shr_power_pkg::completion_b_edges.push_back(
          u_core.completion_b_edges[shr_power_pkg::completion_b_edges.size()]);
    end
  end

  // OUTPUTS IN RESET
  // The port samples above see every clock edge; these also look between
  // edges, from the moment rst_n falls up to the third edge after it rises.
  int release_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) release_edges <= 0;
    else if (release_edges < 3) release_edges <= release_edges + 1;
  end

  function automatic void check_reset_outputs(input string when);
    if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
        m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0 || s_apb_pready !== 1'b0 ||
        s_apb_pslverr !== 1'b0 || irq !== 1'b0) begin
      fail($sformatf(
           "output high %s at edge %0d (arvalid %b awvalid %b wvalid %b rready %b bready %b pready %b pslverr %b irq %b)",
           when,
           u_core.cycle,
           m_axi_arvalid,
           m_axi_awvalid,
           m_axi_wvalid,
           m_axi_rready,
           m_axi_bready,
           s_apb_pready,
           s_apb_pslverr,
           irq
           ));
    end
  endfunction

  // From a random start state rst_n can be low with no falling edge, so the
  // flops reset only at the first clock edges; the power-on reset is checked
  // from its second edge on, and every later reset from the moment it falls.
  int power_on_edges = 0;
  bit power_on_done = 0;

  always @(posedge clk) begin
    if (!rst_n && !power_on_done) power_on_edges <= power_on_edges + 1;
    if (rst_n && power_on_edges != 0) power_on_done <= 1;
  end

  always @(negedge rst_n) begin
    #0.1;
    if (!rst_n && power_on_done) check_reset_outputs("as rst_n falls");
  end

  // A falling clock at time 0 comes before the variables' initial values are
  // settled under a random start, and no reset can have ended by then.
  always @(negedge clk) begin
    if (!rst_n && (power_on_done || power_on_edges >= 2)) check_reset_outputs("in reset");
    else if ($time > 0 && u_core.seen_reset && release_edges < 3)
      check_reset_outputs("up to the third edge after reset");
  end

  // OPERAND LOADS OF THE MULTIPLY ARRAY
  always @(posedge array_clk) begin
    if (array_rst_n) begin
      if (array_head_load != '0) shr_power_pkg::operand_loads++;
      if (array_beat_valid && array_beat_ready &&
          array_beat_class inside {CLASS_QUERY, CLASS_SUMMARY, CLASS_KEY, CLASS_VALUE}) begin
        shr_power_pkg::array_beats++;
      end
    end
  end

endmodule

bind shr_attn shr_power_monitor u_power_monitor (
    .clk                (clk),
    .rst_n              (rst_n),
    .unit_clk           (unit_clk),
    .fe_top_clock_enable(fe_top_clock_enable),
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
    .s_apb_pslverr      (s_apb_pslverr),
    .irq                (irq),
    .array_clk          (u_mul_array.u_shr_mul_array_checker.clk),
    .array_rst_n        (u_mul_array.u_shr_mul_array_checker.rst_n),
    .array_head_load    (u_mul_array.u_shr_mul_array_checker.head_load_s0),
    .array_beat_valid   (u_mul_array.u_shr_mul_array_checker.axi_mul_beat_valid),
    .array_beat_ready   (u_mul_array.u_shr_mul_array_checker.mul_axi_beat_ready),
    .array_beat_class   (u_mul_array.u_shr_mul_array_checker.axi_mul_beat.tag.cls)
);
