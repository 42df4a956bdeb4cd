// Reset, power and measured-figure tests, on the same environment as the rest.

typedef class shr_tests;

class shr_power_tests;

  shr_tests tests;
  shr_env   env;

  localparam int IDLE_CHECK_CYCLES = 300;
  localparam int SWEEP_AFTER_B = 4;
  localparam int RESET_READS = 32;
  localparam real OPERAND_LOAD_RATIO = 1.02;

  function new(shr_tests tests, shr_env env);
    this.tests = tests;
    this.env   = env;
  endfunction

  static task run_test(shr_tests tests, shr_env env, string name);
    shr_power_tests power_tests;
    power_tests = new(tests, env);
    case (name)
      "reset": power_tests.reset_cases();
      "power": power_tests.power_gating();
      default: power_tests.standard_with_report();
    endcase
  endtask

  // RESET CASES
  task reset_cases();
    tests.reset_traffic();
    reset_mid_write();
    reset_held_access();
  endtask

  // Reset with reads outstanding and a W burst half sent, then a doorbell as
  // the first access after rst_n rises and a full job.
  task reset_mid_write();
    shr_context first;
    shr_context second;
    longint unsigned start;
    longint unsigned edges;
    longint unsigned reads;
    logic [31:0] data;
    bit slverr;
    bit caught;

    // the second job's reads are out while the first one writes its output
    first = env.new_context(40, 4, 640, SUMMARY_RANDOM);
    tests.attend(first, 4, 8, 640, 0);
    second = env.new_context(300, 4, 4800, SUMMARY_RANDOM);
    tests.attend(second, 4, 40, 4800, 0);
    env.doorbell();
    start  = env.axi.cycle;
    caught = 0;
    while (!caught && env.axi.cycle - start < 100000) begin
      @(negedge env.axi.clk);
      caught = shr_power_pkg::write_half_sent && shr_power_pkg::reads_outstanding >= RESET_READS;
    end
    if (!caught) begin
      env.scoreboard.error(
          $sformatf(
          "no W burst half sent with %0d reads outstanding, reset not applied", RESET_READS));
      return;
    end
    $display("%s: reset with %0d reads and %0d writes outstanding, a W burst half sent",
             env.test_name, shr_power_pkg::reads_outstanding, shr_power_pkg::writes_outstanding);
    env.reset(5);

    // the doorbell is held until the block leaves reset, then ignored as the ring is off
    env.registers.access(1, SHR_REG_DESC_TAIL, 32'd1, 4'hf, data, slverr, 1);
    if (slverr !== 1'b0)
      env.scoreboard.error("doorbell in the first cycle after reset answered pslverr");
    edges = shr_power_pkg::unit_edges;
    reads = shr_power_pkg::reads_issued;
    env.registers.check(SHR_REG_DESC_TAIL, 32'd0);
    env.registers.check(SHR_REG_DESC_HEAD, 32'd0);
    power_expect_asleep("after the doorbell that followed reset");
    if (shr_power_pkg::unit_edges != edges || shr_power_pkg::reads_issued != reads) begin
      env.scoreboard.error($sformatf(
                           "doorbell on an unprogrammed ring gave %0d unit clock edges and %0d reads",
                           shr_power_pkg::unit_edges - edges,
                           shr_power_pkg::reads_issued - reads
                           ));
    end

    env.configure();
    tests.attend(second, 4, 40, 4800, 1);
    env.run_batch();
  endtask

  // APB accesses started while rst_n is low are held and complete after reset.
  task reset_held_access();
    logic [31:0] data;
    bit slverr;
    fork
      env.reset(10);
      begin
        repeat (2) @(posedge env.axi.clk);
        env.registers.access(1, SHR_REG_IRQ_ENABLE, 32'h0000_0005, 4'hf, data, slverr);
        if (slverr !== 1'b0) env.scoreboard.error("write started in reset answered pslverr");
      end
    join
    env.registers.check(SHR_REG_IRQ_ENABLE, 32'h0000_0005);

    fork
      env.reset(10);
      begin
        repeat (4) @(posedge env.axi.clk);
        env.registers.access(0, SHR_REG_VERSION, 32'd0, 4'h0, data, slverr);
        if (data !== 32'h0001_0000 || slverr !== 1'b0) begin
          env.scoreboard.error($sformatf("read started in reset gave %h, pslverr %0b", data, slverr
                               ));
        end
      end
    join
    env.registers.check(SHR_REG_IRQ_ENABLE, 32'h0000_0000);
    power_expect_asleep("after a reset with an access held");
    env.configure();
  endtask

  // CLOCK GATING
  task power_gating();
    shr_context context_;
    shr_ref_job job;

    power_expect_asleep("after configuration");

    // a descriptor posted with ENABLE clear leaves the clocks stopped until ENABLE
    env.registers.write(SHR_REG_CTRL, 32'd0);
    context_ = env.new_context(20, 2, 320, SUMMARY_RANDOM);
    tests.attend(context_, 2, 4, 320, 1);
    env.doorbell();
    power_expect_asleep("with a descriptor posted and ENABLE clear");
    env.registers.write(SHR_REG_CTRL, 32'd1);
    repeat (10) @(posedge env.axi.clk);
    env.registers.check(SHR_REG_STATUS, 32'h0000_0001, 32'h0000_0007);
    env.wait_jobs();
    power_expect_asleep("after the job");

    // writes that post nothing leave the clocks stopped
    env.registers.write(SHR_REG_IRQ_ENABLE, 32'(env.irq_enable));
    env.registers.write(SHR_REG_COMP_HEAD, 32'(env.comp_tail));
    env.registers.write(SHR_REG_IRQ_STATUS, 32'd0);
    env.registers.write(SHR_REG_DESC_TAIL, 32'(env.desc_tail));
    env.registers.write(SHR_REG_DESC_TAIL, 32'(env.desc_size));
    env.registers.write(SHR_REG_CTRL, 32'd1);
    power_expect_asleep("after writes that post nothing");

    // STATUS in the middle of a job
    context_ = env.new_context(60, 4, 960, SUMMARY_RANDOM);
    tests.attend(context_, 4, 8, 960, 1);
    env.doorbell();
    repeat (600) @(posedge env.axi.clk);
    env.registers.check(SHR_REG_STATUS, 32'h0000_0011, 32'h0000_0077);
    env.wait_jobs();
    power_expect_asleep("after an attend");

    // an append, and an attend that ends in a read error with reads still out
    context_ = env.new_context(30, 2, 480, SUMMARY_RANDOM);
    void'(env.post(env.append_descriptor(context_, 5, 3)));
    env.run_batch();
    power_expect_asleep("after an append");
    context_ = env.new_context(50, 3, 800, SUMMARY_RANDOM);
    env.memory.add_read_error(context_.frame_addr(49) + 1024, 64, 2'b10);
    job = env.post(env.attend_descriptor(context_, 3, 6, 800));
    tests.expect_status(job, 8'h16);
    env.run_batch();
    env.memory.read_errors.delete();
    power_expect_asleep("after a read error");

    power_doorbell_sweep();
    power_expect_asleep("after the doorbell sweep");
    $display(
        "%s: wake latency at most %0d edges, sleep latency at most %0d edges, %0d idle edges checked",
        env.test_name, shr_power_pkg::wake_latency_max, shr_power_pkg::sleep_latency_max,
        shr_power_pkg::idle_cycles);
  endtask

  // A second doorbell lands on every edge from before the first job's
  // completion AW to a few edges past its B. A first pair finds how far the
  // completion AW trails the first job's output AW.
  task power_doorbell_sweep();
    bit landed[int];
    int offset;
    int span;
    int span_min;
    int first_delay;
    int last_delay;
    int missing;
    env.axi_memory.read_latency = 40;
    env.axi_memory.write_latency = 6;
    env.watchdog_cycles = 30000;
    power_sweep_pair(0, offset, span);
    first_delay = -offset - 4 < 0 ? 0 : -offset - 4;
    last_delay = -offset + span + SWEEP_AFTER_B + 2;
    span_min = span;
    for (int delay = first_delay; delay <= last_delay; delay++) begin
      power_sweep_pair(delay, offset, span);
      landed[offset] = 1;
      if (span < span_min) span_min = span;
    end
    env.axi_memory.read_latency = 300;
    env.axi_memory.write_latency = 20;

    missing = 0;
    for (int edge_offset = -2; edge_offset <= span_min + SWEEP_AFTER_B; edge_offset++) begin
      if (!landed.exists(edge_offset)) missing++;
    end
    if (missing != 0) begin
      env.scoreboard.error($sformatf(
                           "doorbell sweep missed %0d edges from completion AW - 2 to B + %0d",
                           missing,
                           SWEEP_AFTER_B
                           ));
    end else begin
      env.scoreboard.pass($sformatf(
                          "doorbell landed on every edge from completion AW - 2 to B + %0d (%0d pairs)",
                          SWEEP_AFTER_B,
                          last_delay - first_delay + 2
                          ));
    end
  endtask

  // Two small attends, the second rung a given number of edges after the
  // first one's output AW. Gives where the doorbell landed against the first
  // completion's AW, and the edges from that AW to its B.
  task power_sweep_pair(int delay, output int offset, output int span);
    shr_context first;
    shr_context second;
    longint unsigned start;
    int completion;
    bit seen;
    offset = 1000;
    span   = 1000;
    first  = env.new_context(8, 1, 128, SUMMARY_RANDOM);
    tests.attend(first, 1, 1, 128, 0);
    env.doorbell();
    second = env.new_context(8, 1, 128, SUMMARY_RANDOM);
    tests.attend(second, 1, 1, 128, 0);
    completion = shr_power_pkg::completion_aw_edges.size();

    start = env.axi.cycle;
    seen = 0;
    while (!seen && env.axi.cycle - start < 20000) begin
      @(posedge env.axi.clk);
      seen = env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1 &&
          64'(env.axi.awaddr) == first.output_addr;
    end
    if (!seen) env.scoreboard.error("first job of a sweep pair wrote no output");
    repeat (delay) @(posedge env.axi.clk);
    env.doorbell();
    env.wait_jobs();

    if (shr_power_pkg::completion_b_edges.size() < completion + 2) begin
      env.scoreboard.error($sformatf("sweep pair at delay %0d: records missing", delay));
      return;
    end
    offset = int'(shr_power_pkg::doorbell_edge - shr_power_pkg::completion_aw_edges[completion]);
    span = int'(shr_power_pkg::completion_b_edges[completion] -
                shr_power_pkg::completion_aw_edges[completion]);
  endtask

  // STATUS reads asleep, not busy and no job in flight, and no unit clock
  // ticks and no read is issued in between.
  task power_expect_asleep(string when);
    longint unsigned edges;
    longint unsigned reads;
    logic [31:0] data;
    edges = shr_power_pkg::unit_edges;
    reads = shr_power_pkg::reads_issued;
    for (int read = 0; read < 2; read++) begin
      if (read == 1) repeat (IDLE_CHECK_CYCLES) @(posedge env.axi.clk);
      env.registers.read(SHR_REG_STATUS, data);
      if ((data & 32'h0000_0077) !== 32'h0000_0004) begin
        env.scoreboard.error($sformatf("STATUS %h %s, expected ASLEEP alone", data, when));
      end
    end
    if (shr_power_pkg::unit_edges != edges || shr_power_pkg::reads_issued != reads) begin
      env.scoreboard.error($sformatf(
                           "%0d unit clock edges and %0d reads in %0d idle cycles %s",
                           shr_power_pkg::unit_edges - edges,
                           shr_power_pkg::reads_issued - reads,
                           IDLE_CHECK_CYCLES,
                           when
                           ));
    end
  endtask

  // STANDARD JOB WITH THE POWER FIGURES AND THE RESULTS TABLE
  task standard_with_report();
    shr_job_record record;
    longint unsigned loads;
    longint unsigned beats;
    longint unsigned bytes_before;
    longint unsigned bytes;
    longint unsigned ideal;
    longint unsigned idle_toggles;
    real ratio;
    real pass1_rate;
    real pass2_rate;

    loads = shr_power_pkg::operand_loads;
    beats = shr_power_pkg::array_beats;
    bytes_before = env.monitor.read_bytes;
    tests.standard();
    if (env.scoreboard.records.size() == 0 || !env.scoreboard.records[0].completed) return;
    record = env.scoreboard.records[0];
    loads  = shr_power_pkg::operand_loads - loads;
    beats  = shr_power_pkg::array_beats - beats;
    ratio  = beats == 0 ? 0.0 : real'(loads) / real'(beats);
    tests.target(beats != 0 && real'(loads) <= OPERAND_LOAD_RATIO * real'(beats), $sformatf(
                 "operand registers loaded on %0d edges for %0d valid beats, ratio %0.4f (at most 1.02)",
                 loads,
                 beats,
                 ratio
                 ));

    power_expect_asleep("after the standard job");
    idle_toggles = shr_power_pkg::idle_toggles + shr_power_pkg::asleep_toggles;
    tests.target(idle_toggles == 0 && shr_power_pkg::idle_cycles != 0, $sformatf(
                 "%0d unit clock edges on %0d idle edges of the run (none allowed)",
                 idle_toggles,
                 shr_power_pkg::idle_cycles
                 ));

    // the same figures as the targets above, in one table
    pass1_rate = real'(record.pass1_beats_last - record.pass1_beats_first + 1) /
        real'(record.pass1_last - record.pass1_first + 1);
    pass2_rate = real'(record.pass2_beats_last - record.pass2_beats_first + 1) /
        real'(record.pass2_last - record.pass2_first + 1);
    bytes = env.monitor.read_bytes - bytes_before;
    ideal = 512 * (8192 - 5) + 8192 * record.job.selected.size() + 4 * 8192;
    $display("%s: measured figures", env.test_name);
    table_rule();
    table_row("Figure", "Measured", "Requirement");
    table_rule();
    table_row("Doorbell to completion record", $sformatf(
              "%0d cycles", record.completion_cycle - record.doorbell_cycle),
              "at most 115000 cycles");
    table_row("Pass-1 cycles with a read beat", $sformatf("%0.2f%%", 100.0 * pass1_rate),
              "at least 90%");
    table_row("Pass-2 cycles with a read beat", $sformatf("%0.2f%%", 100.0 * pass2_rate),
              "at least 85%");
    table_row("Bytes read over the ideal sum", $sformatf(
              "%0.3f%%", 100.0 * (real'(bytes) - real'(ideal)) / real'(ideal)), "within 1%");
    table_row("Selected pages read", $sformatf(
              "%0d of %0d",
              record.reads_complete() ? record.job.selected.size() : 0,
              record.job.selected.size()
              ), "model's selection exactly");
    table_row(
        "Outputs within 1 BF16 ulp", $sformatf(
        "%0.3f%%", 100.0 * real'(env.scoreboard.ulp_within_one) / real'(env.scoreboard.ulp_elements)
        ), "at least 99.5%");
    table_row("Largest output error", $sformatf("%0.2f ulp", env.scoreboard.ulp_max),
              "at most 4 ulp");
    table_row("Operand loads per valid array beat", $sformatf("%0.4f", ratio), "at most 1.02");
    table_row("Unit clock edges while idle", $sformatf(
              "%0d in %0d idle edges", idle_toggles, shr_power_pkg::idle_cycles), "none");
    table_rule();
  endtask

  // Rows of a reStructuredText simple table, ready for the README.
  function void table_row(string figure, string measured, string requirement);
    $display("%s  %s  %s", padded(figure, 36), padded(measured, 24), requirement);
  endfunction

  function void table_rule();
    table_row({36{"="}}, {24{"="}}, {25{"="}});
  endfunction

  function string padded(string text, int width);
    string result;
    result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

endclass
