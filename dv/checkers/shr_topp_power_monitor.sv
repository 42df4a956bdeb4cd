// Unit clocks of the sampler against its port traffic, its macro enables and the lanes' operand loads.

module shr_topp_power_monitor
  import shr_topp_pkg::*;
#(
    parameter int  WAKE_LATENCY   = 2,
    parameter int  SLEEP_LATENCY  = 3,
    parameter real OPERAND_MARGIN = 0.02
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic         [TOPP_GATED_UNITS-1:0] unit_clk,
    input logic         [TOPP_GATED_UNITS-1:0] fe_top_clock_enable,
    input logic                                buffer_lanes_beat_valid,
    input stream_beat_t                        buffer_lanes_beat,
    input logic                                lanes_hist_beat_valid,
    input lane_beat_t                          lanes_hist_beat,
    input logic                                lanes_stream_cut_valid,
    input logic                                hist_stream_cut_valid,
    input logic                                select_stream_cut_valid,
    input logic                                hist_stream_skip_valid,
    input logic                                m_axi_arvalid,
    input logic                                m_axi_arready,
    input addr_t                               m_axi_araddr,
    input id_t                                 m_axi_arid,
    input logic                                m_axi_rvalid,
    input logic                                m_axi_rready,
    input id_t                                 m_axi_rid,
    input resp_t                               m_axi_rresp,
    input logic                                m_axi_rlast,
    input logic                                m_axi_awvalid,
    input logic                                m_axi_awready,
    input addr_t                               m_axi_awaddr,
    input logic                                m_axi_wvalid,
    input logic                                m_axi_wready,
    input logic                                m_axi_wlast,
    input logic                                m_axi_bvalid,
    input logic                                m_axi_bready,
    input resp_t                               m_axi_bresp,
    input logic                                s_apb_psel,
    input logic                                s_apb_penable,
    input logic                                s_apb_pwrite,
    input logic         [      APB_ADDR_W-1:0] s_apb_paddr,
    input logic         [      APB_DATA_W-1:0] s_apb_pwdata,
    input logic         [      APB_DATA_W-1:0] s_apb_prdata,
    input logic                                s_apb_pready,
    input logic                                s_apb_pslverr
);

  localparam int PRINT_LIMIT = 20;
  localparam int FIFO_BANKS = 2;
  localparam int FIFO_COLUMNS = DATA_W / 256;  // fakeram7_256x256 side by side
  localparam int FIFO_MACROS = FIFO_BANKS * FIFO_COLUMNS;

  // FAILURES
  // Every finding is raised here, as the test rule counts assertion failures
  // by the checker file that raised them.
  int printed;
  longint unsigned misses;

  function automatic void fail(input string what);
    if (printed < PRINT_LIMIT) $error("power: %s", what);
    printed++;
    misses++;
  endfunction

  // SHARED CLOCK CHECKS
  shr_power_core #(
      .UNITS        (TOPP_GATED_UNITS),
      .ID_W         (ID_W),
      .ADDR_W       (ADDR_W),
      .APB_ADDR_W   (APB_ADDR_W),
      .APB_DATA_W   (APB_DATA_W),
      .WAKE_LATENCY (WAKE_LATENCY),
      .SLEEP_LATENCY(SLEEP_LATENCY),
      .DESCRIPTOR_ID(int'(ID_DESCRIPTOR))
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

  // TAPS INSIDE THE BLOCK
  // These names start at the instances of shr_topp, which this module is bound into.
  logic [FIFO_MACROS-1:0] fifo_enable;
  logic [FIFO_MACROS-1:0] fifo_write;
  logic [LANES-1:0] hist_read_enable;
  logic [LANES-1:0] hist_write_enable;
  logic scan_running;
  logic compare_load;
  logic [LANES-1:0] subtract_load;
  logic [LANES-1:0] multiply_load;

  for (genvar bank = 0; bank < FIFO_BANKS; bank++) begin : g_fifo_bank
    for (genvar column = 0; column < FIFO_COLUMNS; column++) begin : g_column
      assign fifo_enable[bank*FIFO_COLUMNS+column] =
          u_buffer.u_store.g_bank[bank].u_ram.g_large_macros.g_column[column].u_macro.ce_in;
      assign fifo_write[bank*FIFO_COLUMNS+column] =
          u_buffer.u_store.g_bank[bank].u_ram.g_large_macros.g_column[column].u_macro.we_in;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign hist_read_enable[lane] =
        u_hist.g_lane[lane].u_lane.u_bins.g_file_macros.g_column[0].u_macro.ren_in;
    assign hist_write_enable[lane] =
        u_hist.g_lane[lane].u_lane.u_bins.g_file_macros.g_column[0].u_macro.wen_in;
    assign subtract_load[lane] = u_lanes.g_lane[lane].u_lane.u_subtract.in_valid;
    assign multiply_load[lane] = u_lanes.g_lane[lane].u_lane.u_scale.in_valid;
  end

  assign scan_running = u_hist.u_scan.scanning;
  assign compare_load = u_lanes.u_max.in_valid;

  // STREAM
  // A keyed lane of a pass-2 or pass-3 beat is an update of that lane's
  // histogram file, and the first beat of a level clears the bins.
  logic beat_out;
  logic stream_event;
  logic level_beat;
  logic level_first;
  lane_mask_t update_lanes;

  assign beat_out = buffer_lanes_beat_valid && !buffer_lanes_beat.end_marker;
  assign stream_event = lanes_stream_cut_valid || hist_stream_cut_valid ||
      select_stream_cut_valid || hist_stream_skip_valid;
  assign level_beat = lanes_hist_beat_valid && !lanes_hist_beat.end_marker &&
      lanes_hist_beat.pass inside {PASS_COARSE, PASS_FINE};
  assign level_first = level_beat && lanes_hist_beat.first;
  assign update_lanes = level_beat ? lanes_hist_beat.keyed : '0;

  // PORT SAMPLES AT THE CLOCK EDGE
  logic [FIFO_MACROS-1:0] fifo_enable_at_edge;
  logic [LANES-1:0] hist_read_at_edge;
  logic [LANES-1:0] hist_write_at_edge;
  logic compare_at_edge;
  logic [LANES-1:0] subtract_at_edge;
  logic [LANES-1:0] multiply_at_edge;
  logic beat_at_edge;
  pass_e beat_pass_at_edge;
  logic keyed_at_edge;
  logic logits_at_edge;

  always @(posedge clk) begin
    fifo_enable_at_edge = fifo_enable;
    hist_read_at_edge = hist_read_enable;
    hist_write_at_edge = hist_write_enable;
    compare_at_edge = compare_load;
    subtract_at_edge = subtract_load;
    multiply_at_edge = multiply_load;
    beat_at_edge = beat_out;
    keyed_at_edge = update_lanes != '0;
    logits_at_edge = m_axi_rvalid && m_axi_rready && m_axi_rid == ID_LOGITS;
    beat_pass_at_edge = buffer_lanes_beat.pass;
  end

  // MACRO ENABLES AGAINST THEIR WORK
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1);

  // A read of a lane's file comes one edge after the update or clear that
  // needs it, or while a scan runs. A write comes four edges after the update.
  // Pass-1 and pass-4 beats never reach the histogram, so on their own they
  // leave every file disabled.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_hist_check
    hist_read_with_work :
    assert property (hist_read_enable[lane] |-> $past(
        update_lanes[lane] || level_first
    ) || scan_running)
    else
      fail($sformatf(
           "histogram lane %0d read with no update, clear or scan (beat at the buffer: valid %b pass %0d) at edge %0d",
           lane,
           beat_at_edge,
           int'(beat_pass_at_edge) + 1,
           u_core.cycle
           ));

    hist_write_with_update :
    assert property (hist_write_enable[lane] |-> $past(update_lanes[lane], 4))
    else
      fail($sformatf(
           "histogram lane %0d written with no update four edges before (beat at the buffer: valid %b pass %0d) at edge %0d",
           lane,
           beat_at_edge,
           int'(beat_pass_at_edge) + 1,
           u_core.cycle
           ));
  end

  // The landing write follows each logits R beat by one edge. A drain read
  // leaves the buffer two edges later, unless a cut or skip in between drops it.
  logic fifo_landing;
  logic fifo_draining;

  assign fifo_landing  = (fifo_enable & fifo_write) != '0;
  assign fifo_draining = (fifo_enable & ~fifo_write) != '0;

  fifo_write_with_beat :
  assert property (fifo_landing |-> $past(m_axi_rvalid && m_axi_rready && m_axi_rid == ID_LOGITS))
  else fail($sformatf("landing FIFO written with no logits R beat at edge %0d", u_core.cycle));

  fifo_read_with_delivery :
  assert property ($past(
      fifo_draining, 2
  ) |-> beat_out || $past(
      stream_event, 1
  ) || $past(
      stream_event, 2
  ))
  else
    fail($sformatf(
         "landing FIFO read two edges before with no beat delivered and no cut or skip at edge %0d",
         u_core.cycle
         ));

  // UNIT CLOCK EDGES
  int unsigned edge_count[TOPP_GATED_UNITS];
  int unsigned edge_seen [TOPP_GATED_UNITS];

  for (genvar unit = 0; unit < TOPP_GATED_UNITS; unit++) begin : g_unit_edges
    initial edge_count[unit] = 0;
    always @(posedge unit_clk[unit]) edge_count[unit]++;
  end

  // FIGURES
  longint unsigned compare_loads;  // edges that load the compare tree's leaves
  longint unsigned subtract_loads;  // edges that load a lane subtractor
  longint unsigned multiply_loads;  // edges that load a lane multiplier
  longint unsigned compare_beats;  // edges with a delivered pass-1 beat
  longint unsigned arith_beats;  // edges with a delivered beat of passes 2 to 4
  longint unsigned fifo_edges;  // edges with a landing FIFO macro enabled
  longint unsigned logits_edges;  // edges with a logits R beat
  longint unsigned hist_edges;  // edges with a histogram file enabled
  longint unsigned keyed_edges;  // edges with a keyed pass-2 or pass-3 beat at the histogram
  longint unsigned running_edges;  // edges out of reset with the unit clocks ticking
  longint unsigned active_edges;  // edges out of reset

  // PORT VIEW OF JOBS
  // Descriptor beats answered OKAY and not yet closed by a record's B are held
  // or in flight. A halt discards the held ones, so the count restarts then.
  int held;
  int descriptor_reads;
  int reset_edges;  // edges in a row in reset
  bit was_in_reset;
  int disabled_run;  // quiet edges in a row with ENABLE clear and descriptors posted

  initial begin
    printed = 0;
    misses = 0;
    compare_loads = 0;
    subtract_loads = 0;
    multiply_loads = 0;
    compare_beats = 0;
    arith_beats = 0;
    fifo_edges = 0;
    logits_edges = 0;
    hist_edges = 0;
    keyed_edges = 0;
    running_edges = 0;
    active_edges = 0;
    held = 0;
    descriptor_reads = 0;
    reset_edges = 0;
    was_in_reset = 0;
    disabled_run = 0;
  end

  // CHECKS ON EACH EDGE
  // Half a cycle after the edge, once every unit clock edge of it has been
  // counted and before the next edge's samples are taken.
  always @(negedge clk) begin
    logic [TOPP_GATED_UNITS-1:0] ticked;
    bit in_reset;
    bit port_busy;
    bit idle;
    bit disabled_quiet;
    logic [FIFO_MACROS-1:0] fifo_on;
    logic [LANES-1:0] hist_on;
    bit lanes_on;

    u_core.check_edge();
    while (u_core.messages.size() != 0) fail(u_core.messages.pop_front());

    for (int unit = 0; unit < TOPP_GATED_UNITS; unit++) begin
      ticked[unit] = edge_count[unit] != edge_seen[unit];
      edge_seen[unit] = edge_count[unit];
    end
    in_reset = u_core.in_reset === 1'b1;

    if (in_reset) begin
      // RESET
      // The unit clocks run in reset so that every unit flop resets. The
      // first edge in reset is left out, as the gate may not have opened yet.
      reset_edges++;
      if (reset_edges >= 2 && ticked != '1) begin
        fail($sformatf("unit clocks stopped (%b) in reset at edge %0d", ticked, u_core.cycle));
      end
      held = 0;
      descriptor_reads = 0;
      disabled_run = 0;
    end else if (u_core.seen_reset) begin
      active_edges++;
      if (ticked == '1) running_edges++;

      // They stop on the first edge with reset released.
      if (was_in_reset && ticked != '0) begin
        fail($sformatf(
             "unit clock edge (%b) on the first edge out of reset at edge %0d", ticked, u_core.cycle
             ));
      end

      // HELD DESCRIPTORS AND JOBS IN FLIGHT
      // They keep the clocks running, ENABLE set or not.
      if (!u_core.halted && (held != 0 || descriptor_reads != 0) && ticked != '1) begin
        fail($sformatf(
             "unit clocks stopped (%b) with %0d descriptors held or in flight and %0d being fetched at edge %0d",
             ticked,
             held,
             descriptor_reads,
             u_core.cycle
             ));
      end

      // Posted descriptors do not hold the clocks while ENABLE is clear, so
      // with none fetched and the ports quiet they stop within the same bound.
      port_busy = u_core.reads_outstanding != 0 || u_core.writes_outstanding != 0 ||
          u_core.any_valid;
      disabled_quiet = !port_busy && held == 0 && descriptor_reads == 0 &&
          u_core.jobs_open != 0 && !u_core.enable && !u_core.halted;
      if (disabled_quiet) begin
        if (disabled_run >= SLEEP_LATENCY && ticked != '0) begin
          fail($sformatf(
               "unit clock edge (%b) %0d edges into idle with ENABLE clear and %0d descriptors posted at edge %0d",
               ticked,
               disabled_run,
               u_core.jobs_open,
               u_core.cycle
               ));
        end
        disabled_run++;
      end else disabled_run = 0;

      // IDLE ENABLES
      // With the clocks stopped, or in idle, no SRAM or register-file enable
      // and no lane operand load may be high.
      idle = u_core.quiet_run > SLEEP_LATENCY || disabled_run > SLEEP_LATENCY;
      fifo_on = fifo_enable_at_edge;
      hist_on = hist_read_at_edge | hist_write_at_edge;
      lanes_on = compare_at_edge || subtract_at_edge != '0 || multiply_at_edge != '0;
      if ((ticked == '0 || idle) && (fifo_on != '0 || hist_on != '0 || lanes_on)) begin
        fail($sformatf(
             "enables high with the unit clocks %s: FIFO macros %b, histogram files %h, lane operands %b at edge %0d",
             idle ? "idle" : "stopped",
             fifo_on,
             hist_on,
             lanes_on,
             u_core.cycle
             ));
      end

      // OPERAND LOADS
      // A load happens on an edge of the lanes' clock. Beats are counted on
      // every edge, so a beat that finds the lanes stopped still counts.
      if (ticked[TOPP_UNIT_LANES]) begin
        if (compare_at_edge) compare_loads++;
        if (subtract_at_edge != '0) subtract_loads++;
        if (multiply_at_edge != '0) multiply_loads++;
      end
      if (beat_at_edge) begin
        if (beat_pass_at_edge == PASS_MAX) compare_beats++;
        else arith_beats++;
      end
      if (fifo_on != '0) fifo_edges++;
      if (logits_at_edge) logits_edges++;
      if (hist_on != '0) hist_edges++;
      if (keyed_at_edge) keyed_edges++;

      // PORT VIEW UPDATE
      if (u_core.ar_taken && u_core.ar_id == ID_DESCRIPTOR) descriptor_reads++;
      if (u_core.r_taken && u_core.r_id == ID_DESCRIPTOR) begin
        if (descriptor_reads != 0) descriptor_reads--;
        if (u_core.r_resp == RESP_OKAY) held++;
      end
      if (u_core.b_taken && held != 0) held--;
      if (u_core.halted) held = 0;
    end
    if (!in_reset) reset_edges = 0;
    was_in_reset = in_reset;
  end

  // FIGURES AT THE END OF THE TEST
  // Each operand bank is held against the beats that use it: the compare tree
  // against pass-1 beats, the subtractors and the multipliers each against
  // beats of passes 2 to 4.
  final begin
    string name;
    longint unsigned loads;
    longint unsigned uses;
    real excess;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    loads = compare_loads + subtract_loads + multiply_loads;
    uses  = compare_beats + 2 * arith_beats;

    if (uses == 0) begin
      $display("power: %s: no beat delivered, lane operand loads on %0d edges", name, loads);
      if (loads != 0) $error("power: lane operands loaded with no beat delivered");
    end else begin
      excess = 100.0 * (real'(loads) - real'(uses)) / real'(uses);
      $display(
          "power: %s: lane operand loads on %0d edges against %0d edges with a beat that uses them, %.3f%% over (target at most %.0f%%)",
          name, loads, uses, excess, 100.0 * OPERAND_MARGIN);
      $display(
          "power: %s: compare loads %0d for %0d pass-1 beats, subtract %0d and multiply %0d for %0d beats of passes 2 to 4",
          name, compare_loads, compare_beats, subtract_loads, multiply_loads, arith_beats);
      if (excess > 100.0 * OPERAND_MARGIN) begin
        $error("power: lane operand loads %.3f%% over the beats that use them", excess);
      end
    end

    // A bank or macro that never shows an enable while its work went by
    // means a tap that no longer reaches the design.
    if (compare_beats != 0 && compare_loads == 0) begin
      $error("power: the compare path never loaded while pass-1 beats were delivered");
    end
    if (arith_beats != 0 && (subtract_loads == 0 || multiply_loads == 0)) begin
      $error("power: a lane FP32 bank never loaded while beats of passes 2 to 4 were delivered");
    end
    if ((logits_edges != 0 && fifo_edges == 0) || (keyed_edges != 0 && hist_edges == 0)) begin
      $error("power: a macro enable never rose while its traffic went by");
    end
    $display(
        "power: %s: landing FIFO enabled on %0d edges for %0d logits R beats, histogram files on %0d edges for %0d keyed pass-2 and pass-3 beats",
        name, fifo_edges, logits_edges, hist_edges, keyed_edges);

    // Every figure counts the edge of the posting write, or of the last R beat
    // or B, as edge 0. The shared core counts a sleep from the edge after the
    // transfer, so its figure is shifted by one here.
    if (u_core.wakes == 0) begin
      $display("power: %s: no wake measured", name);
    end else begin
      $display(
          "power: %s: unit clocks tick on every edge from edge %0d after a posting write, worst of %0d wakes (bound %0d)",
          name, u_core.wake_latency_max, u_core.wakes, WAKE_LATENCY);
    end
    if (u_core.settles == 0) begin
      $display("power: %s: no sleep measured", name);
    end else begin
      $display(
          "power: %s: unit clocks stopped from edge %0d after the last R beat or B, worst of %0d sleeps (bound %0d)",
          name, u_core.settle_latency_max + 1, u_core.settles, SLEEP_LATENCY);
    end
    if (u_core.halts != 0) begin
      $display(
          "power: %s: unit clocks stopped from edge %0d after the last R beat or B of a halt, worst of %0d halts (bound %0d)",
          name, u_core.halt_latency_max, u_core.halts, SLEEP_LATENCY);
    end
    $display(
        "power: %s: unit clocks ran on %0d of %0d edges out of reset, %0d idle edges checked, %0d misses",
        name, running_edges, active_edges, u_core.idle_cycles, misses);
  end

endmodule

bind shr_topp shr_topp_power_monitor u_power_monitor (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .unit_clk               (unit_clk),
    .fe_top_clock_enable    (fe_top_clock_enable),
    .buffer_lanes_beat_valid(buffer_lanes_beat_valid),
    .buffer_lanes_beat      (buffer_lanes_beat),
    .lanes_hist_beat_valid  (lanes_hist_beat_valid),
    .lanes_hist_beat        (lanes_hist_beat),
    .lanes_stream_cut_valid (lanes_stream_cut_valid),
    .hist_stream_cut_valid  (hist_stream_cut_valid),
    .select_stream_cut_valid(select_stream_cut_valid),
    .hist_stream_skip_valid (hist_stream_skip_valid),
    .m_axi_arvalid          (m_axi_arvalid),
    .m_axi_arready          (m_axi_arready),
    .m_axi_araddr           (m_axi_araddr),
    .m_axi_arid             (m_axi_arid),
    .m_axi_rvalid           (m_axi_rvalid),
    .m_axi_rready           (m_axi_rready),
    .m_axi_rid              (m_axi_rid),
    .m_axi_rresp            (m_axi_rresp),
    .m_axi_rlast            (m_axi_rlast),
    .m_axi_awvalid          (m_axi_awvalid),
    .m_axi_awready          (m_axi_awready),
    .m_axi_awaddr           (m_axi_awaddr),
    .m_axi_wvalid           (m_axi_wvalid),
    .m_axi_wready           (m_axi_wready),
    .m_axi_wlast            (m_axi_wlast),
    .m_axi_bvalid           (m_axi_bvalid),
    .m_axi_bready           (m_axi_bready),
    .m_axi_bresp            (m_axi_bresp),
    .s_apb_psel             (s_apb_psel),
    .s_apb_penable          (s_apb_penable),
    .s_apb_pwrite           (s_apb_pwrite),
    .s_apb_paddr            (s_apb_paddr),
    .s_apb_pwdata           (s_apb_pwdata),
    .s_apb_prdata           (s_apb_prdata),
    .s_apb_pready           (s_apb_pready),
    .s_apb_pslverr          (s_apb_pslverr)
);
