// Reset tests of the sampler in mid-traffic, included in shr_topp_tests.

// RESET POINTS
// Each point is found at the ports: the sweep that the arriving R beats
// belong to, and the cycles since a sweep's last beat arrived.
typedef enum int {
  RESET_IN_PASS,  // past the middle of a sweep's beats
  RESET_IN_HOLD,  // the first beats of a sweep arriving while the previous result forms
  RESET_IN_SCAN   // 60 cycles after a sweep's last beat, while its scan runs
} reset_point_e;

localparam int RESET_ROW = 16384;

// The first access after a release starts in the first cycle out of reset
// and is held with pready low until the block leaves reset. The variants
// read a constant, write and read back a ring base, read the reset state,
// and ring a doorbell that the rings, off after reset, must ignore.
task first_access(int variant);
  logic [31:0] data;
  bit slverr;
  case (variant % 5)
    0: begin
      env.registers.access(0, TOPP_REG_ID, 32'd0, 4'h0, data, slverr, 1);
      if (data !== TOPP_ID_VALUE || slverr)
        scoreboard.error($sformatf("first access: ID reads %h, pslverr %0b", data, slverr));
    end
    1: begin
      env.registers.access(1, TOPP_REG_DESC_BASE_LO, 32'h0abc_de40, 4'hf, data, slverr, 1);
      if (slverr) scoreboard.error("first access: DESC_BASE_LO write answered pslverr");
      env.registers.check(TOPP_REG_DESC_BASE_LO, 32'h0abc_de40);
    end
    2: begin
      env.registers.access(0, TOPP_REG_STATUS, 32'd0, 4'h0, data, slverr, 1);
      if ((data & 32'h0000_00f7) !== TOPP_STATUS_ASLEEP || slverr)
        scoreboard.error($sformatf("first access: STATUS reads %h, pslverr %0b", data, slverr));
    end
    3: begin
      env.registers.access(0, TOPP_REG_IRQ_STATUS, 32'd0, 4'h0, data, slverr, 1);
      if (data !== 32'd0 || slverr)
        scoreboard.error($sformatf("first access: IRQ_STATUS reads %h, pslverr %0b", data, slverr));
      env.registers.check(TOPP_REG_ERR_INFO, 32'd0);
      env.registers.check(TOPP_REG_FATAL_INFO, 32'd0);
      env.registers.check(TOPP_REG_CTRL, 32'd0);
    end
    default: begin
      env.registers.access(1, TOPP_REG_DESC_TAIL, 32'd1, 4'hf, data, slverr, 1);
      if (slverr) scoreboard.error("first access: doorbell answered pslverr");
      env.registers.check(TOPP_REG_DESC_TAIL, 32'd0);
      env.registers.check(TOPP_REG_STATUS, TOPP_STATUS_ASLEEP, 32'h0000_00f7);
    end
  endcase
endtask

// After each reset: the first access, then a top-p job first on the
// histogram state the reset left, a greedy job and a short top-p job.
task after_reset(int variant);
  first_access(variant);
  env.configure();
  void'(post_of(KIND_SAMPLE, env.rng.range(2000, 6000), PROFILE_SPREAD));
  void'(post_of(KIND_GREEDY, env.rng.range(1, 3000), PROFILE_PEAKED));
  void'(post_of(KIND_SAMPLE, env.rng.range(1, 40), PROFILE_INTEGERS));
  env.run_batch();
endtask

function void describe_stream(string what);
  int number = -1;
  if (stream_job != null) number = stream_job.number;
  $display(
      "%s: reset at cycle %0d with job %0d on sweep %0d beat %0d, %0d logits reads outstanding",
      what, env.axi.cycle, number, stream_sweep, stream_beat, port_reads.exists(TOPP_ID_LOGITS
      ) ? port_reads[TOPP_ID_LOGITS].size() : 0);
endfunction

// PASSES, HOLDS AND SCANS
// Reset in each pass of a long top-p job, in each hold and in each scan,
// and in pass 1 of a greedy job and at a job boundary, each with a job
// queued behind.
task reset_passes();
  int variant;
  port_view_start();
  variant = 0;
  for (int pass = 1; pass <= 4; pass++) reset_at(RESET_IN_PASS, pass, 0, variant++);
  for (int pass = 2; pass <= 4; pass++) reset_at(RESET_IN_HOLD, pass, 0, variant++);
  reset_at(RESET_IN_SCAN, 2, 0, variant++);
  reset_at(RESET_IN_SCAN, 3, 0, variant++);
  reset_at(RESET_IN_PASS, 1, 1, variant++);

  // the next job's first beats arriving behind a greedy job's last
  begin
    shr_topp_job first;
    shr_topp_job second;
    bit reached;
    first = env.greedy_job(standard_row(RESET_ROW), "greedy job before a boundary");
    void'(env.post(first));
    second = env.sample_job(standard_row(RESET_ROW), FP32_LOG2E, 58982, FP32_DRAW_MAX,
                            "top-p job after a boundary");
    void'(env.post(second));
    env.doorbell();
    wait_beats(second, 1, 8, 100000, reached);
    if (!reached) scoreboard.error("reset point at the job boundary never reached");
    describe_stream("job boundary");
    env.reset(5);
    after_reset(variant++);
  end
endtask

task reset_at(reset_point_e point, int sweep, bit greedy, int variant);
  shr_topp_job job;
  bit reached;
  string what;
  what = $sformatf("%s sweep %0d%s", point.name(), sweep, greedy ? " greedy" : "");
  if (greedy) job = env.greedy_job(standard_row(RESET_ROW), what);
  else begin
    job = env.sample_job(standard_row(RESET_ROW), FP32_LOG2E, 58982, FP32_DRAW_MAX, what);
  end
  void'(env.post(job));
  if (!greedy) check_full_row(job);
  void'(post_of(KIND_SAMPLE, 300, PROFILE_SPREAD));
  env.doorbell();
  case (point)
    RESET_IN_PASS: wait_beats(job, sweep, job.row_beats / 2, 100000, reached);
    RESET_IN_HOLD: begin
      wait_beats(job, sweep, 1, 100000, reached);
      wait_cycles(2);
    end
    default: begin
      wait_beats(job, sweep, job.row_beats, 100000, reached);
      wait_cycles(60);
    end
  endcase
  if (!reached) scoreboard.error($sformatf("reset point %s never reached", what));
  describe_stream(what);
  env.reset(3 + variant % 6);
  after_reset(variant);
endtask

// WRITES, DESCRIPTORS, LANDING AND REGISTERS
// Reset with a record's B outstanding, with its W held after its AW, with
// its AW presented and not accepted, with only descriptor reads
// outstanding, with every landing slot reserved, with beats landing while
// the fine scan holds them, during a halt drain, with causes and a
// capture held, and across an APB access started in reset.
task reset_writes();
  shr_topp_job job;
  int waited;
  int variant;
  bit reached;
  port_view_start();
  variant = 0;

  // a record's B outstanding
  env.axi_memory.add_write_delay(env.comp_base, 64 * longint'(env.comp_size), 400);
  repeat (3) void'(env.post_item(clean_item(300)));
  env.doorbell();
  waited = 0;
  while (!(w_count > b_count && aw_count == w_count) && waited < 20000) begin
    @(posedge env.axi.clk);
    waited++;
  end
  if (waited == 20000) scoreboard.error("no record write with its B outstanding");
  wait_cycles(100);
  $display("record B outstanding: reset with %0d AW, %0d W and %0d B seen", aw_count, w_count,
           b_count);
  env.reset(4);
  env.axi_memory.write_delays.delete();
  after_reset(variant++);

  // a record's W held after its AW, then its AW held
  for (int channel = CHANNEL_W; channel >= CHANNEL_AW; channel--) begin
    env.axi_memory.backpressure = 1;
    foreach (env.axi_memory.stall_percent[i]) env.axi_memory.stall_percent[i] = 0;
    env.axi_memory.stall_percent[channel] = 97;
    repeat (3) void'(env.post_item(clean_item(300)));
    env.doorbell();
    waited = 0;
    while (waited < 20000) begin
      @(posedge env.axi.clk);
      waited++;
      if (channel == CHANNEL_W && aw_count > w_count) break;
      if (channel == CHANNEL_AW && env.axi.awvalid === 1'b1 && env.axi.awready !== 1'b1) break;
    end
    if (waited == 20000) scoreboard.error("no record write held on its channel");
    $display("%s held: reset with %0d AW and %0d W seen", channel == CHANNEL_W ? "W" : "AW",
             aw_count, w_count);
    env.reset(6);
    env.axi_memory.backpressure = 0;
    after_reset(variant++);
  end

  // descriptor reads only
  repeat (4) void'(env.post_item(clean_item(300)));
  env.doorbell();
  waited = 0;
  while (!(port_reads.exists(
      TOPP_ID_DESCRIPTOR
  ) && port_reads[TOPP_ID_DESCRIPTOR].size() >= 4) && waited < 2000) begin
    @(posedge env.axi.clk);
    waited++;
  end
  $display("descriptor reads: reset with %0d outstanding", port_reads.exists(TOPP_ID_DESCRIPTOR
           ) ? port_reads[TOPP_ID_DESCRIPTOR].size() : 0);
  env.reset(3);
  after_reset(variant++);

  // every landing slot reserved: at 700 cycles of latency the reads in flight reach the 512 beats
  env.axi_memory.read_latency = 700;
  job = env.sample_job(
      standard_row(
          RESET_ROW
      ),
      FP32_LOG2E,
      58982,
      FP32_DRAW_MAX,
      "reset with the landing space reserved"
  );
  void'(env.post(job));
  env.doorbell();
  waited = 0;
  while (logits_beats_in_flight() < 504 && waited < 20000) begin
    @(posedge env.axi.clk);
    waited++;
  end
  if (logits_beats_in_flight() < 504)
    scoreboard.error("test setup: the logits beats in flight never reached the landing space");
  wait_cycles(50);
  $display("landing space reserved: reset with %0d logits beats in flight",
           logits_beats_in_flight());
  env.reset(7);
  env.axi_memory.read_latency = 300;
  after_reset(variant++);

  // fast memory: beats of sweep 4 land while the fine scan holds them
  env.axi_memory.read_latency = 16;
  job = env.sample_job(
      standard_row(
          RESET_ROW
      ),
      FP32_LOG2E,
      58982,
      FP32_DRAW_MAX,
      "reset with beats landing behind the fine scan"
  );
  void'(env.post(job));
  env.doorbell();
  wait_beats(job, 3, job.row_beats, 100000, reached);
  if (!reached) scoreboard.error("sweep 3 never completed");
  wait_cycles(120);
  $display("fine scan: %0d beats of sweep 4 landed when the reset came", beats_seen(job, 4));
  describe_stream("fine scan, fast memory");
  env.reset(4);
  env.axi_memory.read_latency = 300;
  after_reset(variant++);

  // a halt draining, with causes and a capture held
  begin
    shr_topp_job failing;
    shr_topp_job short_failing;
    short_failing = env.build(fault_item(FAULT_READ, 1, 0, 20, 200));
    short_failing.desc.irq = 1;
    void'(env.post(short_failing));
    job = env.post_item(fault_item(FAULT_NONE, 1, 0, 6000, 9000));
    env.doorbell();
    wait_job(short_failing, 5000);
    waited = 0;
    while (job.logits_beats == 0 && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    failing = env.post_item(clean_item(300));
    env.fail_descriptor(failing, 2'b10);
    descriptor_error_cycle = 0;
    env.doorbell();
    waited = 0;
    while (descriptor_error_cycle == 0 && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    if (job.completed) scoreboard.error("test setup: the drain ended before the reset");
    env.registers.check(TOPP_REG_STATUS, 32'd0, TOPP_STATUS_HALTED);
    describe_stream("halt drain");
    env.reset(5);
    env.memory.read_errors.delete();
    after_reset(3);
  end

  // an APB access started while rst_n is low completes once the block is out of reset
  fork
    env.reset(12);
    begin
      logic [31:0] data;
      bit slverr;
      wait_cycles(4);
      env.registers.access(1, TOPP_REG_COMP_BASE_LO, 32'h0123_4540, 4'hf, data, slverr, 1);
      if (slverr) scoreboard.error("APB write held across reset answered pslverr");
    end
  join
  env.registers.check(TOPP_REG_COMP_BASE_LO, 32'h0123_4540);
  after_reset(0);
endtask

function int logits_beats_in_flight();
  int beats;
  beats = 0;
  if (!port_reads.exists(TOPP_ID_LOGITS)) return 0;
  foreach (port_reads[TOPP_ID_LOGITS, i])
  beats += port_reads[TOPP_ID_LOGITS][i].beats - port_reads[TOPP_ID_LOGITS][i].received;
  return beats;
endfunction
