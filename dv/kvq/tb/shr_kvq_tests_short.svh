// Tests of short jobs and overlapped reads, included in shr_kvq_tests.

function shr_kvq_job post_one_page(int format);
  return post_of(env.rng.chance(50) ? DATA_WIDE : DATA_HASHED, format, 1, env.rng.range(1, 16));
endfunction

task random_backpressure(int low, int high);
  env.axi_memory.backpressure = 1;
  env.axi_memory.interleave = 1;
  env.axi_memory.reorder = 1;
  foreach (env.axi_memory.stall_percent[i])
    env.axi_memory.stall_percent[i] = env.rng.range(low, high);
endtask

// LONG JOB AHEAD OF ONE-PAGE JOBS
// A job whose table spans several beats, then one-page jobs whose first pairs
// fill the pair store, under backpressure. The long job must keep its own
// next pair ahead of theirs and finish.
task long_then_short();
  int long_pages[4] = '{100, 70, 49, 33};
  random_backpressure(10, 40);
  foreach (long_pages[i]) begin
    void'(post_of(DATA_HASHED, i % 2, long_pages[i], env.rng.range(1, 16)));
    repeat (7) void'(post_one_page(env.rng.below(2)));
    env.run_batch();
  end

  // two long jobs among one-page jobs
  repeat (3) void'(post_one_page(1));
  void'(post_of(DATA_WIDE, 0, 65, 16));
  repeat (3) void'(post_one_page(0));
  void'(post_of(DATA_HASHED, 1, 40, 3));
  repeat (3) void'(post_one_page(1));
  env.run_batch();
  env.check_counters();
endtask

// DESCRIPTOR READ ERROR AMONG EIGHT OUTSTANDING READS
// The first, a middle or the last of eight descriptors posted together fails,
// with the block idle or with a job running. Software re-enables either while
// the halt drains, which must not restart fetching, or after the halt. Each
// posted descriptor must complete exactly once.
task desc_error_window();
  localparam int FETCH_STOP_CYCLES = 8;  // reads already decided when the error beat lands
  int positions[3] = '{0, 3, 7};
  int drain_writes;
  int drain_writes_reads;
  shr_kvq_job long_job;
  shr_kvq_job failing;
  shr_kvq_job job;
  longint unsigned error_cycle;
  int waited;
  int most;
  bit error_seen;
  logic [31:0] status;
  bit slverr;
  drain_writes = 0;
  drain_writes_reads = 0;
  for (int running = 0; running < 2; running++) begin
    foreach (positions[p]) begin
      for (int early = 0; early < 2; early++) begin
        mask_fatal();
        if (running) begin
          long_job = post_of(DATA_HASHED, 0, 24, 16);
          env.doorbell();
          waited = 0;
          while (long_job.page_beats == 0 && waited < 5000) begin
            @(posedge env.axi.clk);
            waited++;
          end
        end
        for (int index = 0; index < 8; index++) begin
          job = post_one_page(index % 2);
          if (index == positions[p]) failing = job;
        end
        env.memory.add_read_error(failing.desc_addr, 64, running ? 2'b11 : 2'b10);
        env.doorbell();

        // the failing beat, then the block must read no further descriptor
        waited = 0;
        error_seen = 0;
        most = 0;
        while (!error_seen && waited < 5000) begin
          @(posedge env.axi.clk);
          waited++;
          if (env.monitor.reads_on(64) > most) most = env.monitor.reads_on(64);
          error_seen = env.axi.rvalid === 1'b1 && env.axi.rready === 1'b1 &&
              env.axi.rid == 7'd64 && env.axi.rresp != 2'b00;
        end
        if (!error_seen) scoreboard.error("no descriptor read answered with an error");
        error_cycle = env.axi.cycle;
        if (early) begin
          env.registers.access(1, KVQ_REG_CTRL, 32'd1, 4'hf, status, slverr, 1);
          drain_writes++;
          if (env.monitor.reads_on(64) > 0) drain_writes_reads++;
        end
        wait_halt(failing);
        if (scoreboard.last_desc_read_cycle > error_cycle + FETCH_STOP_CYCLES) begin
          scoreboard.error($sformatf(
                           "descriptor read at cycle %0d, %0d cycles after a descriptor read error",
                           scoreboard.last_desc_read_cycle,
                           scoreboard.last_desc_read_cycle - error_cycle
                           ));
        end
        $display(
            "desc-error-window: descriptor %0d of 8 failed, %s, re-enabled %s, %0d descriptor reads outstanding at most",
            positions[p], running ? "a job running" : "idle",
            early ? "while draining" : "after the halt", most);
        check_halt(failing.desc_index, 0, failing.desc_index);
        check_capture(0, running, 0, 0, failing.desc_addr);
        env.memory.read_errors.delete();
        restart();
        env.wait_jobs();
        env.check_counters();
      end
    end
  end
  $display(
      "desc-error-window: %0d enable writes while draining, %0d of them with descriptor reads outstanding",
      drain_writes, drain_writes_reads);
  if (drain_writes_reads == 0)
    scoreboard.error("no enable write landed with descriptor reads outstanding");
