// Top-level tests of the sampler, one task each, chosen by name.

class shr_topp_tests;

  shr_topp_env env;
  shr_topp_scoreboard scoreboard;

  // STANDARD JOB TARGETS
  localparam int STANDARD_LENGTH = 262144;
  localparam int STANDARD_TOP_P = 58982;
  localparam longint unsigned STANDARD_CYCLES = 70000;
  localparam real READ_RATE = 0.95;
  localparam real BYTES_MARGIN = 0.01;
  localparam int BATCH_JOBS = 64;
  localparam int BATCH_LENGTH = 32768;
  localparam real BATCH_JOB_CYCLES = 9000.0;
  localparam longint unsigned GREEDY_CYCLES = 17500;

  function new(shr_topp_env env);
    this.env   = env;
    scoreboard = env.scoreboard;
  endfunction

  task run(string name);
    env.start();
    env.reset();
    env.configure();
    case (name)
      "smoke", "random-start": smoke();
      "standard": standard();
      "batch": batch();
      "greedy": greedy();
      "lengths": lengths();
      "all-equal": all_equal();
      "zero-ties": zero_ties();
      "masks": masks();
      "one-finite": one_finite();
      "boundary-keys": boundary_keys();
      "scale-limits": scale_limits();
      "p-limits": p_limits();
      "draw-limits": draw_limits();
      "skips": skips();
      "interleaved": interleaved();
      "random-mix-1", "random-mix-2", "random-mix-3": random_mix(name == "random-mix-3");
      "validation": validation();
      "greedy-fields": greedy_fields();
      "read-errors": read_errors();
      "nonfinite": nonfinite();
      "no-finite": no_finite();
      "changed": changed();
      "fatal-descriptor": fatal_descriptor();
      "fatal-completion": fatal_completion();
      "reset": reset_traffic();
      "read-error-beats": read_error_beats();
      "nonfinite-next": nonfinite_next();
      "changed-cases": changed_cases();
      "fault-mix-1", "fault-mix-2", "fault-mix-3": fault_mix();
      "fatal-windows": fatal_windows();
      "halt-races": halt_races();
      "clear-races": clear_races();
      "doorbell-races": doorbell_races();
      "record-overlap": record_overlap();
      "reset-passes": reset_passes();
      "reset-writes": reset_writes();
      "registers": registers();
      "rings": rings();
      default: scoreboard.error($sformatf("no test named %s", name));
    endcase
    env.check_interrupts();
    env.finish();
  endtask

  // ITEMS
  function shr_topp_job_item item_of(topp_kind_e kind, int length, topp_profile_e profile);
    shr_topp_job_item item;
    item = new();
    item.c_length.constraint_mode(0);
    item.free_distributions();
    if (!item.randomize() with {
          kind == local:: kind;
          length == local:: length;
          profile == local:: profile;
        }) begin
      scoreboard.error("job item did not randomize");
    end
    return item;
  endfunction

  function shr_topp_job post_of(topp_kind_e kind, int length, topp_profile_e profile);
    return env.post_item(item_of(kind, length, profile));
  endfunction

  function shr_topp_job_item random_item();
    shr_topp_job_item item;
    item = new();
    if (!item.randomize()) scoreboard.error("job item did not randomize");
    return item;
  endfunction

  // Waits for a job's record, or reports that it never came.
  task wait_job(shr_topp_job job, int limit);
    int waited;
    waited = 0;
    while (!job.completed && waited < limit) begin
      @(posedge env.axi.clk);
      waited++;
    end
    if (!job.completed)
      scoreboard.error($sformatf("job %0d has no record after %0d cycles", job.number, limit));
  endtask

  // ROWS OF THE STANDARD JOBS
  // Logits spread evenly over 12 units with the largest in the last beat, so
  // that with u = 2^32 - 1 the sampled token lies in the last beat and pass 4
  // reads the whole row. The threshold bin then holds thousands of tokens.
  function shr_topp_row standard_row(int length);
    shr_topp_row row;
    row = env.new_row(length);
    for (int i = 0; i < length; i++) row.logits[i] = fp32_of(env.uniform(-12.0, 0.0));
    row.logits[length-1-env.rng.below(16)] = fp32_of(env.uniform(1.0, 2.0));
    return row;
  endfunction

  // The model must give all four passes, no skip and a token in the last beat.
  function void check_full_row(shr_topp_job job);
    topp_record_t expect_;
    expect_ = job.expect_;
    if (expect_.status != TOPP_OK || expect_.pass != 4 || expect_.skipped ||
        int'(expect_.token) / 16 != job.row_beats - 1) begin
      scoreboard.error($sformatf(
                       "test setup: job %0d gives status %h, pass %0d, skipped %0b, token %0d, not a full row",
                       job.number,
                       expect_.status,
                       expect_.pass,
                       expect_.skipped,
                       expect_.token
                       ));
    end
  endfunction

  // Bytes read against the sweeps a job needs and its descriptor.
  function void check_bytes(string what, longint unsigned bytes, longint unsigned expected);
    $display("%s: %0d bytes read, %0d in the passes run and the descriptors (target within %.0f%%)",
             what, bytes, expected, 100.0 * BYTES_MARGIN);
    if (bytes < expected || real'(bytes) > real'(expected) * (1.0 + BYTES_MARGIN)) begin
      scoreboard.error($sformatf("%s misses its read-bytes target", what));
    end
  endfunction

  // DATA TESTS
  task smoke();
    void'(post_of(KIND_SAMPLE, 100, PROFILE_SPREAD));
    void'(post_of(KIND_GREEDY, 37, PROFILE_PEAKED));
    void'(post_of(KIND_SAMPLE, 16, PROFILE_INTEGERS));
    env.run_batch();
    env.check_counters();
  endtask

  // The standard sample job, with its figures against the targets.
  task standard();
    shr_topp_job job;
    longint unsigned cycles;
    longint unsigned window;
    real rate;
    job = env.sample_job(
        standard_row(
            STANDARD_LENGTH
        ),
        FP32_LOG2E,
        STANDARD_TOP_P,
        FP32_DRAW_MAX,
        "standard sample job"
    );
    job.desc.irq = 1;
    void'(env.post(job));
    check_full_row(job);
    env.run_batch(200000);
    if (!job.completed) return;

    cycles = job.record_cycle - job.doorbell_cycle;
    $display("standard: doorbell to completion record %0d cycles (target at most %0d)", cycles,
             STANDARD_CYCLES);
    if (cycles > STANDARD_CYCLES) scoreboard.error("standard job misses its cycle target");

    window = job.last_logits_beat - job.first_logits_beat + 1;
    rate   = real'(job.logits_beats) / real'(window);
    $display(
        "standard: valid read beats on %.2f%% of %0d cycles from the first logits beat to the last (target at least %.0f%%)",
        100.0 * rate, window, 100.0 * READ_RATE);
    if (rate < READ_RATE) scoreboard.error("standard job misses its read-beat target");

    // Each sweep's span, which the power figures weight their windows by
    for (int sweep = 1; sweep <= 4; sweep++) begin
      window = job.sweep_last_beat[sweep] - job.sweep_first_beat[sweep] + 1;
      $display(
          "standard: pass-%0d read beats on %.2f%% of %0d cycles from its first beat to its last",
          sweep, 100.0 * real'(job.sweep_received[sweep]) / real'(window), window);
    end

    check_bytes("standard", scoreboard.bytes_read, 4 * 64 * longint'(job.row_beats) + 64);
    $display("standard: %0d bytes written, %0d in records (target exactly 64)",
             scoreboard.bytes_written, scoreboard.record_bytes);
    if (scoreboard.bytes_written != 64)
      scoreboard.error("standard job writes other than its record");
    env.check_counters();
  endtask

  // 64 top-p rows posted together, c and p changing between them.
  task batch();
    shr_topp_job jobs[$];
    longint unsigned cycles;
    longint unsigned expected;
    real per_job;
    env.poll_status = 1;
    expected = 0;
    for (int index = 0; index < BATCH_JOBS; index++) begin
      shr_topp_job job;
      logic [31:0] scale;
      scale = fp32_of(1.4426950408889634 / env.uniform(0.8, 1.25));
      job = env.sample_job(
          standard_row(
              BATCH_LENGTH
          ),
          scale,
          env.rng.range(
              39322, 64225
          ),
          FP32_DRAW_MAX,
          $sformatf(
              "batch row %0d", index)
      );
      void'(env.post(job));
      check_full_row(job);
      jobs.push_back(job);
      expected += 4 * 64 * longint'(job.row_beats) + 64;
    end
    env.run_batch(1000000);
    $display("batch: STATUS.IN_FLIGHT read %0d at most", env.most_in_flight);
    if (env.most_in_flight != TOPP_JOBS) begin
      scoreboard.error(
          $sformatf("STATUS.IN_FLIGHT never read %0d (at most %0d)", TOPP_JOBS, env.most_in_flight
          ));
    end
    if (!jobs[BATCH_JOBS-1].completed) return;
    cycles  = jobs[BATCH_JOBS-1].record_cycle - jobs[0].doorbell_cycle;
    per_job = real'(cycles) / real'(BATCH_JOBS);
    $display(
        "batch: %0d jobs of %0d logits in %0d cycles from the doorbell to the last record, %.1f cycles a job (target at most %.0f)",
        BATCH_JOBS, BATCH_LENGTH, cycles, per_job, BATCH_JOB_CYCLES);
    if (per_job > BATCH_JOB_CYCLES) scoreboard.error("batch misses its cycles-a-job target");
    check_bytes("batch", scoreboard.bytes_read, expected);
    if (scoreboard.bytes_written != 64 * BATCH_JOBS)
      scoreboard.error("batch writes other than its records");
    env.check_counters();
  endtask

  // A greedy job over the longest row.
  task greedy();
    shr_topp_job job;
    longint unsigned cycles;
    job = env.greedy_job(standard_row(STANDARD_LENGTH), "greedy job of the longest row");
    void'(env.post(job));
    env.run_batch(100000);
    if (!job.completed) return;
    cycles = job.record_cycle - job.doorbell_cycle;
    $display("greedy: doorbell to completion record %0d cycles (target at most %0d)", cycles,
             GREEDY_CYCLES);
    if (cycles > GREEDY_CYCLES) scoreboard.error("greedy job misses its cycle target");
    check_bytes("greedy", scoreboard.bytes_read, 64 * longint'(job.row_beats) + 64);
    env.check_counters();
  endtask

  // Rows of 1, 15, 16 and 17 logits, of the longest length, and one that
  // ends exactly at 2^40, each in both kinds.
  task lengths();
    int short_lengths[8] = '{1, 15, 16, 17, 2, 31, 32, 33};
    shr_topp_job job;
    shr_topp_row row;
    foreach (short_lengths[i]) begin
      void'(post_of(KIND_SAMPLE, short_lengths[i], PROFILE_SPREAD));
      void'(post_of(KIND_GREEDY, short_lengths[i], PROFILE_PEAKED));
    end
    env.run_batch();

    // one-beat rows back to back, most of them skipping pass 3
    for (int length = 1; length <= 16; length++)
      void'(post_of(KIND_SAMPLE, length, PROFILE_PEAKED));
    env.run_batch();

    row = env.new_row(32);
    env.fill_row(row, PROFILE_SPREAD);
    job = env.make_job(
        TOPP_OP_SAMPLE,
        row,
        FP32_LOG2E,
        60000,
        32'(env.rng.next()),
        "row ending at 2^40",
        TOPP_ADDR_LIMIT - 128
    );
    void'(env.post(job));
    void'(post_of(KIND_SAMPLE, TOPP_V_MAX, PROFILE_SPREAD));
    void'(post_of(KIND_GREEDY, TOPP_V_MAX, PROFILE_WIDE));
    env.run_batch();
    env.check_counters();
  endtask

  // Every logit equal: key 0 everywhere, the whole row in the nucleus.
  task all_equal();
    int sizes[4] = '{16, 1000, 5000, 1};
    foreach (sizes[i]) begin
      void'(post_of(KIND_SAMPLE, sizes[i], PROFILE_EQUAL));
      void'(post_of(KIND_SAMPLE, sizes[i], PROFILE_EQUAL));
      void'(post_of(KIND_GREEDY, sizes[i], PROFILE_EQUAL));
    end
    env.run_batch();
  endtask

  // Ties at the maximum of -0, +0 and subnormals, which all compare equal.
  task zero_ties();
    logic [31:0] maxima[4][2] = '{
        '{32'h8000_0000, 32'h0000_0000},
        '{32'h0000_0000, 32'h8000_0000},
        '{32'h8000_1234, 32'h0000_0000},
        '{32'h0012_3456, 32'h8000_0000}
    };
    foreach (maxima[i]) begin
      for (int greedy_kind = 0; greedy_kind < 2; greedy_kind++) begin
        shr_topp_row row;
        shr_topp_job job;
        row = env.new_row(40);
        for (int index = 0; index < 40; index++)
        row.logits[index] = fp32_of(env.uniform(-8.0, -0.5));
        row.logits[0] = maxima[i][0];
        row.logits[3] = maxima[i][1];
        if (i == 3) row.logits[37] = 32'h0000_0001;
        if (greedy_kind != 0) job = env.greedy_job(row, $sformatf("zero tie %0d", i));
        else
          job = env.sample_job(
              row, FP32_LOG2E, 65536, 32'(env.rng.next()), $sformatf("zero tie %0d", i)
          );
        void'(env.post(job));
      end
    end

    // a positive subnormal as the largest logit gives m = +0
    begin
      shr_topp_row row;
      row = env.new_row(20);
      for (int index = 0; index < 20; index++) row.logits[index] = fp32_of(env.uniform(-3.0, -1.0));
      row.logits[9] = 32'h0000_0042;
      void'(env.post(
          env.sample_job(row, FP32_LOG2E, 50000, 32'(env.rng.next()), "subnormal maximum")
      ));
    end
    repeat (6) void'(post_of(KIND_SAMPLE, env.rng.range(1, 600), PROFILE_ZERO_TIES));
    repeat (2) void'(post_of(KIND_GREEDY, env.rng.range(1, 600), PROFILE_ZERO_TIES));
    env.run_batch();
  endtask

  // Tokens masked by -inf, with NaN and +inf in the ignored lanes of every last beat.
  task masks();
    repeat (10) void'(post_of(KIND_SAMPLE, env.rng.range(1, 3000), PROFILE_MASKED));
    repeat (3) void'(post_of(KIND_GREEDY, env.rng.range(1, 3000), PROFILE_MASKED));
    env.run_batch();
  endtask

  // One finite logit among -inf: a nucleus of one token and a skip.
  task one_finite();
    int sizes[5] = '{1, 16, 17, 700, 4096};
    foreach (sizes[i]) begin
      void'(post_of(KIND_SAMPLE, sizes[i], PROFILE_ONE_FINITE));
      void'(post_of(KIND_GREEDY, sizes[i], PROFILE_ONE_FINITE));
    end
    env.run_batch();
  endtask

  // k* on the last key of its coarse bin, taken by a group of equal keys, and
  // a difference d that falls below the smallest normal and is flushed.
  task boundary_keys();
    for (int group = 1; group <= 3; group++) begin
      shr_topp_row row;
      row = env.new_row(64);
      foreach (row.logits[i]) row.logits[i] = FP32_NEG_INF;
      row.logits[env.rng.below(64)] = 32'h0000_0000;
      for (int member = 0; member < group; member++) begin
        int index;
        do index = env.rng.below(64); while (row.logits[index] != FP32_NEG_INF);
        row.logits[index] = fp32_of(-0.1725);  // key 127
      end
      void'(env.post(
          env.sample_job(
              row,
              FP32_LOG2E,
              65536,
              32'(env.rng.next()),
              $sformatf(
                  "%0d equal keys at the last key of bin 0", group))
      ));
    end
    begin
      shr_topp_row row;
      row = env.new_row(16);
      foreach (row.logits[i]) row.logits[i] = FP32_NEG_INF;
      row.logits[3] = 32'h00c0_0000;
      row.logits[9] = 32'h00a0_0000;
      void'(env.post(
          env.sample_job(
              row, FP32_LOG2E, 40000, 32'(env.rng.next()), "difference below the smallest normal")
      ));
    end
    env.run_batch();
  endtask

  // c near the smallest normal, where every key is 0, and near the largest,
  // where every token below m is excluded. Also logits near the FP32 limits.
  task scale_limits();
    logic [31:0] scales[6] = '{
        FP32_SMALLEST_NORMAL,
        32'h0080_0001,
        32'h0100_0000,
        FP32_LARGEST,
        32'h7f00_0000,
        32'h4b00_0000
    };
    topp_profile_e profiles[3] = '{PROFILE_SPREAD, PROFILE_SPECIAL, PROFILE_NARROW};
    foreach (scales[i]) begin
      foreach (profiles[j]) begin
        shr_topp_row row;
        row = env.new_row(env.rng.range(1, 1200));
        env.fill_row(row, profiles[j]);
        void'(env.post(
            env.sample_job(
                row,
                scales[i],
                env.rng.range(
                    1, 65536
                ),
                32'(env.rng.next()),
                $sformatf(
                    "scale %h, %s", scales[i], profiles[j].name()))
        ));
      end
    end
    repeat (4) begin
      shr_topp_row row;
      row = env.new_row(env.rng.range(1, 2000));
      env.fill_row(row, PROFILE_SPECIAL);
      void'(env.post(
          env.sample_job(
              row,
              FP32_LOG2E,
              env.rng.range(
                  30000, 65536
              ),
              32'(env.rng.next()),
              "logits near the FP32 limits")
      ));
    end
    env.run_batch();
  endtask

  // p of 1 and of 65,536 over several profiles.
  task p_limits();
    int limits[2] = '{1, 65536};
    topp_profile_e profiles[5] = '{
        PROFILE_SPREAD,
        PROFILE_PEAKED,
        PROFILE_INTEGERS,
        PROFILE_WIDE,
        PROFILE_NARROW
    };
    foreach (limits[i]) begin
      foreach (profiles[j]) begin
        shr_topp_row row;
        row = env.new_row(env.rng.range(1, 2500));
        env.fill_row(row, profiles[j]);
        void'(env.post(
            env.sample_job(
                row,
                env.scale_of(
                    SCALE_RANDOM
                ),
                limits[i],
                32'(env.rng.next()),
                $sformatf(
                    "p %0d, %s", limits[i], profiles[j].name()))
        ));
      end
    end
    env.run_batch();
  endtask

  // u of 0 and of 2^32 - 1 over several profiles.
  task draw_limits();
    logic [31:0] draws[2] = '{32'd0, FP32_DRAW_MAX};
    topp_profile_e profiles[5] = '{
        PROFILE_SPREAD,
        PROFILE_PEAKED,
        PROFILE_INTEGERS,
        PROFILE_MASKED,
        PROFILE_EQUAL
    };
    foreach (draws[i]) begin
      foreach (profiles[j]) begin
        shr_topp_row row;
        row = env.new_row(env.rng.range(1, 2500));
        env.fill_row(row, profiles[j]);
        void'(env.post(
            env.sample_job(
                row,
                env.scale_of(
                    SCALE_RANDOM
                ),
                env.rng.range(
                    20000, 65536
                ),
                draws[i],
                $sformatf(
                    "u %h, %s", draws[i], profiles[j].name()))
        ));
      end
    end
    env.run_batch();
  endtask

  // A row whose threshold bin holds one token: one logit at 0 and the rest
  // 20 to 30 below it, so that its key-0 bin is the nucleus.
  function shr_topp_row skip_row(int length, int dominant);
    shr_topp_row row;
    row = env.new_row(length);
    for (int i = 0; i < length; i++) row.logits[i] = fp32_of(env.uniform(-30.0, -20.0));
    row.logits[dominant] = 32'h0000_0000;
    return row;
  endfunction

  // Skips on a long row, where the pass-4 sweep must not begin, and on short
  // rows, where it has begun and is cut. Bytes read are checked.
  task skips();
    shr_topp_job job;
    longint unsigned bytes_before;
    int middle;

    job = env.sample_job(
        skip_row(
            TOPP_V_MAX, TOPP_V_MAX - 1 - env.rng.below(16)
        ),
        FP32_LOG2E,
        58982,
        FP32_DRAW_MAX,
        "long row with a skip, token in the last beat"
    );
    void'(env.post(job));
    if (!job.expect_.skipped || int'(job.expect_.token) / 16 != job.row_beats - 1)
      scoreboard.error("test setup: the long row does not skip with its token in the last beat");
    env.run_batch(200000);
    check_bytes("skips: long row", scoreboard.bytes_read, 3 * 64 * longint'(job.row_beats) + 64);
    $display("skips: long row read %0d beats in sweep 3 and %0d in sweep 4", job.sweep_beats[3],
             job.sweep_beats[4]);

    // the token in mid-row ends the sampling sweep there
    bytes_before = scoreboard.bytes_read;
    middle = 40000 + env.rng.below(1000);
    job = env.sample_job(
        skip_row(
            100000, middle
        ),
        FP32_LOG2E,
        30000,
        32'(env.rng.next()),
        "long row with a skip, token in mid-row"
    );
    void'(env.post(job));
    if (!job.expect_.skipped) scoreboard.error("test setup: the mid-row case does not skip");
    env.run_batch(200000);
    $display(
        "skips: mid-row token %0d, %0d bytes read, %0d in two sweeps, the sampling sweep to the token and the descriptor",
        job.expect_.token, scoreboard.bytes_read - bytes_before,
        2 * 64 * longint'(job.row_beats) + 64 * (longint'(job.expect_.token) / 16 + 1) + 64);
    if (job.sweep_beats[4] != 0) begin
      scoreboard.error($sformatf(
                       "mid-row skip read %0d beats of the discarded sweep 4", job.sweep_beats[4]));
    end

    // short rows back to back
    for (int length = 1; length <= 300; length += env.rng.range(1, 40)) begin
      job = env.sample_job(
          skip_row(
              length, env.rng.below(length)
          ),
          fp32_of(
              1.4426950408889634 / env.uniform(0.25, 1.0)
          ),
          env.rng.range(
              1, 60000
          ),
          32'(env.rng.next()),
          $sformatf(
              "short row of %0d with a skip", length)
      );
      void'(env.post(job));
      if (!job.expect_.skipped) scoreboard.error("test setup: a short row does not skip");
    end
    bytes_before = scoreboard.bytes_read;
    env.run_batch();
    $display("skips: %0d bytes read for the short rows", scoreboard.bytes_read - bytes_before);
    env.check_counters();
  endtask

  // Greedy and top-p jobs alternating, with V, c and p changing.
  task interleaved();
    for (int batch = 0; batch < 2; batch++) begin
      for (int index = 0; index < 12; index++) begin
        shr_topp_job_item item;
        item = new();
        item.free_distributions();
        if (!item.randomize() with {
              kind == (index % 2 == 0 ? KIND_GREEDY : KIND_SAMPLE);
              length inside {[1 : 3000]};
              profile inside {PROFILE_SPREAD, PROFILE_PEAKED, PROFILE_NARROW, PROFILE_INTEGERS};
              scale_class == SCALE_RANDOM;
              top_p inside {[100 : 65536]};
            }) begin
          scoreboard.error("job item did not randomize");
        end
        void'(env.post_item(item));
      end
      env.run_batch();
    end
    env.check_counters();
  endtask

  // Random jobs in random batches under backpressure on every channel, with
  // descriptor and logits beats interleaved. Mix 3 adds faults of every kind.
  task random_mix(bit with_faults);
    localparam int JOBS = 100;
    int jobs;
    env.axi_memory.backpressure = 1;
    env.axi_memory.interleave = 1;
    env.axi_memory.reorder = 1;
    foreach (env.axi_memory.stall_percent[i])
      env.axi_memory.stall_percent[i] = env.rng.range(5, 40);
    env.poll_status = 1;
    jobs = 0;
    while (jobs < JOBS) begin
      int batch;
      batch = env.rng.chance(50) ? env.rng.range(6, 10) : env.rng.range(1, 4);
      repeat (batch) begin
        shr_topp_job_item item;
        bit done;
        item = new();
        if (with_faults) begin
          item.c_fault.constraint_mode(0);
          item.c_late.constraint_mode(0);
          done = item.randomize() with {
            fault dist {
              FAULT_NONE := 5,
              [FAULT_VALIDATION : FAULT_CHANGED] := 5
            };
            late_error dist {
              0 := 4,
              1 := 1
            };
          };
        end else begin
          done = item.randomize();
        end
        if (!done) scoreboard.error("job item did not randomize");
        void'(env.post_item(item));
        jobs++;
      end
      env.run_batch();
    end
    env.check_counters();
  endtask

  `include "shr_topp_tests_errors.svh"
  `include "shr_topp_tests_system.svh"
  `include "shr_topp_tests_reset.svh"

endclass
