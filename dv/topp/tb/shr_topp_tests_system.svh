// Reset and register tests of the sampler, included in shr_topp_tests.

// RESET
// Resets in pass 1 of a long job, in its pass 2, and with a record write
// outstanding, the memory reset with the block. After each, the first
// access starts in the first cycle after the release, and a top-p job runs
// on the histogram state that the reset left.
task reset_traffic();
  logic [31:0] data;
  bit slverr;
  for (int point = 0; point < 3; point++) begin
    shr_topp_job job;
    int waited;
    if (point < 2) begin
      job = env.post_item(fault_item(FAULT_NONE, 1, 0, 20000, 30000));
    end else begin
      repeat (3) job = env.post_item(clean_item(40));
    end
    env.doorbell();
    waited = 0;
    while (waited < 100000) begin
      @(posedge env.axi.clk);
      waited++;
      if (point == 0 && job.logits_beats > 200) break;
      if (point == 1 && job.sweeps >= 2 && job.sweep_beats[2] > 300 && env.axi.rvalid) break;
      if (point == 2 && env.monitor.completion_in_flight()) break;
    end
    if (waited == 100000) scoreboard.error($sformatf("reset point %0d never reached", point));
    env.reset(4);

    // the first access, held with pready low until the block leaves reset
    case (point)
      0: begin
        env.registers.access(0, TOPP_REG_ID, 32'd0, 4'h0, data, slverr, 1);
        if (data !== TOPP_ID_VALUE || slverr) begin
          scoreboard.error(
              $sformatf("ID read in the first cycle after reset gave %h, pslverr %0b", data, slverr
              ));
        end
      end
      default: begin
        // a doorbell with the rings reset to off is ignored
        env.registers.access(1, TOPP_REG_DESC_TAIL, 32'd1, 4'hf, data, slverr, 1);
        if (slverr) scoreboard.error("doorbell in the first cycle after reset answered pslverr");
        env.registers.check(TOPP_REG_DESC_TAIL, 32'd0);
        env.registers.check(TOPP_REG_STATUS, TOPP_STATUS_ASLEEP, 32'h0000_00f7);
      end
    endcase
    env.configure();
    void'(post_of(KIND_SAMPLE, env.rng.range(500, 3000), PROFILE_SPREAD));
    void'(post_of(KIND_SAMPLE, env.rng.range(1, 16), PROFILE_PEAKED));
    env.run_batch();
  end
endtask

// REGISTERS
// Reset values, read-only and reserved bits, strobes, unlisted offsets,
// refused ring settings and the counters' clear.
task registers();
  logic [11:0] zero_registers[$] = '{
      TOPP_REG_CTRL,
      TOPP_REG_DESC_BASE_LO,
      TOPP_REG_DESC_BASE_HI,
      TOPP_REG_DESC_SIZE,
      TOPP_REG_DESC_HEAD,
      TOPP_REG_DESC_TAIL,
      TOPP_REG_COMP_BASE_LO,
      TOPP_REG_COMP_BASE_HI,
      TOPP_REG_COMP_SIZE,
      TOPP_REG_COMP_HEAD,
      TOPP_REG_COMP_TAIL,
      TOPP_REG_IRQ_STATUS,
      TOPP_REG_IRQ_ENABLE,
      TOPP_REG_ERR_ADDR_LO,
      TOPP_REG_ERR_ADDR_HI,
      TOPP_REG_ERR_INFO,
      TOPP_REG_FATAL_INFO,
      TOPP_REG_PERF_PASSES,
      TOPP_REG_PERF_READ_BEATS,
      TOPP_REG_PERF_WRITE_BEATS,
      TOPP_REG_PERF_JOBS
  };
  logic [11:0] read_only[$] = '{
      TOPP_REG_ID,
      TOPP_REG_VERSION,
      TOPP_REG_STATUS,
      TOPP_REG_DESC_HEAD,
      TOPP_REG_COMP_TAIL,
      TOPP_REG_ERR_ADDR_LO,
      TOPP_REG_ERR_ADDR_HI,
      TOPP_REG_FATAL_INFO,
      TOPP_REG_PERF_PASSES,
      TOPP_REG_PERF_READ_BEATS,
      TOPP_REG_PERF_WRITE_BEATS,
      TOPP_REG_PERF_JOBS
  };
  logic [11:0] unlisted[$] = '{12'h038, 12'h03c, 12'h048, 12'h04c, 12'h070, 12'h100, 12'hffc};
  logic [31:0] data;

  // reset values, before the environment's configuration is rewritten
  env.reset();
  env.registers.check(TOPP_REG_ID, TOPP_ID_VALUE);
  env.registers.check(TOPP_REG_VERSION, TOPP_VERSION_VALUE);
  env.registers.check(TOPP_REG_STATUS, TOPP_STATUS_ASLEEP);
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
    env.registers.write_strobe(TOPP_REG_IRQ_ENABLE, 32'hffff_ffff, 4'(strobes), 1);
    env.registers.write_strobe(TOPP_REG_DESC_BASE_LO, 32'hffff_ffff, 4'(strobes), 1);
  end
  env.registers.check(TOPP_REG_IRQ_ENABLE, 32'd0);
  env.registers.check(TOPP_REG_DESC_BASE_LO, 32'd0);

  // reserved bits read zero
  env.registers.write(TOPP_REG_DESC_BASE_LO, 32'hffff_ffff);
  env.registers.check(TOPP_REG_DESC_BASE_LO, 32'hffff_ffc0);
  env.registers.write(TOPP_REG_DESC_BASE_HI, 32'hffff_ffff);
  env.registers.check(TOPP_REG_DESC_BASE_HI, 32'h0000_00ff);
  env.registers.write(TOPP_REG_COMP_BASE_LO, 32'hffff_ffff);
  env.registers.check(TOPP_REG_COMP_BASE_LO, 32'hffff_ffc0);
  env.registers.write(TOPP_REG_COMP_BASE_HI, 32'hffff_ffff);
  env.registers.check(TOPP_REG_COMP_BASE_HI, 32'h0000_00ff);
  env.registers.write(TOPP_REG_IRQ_ENABLE, 32'hffff_fff8);
  env.registers.check(TOPP_REG_IRQ_ENABLE, 32'd0);
  env.registers.write(TOPP_REG_IRQ_STATUS, 32'hffff_ffff);
  env.registers.check(TOPP_REG_IRQ_STATUS, 32'd0);
  env.registers.write(TOPP_REG_ERR_INFO, 32'hffff_ffff);
  env.registers.check(TOPP_REG_ERR_INFO, 32'd0);

  // ring sizes of 0 and 1 are refused, and a size write zeroes head and tail
  env.registers.write(TOPP_REG_DESC_SIZE, 32'd0, 1);
  env.registers.write(TOPP_REG_DESC_SIZE, 32'd1, 1);
  env.registers.write(TOPP_REG_COMP_SIZE, 32'd0, 1);
  env.registers.write(TOPP_REG_COMP_SIZE, 32'd1, 1);
  env.registers.check(TOPP_REG_DESC_SIZE, 32'd0);
  env.registers.check(TOPP_REG_COMP_SIZE, 32'd0);
  env.registers.write(TOPP_REG_DESC_SIZE, 32'hffff_0010);
  env.registers.check(TOPP_REG_DESC_SIZE, 32'h0000_0010);
  env.registers.write(TOPP_REG_DESC_TAIL, 32'd16);
  env.registers.check(TOPP_REG_DESC_TAIL, 32'd0);
  env.registers.write(TOPP_REG_COMP_SIZE, 32'd8);
  env.registers.write(TOPP_REG_COMP_HEAD, 32'd8);
  env.registers.check(TOPP_REG_COMP_HEAD, 32'd0);
  env.registers.write(TOPP_REG_COMP_HEAD, 32'hffff_0005);
  env.registers.check(TOPP_REG_COMP_HEAD, 32'd5);
  env.registers.write(TOPP_REG_COMP_SIZE, 32'd8);
  env.registers.check(TOPP_REG_COMP_HEAD, 32'd0);
  env.registers.check(TOPP_REG_COMP_TAIL, 32'd0);

  // ring settings are refused while ENABLE is set
  env.configure();
  env.registers.write(TOPP_REG_DESC_BASE_LO, 32'h0000_1000, 1);
  env.registers.write(TOPP_REG_DESC_BASE_HI, 32'h0000_0011, 1);
  env.registers.write(TOPP_REG_DESC_SIZE, 32'd64, 1);
  env.registers.write(TOPP_REG_COMP_BASE_LO, 32'h0000_1000, 1);
  env.registers.write(TOPP_REG_COMP_BASE_HI, 32'h0000_0011, 1);
  env.registers.write(TOPP_REG_COMP_SIZE, 32'd64, 1);
  env.registers.check(TOPP_REG_DESC_BASE_LO, 32'(env.desc_base));
  env.registers.check(TOPP_REG_DESC_SIZE, 32'(env.desc_size));
  env.registers.check(TOPP_REG_COMP_BASE_LO, 32'(env.comp_base));
  env.registers.check(TOPP_REG_COMP_SIZE, 32'(env.comp_size));

  // jobs, their counters, and a clear of the counters
  void'(post_of(KIND_SAMPLE, 300, PROFILE_SPREAD));
  void'(post_of(KIND_GREEDY, 40, PROFILE_SPREAD));
  env.run_batch();
  env.check_counters();

  // writes that post nothing leave the unit clocks stopped
  env.registers.write(TOPP_REG_DESC_TAIL, 32'(env.desc_tail));
  env.registers.write(TOPP_REG_CTRL, 32'd1);
  env.registers.write(TOPP_REG_IRQ_ENABLE, 32'(env.irq_enable));
  env.registers.write(TOPP_REG_COMP_HEAD, 32'(scoreboard.next_comp_index));
  env.registers.write(TOPP_REG_ERR_INFO, 32'd1);
  env.registers.write(TOPP_REG_DESC_TAIL, 32'(env.desc_size + 3));
  repeat (4) begin
    env.registers.check(TOPP_REG_STATUS, TOPP_STATUS_ASLEEP, 32'h0000_00f7);
    repeat (2) @(posedge env.axi.clk);
  end
  if (env.monitor.reads_outstanding() != 0)
    scoreboard.error("a write that posts nothing woke the block");

  env.registers.write(TOPP_REG_CTRL, 32'h0000_0003);
  env.registers.check(TOPP_REG_CTRL, 32'h0000_0001);
  env.registers.check(TOPP_REG_PERF_PASSES, 32'd0);
  env.registers.check(TOPP_REG_PERF_READ_BEATS, 32'd0);
  env.registers.check(TOPP_REG_PERF_WRITE_BEATS, 32'd0);
  env.registers.check(TOPP_REG_PERF_JOBS, 32'd0);
  scoreboard.clear_counters();
endtask

// RINGS
// A descriptor ring of three entries and a completion ring of four, filled
// in turn so that both wrap many times, then a completion ring held full:
// software moves COMP_HEAD one to three slots at a time, and while jobs
// wait the ring must hold exactly COMP_SIZE - 1 unread records.
task rings();
  int head;
  longint unsigned quiet;
  int written;
  env.registers.write(TOPP_REG_CTRL, 32'd0);
  env.desc_size = 3;
  env.comp_size = 4;
  env.configure();
  repeat (12) begin
    void'(env.post_item(clean_item(200)));
    void'(env.post_item(clean_item(40)));
    env.run_batch();
  end

  env.registers.write(TOPP_REG_CTRL, 32'd0);
  env.desc_size = 16;
  env.configure();
  repeat (11) void'(env.post_item(clean_item(100)));
  env.doorbell();
  head = 0;
  while (scoreboard.pending_jobs() > 0) begin
    // wait until no record has been written for 2,000 cycles
    quiet   = 0;
    written = scoreboard.completed_jobs;
    while (quiet < 2000 && scoreboard.pending_jobs() > 0) begin
      @(posedge env.axi.clk);
      quiet++;
      if (scoreboard.completed_jobs != written) begin
        written = scoreboard.completed_jobs;
        quiet   = 0;
      end
    end
    if (scoreboard.pending_jobs() == 0) break;
    if ((scoreboard.next_comp_index - head + env.comp_size) % env.comp_size != env.comp_size - 1) begin
      scoreboard.error($sformatf(
                       "dispatch stopped with COMP_HEAD %0d and COMP_TAIL %0d in a ring of %0d",
                       head,
                       scoreboard.next_comp_index,
                       env.comp_size
                       ));
    end
    env.registers.check(TOPP_REG_COMP_TAIL, 32'(scoreboard.next_comp_index), 32'h0000_ffff);
    env.registers.check(TOPP_REG_STATUS, 32'h0000_0001, 32'h0000_00f3);
    head = (head + env.rng.range(1, 3)) % env.comp_size;
    if ((scoreboard.next_comp_index - head + env.comp_size) % env.comp_size > env.comp_size - 1)
      head = scoreboard.next_comp_index;
    env.write_comp_head(head);
  end
  env.wait_jobs();
endtask