endtask

// Waits for the halt after a descriptor read error. When HALTED is seen, no
// descriptor read may be outstanding, the jobs ahead of the failed descriptor
// have their records answered, and the failed one and those behind it have none.
task wait_halt(shr_kvq_job failing);
  logic [31:0] status;
  int polls;
  polls = 0;
  do begin
    env.registers.read(KVQ_REG_STATUS, status);
    polls++;
  end while (!status[1] && polls < 20000);
  if (!status[1]) begin
    scoreboard.error("the block did not halt after a descriptor read error");
    return;
  end
  if (env.monitor.reads_on(64) != 0) begin
    scoreboard.error($sformatf(
                     "halted with %0d descriptor reads outstanding", env.monitor.reads_on(64)));
  end
  foreach (scoreboard.jobs[i]) begin
    shr_kvq_job job;
    job = scoreboard.jobs[i];
    if (!job.rung || job.completed == (job.number < failing.number)) continue;
    scoreboard.error($sformatf(
                     "job %0d, descriptor %0d, %s its record at the halt on descriptor %0d",
                     job.number,
                     job.desc_index,
                     job.completed ? "has" : "lacks",
                     failing.desc_index
                     ));
  end
endtask

// TABLE ERRORS AND ADDRESS FAULTS WITH PAIRS IN FLIGHT
// A job closes early on its first page, or at page 16, while a later table
// pair of it is in flight, and the jobs behind it take its tag at once. No
// later job may take the dropped pair's beats, and the failing job's record
// waits for them.
task table_error_reuse();
  kvq_fault_e faults[4] = '{FAULT_SRC_TABLE, FAULT_DST_TABLE, FAULT_SRC_ADDRESS, FAULT_DST_ADDRESS};
  foreach (faults[i]) begin
    for (int step = 0; step < 4; step++) begin
      shr_kvq_job failing;
      shr_kvq_job_item item;
      bit table_fault;
      bit later_beat;
      table_fault = faults[i] inside {FAULT_SRC_TABLE, FAULT_DST_TABLE};
      later_beat  = table_fault && step % 2 == 1;
      if (step >= 2) random_backpressure(5, 30);
      else env.axi_memory.backpressure = 0;

      // jobs ahead, so that the failing job's tag varies
      repeat (step * 2 + i % 2) void'(post_one_page(env.rng.below(2)));
      if (later_beat) item = fault_item(faults[i], POSITION_MIDDLE, step == 3, 33, 48);
      else item = fault_item(faults[i], POSITION_FIRST, step == 3, 17, 48);
      failing = env.post_item(item);
      repeat (9) void'(post_one_page(env.rng.below(2)));
      env.run_batch();
      if (table_fault) begin
        check_capture(0, step == 3, failing.tag, i + 1,
                      (i == 0 ? failing.desc.src_table : failing.desc.dst_table) +
                        64 * failing.item.fault_beat);
      end else begin
        env.registers.check(KVQ_REG_ERR_INFO, 32'd0, 32'h0000_0001);
      end
    end
  end
  env.check_counters();
endtask

