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

  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_SIZE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_TAIL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_COMP_BASE_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_COMP_BASE_HI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_COMP_SIZE = 12'h02c;
  localparam int PRINT_LIMIT = 20;

  // FAILURES
  int printed = 0;

  function automatic void fail(input string what);
    if (printed < PRINT_LIMIT) $error("power: %s at edge %0d", what, shr_power_pkg::cycle);
    printed++;
  endfunction

  // UNIT CLOCK EDGES
  // Every rising edge of a unit clock counts, a glitch between clock edges too.
  int unsigned unit_edge_count[GATED_UNITS];
  int unsigned unit_edge_seen [GATED_UNITS];

  for (genvar unit = 0; unit < GATED_UNITS; unit++) begin : g_unit_edges
    initial unit_edge_count[unit] = 0;
    always @(posedge unit_clk[unit]) unit_edge_count[unit]++;
  end

  // PORT SAMPLES AT THE CLOCK EDGE
  logic in_reset;
  logic ar_taken;
  logic r_taken;
  logic aw_taken;
  logic w_taken;
  logic b_taken;
  logic apb_done;
  logic any_valid;
  logic [GATED_UNITS-1:0] enable_at_edge;
  addr_t ar_addr;
  logic [ID_W-1:0] ar_id;
  logic [ID_W-1:0] r_id;
  resp_t r_resp;
  logic r_last;
  addr_t aw_addr;
  logic w_last;
  resp_t b_resp;
  logic apb_write;
  logic apb_error;
  logic [APB_ADDR_W-1:0] apb_addr;
  logic [APB_DATA_W-1:0] apb_wdata;
  logic [APB_DATA_W-1:0] apb_rdata;

  initial shr_power_pkg::cycle = 0;

  always @(posedge clk) begin
    shr_power_pkg::cycle++;
    in_reset = !rst_n;
    ar_taken = m_axi_arvalid && m_axi_arready;
    r_taken = m_axi_rvalid && m_axi_rready;
    aw_taken = m_axi_awvalid && m_axi_awready;
    w_taken = m_axi_wvalid && m_axi_wready;
    b_taken = m_axi_bvalid && m_axi_bready;
    any_valid = m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
    enable_at_edge = fe_top_clock_enable;
    ar_addr = m_axi_araddr;
    ar_id = m_axi_arid;
    r_id = m_axi_rid;
    r_resp = m_axi_rresp;
    r_last = m_axi_rlast;
    aw_addr = m_axi_awaddr;
    w_last = m_axi_wlast;
    b_resp = m_axi_bresp;
    apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
    apb_write = s_apb_pwrite;
    apb_error = s_apb_pslverr;
    apb_addr = s_apb_paddr;
    apb_wdata = s_apb_pwdata;
    apb_rdata = s_apb_prdata;
  end


  // SOFTWARE VIEW OF THE RINGS
  // Kept from the register writes the block accepted and the records it wrote.
  logic seen_reset = 1'b0;
  logic enable;
  logic halted;
  logic halt_drained;  // the unit clocks stopped after the halt began
  addr_t desc_base;
  addr_t comp_base;
  int unsigned desc_size;
  int unsigned comp_size;
  int unsigned desc_tail;
  int unsigned jobs_open;  // posted descriptors whose record is not written
  logic read_is_descriptor[1 << ID_W];
  bit write_is_completion[$];  // AW taken, B not taken
  int unsigned aw_count;
  int unsigned w_bursts;
  int unsigned b_count;

  // CLOCK STATE
  longint unsigned awake_since;  // edge from which a posted descriptor is open
  int quiet_run;
  bit asleep_read;
  bit asleep_zero_pending;
  logic [1:0] tick_history;  // bit 0 is the latest edge

  function automatic void clear_state();
    enable = 1'b0;
    halted = 1'b0;
    halt_drained = 1'b1;
    desc_base = '0;
    comp_base = '0;
    desc_size = 0;
    comp_size = 0;
    desc_tail = 0;
    jobs_open = 0;
    foreach (read_is_descriptor[id]) read_is_descriptor[id] = 1'b0;
    write_is_completion.delete();
    aw_count = 0;
    w_bursts = 0;
    b_count = 0;
    shr_power_pkg::reads_outstanding = 0;
    shr_power_pkg::writes_outstanding = 0;
    shr_power_pkg::write_half_sent = 0;
    awake_since = shr_power_pkg::cycle + 1;
    asleep_read = 0;
    asleep_zero_pending = 0;
  endfunction

  function automatic bit in_ring(addr_t addr, addr_t base, int unsigned entries);
    return 64'(addr) >= 64'(base) && 64'(addr) < 64'(base) + 64 * 64'(entries);
  endfunction

  initial begin
    clear_state();
    quiet_run = 0;
    tick_history = '0;
    shr_power_pkg::unit_edges = 0;
    shr_power_pkg::idle_cycles = 0;
    shr_power_pkg::idle_toggles = 0;
    shr_power_pkg::asleep_toggles = 0;
    shr_power_pkg::operand_loads = 0;
    shr_power_pkg::array_beats = 0;
    shr_power_pkg::wake_latency_max = 0;
    shr_power_pkg::sleep_latency_max = 0;
    shr_power_pkg::doorbell_edge = 0;
    shr_power_pkg::reads_issued = 0;
  end

  // REGISTER ACCESSES
  function automatic void observe_apb(logic [GATED_UNITS-1:0] ticked);
    if (!apb_done) return;
    if (!apb_write) begin
      if (apb_addr != REG_STATUS || apb_error) return;

      // ASLEEP = 1 allows no unit clock edge from this edge on, and ASLEEP = 0
      // needs one on the edge before, this edge or the next.
      if (apb_rdata[2]) begin
        if (ticked != '0) fail("STATUS read ASLEEP = 1 on an edge with a unit clock edge");
        asleep_read = 1;
      end else if (tick_history == '0) asleep_zero_pending = 1;
      return;
    end
    if (apb_addr == REG_DESC_TAIL || apb_addr == REG_CTRL) asleep_read = 0;
    if (apb_error) return;
    case (apb_addr)
      REG_CTRL: begin
        enable = apb_wdata[0];
        if (apb_wdata[0] && halt_drained) halted = 1'b0;
      end
      REG_DESC_BASE_LO: desc_base[31:0] = {apb_wdata[31:6], 6'd0};
      REG_DESC_BASE_HI: desc_base[ADDR_W-1:32] = apb_wdata[ADDR_W-33:0];
      REG_COMP_BASE_LO: comp_base[31:0] = {apb_wdata[31:6], 6'd0};
      REG_COMP_BASE_HI: comp_base[ADDR_W-1:32] = apb_wdata[ADDR_W-33:0];
      REG_COMP_SIZE: comp_size = apb_wdata[15:0];
      REG_DESC_SIZE: begin
        desc_size = apb_wdata[15:0];
        desc_tail = 0;
        jobs_open = 0;
      end
      REG_DESC_TAIL: begin
        if (apb_wdata[15:0] < desc_size) begin
          jobs_open += (apb_wdata[15:0] + desc_size - desc_tail) % desc_size;
          desc_tail = apb_wdata[15:0];
          shr_power_pkg::doorbell_edge = shr_power_pkg::cycle;
        end
      end
      default: ;
    endcase
  endfunction

  // A write of ENABLE = 1 while a halt drains does not end it, and the drain
  // is over only once the unit clocks have stopped.
  function automatic void start_halt();
    halted = 1'b1;
    halt_drained = 1'b0;
  endfunction

  // AXI TRANSFERS
  function automatic void observe_axi();
    bit completion;
    if (ar_taken) begin
      read_is_descriptor[ar_id] = in_ring(ar_addr, desc_base, desc_size);
      shr_power_pkg::reads_issued++;
      shr_power_pkg::reads_outstanding++;
    end
    if (r_taken) begin
      if (r_resp != RESP_OKAY && read_is_descriptor[r_id]) start_halt();
      if (r_last) shr_power_pkg::reads_outstanding--;
    end
    if (aw_taken) begin
      completion = in_ring(aw_addr, comp_base, comp_size);
      aw_count++;
      write_is_completion.push_back(completion);
      if (completion) shr_power_pkg::completion_aw_edges.push_back(shr_power_pkg::cycle);
    end
    if (w_taken) begin
      shr_power_pkg::write_half_sent = !w_last;
      if (w_last) w_bursts++;
    end
    if (b_taken) begin
      b_count++;
      if (write_is_completion.size() != 0 && write_is_completion.pop_front()) begin
        shr_power_pkg::completion_b_edges.push_back(shr_power_pkg::cycle);
        if (jobs_open != 0) jobs_open--;
        if (b_resp != RESP_OKAY) start_halt();
      end
    end
    shr_power_pkg::writes_outstanding = int'(aw_count > w_bursts + 32'(shr_power_pkg::write_half_sent) ?
        aw_count : w_bursts + 32'(shr_power_pkg::write_half_sent)) - int'(b_count);
  endfunction

  // IDLE EDGES
  function automatic void check_idle(logic [GATED_UNITS-1:0] ticked);
    if (quiet_run <= SLEEP_LATENCY) return;
    shr_power_pkg::idle_cycles++;
    if (ticked != '0) begin
      shr_power_pkg::idle_toggles++;
      fail($sformatf("unit clock edge (%b) %0d edges into idle", ticked, quiet_run - 1));
    end
  endfunction

  // CHECKS ON EACH EDGE
  // Run half a cycle after the edge, once every unit clock edge of it has been
  // counted and before the next edge's samples are taken.
  always @(negedge clk) begin
    logic [GATED_UNITS-1:0] ticked;
    bit traffic;
    bit quiet;

    for (int unit = 0; unit < GATED_UNITS; unit++) begin
      ticked[unit] = unit_edge_count[unit] != unit_edge_seen[unit];
      unit_edge_seen[unit] = unit_edge_count[unit];
    end
    tick_history = {tick_history[0], |ticked};
    if (ticked != '0) shr_power_pkg::unit_edges++;

    if (in_reset === 1'b1) seen_reset = 1'b1;
    if (!seen_reset) begin
      quiet_run = 0;
    end else if (in_reset) begin
      // The unit clocks run while reset is held (Power), and stop once it is released.
      clear_state();
      quiet_run = 0;
    end else begin
      traffic = shr_power_pkg::reads_outstanding != 0 || shr_power_pkg::writes_outstanding != 0 ||
          any_valid;

      // stopped clocks with traffic at the port
      if (ticked != '0 && ticked != '1) fail($sformatf("unit clocks ticked apart (%b)", ticked));
      if (ticked != '1 && traffic) begin
        fail($sformatf(
             "unit clocks stopped (%b) with %0d reads and %0d writes outstanding, valid %0b",
             ticked,
             shr_power_pkg::reads_outstanding,
             shr_power_pkg::writes_outstanding,
             any_valid
             ));
      end

      // STATUS.ASLEEP against the clocks
      if (asleep_zero_pending) begin
        asleep_zero_pending = 0;
        if (ticked == '0) fail("STATUS read ASLEEP = 0 with the unit clocks stopped");
      end
      if (asleep_read && ticked != '0) begin
        shr_power_pkg::asleep_toggles++;
        fail($sformatf("unit clock edge (%b) after STATUS read ASLEEP = 1", ticked));
      end
      if (halted && ticked == '0) halt_drained = 1'b1;
      observe_apb(ticked);
      observe_axi();

      // running while a posted descriptor is open, ENABLE set and no halt,
      // from WAKE_LATENCY edges after it was posted
      if (enable && !halted && jobs_open != 0) begin
        if (ticked != '1 && shr_power_pkg::cycle - awake_since < WAKE_LATENCY) begin
          if (int'(shr_power_pkg::cycle - awake_since) + 1 > shr_power_pkg::wake_latency_max) begin
            shr_power_pkg::wake_latency_max = int'(shr_power_pkg::cycle - awake_since) + 1;
          end
        end else if (ticked != '1) begin
          fail($sformatf(
               "unit clocks stopped (%b, enables %b) %0d edges after a descriptor was posted, %0d open",
               ticked,
               enable_at_edge,
               shr_power_pkg::cycle - awake_since,
               jobs_open
               ));
        end
      end else awake_since = shr_power_pkg::cycle + 1;

      // stopped once no job is open and nothing is outstanding
      // the edge that ends the last job or transfer is the first quiet one
      quiet = jobs_open == 0 && shr_power_pkg::reads_outstanding == 0 &&
          shr_power_pkg::writes_outstanding == 0 && !any_valid;
      if (quiet) begin
        quiet_run++;
        if (ticked != '0 && quiet_run - 1 > shr_power_pkg::sleep_latency_max) begin
          shr_power_pkg::sleep_latency_max = quiet_run - 1;
        end
      end else quiet_run = 0;
      check_idle(ticked);
    end
  end

  // OUTPUTS IN RESET
  // The port samples above see every clock edge; these also look between
  // edges, from the moment rst_n falls to the end of the two cycles after it rises.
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
           "output high %s (arvalid %b awvalid %b wvalid %b rready %b bready %b pready %b pslverr %b irq %b)",
           when,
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

  always @(negedge clk) begin
    if (!rst_n && (power_on_done || power_on_edges >= 2)) check_reset_outputs("in reset");
    else if (seen_reset && release_edges < 3) check_reset_outputs("in the two cycles after reset");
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
