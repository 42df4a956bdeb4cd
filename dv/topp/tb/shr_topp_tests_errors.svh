// Validation, read-error, logit-error and fatal tests of the sampler, included in shr_topp_tests.

function shr_topp_job_item fault_item(topp_fault_e fault, int pass, bit decerr, int low, int high);
  shr_topp_job_item item;
  item = new();
  item.c_fault.constraint_mode(0);
  item.c_length.constraint_mode(0);
  item.free_distributions();
  if (!item.randomize() with {
        fault == local:: fault;
        fault_pass == local:: pass;
        decerr == local:: decerr;
        length inside {[low : high]};
        kind == (pass == 1 && fault == FAULT_READ && decerr ? KIND_GREEDY : KIND_SAMPLE);
        profile inside {PROFILE_SPREAD, PROFILE_PEAKED, PROFILE_INTEGERS, PROFILE_WIDE};
        top_p inside {[32768 : 65536]};
      }) begin
    scoreboard.error("job item did not randomize");
  end
  return item;
endfunction

function shr_topp_job_item clean_item(int high);
  shr_topp_job_item item;
  item = new();
  item.c_length_dist.constraint_mode(0);
  if (!item.randomize() with {length <= high;}) scoreboard.error("job item did not randomize");
  return item;
endfunction

// CAPTURE REGISTERS
// The first failing response since the last clear, then a clear. The job
// field is undefined for descriptor reads and completion writes.
task check_capture(bit write, logic [1:0] resp, int job_tag, int source, longint unsigned addr);
  logic [31:0] expected;
  expected = 32'h1 | (32'(write) << 1) | (32'(resp) << 2) | (32'(job_tag) << 4) |
      (32'(source) << 8);
  env.registers.check(TOPP_REG_ERR_INFO, expected,
                      source == TOPP_SOURCE_LOGITS ? 32'h0000_0f3f : 32'h0000_0f0f);
  env.registers.check(TOPP_REG_ERR_ADDR_LO, 32'(addr));
  env.registers.check(TOPP_REG_ERR_ADDR_HI, 32'(addr >> 32), 32'h0000_00ff);
  env.registers.write(TOPP_REG_ERR_INFO, 32'd0);
  env.registers.check(TOPP_REG_ERR_INFO, 32'd0, 32'h0000_0001);
endtask

// Address of the burst that holds a beat of a sweep.
function longint unsigned burst_of(shr_topp_job job, int beat);
  longint unsigned addr;
  addr = (job.row_addr + 64 * longint'(beat)) & ~64'd511;
  return addr < job.row_addr ? job.row_addr : addr;
endfunction

task check_read_capture(shr_topp_job job);
  check_capture(0, job.error_resp, job.tag, TOPP_SOURCE_LOGITS, burst_of(job, job.error_beat));
endtask

// VALIDATION
// Every rule twice between clean jobs, the first failing rule when two
// fail, and the edge values that pass. No failing job reads anything.
task validation();
  shr_topp_job job;
  shr_topp_row row;
  for (int round = 0; round < 2; round++) begin
    for (int rule = 1; rule <= 6; rule++) begin
      shr_topp_job_item item;
      void'(env.post_item(clean_item(300)));
      item = new();
      item.c_fault.constraint_mode(0);
      item.c_length_dist.constraint_mode(0);
      item.c_kind_dist.constraint_mode(0);
      if (!item.randomize() with {
            fault == FAULT_VALIDATION;
            bad_rule == local:: rule;
            length <= 2000;
          }) begin
        scoreboard.error("job item did not randomize");
      end
      void'(env.post_item(item));
    end
    env.run_batch();
  end

  // two rules broken, the earlier decides
  for (int pair = 0; pair < 5; pair++) begin
    row = env.new_row(env.rng.range(20, 400));
    env.fill_row(row, PROFILE_SPREAD);
    job = env.sample_job(
        row,
        FP32_LOG2E,
        50000,
        32'(env.rng.next()),
        $sformatf(
            "validation rules %0d and %0d broken", pair + 1, pair + 2)
    );
    case (pair)
      0: begin
        job.desc.opcode = 4'd7;
        job.desc.length = 19'd0;
      end
      1: begin
        job.desc.length = 19'(TOPP_V_MAX + 1);
        job.desc.row = job.desc.row + 40'd4;
      end
      2: job.desc.row = 40'(TOPP_ADDR_LIMIT - 60);
      3: begin
        job.desc.row   = 40'(TOPP_ADDR_LIMIT - 64);
        job.desc.scale = 32'h0000_0000;
      end
      default: begin
        job.desc.scale = FP32_NAN;
        job.desc.top_p = 17'd0;
      end
    endcase
    void'(env.post(job));
  end
  env.run_batch();

  // values at the edges that pass
  begin
    logic [31:0] scales[3] = '{FP32_SMALLEST_NORMAL, FP32_LARGEST, FP32_LOG2E};
    int tops[3] = '{1, 65536, 32768};
    foreach (scales[i]) begin
      row = env.new_row(env.rng.range(1, 300));
      env.fill_row(row, PROFILE_PEAKED);
      void'(env.post(
          env.sample_job(
              row,
              scales[i],
              tops[i],
              32'(env.rng.next()),
              $sformatf(
                  "edge values c %h, p %0d", scales[i], tops[i]))
      ));
    end
  end
  env.run_batch();
  env.registers.check(TOPP_REG_ERR_INFO, 32'd0, 32'h0000_0001);
  env.check_counters();
endtask

// GREEDY FIELDS
// A greedy job ignores c, p and u: out-of-range values succeed, while a
// top-p job with the same field fails validation.
task greedy_fields();
  logic [31:0] scales[8] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'hbf80_0000,
      FP32_POS_INF,
      FP32_NEG_INF,
      FP32_NAN,
      32'hffc0_0000
  };
  int tops[3] = '{0, 65537, 131071};
  foreach (scales[i]) begin
    shr_topp_row row;
    shr_topp_job job;
    row = env.new_row(env.rng.range(1, 500));
    env.fill_row(row, PROFILE_SPREAD);
    job = env.greedy_job(row, $sformatf("greedy with c %h", scales[i]));
    job.desc.scale = scales[i];
    job.desc.top_p = 17'(env.rng.range(1, 65536));
    void'(env.post(job));
    row = env.new_row(env.rng.range(1, 500));
    env.fill_row(row, PROFILE_SPREAD);
    void'(env.post(
        env.sample_job(
            row, scales[i], 40000, 32'(env.rng.next()), $sformatf("top-p with c %h", scales[i]))
    ));
  end
  foreach (tops[i]) begin
    shr_topp_row row;
    shr_topp_job job;
    row = env.new_row(env.rng.range(1, 500));
    env.fill_row(row, PROFILE_PEAKED);
    job = env.greedy_job(row, $sformatf("greedy with p %0d", tops[i]));
    job.desc.scale = FP32_LOG2E;
    job.desc.top_p = 17'(tops[i]);
    void'(env.post(job));
    row = env.new_row(env.rng.range(1, 500));
    env.fill_row(row, PROFILE_PEAKED);
    void'(env.post(
        env.sample_job(
            row, FP32_LOG2E, tops[i], 32'(env.rng.next()), $sformatf("top-p with p %0d", tops[i]))
    ));
  end
  env.run_batch();
