// Top-level tests of the quantizer, one task each, chosen by name.

class shr_kvq_tests;

  shr_kvq_env env;
  shr_kvq_scoreboard scoreboard;

  // STANDARD JOB TARGETS
  localparam int STANDARD_PAGES = 2048;
  localparam int STANDARD_TOKENS = 9;
  localparam longint unsigned STANDARD_CYCLES = 290000;
  localparam real READ_RATE = 0.90;
  localparam real BYTES_MARGIN = 0.01;
  localparam real OPERAND_MARGIN = 0.02;

  function new(shr_kvq_env env);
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
      "formats": formats();
      "one-token": one_token();
      "special-halves": special_halves();
      "placed-specials": placed_specials();
      "back-to-back": back_to_back();
      "same-frame": same_frame();
      "random-mix-1", "random-mix-2", "random-mix-3": random_mix(name == "random-mix-3");
      "validation": validation();
      "read-errors": read_errors();
      "table-errors": table_errors();
      "address-fault": address_fault();
      "write-errors": write_errors();
      "write-error-long": write_error_long();
      "table-end": table_end();
      "nonfinite-error": nonfinite_error();
      "fatal-descriptor": fatal_descriptor();
      "fatal-completion": fatal_completion();
      "reset": reset_traffic();
      "power": power();
      "registers": registers();
      "write-error-late": write_error_late();
      "lookahead-close": lookahead_close();
      "desc-wrap": desc_wrap();
      "comp-full": comp_full();
      "tail-fetch": tail_fetch();
      "long-then-short": long_then_short();
      "desc-error-window": desc_error_window();
      "table-error-reuse": table_error_reuse();
      "write-error-halves": write_error_halves();
      "late-page-error": late_page_error();
      "table-close-stall": table_close_stall();
      default: scoreboard.error($sformatf("no test named %s", name));
    endcase
    env.check_interrupts();
    env.finish();
  endtask

  // ITEMS
  function shr_kvq_job_item item_of(kvq_data_e data, int format, int pages, int tokens);
    shr_kvq_job_item item;
    item = env.new_item();
    item.c_pages.constraint_mode(0);
    item.free_distributions();
    if (!item.randomize() with {
          data == local:: data;
          format == local:: format;
          pages == local:: pages;
          last_tokens == local:: tokens;
        }) begin
      scoreboard.error("job item did not randomize");
    end
    return item;
  endfunction

  function shr_kvq_job post_of(kvq_data_e data, int format, int pages, int tokens);
    return env.post_item(item_of(data, format, pages, tokens));
  endfunction

  function shr_kvq_job post_random();
    shr_kvq_job_item item;
    item = env.new_item();
    if (!item.randomize()) scoreboard.error("job item did not randomize");
    return env.post_item(item);
  endfunction

  // Waits for a job's record, or reports that it never came.
  task wait_job(shr_kvq_job job, int limit);
    int waited;
    waited = 0;
    while (!job.completed && waited < limit) begin
      @(posedge env.axi.clk);
      waited++;
    end
    if (!job.completed)
      scoreboard.error($sformatf("job %0d has no record after %0d cycles", job.number, limit));
  endtask

  // DATA TESTS
  task smoke();
    void'(post_of(DATA_WIDE, 0, 6, 16));
    void'(post_of(DATA_PLACED, 1, 3, 5));
    env.run_batch();
    env.check_counters();
  endtask

  // The standard job, with its figures against the targets.
  task standard();
    shr_kvq_job job;
    longint unsigned cycles;
    longint unsigned window;
    longint unsigned beats;
    longint unsigned expected_read;
    longint unsigned expected_frames;
    real rate;
    env.axi_memory.interleave = 0;
    job = post_of(DATA_HASHED, 0, STANDARD_PAGES, STANDARD_TOKENS);
    env.run_batch(400000);
    if (!job.completed) return;

    cycles = job.record_cycle - job.doorbell_cycle;
    $display("standard: doorbell to completion record %0d cycles (target at most %0d)", cycles,
             STANDARD_CYCLES);
    if (cycles > STANDARD_CYCLES) scoreboard.error("standard job misses its cycle target");

    window = job.last_page_beat - job.first_page_beat + 1;
    beats  = job.last_beat_count - job.first_beat_count + 1;
    rate   = real'(beats) / real'(window);
    $display(
        "standard: read beats on %.2f%% of %0d cycles from the first page beat to the last (target at least %.0f%%)",
        100.0 * rate, window, 100.0 * READ_RATE);
    if (rate < READ_RATE) scoreboard.error("standard job misses its read-rate target");

    expected_read = 64'(STANDARD_PAGES) * 8192 + 2 * 64 * ((STANDARD_PAGES + 15) / 16) + 64;
    $display(
        "standard: %0d bytes read, %0d in pages, block tables and descriptor (target within %.0f%%)",
        scoreboard.bytes_read, expected_read, 100.0 * BYTES_MARGIN);
    if (scoreboard.bytes_read < expected_read ||
        real'(scoreboard.bytes_read) > real'(expected_read) * (1.0 + BYTES_MARGIN)) begin
      scoreboard.error("standard job misses its read-bytes target");
    end

    expected_frames = 64'(STANDARD_PAGES) * 4416;
    $display("standard: %0d frame bytes and %0d record bytes written (target exactly %0d and 64)",
             scoreboard.frame_bytes, scoreboard.record_bytes, expected_frames);
    if (scoreboard.frame_bytes != expected_frames || scoreboard.record_bytes != 64) begin
      scoreboard.error("standard job writes other than its frames and record");
    end
    env.check_counters();
  endtask

  // Both formats over every data profile, four jobs to a batch.
  task formats();
    kvq_data_e data;
    for (int format = 0; format < 2; format++) begin
      data = data.first();
      repeat (data.num()) begin
        shr_kvq_job_item item;
        item = env.new_item();
        item.free_distributions();
        if (!item.randomize() with {
              data == local:: data;
              format == local:: format;
              pages <= 12;
            }) begin
          scoreboard.error("job item did not randomize");
        end
        void'(env.post_item(item));
        if (env.unrung.size() == 4) env.run_batch();
        data = data.next();
      end
    end
    if (env.unrung.size() != 0) env.run_batch();
    env.check_counters();
  endtask

  // A last page of one valid token, with specials in its masked tokens.
  task one_token();
    for (int format = 0; format < 2; format++) begin
      void'(post_of(DATA_PLACED, format, 1, 1));
      void'(post_of(DATA_WIDE, format, 2, 1));
      void'(post_of(DATA_SPECIALS, format, 17, 1));
      void'(post_of(DATA_NAN_HALF, format, 3, 1));
    end
    env.run_batch();
  endtask

  // Halves of zeros only, NaNs only and subnormals only, in both formats.
  task special_halves();
    kvq_data_e profiles[3] = '{DATA_ZERO_HALF, DATA_NAN_HALF, DATA_SUBNORMAL_HALF};
    for (int format = 0; format < 2; format++) begin
      foreach (profiles[i]) void'(post_of(profiles[i], format, 4, env.rng.range(1, 16)));
    end
    env.run_batch();
  endtask

  // Infinities, NaNs and subnormals among ordinary values, and extreme exponents.
  task placed_specials();
    for (int format = 0; format < 2; format++) begin
      void'(post_of(DATA_PLACED, format, 8, env.rng.range(1, 16)));
      void'(post_of(DATA_SPECIALS, format, 4, env.rng.range(1, 16)));
      void'(post_of(DATA_EXTREME, format, 8, env.rng.range(1, 16)));
      void'(post_of(DATA_PLACED, format, 5, 16));
    end
    env.run_batch();
  endtask

  // One-page jobs posted together, the format changing between them, against
  // the 300-cycle memory with no backpressure. Fails above the cycles a page
  // from the doorbell to the last record's response.
  task back_to_back();
    localparam int JOBS = 64;
    localparam real PAGE_CYCLES = 200.0;
    shr_kvq_job jobs[$];
    longint unsigned cycles;
    real per_page;
    logic [31:0] status;
    int most;
    env.axi_memory.backpressure = 0;
    for (int index = 0; index < JOBS; index++) begin
      jobs.push_back(post_of(
                     index % 3 == 0 ? DATA_WIDE : DATA_HASHED, index % 2, 1, env.rng.range(1, 16)));
    end
    env.doorbell();

    // STATUS.IN_FLIGHT stays within eight and within the jobs still open
    most = 0;
    while (scoreboard.pending_jobs() > 0 && env.axi.cycle - env.doorbell_cycle < 100000) begin
      int open;
      open = scoreboard.pending_jobs();
      env.registers.read(KVQ_REG_STATUS, status);
      if (int'(status[7:4]) > most) most = int'(status[7:4]);
      if (status[7:4] > 4'd8 || int'(status[7:4]) > open) begin
        scoreboard.error($sformatf("STATUS.IN_FLIGHT %0d with %0d jobs open", status[7:4], open));
      end
    end
    env.wait_jobs();
    $display("back-to-back: STATUS.IN_FLIGHT read %0d at most", most);

    // 64 jobs posted at once must fill all eight tags of the job table
    if (most != 8) scoreboard.error($sformatf("STATUS.IN_FLIGHT never read 8 (at most %0d)", most));
    if (!jobs[JOBS-1].completed) return;
    cycles   = jobs[JOBS-1].record_cycle - jobs[0].doorbell_cycle;
    per_page = real'(cycles) / real'(JOBS);
    $display(
        "back-to-back: %0d one-page jobs in %0d cycles from the doorbell to the last record, %.1f cycles a page (target at most %.0f)",
        JOBS, cycles, per_page, PAGE_CYCLES);
    if (per_page > PAGE_CYCLES) scoreboard.error("one-page jobs miss their cycles-a-page target");
    env.check_counters();
  endtask

  // Pages of one job, and of two jobs, on the same destination frame: the
  // later page's bursts land last.
  task same_frame();
    shr_kvq_job first;
    shr_kvq_job second;
    first = env.build(item_of(DATA_WIDE, 0, 6, 16));
    env.set_entry(first, 4, env.frame_number(first, 4, 0), env.frame_number(first, 1, 1));
    void'(env.post(first));
    second = env.build(item_of(DATA_PLACED, 1, 3, 9));
    env.set_entry(second, 0, env.frame_number(second, 0, 0), env.frame_number(first, 2, 1));
    void'(env.post(second));
    env.run_batch();
    scoreboard.coverage.hit("shared_destination_frame");
  endtask

  // Random jobs in random batches under backpressure on every channel, with
  // bursts returned out of order and their beats interleaved. Half the jobs
  // are one page long and batches reach twelve, so that eight are in flight.
  // The page count is drawn here and fixed inline, because the other
  // simulator takes a dist as a hard choice of one range.
  task random_mix(bit with_faults);
    localparam int JOBS = 48;
    int jobs;
    env.axi_memory.backpressure = 1;
    env.axi_memory.interleave = 1;
    env.axi_memory.reorder = 1;
    foreach (env.axi_memory.stall_percent[i])
      env.axi_memory.stall_percent[i] = env.rng.range(5, 40);
    env.axi_memory.aw_hold_percent = env.rng.chance(50) ? 2 : 0;
    jobs = 0;
    while (jobs < JOBS) begin
      int batch;
      batch = env.rng.chance(50) ? env.rng.range(8, 12) : env.rng.range(1, 6);
      repeat (batch) begin
        shr_kvq_job_item item;
        int pages;
        bit done;
        pages = env.rng.chance(50) ? 1 : env.rng.range(1, 24);
        item  = env.new_item();
        item.c_pages_dist.constraint_mode(0);
        if (with_faults) begin
          item.c_fault.constraint_mode(0);
          done = item.randomize() with {
            pages inside {[1 : 24]};
            fault != FAULT_VALIDATION -> pages == local:: pages;
            fault dist {
              FAULT_NONE := 6,
              [FAULT_VALIDATION : FAULT_WRITE_TRAILER] := 4
            };
          };
        end else begin
          done = item.randomize() with {pages == local:: pages;};
        end
        if (!done) scoreboard.error("job item did not randomize");
        void'(env.post_item(item));
        jobs++;
      end
      env.run_batch();
    end
    env.check_counters();
  endtask

  `include "shr_kvq_tests_errors.svh"
  `include "shr_kvq_tests_system.svh"
  `include "shr_kvq_tests_timing.svh"
  `include "shr_kvq_tests_rings.svh"
  `include "shr_kvq_tests_short.svh"
  `include "shr_kvq_tests_coverage.svh"

endclass
