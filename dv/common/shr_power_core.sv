// Unit clocks against port traffic and the register view, shared by the power monitors of both blocks.

module shr_power_core #(
    parameter int UNITS         = 6,
    parameter int ID_W          = 6,
    parameter int ADDR_W        = 40,
    parameter int APB_ADDR_W    = 12,
    parameter int APB_DATA_W    = 32,
    parameter int WAKE_LATENCY  = 2,
    parameter int SLEEP_LATENCY = 3,
    parameter int DESCRIPTOR_ID = -1   // -1 marks descriptor reads by their address
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     UNITS-1:0] unit_clk,
    input logic [     UNITS-1:0] clock_enable,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [    ADDR_W-1:0] m_axi_araddr,
    input logic [      ID_W-1:0] m_axi_arid,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [      ID_W-1:0] m_axi_rid,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [           1:0] m_axi_bresp,
    input logic                  s_apb_psel,
    input logic                  s_apb_penable,
    input logic                  s_apb_pwrite,
    input logic [APB_ADDR_W-1:0] s_apb_paddr,
    input logic [APB_DATA_W-1:0] s_apb_pwdata,
    input logic [APB_DATA_W-1:0] s_apb_prdata,
    input logic                  s_apb_pready,
    input logic                  s_apb_pslverr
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
  localparam int STATUS_HALTED = 1;
  localparam int STATUS_ASLEEP = 2;

  // FINDINGS AND FIGURES
  // The block's monitor reports each message and publishes the figures after
  // every call of check_edge.
  string messages[$];

  longint unsigned cycle = 0;  // clock edges since time zero
  longint unsigned unit_edges;  // edges on which any unit clock ticked
  longint unsigned idle_cycles;  // edges checked as idle
  longint unsigned idle_toggles;  // unit clock edges on idle edges
  longint unsigned asleep_toggles;  // unit clock edges after STATUS read ASLEEP = 1
  int wake_latency_max;  // edges from a posting write to clocks that tick on every edge
  longint unsigned wakes;  // posting writes that found the clocks stopped
  int sleep_latency_max;  // last unit clock edge of a quiet run, from the edge that began it
  int settle_latency_max;  // first edge without a tick, from the edge after the last transfer
  longint unsigned settles;  // quiet runs begun by a transfer that saw the clocks stop
  int halt_latency_max;  // first edge without a tick after a halt, from the last R beat or B
  longint unsigned halts;  // halts whose stop was timed
  int idle_halt_bound;  // stop bound of a halt whose failing descriptor beat was the last transfer
  longint unsigned reads_issued;  // AR transfers since time zero
  int reads_outstanding;
  int writes_outstanding;  // bursts begun on AW or W whose B is not taken
  bit write_half_sent;  // a W burst has some of its beats accepted
  longint unsigned doorbell_edge;  // edge of the last accepted DESC_TAIL write
  longint unsigned completion_aw_edges[$];
  longint unsigned completion_b_edges[$];

  function automatic void fail(input string what);
    messages.push_back($sformatf("%s at edge %0d", what, cycle));
  endfunction

  // UNIT CLOCK EDGES
  // Every rising edge of a unit clock counts, a glitch between clock edges too.
  int unsigned edge_count[UNITS];
  int unsigned edge_seen [UNITS];

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit_edges
    initial edge_count[unit] = 0;
    always @(posedge unit_clk[unit]) edge_count[unit]++;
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
  logic [UNITS-1:0] enable_at_edge;
  logic [ADDR_W-1:0] ar_addr;
  logic [ID_W-1:0] ar_id;
  logic [ID_W-1:0] r_id;
  logic [1:0] r_resp;
  logic r_last;
  logic [ADDR_W-1:0] aw_addr;
  logic w_last;
  logic [1:0] b_resp;
  logic apb_write;
  logic apb_error;
  logic [APB_ADDR_W-1:0] apb_addr;
  logic [APB_DATA_W-1:0] apb_wdata;
  logic [APB_DATA_W-1:0] apb_rdata;

  always @(posedge clk) begin
    cycle++;
    in_reset = rst_n !== 1'b1;
    ar_taken = m_axi_arvalid && m_axi_arready;
    r_taken = m_axi_rvalid && m_axi_rready;
    aw_taken = m_axi_awvalid && m_axi_awready;
    w_taken = m_axi_wvalid && m_axi_wready;
    b_taken = m_axi_bvalid && m_axi_bready;
    any_valid = m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
    enable_at_edge = clock_enable;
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
  bit seen_reset = 0;
  bit enable;
  bit halted;
  bit halt_drained;  // the unit clocks stopped after the halt began
  bit halted_read;  // STATUS read HALTED = 1 while the drain was open
  bit halt_descriptor;  // the halt began on a descriptor read error
  longint unsigned halt_edge;  // edge of the failing R beat or B that began the halt
  longint unsigned desc_base;
  longint unsigned comp_base;
  int unsigned desc_size;
  int unsigned comp_size;
  int unsigned desc_tail;
  int unsigned jobs_open;  // posted descriptors whose record is not written
  bit read_is_descriptor[1 << ID_W];
  bit write_is_completion[$];  // AW taken, B not taken
  int unsigned aw_count;
  int unsigned w_bursts;
  int unsigned b_count;

  // CLOCK STATE
  longint unsigned awake_since;  // edge of the write that opened the posted descriptors
  int quiet_run;  // quiet edges in a row, the edge of the last transfer first
  int port_quiet_run;  // edges in a row with nothing outstanding, jobs open or not
  int settle_run;  // quiet edges in a row, from the edge after the last transfer
  bit settle_after_reset;  // the settle run began at a reset, not at a transfer
  bit settle_stop_seen;  // the settle run has had an edge without a tick
  bit asleep_read;
  bit asleep_zero_pending;
  bit last_ticked;
  logic [1:0] tick_history;  // bit 0 is the latest edge

  function automatic void clear_state();
    enable = 0;
    halted = 0;
    halt_drained = 1;
    halted_read = 0;
    halt_descriptor = 0;
    halt_edge = 0;
    desc_base = 0;
    comp_base = 0;
    desc_size = 0;
    comp_size = 0;
    desc_tail = 0;
    jobs_open = 0;
    foreach (read_is_descriptor[id]) read_is_descriptor[id] = 0;
    write_is_completion.delete();
    aw_count = 0;
    w_bursts = 0;
    b_count = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    write_half_sent = 0;
    quiet_run = 0;
    port_quiet_run = 0;
    settle_run = 0;
    settle_after_reset = 1;
    settle_stop_seen = 0;
    asleep_read = 0;
    asleep_zero_pending = 0;
  endfunction

  function automatic bit in_ring(longint unsigned addr, longint unsigned base,
                                 int unsigned entries);
    return addr >= base && addr < base + 64 * 64'(entries);
  endfunction

  function automatic bit awake_wanted();
    return enable && !halted && jobs_open != 0;
  endfunction

  initial begin
    clear_state();
    awake_since = 0;
    last_ticked = 0;
    tick_history = '0;
    unit_edges = 0;
    idle_cycles = 0;
    idle_toggles = 0;
    asleep_toggles = 0;
    wake_latency_max = 0;
    wakes = 0;
    sleep_latency_max = 0;
    settle_latency_max = 0;
    settles = 0;
    halt_latency_max = 0;
    halts = 0;
    idle_halt_bound = SLEEP_LATENCY;
    reads_issued = 0;
    doorbell_edge = 0;
  end

  // REGISTER ACCESSES
  function automatic void observe_apb(logic [UNITS-1:0] ticked);
    if (!apb_done) return;
    if (!apb_write) begin
      if (apb_addr != REG_STATUS || apb_error) return;
      if (apb_rdata[STATUS_HALTED] && halted && !halt_drained) halted_read = 1;

      // ASLEEP = 1 allows no unit clock edge from this edge on, and ASLEEP = 0
      // needs one on the edge before, this edge or the next.
      if (apb_rdata[STATUS_ASLEEP]) begin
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
        if (apb_wdata[0] && halt_drained) halted = 0;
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
          doorbell_edge = cycle;
        end
      end
      default: ;
    endcase
  endfunction

  // A write of ENABLE = 1 while a halt drains does not end it, and the drain
  // is over only once the unit clocks have stopped.
  function automatic void start_halt(bit descriptor_read);
    halted = 1;
    halt_drained = 0;
    halt_descriptor = descriptor_read;
    halt_edge = cycle;
  endfunction

  // AXI TRANSFERS
  function automatic void observe_axi();
    bit completion;
    int unsigned sent;
    if (ar_taken) begin
      read_is_descriptor[ar_id] = DESCRIPTOR_ID < 0 ? in_ring(64'(ar_addr), desc_base, desc_size) :
          int'(ar_id) == DESCRIPTOR_ID;
      reads_issued++;
      reads_outstanding++;
    end
    if (r_taken) begin
      if (r_resp != 2'b00 && read_is_descriptor[r_id]) start_halt(1);
      if (r_last && reads_outstanding != 0) reads_outstanding--;
    end
    if (aw_taken) begin
      completion = in_ring(64'(aw_addr), comp_base, comp_size);
      aw_count++;
      write_is_completion.push_back(completion);
      if (completion) completion_aw_edges.push_back(cycle);
    end
    if (w_taken) begin
      write_half_sent = !w_last;
      if (w_last) w_bursts++;
    end
    if (b_taken) begin
      b_count++;
      if (write_is_completion.size() != 0 && write_is_completion.pop_front()) begin
        completion_b_edges.push_back(cycle);
        if (jobs_open != 0) jobs_open--;
        if (b_resp != 2'b00) start_halt(0);
      end
    end
    sent = w_bursts + 32'(write_half_sent);
    writes_outstanding = int'(aw_count > sent ? aw_count : sent) - int'(b_count);
  endfunction

  // HALT DRAIN
  // The first edge without a tick after a halt began ends the drain. It must
  // come no later than SLEEP_LATENCY edges after the last R beat or B, as
  // posted descriptors cannot be fetched while halted. Once STATUS has read
  // HALTED = 1, clocks that never stop are caught at the bound too, and the
  // drain is then taken as over so that the miss is reported once.
  //
  // A halt on a descriptor read error whose failing beat is the last transfer
  // (no job in flight) is held to idle_halt_bound instead. It equals
  // SLEEP_LATENCY unless a test raises it for that case's known issue.
  function automatic void check_halt(logic [UNITS-1:0] ticked, bit port_busy);
    int bound;
    string allowance;
    if (!halted || halt_drained) return;
    bound = SLEEP_LATENCY;
    if (halt_descriptor && port_quiet_run == int'(cycle - halt_edge)) bound = idle_halt_bound;
    allowance = bound != SLEEP_LATENCY ? $sformatf(", known issue allows %0d", bound) : "";
    if (ticked == '0) begin
      halt_drained = 1;
      halts++;
      if (port_quiet_run > halt_latency_max) halt_latency_max = port_quiet_run;
      $display(
          "power: halt drained, unit clocks stopped on edge %0d after the last R beat or B (bound %0d%s)",
          port_quiet_run, SLEEP_LATENCY, allowance);
      if (port_quiet_run > bound) begin
        fail($sformatf(
             "unit clocks stopped %0d edges after the last R beat or B of a halt, %0d posted descriptors open (bound %0d)",
             port_quiet_run,
             jobs_open,
             bound
             ));
      end
    end else if (halted_read && !port_busy && port_quiet_run >= bound) begin
      halt_drained = 1;
      fail($sformatf(
           "unit clock edge (%b) %0d edges after the last R beat or B with STATUS.HALTED read 1 (bound %0d)",
           ticked,
           port_quiet_run,
           bound
           ));
    end
  endfunction

  // CHECKS ON EACH EDGE
  // The block's monitor calls this half a cycle after the edge, once every
  // unit clock edge of it has been counted and before the next edge's samples
  // are taken.
  function automatic void check_edge();
    logic [UNITS-1:0] ticked;
    bit traffic;
    bit port_busy;
    bit wanted_before;
    bit quiet;
    int offset;

    for (int unit = 0; unit < UNITS; unit++) begin
      ticked[unit] = edge_count[unit] != edge_seen[unit];
      edge_seen[unit] = edge_count[unit];
    end
    tick_history = {tick_history[0], |ticked};
    if (ticked != '0) unit_edges++;

    if (in_reset === 1'b1) seen_reset = 1;
    if (!seen_reset) begin
      quiet_run = 0;
    end else if (in_reset) begin
      // The unit clocks run while reset is held, and stop once it is released.
      clear_state();
    end else begin
      traffic = reads_outstanding != 0 || writes_outstanding != 0 || any_valid;

      // stopped clocks with traffic at the port
      if (ticked != '0 && ticked != '1) fail($sformatf("unit clocks ticked apart (%b)", ticked));
      if (ticked != '1 && traffic) begin
        fail($sformatf(
             "unit clocks stopped (%b) with %0d reads and %0d writes outstanding, valid %0b",
             ticked,
             reads_outstanding,
             writes_outstanding,
             any_valid
             ));
      end

      // STATUS.ASLEEP against the clocks
      if (asleep_zero_pending) begin
        asleep_zero_pending = 0;
        if (ticked == '0) fail("STATUS read ASLEEP = 0 with the unit clocks stopped");
      end
      if (asleep_read && ticked != '0) begin
        asleep_toggles++;
        fail($sformatf("unit clock edge (%b) after STATUS read ASLEEP = 1", ticked));
      end

      check_halt(ticked, traffic);
      wanted_before = awake_wanted();
      observe_apb(ticked);
      observe_axi();
      port_busy = reads_outstanding != 0 || writes_outstanding != 0 || any_valid;
      port_quiet_run = port_busy ? 0 : port_quiet_run + 1;

      // WAKE
      // From the second edge after the write that posts a descriptor, or sets
      // ENABLE with one posted, the clocks tick on every edge.
      if (awake_wanted()) begin
        if (!wanted_before) begin
          awake_since = cycle;
          if (!last_ticked) wakes++;
        end
        offset = int'(cycle - awake_since);
        if (ticked != '1) begin
          if (offset + 1 > wake_latency_max) wake_latency_max = offset + 1;
          if (offset >= WAKE_LATENCY) begin
            fail($sformatf(
                 "unit clocks stopped (%b, enables %b) %0d edges after a descriptor was posted, %0d open",
                 ticked,
                 enable_at_edge,
                 offset,
                 jobs_open
                 ));
          end
        end
      end

      // SLEEP
      // Quiet from the edge of the last R beat or B with no job open, or with
      // the block halted and drained. The clocks must have stopped by the
      // third edge after it and stay stopped until a write posts a descriptor.
      quiet = !port_busy && (jobs_open == 0 || (halted && halt_drained));
      if (quiet) begin
        offset = quiet_run;
        quiet_run++;
        if (ticked != '0 && offset > sleep_latency_max) sleep_latency_max = offset;
        if (offset >= SLEEP_LATENCY) begin
          idle_cycles++;
          if (ticked != '0) begin
            idle_toggles++;
            fail($sformatf("unit clock edge (%b) %0d edges into idle", ticked, offset));
          end
        end
      end else quiet_run = 0;

      // The same stop counted from the edge after the last transfer, the
      // first edge without a tick, as the quantizer's tests report it.
      if (!traffic && (jobs_open == 0 || (halted && halt_drained))) begin
        offset = settle_run;
        settle_run++;
        if (!settle_after_reset && !settle_stop_seen && ticked == '0) begin
          settle_stop_seen = 1;
          settles++;
          if (offset > settle_latency_max) settle_latency_max = offset;
        end
      end else begin
        settle_run = 0;
        settle_after_reset = 0;
        settle_stop_seen = 0;
      end
    end
    last_ticked = |ticked;
  endfunction

endmodule
