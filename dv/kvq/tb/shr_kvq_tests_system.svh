// Reset, power and register tests of the quantizer, included in shr_kvq_tests.

// RESET
// Resets with reads landing, with a half draining and with a write burst
// half sent. The memory is reset with the block. After each, the first
// access starts in the first cycle after the release, and a job runs.
task reset_traffic();
  logic [31:0] data;
  bit slverr;
  for (int point = 0; point < 3; point++) begin
    int waited;
    void'(post_of(DATA_WIDE, point % 2, 24, 16));
    env.doorbell();
    waited = 0;
    while (waited < 20000) begin
      @(posedge env.axi.clk);
      waited++;
      if (point == 0 && scoreboard.read_beats > 200 && scoreboard.write_beats == 0) break;
      if (point == 1 && scoreboard.write_beats > 4 && env.axi.rvalid) break;
      if (point == 2 && env.monitor.addresses.size() != 0 &&
            env.monitor.addresses[0].data.size() > 0)
        break;
    end
    if (waited == 20000) scoreboard.error($sformatf("reset point %0d never reached", point));
    env.reset(4);

    // the first access, held with pready low until the block leaves reset
    case (point)
      0: begin
        env.registers.access(0, KVQ_REG_ID, 32'd0, 4'h0, data, slverr, 1);
        if (data !== KVQ_ID_VALUE || slverr) begin
          scoreboard.error(
              $sformatf("ID read in the first cycle after reset gave %h, pslverr %0b", data, slverr
              ));
        end
      end
      default: begin
        // a doorbell with the rings reset to off is ignored
        env.registers.access(1, KVQ_REG_DESC_TAIL, 32'd1, 4'hf, data, slverr, 1);
        if (slverr) scoreboard.error("doorbell in the first cycle after reset answered pslverr");
        env.registers.check(KVQ_REG_DESC_TAIL, 32'd0);
        env.registers.check(KVQ_REG_STATUS, KVQ_STATUS_ASLEEP, 32'h0000_00f7);
      end
    endcase
    env.configure();
    void'(post_of(DATA_PLACED, 1 - point % 2, 5, env.rng.range(1, 16)));
    env.run_batch();
  end
endtask

// POWER
// Unit clocks stopped between jobs, a doorbell during the previous job's
// completion write, and the lanes' operand loads against valid words.
task power();
  shr_kvq_job first;
  shr_kvq_job second;
  int waited;
  real ratio;
  int DOORBELL_DELAYS[5] = '{0, 8, 17, 19, 24};
  localparam int WAKE_EDGES = 2;
  localparam int SLEEP_EDGES = 3;
  env.check_idle("after configuration");
  for (int format = 0; format < 2; format++) begin
    void'(post_of(DATA_WIDE, format, 6, env.rng.range(1, 16)));
    env.run_batch();
    env.check_idle($sformatf("after a job in format %0d", format));
  end

  // The next doorbell lands at steps from the completion's AW to past its B,
  // which the memory gives 20 cycles after the W beat.
  foreach (DOORBELL_DELAYS[i]) begin
    first = post_of(DATA_HASHED, i % 2, 2, 16);
    env.doorbell();
    waited = 0;
    while (!env.monitor.completion_in_flight() && waited < 50000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    if (!env.monitor.completion_in_flight()) scoreboard.error("no completion write seen");
    repeat (DOORBELL_DELAYS[i]) @(posedge env.axi.clk);
    second = post_of(DATA_PLACED, 1 - i % 2, 3, env.rng.range(1, 16));
    env.doorbell();
    env.wait_jobs();
    env.check_idle($sformatf(
                   "after a doorbell %0d cycles into a completion write", DOORBELL_DELAYS[i]));
  end

  ratio = real'(shr_kvq_power_pkg::operand_loads) / real'(shr_kvq_power_pkg::valid_words);
  $display(
      "power: lane operand loads on %0d edges against %0d valid words, %.3f%% over (target at most %.0f%%)",
      shr_kvq_power_pkg::operand_loads, shr_kvq_power_pkg::valid_words, 100.0 * (ratio - 1.0),
      100.0 * OPERAND_MARGIN);
  if (shr_kvq_power_pkg::valid_words == 0) scoreboard.error("no valid word counted");
  else if (ratio > 1.0 + OPERAND_MARGIN) scoreboard.error("operand loads miss their target");

  // writes that post nothing leave the clocks stopped
  env.registers.write(KVQ_REG_DESC_TAIL, 32'(env.desc_tail));
  env.registers.write(KVQ_REG_CTRL, 32'd1);
  env.registers.write(KVQ_REG_IRQ_ENABLE, 32'(env.irq_enable));
  env.registers.write(KVQ_REG_COMP_HEAD, 32'(scoreboard.next_comp_index));
  env.registers.write(KVQ_REG_ERR_INFO, 32'd1);
  env.check_idle("after writes that post nothing");

  // worst wake and sleep latencies over the run, from the power monitor
  $display(
      "power: unit clocks tick on every edge from edge %0d after a posting write, worst of %0d wakes (bound %0d)",
      shr_kvq_power_pkg::wake_latency_max, shr_kvq_power_pkg::wakes, WAKE_EDGES);
  $display(
      "power: unit clocks stopped from edge %0d after the last R beat or B, worst of %0d sleeps (bound %0d)",
      shr_kvq_power_pkg::sleep_latency_max, shr_kvq_power_pkg::sleeps, SLEEP_EDGES);
  if (shr_kvq_power_pkg::wakes == 0 || shr_kvq_power_pkg::sleeps == 0) begin
    scoreboard.error("no wake or no sleep measured");
  end
  if (shr_kvq_power_pkg::wake_latency_max > WAKE_EDGES) scoreboard.error("wake latency missed");
  if (shr_kvq_power_pkg::sleep_latency_max > SLEEP_EDGES) scoreboard.error("sleep latency missed");
  if (shr_kvq_power_pkg::misses != 0) begin
    scoreboard.error(
        $sformatf(
        "%0d edges broke the power monitor's wake or sleep rule", shr_kvq_power_pkg::misses));
  end
endtask

// REGISTERS
// Reset values, read-only and reserved bits, strobes, unlisted offsets,
// refused ring settings and the counters' clear.
task registers();
  logic [11:0] zero_registers[$] = '{
      KVQ_REG_CTRL,
      KVQ_REG_DESC_BASE_LO,
      KVQ_REG_DESC_BASE_HI,
      KVQ_REG_DESC_SIZE,
      KVQ_REG_DESC_HEAD,
      KVQ_REG_DESC_TAIL,
      KVQ_REG_COMP_BASE_LO,
      KVQ_REG_COMP_BASE_HI,
      KVQ_REG_COMP_SIZE,
      KVQ_REG_COMP_HEAD,
      KVQ_REG_COMP_TAIL,
      KVQ_REG_IRQ_STATUS,
      KVQ_REG_IRQ_ENABLE,
      KVQ_REG_ERR_ADDR_LO,
      KVQ_REG_ERR_ADDR_HI,
      KVQ_REG_ERR_INFO,
      KVQ_REG_FATAL_INFO,
      KVQ_REG_PERF_PAGES,
      KVQ_REG_PERF_READ_BEATS,
      KVQ_REG_PERF_WRITE_BEATS,
      KVQ_REG_PERF_JOBS
  };
  logic [11:0] read_only[$] = '{
      KVQ_REG_ID,
      KVQ_REG_VERSION,
      KVQ_REG_STATUS,
      KVQ_REG_DESC_HEAD,
      KVQ_REG_COMP_TAIL,
      KVQ_REG_ERR_ADDR_LO,
      KVQ_REG_ERR_ADDR_HI,
      KVQ_REG_FATAL_INFO,
      KVQ_REG_PERF_PAGES,
      KVQ_REG_PERF_READ_BEATS,
      KVQ_REG_PERF_WRITE_BEATS,
      KVQ_REG_PERF_JOBS
  };
  logic [11:0] unlisted[$] = '{12'h038, 12'h03c, 12'h048, 12'h04c, 12'h070, 12'h100, 12'hffc};
  logic [31:0] data;

  // reset values, before the environment's configuration is rewritten
  env.reset();
  env.registers.check(KVQ_REG_ID, KVQ_ID_VALUE);
  env.registers.check(KVQ_REG_VERSION, KVQ_VERSION_VALUE);
  env.registers.check(KVQ_REG_STATUS, KVQ_STATUS_ASLEEP);
  foreach (zero_registers[i]) env.registers.check(zero_registers[i], 32'd0);

  // read-only registers ignore writes and answer OKAY
  foreach (read_only[i]) begin
    env.registers.read(read_only[i], data);
    env.registers.write(read_only[i], ~data);
    env.registers.check(read_only[i], data);
  end

  // unlisted offsets answer pslverr and read zero
  foreach (unlisted[i]) begin
    env.registers.write(unlisted[i], 32'hffff_ffff, 1);
    env.registers.read(unlisted[i], data, 1);
    if (data !== 32'd0) scoreboard.error($sformatf("offset %h reads %h", unlisted[i], data));
  end

  // a write without all four strobes changes nothing
  for (int strobes = 0; strobes < 15; strobes++) begin
    env.registers.write_strobe(KVQ_REG_IRQ_ENABLE, 32'hffff_ffff, 4'(strobes), 1);
    env.registers.write_strobe(KVQ_REG_DESC_BASE_LO, 32'hffff_ffff, 4'(strobes), 1);
  end
  env.registers.check(KVQ_REG_IRQ_ENABLE, 32'd0);
  env.registers.check(KVQ_REG_DESC_BASE_LO, 32'd0);

  // reserved bits read zero
  env.registers.write(KVQ_REG_DESC_BASE_LO, 32'hffff_ffff);
  env.registers.check(KVQ_REG_DESC_BASE_LO, 32'hffff_ffc0);
  env.registers.write(KVQ_REG_DESC_BASE_HI, 32'hffff_ffff);
  env.registers.check(KVQ_REG_DESC_BASE_HI, 32'h0000_00ff);
  env.registers.write(KVQ_REG_COMP_BASE_LO, 32'hffff_ffff);
  env.registers.check(KVQ_REG_COMP_BASE_LO, 32'hffff_ffc0);
  env.registers.write(KVQ_REG_COMP_BASE_HI, 32'hffff_ffff);
  env.registers.check(KVQ_REG_COMP_BASE_HI, 32'h0000_00ff);
  env.registers.write(KVQ_REG_IRQ_ENABLE, 32'hffff_fff8);
  env.registers.check(KVQ_REG_IRQ_ENABLE, 32'd0);
  env.registers.write(KVQ_REG_IRQ_STATUS, 32'hffff_ffff);
  env.registers.check(KVQ_REG_IRQ_STATUS, 32'd0);
  env.registers.write(KVQ_REG_ERR_INFO, 32'hffff_ffff);
  env.registers.check(KVQ_REG_ERR_INFO, 32'd0);

  // ring sizes of 0 and 1 are refused, and a size write zeroes head and tail
  env.registers.write(KVQ_REG_DESC_SIZE, 32'd0, 1);
  env.registers.write(KVQ_REG_DESC_SIZE, 32'd1, 1);
  env.registers.write(KVQ_REG_COMP_SIZE, 32'd0, 1);
  env.registers.write(KVQ_REG_COMP_SIZE, 32'd1, 1);
  env.registers.check(KVQ_REG_DESC_SIZE, 32'd0);
  env.registers.check(KVQ_REG_COMP_SIZE, 32'd0);
  env.registers.write(KVQ_REG_DESC_SIZE, 32'hffff_0010);
  env.registers.check(KVQ_REG_DESC_SIZE, 32'h0000_0010);
  env.registers.write(KVQ_REG_DESC_TAIL, 32'd16);
  env.registers.check(KVQ_REG_DESC_TAIL, 32'd0);
  env.registers.write(KVQ_REG_COMP_SIZE, 32'd8);
  env.registers.write(KVQ_REG_COMP_HEAD, 32'd8);
  env.registers.check(KVQ_REG_COMP_HEAD, 32'd0);
  env.registers.write(KVQ_REG_COMP_HEAD, 32'hffff_0005);
  env.registers.check(KVQ_REG_COMP_HEAD, 32'd5);
  env.registers.write(KVQ_REG_COMP_SIZE, 32'd8);
  env.registers.check(KVQ_REG_COMP_HEAD, 32'd0);
  env.registers.check(KVQ_REG_COMP_TAIL, 32'd0);

  // ring settings are refused while ENABLE is set
  env.configure();
  env.registers.write(KVQ_REG_DESC_BASE_LO, 32'h0000_1000, 1);
  env.registers.write(KVQ_REG_DESC_BASE_HI, 32'h0000_0011, 1);
  env.registers.write(KVQ_REG_DESC_SIZE, 32'd64, 1);
  env.registers.write(KVQ_REG_COMP_BASE_LO, 32'h0000_1000, 1);
  env.registers.write(KVQ_REG_COMP_BASE_HI, 32'h0000_0011, 1);
  env.registers.write(KVQ_REG_COMP_SIZE, 32'd64, 1);
  env.registers.check(KVQ_REG_DESC_BASE_LO, 32'(env.desc_base));
  env.registers.check(KVQ_REG_DESC_SIZE, 32'(env.desc_size));
  env.registers.check(KVQ_REG_COMP_BASE_LO, 32'(env.comp_base));
  env.registers.check(KVQ_REG_COMP_SIZE, 32'(env.comp_size));

  // a job, its counters, and a clear of the counters
  void'(post_of(DATA_WIDE, 1, 3, 16));
  env.run_batch();
  env.check_counters();
  env.registers.write(KVQ_REG_CTRL, 32'h0000_0003);
  env.registers.check(KVQ_REG_CTRL, 32'h0000_0001);
  env.registers.check(KVQ_REG_PERF_PAGES, 32'd0);
  env.registers.check(KVQ_REG_PERF_READ_BEATS, 32'd0);
  env.registers.check(KVQ_REG_PERF_WRITE_BEATS, 32'd0);
  env.registers.check(KVQ_REG_PERF_JOBS, 32'd0);
  scoreboard.clear_counters();
endtask