endtask

// READ ERRORS
// SLVERR and DECERR in each pass, each between clean jobs, so that the job
// after a cut in mid pass 2 or 3 starts from clean state. The capture
// registers are checked after each batch.
task read_errors();
  for (int pass = 1; pass <= 4; pass++) begin
    for (int decerr = 0; decerr < 2; decerr++) begin
      shr_topp_job failing;
      void'(env.post_item(clean_item(500)));
      failing = env.post_item(fault_item(FAULT_READ, pass, decerr, 200, 3000));
      void'(env.post_item(clean_item(2000)));
      env.run_batch();
      check_read_capture(failing);
    end
  end

  // errors that are never judged: past the sampled token, and in the sweep
  // discarded after a skip
  for (int decerr = 0; decerr < 2; decerr++) begin
    shr_topp_row row;
    shr_topp_job job;
    topp_record_t clean;
    int token_beat;
    row = env.new_row(env.rng.range(600, 2000));
    env.fill_row(row, PROFILE_SPREAD);
    job = env.sample_job(row, FP32_LOG2E, 65536, 32'd0, "read error past the sampled token");
    clean = env.model.predict(job.desc, 0, row);
    token_beat = int'(clean.token) / 16;
    if (clean.skipped || token_beat + 1 >= job.row_beats) begin
      scoreboard.error("test setup: no beat past the sampled token");
    end else begin
      env.fail_beat(job, 4, env.rng.range(token_beat + 1, job.row_beats - 1),
                    decerr ? 2'b11 : 2'b10);
    end
    void'(env.post(job));
    job = env.sample_job(
        skip_row(
            env.rng.range(1, 40), 0
        ),
        FP32_LOG2E,
        40000,
        32'(env.rng.next()),
        "read error in the sweep discarded after a skip"
    );
    env.fail_beat(job, 4, env.rng.below(job.row_beats), decerr ? 2'b11 : 2'b10);
    void'(env.post(job));
  end
  env.run_batch();
  foreach (scoreboard.jobs[i]) begin
    if (scoreboard.jobs[i].expect_.status != TOPP_OK && scoreboard.jobs[i].label != "") begin
      scoreboard.error($sformatf(
                       "test setup: job %0d (%s) fails in the model",
                       scoreboard.jobs[i].number,
                       scoreboard.jobs[i].label
                       ));
    end
  end
  env.registers.write(TOPP_REG_ERR_INFO, 32'd0);
  env.check_counters();
endtask

// NaN or +inf in pass 1 at the first, a middle and the last valid lane,
// each job followed by a clean one.
task nonfinite();
  logic [31:0] values[3] = '{FP32_POS_INF, FP32_NAN, 32'hffc0_0001};
  foreach (values[i]) begin
    for (int position = 0; position < 3; position++) begin
      for (int greedy_kind = 0; greedy_kind < 2; greedy_kind++) begin
        shr_topp_row row;
        shr_topp_job job;
        int length;
        int index;
        length = env.rng.range(20, 1500);
        row = env.new_row(length);
        env.fill_row(row, PROFILE_SPREAD);
        index = position == 0 ? 0 : position == 1 ? env.rng.range(1, length - 2) : length - 1;
        row.logits[index] = values[i];
        if (greedy_kind != 0) job = env.greedy_job(row, $sformatf("%h at %0d", values[i], index));
        else
          job = env.sample_job(
              row, FP32_LOG2E, 60000, 32'(env.rng.next()), $sformatf("%h at %0d", values[i], index)
          );
        void'(env.post(job));
        if (job.expect_.status != TOPP_NONFINITE)
          scoreboard.error("test setup: the model does not give NONFINITE");
      end
    end
    void'(env.post_item(clean_item(800)));
    env.run_batch();
  end
endtask

// Rows with no finite logit, each followed by clean jobs that must run.
task no_finite();
  int sizes[4] = '{1, 16, 17, 1000};
  foreach (sizes[i]) begin
    for (int greedy_kind = 0; greedy_kind < 2; greedy_kind++) begin
      shr_topp_row row;
      shr_topp_job job;
      row = env.new_row(sizes[i]);
      for (int index = 0; index < sizes[i]; index++) row.logits[index] = FP32_NEG_INF;
      if (greedy_kind != 0)
        job = env.greedy_job(row, $sformatf("no finite logit, V %0d", sizes[i]));
      else
        job = env.sample_job(
            row,
            FP32_LOG2E,
            60000,
            32'(env.rng.next()),
            $sformatf(
                "no finite logit, V %0d", sizes[i])
        );
      void'(env.post(job));
      if (job.expect_.status != TOPP_NO_FINITE)
        scoreboard.error("test setup: the model does not give NO_FINITE");
    end
    void'(env.post_item(clean_item(600)));
  end
  env.run_batch();
  repeat (5) void'(env.post_item(fault_item(FAULT_NO_FINITE, 1, 0, 1, 3000)));
  void'(env.post_item(clean_item(600)));
  env.run_batch();
endtask

// Logits changed in each later pass: a value above m, a NaN, +inf, and a
// sweep of -inf only, which ends pass 2 with Z = 0, pass 3 short of the
// target and pass 4 with no token. Each job is followed by a clean one.
task changed();
  topp_change_e change;
  for (int pass = 2; pass <= 4; pass++) begin
    change = change.first();
    repeat (change.num()) begin
      shr_topp_job_item item;
      shr_topp_job job;
      item = new();
      item.c_fault.constraint_mode(0);
      item.c_length.constraint_mode(0);
      item.free_distributions();
      if (!item.randomize() with {
            kind == KIND_SAMPLE;
            fault == FAULT_CHANGED;
            fault_pass == local:: pass;
            change == local:: change;
            scale_class inside {SCALE_UNIT, SCALE_RANDOM};
            length inside {[200 : 2500]};
            profile inside {PROFILE_SPREAD, PROFILE_PEAKED, PROFILE_NARROW};
            top_p inside {[45000 : 65536]};
          }) begin
        scoreboard.error("job item did not randomize");
      end
      job = env.post_item(item);
      if (job.expect_.pass != 3'(pass)) begin
        scoreboard.error($sformatf(
                         "test setup: the model ends job %0d in pass %0d, meant %0d (%s)",
                         job.number,
                         job.expect_.pass,
                         pass,
                         job.describe()
                         ));
      end
      void'(env.post_item(clean_item(1000)));
      change = change.next();
    end
    env.run_batch();
  end
endtask

// FATAL ERRORS
// Waits for the halt: ENABLE clear, HALTED and FATAL set, FATAL_INFO.
task check_halt(int index, bit completion, int head);
  int waited;
  logic [31:0] status;
  waited = 0;
  do begin
    env.registers.read(TOPP_REG_STATUS, status);
    waited++;
  end while (!status[1] && waited < 2000);
  if (!status[1]) scoreboard.error("the block did not halt");
  if (env.monitor.reads_on(TOPP_ID_DESCRIPTOR) != 0)
    scoreboard.error("halted with a descriptor read outstanding");
  env.registers.check(TOPP_REG_CTRL, 32'd0, 32'h0000_0001);
  env.registers.check(TOPP_REG_IRQ_STATUS, 32'(TOPP_IRQ_FATAL), 32'(TOPP_IRQ_FATAL));
  env.registers.check(TOPP_REG_FATAL_INFO, (32'(completion) << 16) | 32'(index));
  env.registers.check(TOPP_REG_DESC_HEAD, 32'(head), 32'h0000_ffff);

  // the interrupt follows once FATAL is enabled, and clears with it
  env.monitor.irq_enable = 3'b111;
  scoreboard.irq_expected |= TOPP_IRQ_FATAL;
  env.registers.write(TOPP_REG_IRQ_ENABLE, 32'h7);
  repeat (8) @(posedge env.axi.clk);
  if (env.apb.irq !== 1'b1) scoreboard.error("no interrupt for a halt");
  env.check_interrupts();
  env.monitor.irq_enable = env.irq_enable;
  env.registers.write(TOPP_REG_IRQ_ENABLE, 32'(env.irq_enable));
endtask

// Fetching resumes at DESC_HEAD once FATAL is clear and ENABLE is written.
task restart(int head);
  scoreboard.rewind_descriptors(head, env.rung_tail);
  env.registers.write(TOPP_REG_ERR_INFO, 32'd0);
  env.registers.write(TOPP_REG_CTRL, 32'd1);
  env.registers.check(TOPP_REG_STATUS, 32'd0, TOPP_STATUS_HALTED);
endtask

// A descriptor read error while an earlier job runs: that job completes,
// the block halts at the failing descriptor, and runs it after a restart.
task fatal_descriptor();
  for (int decerr = 0; decerr < 2; decerr++) begin
    shr_topp_job running;
    shr_topp_job failing;
    int waited;
    running = env.post_item(fault_item(FAULT_NONE, 1, 0, 8000, 12000));
    env.doorbell();
    waited = 0;
    while (running.logits_beats == 0 && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    failing = env.post_item(clean_item(500));
    void'(env.post_item(clean_item(500)));
    env.fail_descriptor(failing, decerr ? 2'b11 : 2'b10);
    env.doorbell();
    wait_job(running, 100000);
    check_halt(failing.desc_index, 0, failing.desc_index);
    check_capture(0, decerr ? 2'b11 : 2'b10, 0, TOPP_SOURCE_DESCRIPTOR, failing.desc_addr);
    if (failing.first_read_cycle != 0)
      scoreboard.error("the failing descriptor's job read its row");
    env.memory.read_errors.delete();
    restart(failing.desc_index);
    env.wait_jobs();
    void'(env.post_item(clean_item(500)));
    env.run_batch();
  end
endtask

// A completion write error, DECERR then SLVERR: the jobs in the job table
// finish, then the block halts; it restarts at the first descriptor not taken.
task fatal_completion();
  for (int decerr = 1; decerr >= 0; decerr--) begin
    shr_topp_job failing;
    logic [31:0] head;
    scoreboard.fatal_seen = 0;
    void'(env.post_item(clean_item(300)));
    failing = env.post_item(clean_item(800));
    repeat (6) void'(env.post_item(clean_item(800)));
    env.fail_record((scoreboard.next_comp_index + 1) % env.comp_size, decerr ? 2'b11 : 2'b10);
    env.doorbell();
    wait_job(failing, 100000);
    repeat (3000) @(posedge env.axi.clk);
    env.registers.read(TOPP_REG_DESC_HEAD, head);
    check_halt(failing.comp_index, 1, int'(head[15:0]));

    // jobs taken before the halt have their records, the rest wait for the restart
    if (int'(head[15:0]) <= failing.desc_index) begin
      scoreboard.error($sformatf(
                       "DESC_HEAD %0d at or before the failing job's descriptor %0d",
                       head[15:0],
                       failing.desc_index
                       ));
    end
    foreach (scoreboard.jobs[i]) begin
      shr_topp_job job;
      job = scoreboard.jobs[i];
      if (job.completed != (job.desc_index < int'(head[15:0]))) begin
        scoreboard.error($sformatf(
                         "job %0d at descriptor %0d %s its record with DESC_HEAD %0d",
                         job.number,
                         job.desc_index,
                         job.completed ? "has" : "lacks",
                         head[15:0]
                         ));
      end
    end
    check_capture(1, decerr ? 2'b11 : 2'b10, 0, TOPP_SOURCE_COMPLETION,
                  env.comp_base + 64 * failing.comp_index);
    if (!scoreboard.fatal_seen) scoreboard.error("no completion write failed");
    env.memory.write_errors.delete();
    restart(int'(head[15:0]));
    env.wait_jobs();
    void'(env.post_item(clean_item(800)));
    env.run_batch();
  end
endtask
