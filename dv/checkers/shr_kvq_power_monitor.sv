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
    input logic                       operand_load,
    input logic                       word_valid,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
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
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr
);

  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_DESC_SIZE = 12'h018;
  localparam logic [11:0] REG_DESC_TAIL = 12'h020;
  localparam logic [11:0] REG_COMP_BASE_LO = 12'h024;
  localparam logic [11:0] REG_COMP_BASE_HI = 12'h028;
  localparam logic [11:0] REG_COMP_SIZE = 12'h02c;
  localparam logic [6:0] DESCRIPTOR_ID = 7'd64;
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
  end

  always @(posedge unit_clk[KVQ_UNIT_QUANT]) begin
    if (rst_n === 1'b1) begin
      if (operand_load === 1'b1) shr_kvq_power_pkg::operand_loads++;
      if (word_valid === 1'b1) shr_kvq_power_pkg::valid_words++;
    end
  end

  // FAILURES
  longint unsigned cycle = 0;
  int printed = 0;

  function automatic void fail(input string what);
    if (printed < PRINT_LIMIT) $error("power: %s at edge %0d", what, cycle);
    printed++;
    shr_kvq_power_pkg::misses++;
  endfunction

  // EDGES OF ALL UNIT CLOCKS, IN AND OUT OF RESET
  int unsigned edge_count[KVQ_GATED_UNITS];
  int unsigned edge_seen [KVQ_GATED_UNITS];

  for (genvar unit = 0; unit < KVQ_GATED_UNITS; unit++) begin : g_edges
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
  logic any_valid;
  logic apb_write;
  logic [6:0] ar_id;
  logic [6:0] r_id;
  logic [1:0] r_resp;
  logic r_last;
  logic [39:0] aw_addr;
  logic w_last;
  logic [1:0] b_resp;
  logic [11:0] apb_addr;
  logic [31:0] apb_wdata;

  always @(posedge clk) begin
    cycle++;
    in_reset = rst_n !== 1'b1;
    ar_taken = m_axi_arvalid && m_axi_arready;
    r_taken = m_axi_rvalid && m_axi_rready;
    aw_taken = m_axi_awvalid && m_axi_awready;
    w_taken = m_axi_wvalid && m_axi_wready;
    b_taken = m_axi_bvalid && m_axi_bready;
    any_valid = m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
    apb_write = s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && !s_apb_pslverr;
    ar_id = m_axi_arid;
    r_id = m_axi_rid;
    r_resp = m_axi_rresp;
    r_last = m_axi_rlast;
    aw_addr = m_axi_awaddr;
    w_last = m_axi_wlast;
    b_resp = m_axi_bresp;
    apb_addr = s_apb_paddr;
    apb_wdata = s_apb_pwdata;
  end

  // SOFTWARE VIEW OF THE RINGS
  // Kept from the register writes the block accepted and the records it wrote.
  bit seen_reset = 0;
  bit enable;
  bit halted;
  bit halt_drained;  // the unit clocks stopped after the halt began
  longint unsigned comp_base;
  int unsigned desc_size;
  int unsigned comp_size;
  int unsigned desc_tail;
  int unsigned jobs_open;  // posted descriptors whose record is not answered
  bit read_is_descriptor[128];
  bit write_is_completion[$];  // AW taken, B not taken
  int unsigned reads_outstanding;
  int unsigned aw_count;
  int unsigned w_bursts;
  int unsigned b_count;
  bit write_half_sent;

  // CLOCK STATE
  longint unsigned awake_since;  // edge of the write that opened the posted descriptors
  bit stopped_at_post;  // the clocks did not tick on the edge before that write
  int quiet_run;  // quiet edges in a row, the edge of the last transfer first
  bit quiet_after_reset;  // the quiet run began at a reset, not at a transfer
  bit stop_seen;  // the current quiet run has had an edge without a tick
  bit last_ticked;

  function automatic void clear_state();
    enable = 0;
    halted = 0;
    halt_drained = 1;
    comp_base = 0;
    desc_size = 0;
    comp_size = 0;
    desc_tail = 0;
    jobs_open = 0;
    foreach (read_is_descriptor[id]) read_is_descriptor[id] = 0;
    write_is_completion.delete();
    reads_outstanding = 0;
    aw_count = 0;
    w_bursts = 0;
    b_count = 0;
    write_half_sent = 0;
    quiet_run = 0;
    quiet_after_reset = 1;
    stop_seen = 0;
  endfunction

  initial begin
    clear_state();
    last_ticked = 0;
    awake_since = 0;
    stopped_at_post = 0;
    shr_kvq_power_pkg::wake_latency_max = 0;
    shr_kvq_power_pkg::sleep_latency_max = 0;
    shr_kvq_power_pkg::wakes = 0;
    shr_kvq_power_pkg::sleeps = 0;
    shr_kvq_power_pkg::misses = 0;
  end

  function automatic bit awake_wanted();
    return enable && !halted && jobs_open != 0;
  endfunction

  // REGISTER WRITES
  function automatic void observe_apb();
    if (!apb_write) return;
    case (apb_addr)
      REG_CTRL: begin
        enable = apb_wdata[0];
        if (apb_wdata[0] && halt_drained) halted = 0;
      end
      REG_COMP_BASE_LO: comp_base[31:0] = {apb_wdata[31:6], 6'd0};
      REG_COMP_BASE_HI: comp_base[39:32] = apb_wdata[7:0];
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
        end
      end
      default: ;
    endcase
  endfunction

  // A write of ENABLE = 1 while a halt drains does not end it, and the drain
  // is over only once the unit clocks have stopped.
  function automatic void start_halt();
    halted = 1;
    halt_drained = 0;
  endfunction

  // AXI TRANSFERS
  function automatic void observe_axi();
    if (ar_taken) begin
      read_is_descriptor[ar_id] = ar_id == DESCRIPTOR_ID;
      reads_outstanding++;
    end
    if (r_taken) begin
      if (r_resp != 2'b00 && read_is_descriptor[r_id]) start_halt();
      if (r_last && reads_outstanding != 0) reads_outstanding--;
    end
    if (aw_taken) begin
      write_is_completion.push_back(
          64'(aw_addr) >= comp_base && 64'(aw_addr) < comp_base + 64 * 64'(comp_size));
    end
    if (w_taken) begin
      write_half_sent = !w_last;
      if (w_last) w_bursts++;
    end
    if (b_taken) begin
      b_count++;
      if (write_is_completion.size() != 0 && write_is_completion.pop_front()) begin
        if (jobs_open != 0) jobs_open--;
        if (b_resp != 2'b00) start_halt();
      end
    end
  endfunction

  function automatic int unsigned writes_outstanding();
    int unsigned sent;
    sent = w_bursts + 32'(write_half_sent);
    return (aw_count > sent ? aw_count : sent) - b_count;
  endfunction

  // CHECKS ON EACH EDGE
  // Run half a cycle after the edge, once every unit clock edge of it has been
  // counted and before the next edge's samples are taken.
  always @(negedge clk) begin
    logic [KVQ_GATED_UNITS-1:0] ticked;
    bit wanted_before;
    bit quiet;
    bit traffic;
    int offset;

    for (int unit = 0; unit < KVQ_GATED_UNITS; unit++) begin
      ticked[unit] = edge_count[unit] != edge_seen[unit];
      edge_seen[unit] = edge_count[unit];
    end

    if (in_reset === 1'b1) seen_reset = 1;
    if (!seen_reset) begin
      last_ticked = |ticked;
    end else if (in_reset) begin
      // the unit clocks run while reset is held
      clear_state();
      last_ticked = |ticked;
    end else begin
      if (ticked != '0 && ticked != '1) fail($sformatf("unit clocks ticked apart (%b)", ticked));
      traffic = reads_outstanding != 0 || writes_outstanding() != 0 || any_valid;
      if (ticked != '1 && traffic) begin
        fail($sformatf(
             "unit clocks stopped (%b) with %0d reads and %0d writes outstanding, valid %0b",
             ticked,
             reads_outstanding,
             writes_outstanding(),
             any_valid
             ));
      end
      if (halted && ticked == '0) halt_drained = 1;

      wanted_before = awake_wanted();
      observe_apb();
      observe_axi();

      // WAKE
      // From the second edge after the write that posts a descriptor, or sets
      // ENABLE with one posted, the clocks tick on every edge.
      if (awake_wanted()) begin
        if (!wanted_before) begin
          awake_since = cycle;
          stopped_at_post = !last_ticked;
          if (stopped_at_post) shr_kvq_power_pkg::wakes++;
        end
        offset = int'(cycle - awake_since);
        if (ticked != '1) begin
          if (offset + 1 > shr_kvq_power_pkg::wake_latency_max) begin
            shr_kvq_power_pkg::wake_latency_max = offset + 1;
          end
          if (offset >= WAKE_LATENCY) begin
            fail($sformatf(
                 "unit clocks stopped (%b) %0d edges after the write that posted a descriptor, %0d open",
                 ticked,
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
      quiet = !traffic && (jobs_open == 0 || (halted && halt_drained));
      if (!quiet) begin
        quiet_run = 0;
        quiet_after_reset = 0;
        stop_seen = 0;
      end else begin
        offset = quiet_run;
        quiet_run++;
        if (!quiet_after_reset && !stop_seen && ticked == '0) begin
          stop_seen = 1;
          shr_kvq_power_pkg::sleeps++;
          if (offset > shr_kvq_power_pkg::sleep_latency_max) begin
            shr_kvq_power_pkg::sleep_latency_max = offset;
          end
        end
        if (ticked != '0 && offset >= SLEEP_LATENCY) begin
          fail($sformatf(
               "unit clock edge (%b) %0d edges after the last transfer with no job open",
               ticked,
               offset
               ));
        end
      end
      last_ticked = |ticked;
    end
  end

endmodule

bind shr_kvq shr_kvq_power_monitor u_power_monitor (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .unit_clk     (unit_clk),
    .operand_load (u_quant.operand_load_s1),
    .word_valid   (u_quant.word_valid_s1),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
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
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr)
);