// WRITE ERRORS AGAINST A HALF IN ISSUE
// A K write error on page 1 of a twelve-page job is answered later and later,
// so that it lands in every burst position of a half being issued. The
// half must still be issued whole, and the job's reads must stop.
task write_error_halves();
  localparam int MAX_RUNS = 160;
  localparam longint unsigned READ_BOUND = 8 * 4096 + 2 * 64;
  bit positions[int];
  int runs;
  env.axi_memory.backpressure = 0;
  env.axi_memory.interleave = 0;
  env.axi_memory.reorder = 0;
  runs = 0;
  while (positions.size() < 8 && runs < MAX_RUNS) begin
    shr_kvq_job failing;
    shr_kvq_job_item item;
    int waited;
    int position;
    longint unsigned after;
    item = fault_item(FAULT_WRITE_KEY, POSITION_FIRST, runs % 2, 12, 12);
    item.fault_page = 1;
    item.error_beat = 0;
    failing = env.build(item);
    env.axi_memory.add_write_delay(failing.dst_frames[1], 512, runs);
    void'(env.post(failing));
    void'(env.post_item(clean_item(3)));
    env.doorbell();

    // bursts of the half in issue when the failing response is taken
    waited   = 0;
    position = -1;
    while (waited < 20000 && position < 0) begin
      @(posedge env.axi.clk);
      waited++;
      if (env.axi.bvalid === 1'b1 && env.axi.bready === 1'b1 && env.axi.bresp != 2'b00)
        position = failing.next_read % 8;
    end
    env.wait_jobs();
    env.axi_memory.write_delays.delete();
    runs++;
    if (position < 0) begin
      scoreboard.error("no failing write response seen");
      continue;
    end
    positions[position] = 1;
    if (failing.next_read % 8 != 0) begin
      scoreboard.error($sformatf(
                       "job %0d stopped after burst %0d of a half (write response at burst %0d)",
                       failing.number,
                       failing.next_read % 8,
                       position
                       ));
    end
    after = failing.bytes_read - failing.bytes_read_at_write_error;
    if (after > READ_BOUND) begin
      scoreboard.error($sformatf(
                       "job %0d read %0d bytes after its write error, bound %0d",
                       failing.number,
                       after,
                       READ_BOUND
                       ));
    end
  end
  $display("write-error-halves: %0d runs, write errors met %0d of 8 burst positions of a half",
           runs, positions.size());
  if (positions.size() < 8) scoreboard.error("write errors missed a burst position of a half");
  env.check_counters();
endtask

// LATE PAGE ERRORS IN ONE-PAGE JOBS
// One-page jobs back to back, some failing on the last beat of V or K or on
// the first beat of V, so that the error arrives after the job's last half
// has been issued.
task late_page_error();
  int failing_at[5] = '{2, 5, 6, 9, 13};
  for (int pass = 0; pass < 2; pass++) begin
    shr_kvq_job first_failing;
    if (pass == 1) random_backpressure(5, 30);
    else begin
      env.axi_memory.interleave = 0;
      env.axi_memory.reorder = 0;
    end
    first_failing = null;
    for (int index = 0; index < 16; index++) begin
      bit fails;
      fails = 0;
      foreach (failing_at[i]) if (failing_at[i] == index) fails = 1;
      if (fails) begin
        shr_kvq_job_item item;
        shr_kvq_job job;
        int kind;
        kind = env.rng.below(3);
        item = fault_item(kind == 1 ? FAULT_READ_KEY : FAULT_READ_VALUE, POSITION_LAST, pass, 1, 1);
        item.whole_burst = 0;
        item.error_beat = kind == 2 ? 0 : 63;
        job = env.post(env.build(item));
        if (first_failing == null) first_failing = job;
      end else begin
        void'(post_one_page(index % 2));
      end
    end
    env.run_batch();
    if (pass == 0) check_read_capture(first_failing);
    else begin
      env.registers.check(KVQ_REG_ERR_INFO, 32'd1, 32'h0000_0001);
      env.registers.write(KVQ_REG_ERR_INFO, 32'd0);
    end
  end
  env.check_counters();
endtask
