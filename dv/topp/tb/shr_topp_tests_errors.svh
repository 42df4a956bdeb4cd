// Validation, error, fatal and race tests of the sampler, included in shr_topp_tests.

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

// PORT VIEW
// The tests below follow the traffic at the ports alone: the job, sweep and
// beat of every R beat, the cycles of the write channels, and the first
// failing response since ERR_INFO was last written, which the capture
// registers must then hold.
shr_topp_read port_reads[int][$];  // by ID, in issue order
longint unsigned port_writes[$];  // AW addresses waiting for their B
int port_sweeps[int];  // sweeps begun, by job number
longint unsigned sweep_first_cycle[int];  // by 8 x job number + sweep
longint unsigned sweep_last_cycle[int];
int sweep_beats_seen[int];
bit port_view_running;

// the last R beat on the logits ID
shr_topp_job stream_job;
int stream_sweep;
int stream_beat;

// first failing response since the last clear
bit failure_seen;
bit failure_write;
logic [1:0] failure_resp;
int failure_source;
shr_topp_job failure_job;
longint unsigned failure_addr;
longint unsigned failure_cycle;

int descriptor_ars;  // descriptor reads since reset
int descriptor_beats;
longint unsigned descriptor_ar_cycle;
longint unsigned descriptor_error_cycle;
int descriptor_error_behind;  // descriptor reads issued after the failing one and still outstanding
int descriptor_error_ahead;  // descriptor reads outstanding ahead of it when it was issued
int descriptor_outstanding_at_issue[$];  // per read, outstanding reads including itself
int aw_count;
int w_count;
int b_count;
longint unsigned w_cycle;
longint unsigned b_cycle;
longint unsigned irq_last_high;  // last edge with irq high
longint unsigned apb_write_cycle;  // edge of the last APB write's completion

function int stream_key(shr_topp_job job, int sweep);
  return 8 * job.number + sweep;
endfunction

function int beats_seen(shr_topp_job job, int sweep);
  int key;
  key = stream_key(job, sweep);
  return sweep_beats_seen.exists(key) ? sweep_beats_seen[key] : 0;
endfunction

function longint unsigned last_beat_cycle(shr_topp_job job, int sweep);
  int key;
  key = stream_key(job, sweep);
  return sweep_last_cycle.exists(key) ? sweep_last_cycle[key] : 0;
endfunction

function longint unsigned first_beat_cycle(shr_topp_job job, int sweep);
  int key;
  key = stream_key(job, sweep);
  return sweep_first_cycle.exists(key) ? sweep_first_cycle[key] : 0;
endfunction

function void port_view_clear();
  port_reads.delete();
  port_writes.delete();
  stream_job = null;
  stream_sweep = 0;
  stream_beat = 0;
  failure_seen = 0;
  descriptor_ars = 0;
  descriptor_beats = 0;
  descriptor_outstanding_at_issue.delete();
  aw_count = 0;
  w_count = 0;
  b_count = 0;
endfunction

task port_view_start();
  if (port_view_running) return;
  port_view_running = 1;
  port_view_clear();
  fork
    forever begin
      @(posedge env.axi.clk);
      if (env.apb.rst_n !== 1'b1) port_view_clear();
      else port_view_edge();
    end
  join_none
endtask

function void note_failure(bit write, logic [1:0] resp, int source, shr_topp_job job,
                           longint unsigned addr);
  if (failure_seen) return;
  failure_seen = 1;
  failure_write = write;
  failure_resp = resp;
  failure_source = source;
  failure_job = job;
  failure_addr = addr;
  failure_cycle = env.axi.cycle;
endfunction

function void port_view_edge();
  shr_topp_read read;
  int id;
  int key;
  longint unsigned addr;

  // read addresses
  if (env.axi.arvalid === 1'b1 && env.axi.arready === 1'b1) begin
    read = new();
    read.id = int'(env.axi.arid);
    read.addr = 64'(env.axi.araddr);
    read.beats = int'(env.axi.arlen) + 1;
    read.received = 0;
    read.cycle = env.axi.cycle;
    read.sweep = 0;
    read.first_beat = 0;
    if (read.id == TOPP_ID_LOGITS) begin
      read.job = scoreboard.job_of_addr(read.addr);
      if (read.job != null && read.addr >= read.job.row_addr) begin
        read.first_beat = int'((read.addr - read.job.row_addr) / 64);
        if (read.first_beat == 0) begin
          if (port_sweeps.exists(read.job.number)) port_sweeps[read.job.number]++;
          else port_sweeps[read.job.number] = 1;
        end
        if (port_sweeps.exists(read.job.number)) read.sweep = port_sweeps[read.job.number];
      end
    end else if (read.id == TOPP_ID_DESCRIPTOR) begin
      descriptor_ars++;
      descriptor_ar_cycle = env.axi.cycle;
      descriptor_outstanding_at_issue.push_back(
          (port_reads.exists(read.id) ? port_reads[read.id].size() : 0) + 1);
    end
    port_reads[read.id].push_back(read);
  end

  // read beats
  if (env.axi.rvalid === 1'b1 && env.axi.rready === 1'b1) begin
    id = int'(env.axi.rid);
    if (port_reads.exists(id) && port_reads[id].size() > 0) begin
      read = port_reads[id][0];
      if (id == TOPP_ID_LOGITS && read.job != null) begin
        key = stream_key(read.job, read.sweep);
        if (!sweep_beats_seen.exists(key)) begin
          sweep_beats_seen[key]  = 0;
          sweep_first_cycle[key] = env.axi.cycle;
        end
        sweep_beats_seen[key]++;
        sweep_last_cycle[key] = env.axi.cycle;
        stream_job = read.job;
        stream_sweep = read.sweep;
        stream_beat = read.first_beat + read.received;
      end
      if (id == TOPP_ID_DESCRIPTOR) descriptor_beats++;
      if (env.axi.rresp != 2'b00) begin
        if (id == TOPP_ID_DESCRIPTOR && descriptor_error_cycle == 0) begin
          descriptor_error_cycle  = env.axi.cycle;
          descriptor_error_behind = port_reads[id].size() - 1;
          descriptor_error_ahead  = descriptor_outstanding_at_issue[descriptor_beats-1] - 1;
        end
        note_failure(0, env.axi.rresp,
                     id == TOPP_ID_LOGITS ? TOPP_SOURCE_LOGITS : TOPP_SOURCE_DESCRIPTOR,
                     id == TOPP_ID_LOGITS ? read.job : null, read.addr);
      end
      read.received++;
      if (read.received == read.beats) void'(port_reads[id].pop_front());
    end
  end

  if (env.apb.irq === 1'b1) irq_last_high = env.axi.cycle;
  if (env.apb.psel === 1'b1 && env.apb.penable === 1'b1 && env.apb.pready === 1'b1 &&
      env.apb.pwrite === 1'b1)
    apb_write_cycle = env.axi.cycle;

  // writes
  if (env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1) begin
    port_writes.push_back(64'(env.axi.awaddr));
    aw_count++;
  end
  if (env.axi.wvalid === 1'b1 && env.axi.wready === 1'b1) begin
    w_count++;
    w_cycle = env.axi.cycle;
  end
  if (env.axi.bvalid === 1'b1 && env.axi.bready === 1'b1) begin
    b_count++;
    b_cycle = env.axi.cycle;
    addr = port_writes.size() > 0 ? port_writes.pop_front() : 0;
    if (env.axi.bresp != 2'b00) note_failure(1, env.axi.bresp, TOPP_SOURCE_COMPLETION, null, addr);
  end
endfunction

// The capture registers hold the first failing response seen at the ports
// since the last clear, or nothing. They are cleared after the check.
task check_first_failure(string what);
  if (!failure_seen) begin
    env.registers.check(TOPP_REG_ERR_INFO, 32'd0, 32'h0000_0001);
    env.registers.write(TOPP_REG_ERR_INFO, 32'd0);
  end else begin
    // The job's fields are read only under an if, because one of the two
    // simulators reads a member of a null handle in a conditional expression.
    int number = -1;
    int tag = 0;
    if (failure_job != null) begin
      number = failure_job.number;
      tag = failure_job.tag;
    end
    $display("%s: first failing response at cycle %0d, %s at %h, job %0d", what, failure_cycle,
             failure_write ? "write" : "read", failure_addr, number);
    check_capture(failure_write, failure_resp, tag, failure_source, failure_addr);
  end
  failure_seen = 0;
endtask

// Waits up to limit cycles for a job's sweep to have delivered a number of R beats.
task wait_beats(shr_topp_job job, int sweep, int beats, int limit, output bit reached);
  int waited;
  waited = 0;
  while (beats_seen(job, sweep) < beats && waited < limit) begin
    @(posedge env.axi.clk);
    waited++;
  end
  reached = beats_seen(job, sweep) >= beats;
endtask

task wait_cycles(int cycles);
  repeat (cycles) @(posedge env.axi.clk);
endtask

// FAULT CASES
// Each case is built on a row whose clean outcome allows it, and the
// model's outcome with the fault must be the one the case means.
typedef enum int {
  CASE_CLEAN,
  CASE_READ_FIRST,  // read error on the first beat of a pass
  CASE_READ_LAST,  // on the last judged beat of a pass
  CASE_READ_HELD,  // on an early beat of pass 2 to 4, held for the previous result
  CASE_READ_ANY,
  CASE_READ_PAST_TOKEN,  // past the sampled token, never judged
  CASE_READ_DISCARDED,  // in the sweep discarded after a skip
  CASE_NONFINITE,  // NaN or +inf in pass 1
  CASE_NO_FINITE,
  CASE_ABOVE,  // a finite logit above m in a later pass
  CASE_LATER_NONFINITE,  // NaN or +inf in a later pass
  CASE_TOKEN_BEAT,  // above m in a lane after the token, in its beat
  CASE_PAST_TOKEN_CHANGE,  // above m past the token's beat, never judged
  CASE_DISCARDED_CHANGE,  // above m in the sweep discarded after a skip
  CASE_ZERO_TOTAL,  // every logit of sweep 2 -inf
  CASE_FINE_MISS,  // bin b1 lowered in sweep 3
  CASE_NO_TOKEN,  // every nucleus token lowered in the sampling sweep
  CASE_VALIDATION
} fault_case_e;

localparam int CASE_TRIES = 16;

logic [7:0] case_status;  // outcome the last built case means
int case_pass;

function bit case_greedy_allowed(fault_case_e kind, int pass);
  if (kind inside {CASE_CLEAN, CASE_NONFINITE, CASE_NO_FINITE, CASE_VALIDATION}) return 1;
  return kind inside {CASE_READ_FIRST, CASE_READ_LAST, CASE_READ_ANY} && pass == 1;
endfunction

static function longint ordinal(logic [31:0] value);
  return value[31] ? -longint'(value[30:0]) : longint'(value[30:0]);
endfunction

static function logic [31:0] from_ordinal(longint order);
  return order < 0 ? {1'b1, 31'(-order)} : {1'b0, 31'(order)};
endfunction

static function bit beyond(logic [31:0] value, int limit, logic [31:0] m, logic [31:0] scale);
  int key;
  key = shr_topp_model::key_of(value, m, scale);
  return key < 0 || key > limit;
endfunction

// The largest finite value below a logit whose key lies past limit or
// which has no key, so the token leaves the range with the least change.
static function logic [31:0] lowered(logic [31:0] logit, int limit, logic [31:0] m,
                                     logic [31:0] scale);
  longint low;
  longint high;
  longint middle;
  low  = ordinal(32'hff7f_ffff);
  high = ordinal(logit) - 1;
  if (!beyond(from_ordinal(low), limit, m, scale) || high < low) return 32'hff7f_ffff;
  while (low < high) begin
    middle = low + (high - low + 1) / 2;
    if (beyond(from_ordinal(middle), limit, m, scale)) low = middle;
    else high = middle - 1;
  end
  return from_ordinal(low);
endfunction

function string case_name(fault_case_e kind, int pass, bit decerr);
  string text;
  text = kind.name();
  if (kind inside {CASE_READ_FIRST, CASE_READ_LAST, CASE_READ_HELD, CASE_READ_ANY,
                   CASE_READ_PAST_TOKEN, CASE_READ_DISCARDED})
    text = {text, decerr ? " DECERR" : " SLVERR"};
  if (kind inside {CASE_READ_FIRST, CASE_READ_LAST, CASE_READ_HELD, CASE_READ_ANY, CASE_ABOVE,
                   CASE_LATER_NONFINITE})
    text = {text, $sformatf(" in pass %0d", pass)};
  return text;
endfunction

// A job carrying one fault case, not yet posted. Rows of low to high logits;
// a held read error wants a long row so that the beat waits behind a scan.
function shr_topp_job case_job(fault_case_e kind, int pass, bit decerr, bit greedy, int low,
                               int high);
  shr_topp_job job;
  for (int attempt = 0; attempt < CASE_TRIES; attempt++) begin
    job = try_case(kind, pass, decerr, greedy, low, high);
    if (job != null) return job;
  end
  scoreboard.error($sformatf("test setup: no row in %0d tries gives %s", CASE_TRIES,
                             case_name(kind, pass, decerr)));
  return try_case(CASE_CLEAN, 1, 0, greedy, low, high);
endfunction

function shr_topp_job try_case(fault_case_e kind, int pass, bit decerr, bit greedy, int low,
                               int high);
  topp_profile_e profiles[6] = '{
      PROFILE_SPREAD,
      PROFILE_PEAKED,
      PROFILE_NARROW,
      PROFILE_INTEGERS,
      PROFILE_WIDE,
      PROFILE_MASKED
  };
  shr_topp_row row;
  shr_topp_job job;
  topp_record_t clean;
  topp_record_t faulted;
  logic [1:0] resp;
  logic [31:0] scale;
  logic [31:0] draw;
  int length;
  int sample_sweep;
  int token_beat;
  int judged_beats;  // beats of the failing sweep that are judged
  int sweep;
  int index;
  int limit;
  string label;

  resp = decerr ? 2'b11 : 2'b10;
  length = env.rng.range(low, high);
  scale = env.rng.chance(50) ? FP32_LOG2E : env.scale_of(SCALE_RANDOM);
  draw = 32'(env.rng.next());
  if (kind inside {CASE_READ_DISCARDED, CASE_DISCARDED_CHANGE}) begin
    row = skip_row(length, env.rng.below(length));
  end else if (kind == CASE_READ_LAST && pass == 4) begin
    // the token in the row's last beat, so the last judged beat is the row's
    row = standard_row(length);
    draw = FP32_DRAW_MAX;
  end else begin
    row = env.new_row(length);
    env.fill_row(row, profiles[env.rng.below(6)]);
  end
  label = case_name(kind, pass, decerr);
  if (greedy) job = env.greedy_job(row, label);
  else job = env.sample_job(row, scale, env.rng.range(20000, 65536), draw, label);

  clean = env.model.predict(job.desc, 0, row);
  if (clean.status != TOPP_OK) return null;
  sample_sweep = clean.skipped ? 3 : 4;
  token_beat = int'(clean.token) / 16;

  // the row must allow the case
  if (!greedy && kind inside {CASE_FINE_MISS} && clean.skipped) return null;
  if (!greedy && pass == 3 && clean.skipped &&
      kind inside {CASE_READ_FIRST, CASE_READ_LAST, CASE_READ_HELD, CASE_READ_ANY, CASE_ABOVE,
                   CASE_LATER_NONFINITE})
    return null;
  if (kind inside {CASE_READ_PAST_TOKEN, CASE_PAST_TOKEN_CHANGE} && token_beat + 1 >= job.row_beats)
    return null;
  if (kind inside {CASE_READ_DISCARDED, CASE_DISCARDED_CHANGE} && !clean.skipped) return null;
  if (kind == CASE_TOKEN_BEAT && (clean.token % 16 == 15 || int'(clean.token) + 1 >= length))
    return null;
  if (kind == CASE_READ_LAST && pass == 4 && token_beat != job.row_beats - 1) return null;

  sweep = pass == 4 ? sample_sweep : pass;
  judged_beats = pass == 4 ? token_beat + 1 : job.row_beats;
  limit = 16 * judged_beats - 1;
  if (limit >= length) limit = length - 1;
  case (kind)
    CASE_READ_FIRST: env.fail_beat(job, sweep, 0, resp);
    CASE_READ_LAST: env.fail_beat(job, sweep, judged_beats - 1, resp);
    // m forms within a few cycles of pass 1's end, a scan's result much later
    CASE_READ_HELD: begin
      index = pass == 2 ? 2 : 47;
      if (index >= judged_beats) index = judged_beats - 1;
      env.fail_beat(job, sweep, env.rng.range(0, index), resp);
    end
    CASE_READ_ANY: env.fail_beat(job, sweep, env.rng.below(judged_beats), resp);
    CASE_READ_PAST_TOKEN:
    env.fail_beat(job, sample_sweep, env.rng.range(token_beat + 1, job.row_beats - 1), resp);
    CASE_READ_DISCARDED: env.fail_beat(job, 4, env.rng.below(job.row_beats), resp);
    CASE_NONFINITE: begin
      case (env.rng.below(3))
        0: index = 0;
        1: index = length - 1;
        default: index = env.rng.below(length);
      endcase
      row.logits[index] = env.rng.chance(40) ? FP32_POS_INF : env.nan_value();
    end
    CASE_NO_FINITE: foreach (row.logits[i]) row.logits[i] = FP32_NEG_INF;
    CASE_ABOVE: begin
      case (env.rng.below(3))
        0: index = 0;
        1: index = limit;
        default: index = env.rng.range(0, limit);
      endcase
      env.change_logit(job, sweep, index, env.above(clean.max));
    end
    CASE_LATER_NONFINITE:
    env.change_logit(job, sweep, env.rng.range(0, limit),
                     env.rng.chance(40) ? FP32_POS_INF : env.nan_value());
    CASE_TOKEN_BEAT: begin
      index = 16 * token_beat + 15;
      if (index >= length) index = length - 1;
      env.change_logit(job, sample_sweep, env.rng.range(int'(clean.token) + 1, index),
                       env.above(clean.max));
    end
    CASE_PAST_TOKEN_CHANGE:
    env.change_logit(job, sample_sweep, env.rng.range(16 * (token_beat + 1), length - 1),
                     env.above(clean.max));
    CASE_DISCARDED_CHANGE: env.change_logit(job, 4, env.rng.below(length), env.above(clean.max));
    CASE_ZERO_TOTAL: env.empty_sweep(job, 2);
    CASE_FINE_MISS: begin
      int keys[];
      int b1;
      keys = env.model.keys;
      b1 = env.model.b1;
      foreach (keys[i]) begin
        if (keys[i] >= 0 && keys[i] / 128 == b1) begin
          env.change_logit(job, 3, i, lowered(row.logit(3, i), 128 * b1 + 127, clean.max, scale));
        end
      end
    end
    CASE_NO_TOKEN: begin
      int keys[];
      int key_limit;
      keys = env.model.keys;
      key_limit = env.model.key_limit;
      foreach (keys[i]) begin
        if (keys[i] >= 0 && keys[i] <= key_limit) begin
          env.change_logit(job, sample_sweep, i,
                           lowered(row.logit(sample_sweep, i), key_limit, clean.max, scale));
        end
      end
    end
    CASE_VALIDATION: env.break_rule(job, greedy ? env.rng.range(1, 4) : env.rng.range(1, 6));
    default: ;
  endcase

  // the outcome the case means
  case (kind)
    CASE_READ_FIRST, CASE_READ_LAST, CASE_READ_HELD, CASE_READ_ANY: begin
      case_status = decerr ? TOPP_READ_DECERR : TOPP_READ_SLVERR;
      case_pass   = pass;
    end
    CASE_NONFINITE: begin
      case_status = TOPP_NONFINITE;
      case_pass   = 1;
    end
    CASE_NO_FINITE: begin
      case_status = TOPP_NO_FINITE;
      case_pass   = 1;
    end
    CASE_ABOVE, CASE_LATER_NONFINITE: begin
      case_status = TOPP_CHANGED;
      case_pass   = pass;
    end
    CASE_TOKEN_BEAT, CASE_NO_TOKEN: begin
      case_status = TOPP_CHANGED;
      case_pass   = 4;
    end
    CASE_ZERO_TOTAL: begin
      case_status = TOPP_CHANGED;
      case_pass   = 2;
    end
    CASE_FINE_MISS: begin
      case_status = TOPP_CHANGED;
      case_pass   = 3;
    end
    CASE_VALIDATION: case_pass = 0;
    default: begin
      case_status = TOPP_OK;
      case_pass   = int'(clean.pass);
    end
  endcase
  faulted = env.model.predict(job.desc, 0, row);
  if (kind == CASE_VALIDATION) begin
    case_status = faulted.status;
    return faulted.pass == 0 && faulted.status != TOPP_OK ? job : null;
  end
  if (faulted.status != case_status || int'(faulted.pass) != case_pass) return null;
  return job;
endfunction

// Posts a case and checks that the model's record, taken from the
// descriptor as written, still gives the meant outcome.
function shr_topp_job post_case(fault_case_e kind, int pass, bit decerr, bit greedy, int low,
                                int high);
  shr_topp_job job;
  job = case_job(kind, pass, decerr, greedy, low, high);
  void'(env.post(job));
  if (job.expect_.status != case_status || int'(job.expect_.pass) != case_pass) begin
    scoreboard.error($sformatf(
                     "test setup: job %0d (%s) gives status %h pass %0d, meant %h pass %0d",
                     job.number,
                     job.label,
                     job.expect_.status,
                     job.expect_.pass,
                     case_status,
                     case_pass
                     ));
  end
  return job;
endfunction

// A clean top-p job and a clean greedy job right behind a failing one.
function void post_followers();
  void'(post_of(KIND_SAMPLE, env.rng.range(1, 800), PROFILE_SPREAD));
  void'(post_of(KIND_GREEDY, env.rng.range(1, 800), PROFILE_PEAKED));
endfunction

// READ ERRORS BY BEAT
// SLVERR and DECERR on the first and the last judged beat of every pass, on
// beats held behind the previous pass's result, on short rows whose later
// sweeps are all issued before pass 1 ends, and on beats that are never
// judged. Each failing job is followed at once by a clean top-p job and a
// clean greedy job, and the capture registers must name the first failing
// response that the ports carried.
task read_error_beats();
  shr_topp_job job;
  port_view_start();
  for (int pass = 1; pass <= 4; pass++) begin
    for (int decerr = 0; decerr < 2; decerr++) begin
      for (int last = 0; last < 2; last++) begin
        job = post_case(last ? CASE_READ_LAST : CASE_READ_FIRST, pass, decerr, 0, 200, 2500);
        post_followers();
        env.run_batch();
        check_first_failure(job.label);
      end
    end
  end

  // greedy rows, first and last beat
  for (int decerr = 0; decerr < 2; decerr++) begin
    void'(post_case(CASE_READ_FIRST, 1, decerr, 1, 17, 3000));
    void'(post_case(CASE_READ_LAST, 1, decerr, 1, 17, 3000));
    post_followers();
    env.run_batch();
    check_first_failure("greedy rows");
  end

  // beats held behind m, the coarse scan and the fine scan
  for (int pass = 2; pass <= 4; pass++) begin
    for (int decerr = 0; decerr < 2; decerr++) begin
      longint unsigned boundary;
      job = post_case(CASE_READ_HELD, pass, decerr, 0, 4000, 9000);
      post_followers();
      env.run_batch();
      boundary = last_beat_cycle(job, job.error_sweep - 1);
      if (failure_seen && failure_job == job && boundary != 0) begin
        $display("held beat %0d of sweep %0d arrived %0d cycles after the last beat of sweep %0d",
                 job.error_beat, job.error_sweep, failure_cycle - boundary, job.error_sweep - 1);
      end
      check_first_failure(job.label);
    end
  end

  // one- to four-beat rows: every sweep can be in flight before pass 1 ends
  for (int pass = 2; pass <= 4; pass++) begin
    for (int decerr = 0; decerr < 2; decerr++) begin
      void'(post_case(CASE_READ_ANY, pass, decerr, 0, 2, 64));
      post_followers();
      env.run_batch();
      check_first_failure("short row");
    end
  end

  // beats never judged: past the sampled token, and in the sweep discarded after a skip
  for (int decerr = 0; decerr < 2; decerr++) begin
    void'(post_case(CASE_READ_PAST_TOKEN, 4, decerr, 0, 300, 3000));
    post_followers();
    env.run_batch();
    check_first_failure("past the token");
    void'(post_case(CASE_READ_DISCARDED, 4, decerr, 0, 1, 40));
    void'(post_case(CASE_READ_DISCARDED, 4, decerr, 0, 2000, 6000));
    post_followers();
    env.run_batch();
    check_first_failure("discarded sweep");
  end
  env.check_counters();
endtask

// NON-FINITE LOGITS
// NaN and +inf in pass 1 and rows with no finite logit, both kinds, each
// followed at once by a clean top-p job and a clean greedy job in the same
// batch. Where a read error and a bad value meet, the first in stream order
// decides.
task nonfinite_next();
  logic [31:0] values[4] = '{FP32_POS_INF, FP32_NAN, 32'hffc0_0001, 32'h7f80_0001};
  int sizes[4] = '{1, 16, 17, 900};
  foreach (values[i]) begin
    for (int position = 0; position < 3; position++) begin
      for (int greedy_kind = 0; greedy_kind < 2; greedy_kind++) begin
        shr_topp_row row;
        shr_topp_job job;
        int length;
        int index;
        length = env.rng.range(2, 1200);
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
        if (job.expect_.status != TOPP_NONFINITE || job.expect_.pass != 1)
          scoreboard.error("test setup: the model does not give NONFINITE in pass 1");
        post_followers();
      end
    end
    env.run_batch();
  end

  foreach (sizes[i]) begin
    for (int greedy_kind = 0; greedy_kind < 2; greedy_kind++) begin
      shr_topp_row row;
      shr_topp_job job;
      row = env.new_row(sizes[i]);
      foreach (row.logits[index]) row.logits[index] = FP32_NEG_INF;
      if (greedy_kind != 0) job = env.greedy_job(row, $sformatf("no finite logit, V %0d", sizes[i]));
      else
        job = env.sample_job(
            row, FP32_LOG2E, 50000, 32'(env.rng.next()), $sformatf("no finite logit, V %0d", sizes[i])
        );
      void'(env.post(job));
      if (job.expect_.status != TOPP_NO_FINITE)
        scoreboard.error("test setup: the model does not give NO_FINITE");
      post_followers();
    end
    env.run_batch();
  end

  // a NaN and a read error in pass 1, each first in turn, and -inf rows whose last beat fails
  for (int order = 0; order < 4; order++) begin
    shr_topp_row row;
    shr_topp_job job;
    int beat;
    row = env.new_row(env.rng.range(64, 1000));
    env.fill_row(row, PROFILE_PEAKED);
    if (order == 3) foreach (row.logits[index]) row.logits[index] = FP32_NEG_INF;
    job = env.sample_job(row, FP32_LOG2E, 50000, 32'(env.rng.next()), "bad value and read error");
    beat = env.rng.range(1, job.row_beats - 2);
    if (order < 3) row.logits[16*beat+env.rng.below(16)] = env.nan_value();
    case (order)
      0: env.fail_beat(job, 1, beat + 1, 2'b10);
      1: env.fail_beat(job, 1, beat - 1, 2'b11);
      2: env.fail_beat(job, 1, beat, 2'b10);
      default: env.fail_beat(job, 1, job.row_beats - 1, 2'b11);
    endcase
    void'(env.post(job));
    if (job.expect_.status != (order == 0 ? TOPP_NONFINITE : order == 1 || order == 3 ?
        TOPP_READ_DECERR : TOPP_READ_SLVERR))
      scoreboard.error($sformatf("test setup: order %0d gives status %h", order, job.expect_.status));
    post_followers();
    env.run_batch();
  end
endtask

// CHANGED LOGITS
// Every detection of changed logits through per-sweep overrides: a value
// above m in each later pass, at the first and the last judged lane, a NaN
// or +inf in a later pass, a lane after the token in the token's beat, Z = 0,
// bin b1 lowered in sweep 3 so that the fine scan misses its target, and
// every nucleus token lowered in the sampling sweep. Changes that are never
// judged (past the token's beat, in the sweep discarded after a skip) must
// leave the job's record clean. Each job is followed by clean jobs.
task changed_cases();
  fault_case_e kinds[5] = '{
      CASE_ABOVE, CASE_ABOVE, CASE_ABOVE, CASE_LATER_NONFINITE, CASE_LATER_NONFINITE
  };
  for (int pass = 2; pass <= 4; pass++) begin
    foreach (kinds[i]) begin
      void'(post_case(kinds[i], pass, 0, 0, 16, 2500));
      post_followers();
    end
    env.run_batch();
  end
  repeat (3) begin
    void'(post_case(CASE_TOKEN_BEAT, 4, 0, 0, 32, 2500));
    void'(post_case(CASE_ZERO_TOTAL, 2, 0, 0, 1, 2500));
    post_followers();
    void'(post_case(CASE_FINE_MISS, 3, 0, 0, 20, 3000));
    post_followers();
    void'(post_case(CASE_NO_TOKEN, 4, 0, 0, 1, 3000));
    post_followers();
    env.run_batch();
  end

  // after a skip the sampling sweep is the third
  repeat (2) begin
    shr_topp_job job;
    job = post_case(CASE_NO_TOKEN, 4, 0, 0, 1, 600);
    post_followers();
    job = env.sample_job(
        skip_row(
            env.rng.range(20, 600), 0
        ),
        FP32_LOG2E,
        40000,
        32'(env.rng.next()),
        "value above m in sweep 3 after a skip"
    );
    env.change_logit(job, 3, 0, env.above(32'h0000_0000));
    void'(env.post(job));
    if (job.expect_.status != TOPP_CHANGED || job.expect_.pass != 4 || !job.expect_.skipped)
      scoreboard.error("test setup: the skip case does not end CHANGED in pass 4");
    post_followers();
    env.run_batch();
  end

  // changes that are never judged
  repeat (3) begin
    void'(post_case(CASE_PAST_TOKEN_CHANGE, 4, 0, 0, 100, 3000));
    void'(post_case(CASE_DISCARDED_CHANGE, 4, 0, 0, 1, 3000));
    post_followers();
    env.run_batch();
  end
endtask

// FAULT MIXES
// Every error and changed-logit case drawn at random, in batches of one to
// eight jobs with random stalls on every channel, descriptor and logits
// beats interleaved and the two IDs reordered. The capture registers are
// checked after each batch against the first failing response at the ports.
task fault_mix();
  localparam int JOBS = 70;
  int jobs;
  env.axi_memory.backpressure = 1;
  env.axi_memory.interleave = 1;
  env.axi_memory.reorder = 1;
  foreach (env.axi_memory.stall_percent[i])
    env.axi_memory.stall_percent[i] = env.rng.range(5, 40);
  env.poll_status = 1;
  port_view_start();
  jobs = 0;
  while (jobs < JOBS) begin
    int batch;
    batch = env.rng.range(1, 8);
    repeat (batch) begin
      fault_case_e kind;
      int pass;
      bit greedy;
      kind = env.rng.chance(25) ? CASE_CLEAN : fault_case_e'(env.rng.range(1, CASE_VALIDATION));
      case (kind)
        CASE_ABOVE, CASE_LATER_NONFINITE: pass = env.rng.range(2, 4);
        CASE_READ_HELD: pass = env.rng.range(2, 4);
        default: pass = env.rng.range(1, 4);
      endcase
      greedy = case_greedy_allowed(kind, pass) && env.rng.chance(25);
      void'(post_case(kind, pass, env.rng.chance(50), greedy, 1, 3000));
      jobs++;
    end
    env.run_batch();
    check_first_failure("batch");
  end
  env.check_counters();
endtask

// FATAL WINDOWS
// A descriptor read error on the first and on the last of the outstanding
// descriptor reads, with no job running and with four jobs running. Jobs
// ahead of the failing descriptor complete, then the block halts at it, and
// after a restart every job completes exactly once.
task fatal_windows();
  port_view_start();
  fatal_window(0, 6, 0, 0);
  fatal_window(0, 4, 3, 1);
  fatal_window(0, 8, 3, 0);
  fatal_window(4, 4, 0, 1);
  fatal_window(4, 4, 3, 0);

  // a completion write error on the only job, with nothing behind it
  for (int decerr = 0; decerr < 2; decerr++) begin
    shr_topp_job job;
    env.check_interrupts();
    job = env.post_item(clean_item(400));
    env.fail_record(scoreboard.next_comp_index, decerr ? 2'b11 : 2'b10);
    env.doorbell();
    wait_job(job, 20000);
    check_halt(job.comp_index, 1, env.desc_tail);
    check_first_failure("completion write of the only job");
    env.memory.write_errors.delete();
    restart(env.desc_tail);
    void'(env.post_item(clean_item(400)));
    env.run_batch();
  end
endtask

task fatal_window(int running_count, int posted, int failing_at, bit decerr);
  shr_topp_job running[$];
  shr_topp_job jobs[$];
  shr_topp_job failing;
  int waited;
  env.check_interrupts();
  descriptor_error_cycle = 0;
  repeat (running_count) running.push_back(env.post_item(fault_item(FAULT_NONE, 1, 0, 1500, 3000)));
  if (running_count > 0) begin
    int beats_before;
    beats_before = descriptor_beats;
    env.doorbell();
    waited = 0;
    while (descriptor_beats - beats_before < running_count && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    wait_cycles(20);
  end
  repeat (posted) jobs.push_back(env.post_item(clean_item(300)));
  failing = jobs[failing_at];
  env.fail_descriptor(failing, decerr ? 2'b11 : 2'b10);
  env.doorbell();
  waited = 0;
  while (descriptor_error_cycle == 0 && waited < 20000) begin
    @(posedge env.axi.clk);
    waited++;
  end
  if (descriptor_error_cycle == 0) begin
    scoreboard.error("the failing descriptor read never returned");
    return;
  end
  $display(
      "fatal window: %0d jobs running, descriptor %0d of %0d fails with %0d reads ahead of it and %0d behind it",
      running_count, failing_at, posted, descriptor_error_ahead, descriptor_error_behind);
  if (failing_at == 0 && descriptor_error_ahead != 0)
    scoreboard.error("test setup: the failing descriptor read was not the first outstanding");
  if (failing_at == posted - 1 && descriptor_error_behind != 0)
    scoreboard.error("test setup: the failing descriptor read was not the last outstanding");
  if (failing_at == posted - 1 && descriptor_error_ahead == 0)
    scoreboard.error("test setup: the failing descriptor read had no read ahead of it");

  foreach (running[i]) wait_job(running[i], 100000);
  check_halt(failing.desc_index, 0, failing.desc_index);
  foreach (jobs[i]) begin
    if (i < failing_at && !jobs[i].completed)
      scoreboard.error($sformatf("job %0d ahead of the failing descriptor has no record", jobs[i].number));
    if (i >= failing_at && (jobs[i].completed || jobs[i].first_read_cycle != 0)) begin
      scoreboard.error($sformatf(
                       "job %0d at or behind the failing descriptor ran before the restart",
                       jobs[i].number));
    end
  end
  check_first_failure("descriptor window");
  env.memory.read_errors.delete();
  restart(failing.desc_index);
  env.wait_jobs();
endtask

// HALT RACES
// ENABLE written while a halt drains sets the bit, starts no fetch, and is
// cleared at the halt. A second failure in one halt leaves FATAL_INFO and the
// capture registers with the first: a completion write error after a
// descriptor read error, and two completion write errors.
task halt_races();
  shr_topp_job running;
  shr_topp_job failing;
  shr_topp_job jobs[$];
  logic [31:0] head;
  int waited;
  int reads_before;
  port_view_start();

  // ENABLE during the drain
  for (int decerr = 0; decerr < 2; decerr++) begin
    env.check_interrupts();
    running = env.post_item(fault_item(FAULT_NONE, 1, 0, 6000, 9000));
    env.doorbell();
    waited = 0;
    while (running.logits_beats == 0 && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    failing = env.post_item(clean_item(300));
    void'(env.post_item(clean_item(300)));
    env.fail_descriptor(failing, decerr ? 2'b11 : 2'b10);
    descriptor_error_cycle = 0;
    env.doorbell();
    waited = 0;
    while (descriptor_error_cycle == 0 && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    reads_before = descriptor_ars;
    env.registers.write(TOPP_REG_CTRL, 32'd1);
    if (running.completed) scoreboard.error("test setup: the drain ended before ENABLE was written");
    env.registers.check(TOPP_REG_CTRL, 32'd1, 32'h0000_0001);
    env.registers.check(TOPP_REG_STATUS, 32'd0, TOPP_STATUS_HALTED);
    wait_job(running, 100000);
    check_halt(failing.desc_index, 0, failing.desc_index);
    if (descriptor_ars != reads_before) begin
      scoreboard.error($sformatf("%0d descriptor reads during the drain after ENABLE was written",
                                 descriptor_ars - reads_before));
    end
    check_first_failure("ENABLE during the drain");
    env.memory.read_errors.delete();
    restart(failing.desc_index);
    env.wait_jobs();
  end

  // a completion write error after a descriptor read error
  env.check_interrupts();
  running = env.build(fault_item(FAULT_NONE, 1, 0, 6000, 9000));
  running.desc.irq = 1;
  void'(env.post(running));
  env.doorbell();
  waited = 0;
  while (running.logits_beats == 0 && waited < 5000) begin
    @(posedge env.axi.clk);
    waited++;
  end
  failing = env.post_item(clean_item(300));
  env.fail_descriptor(failing, 2'b10);
  env.fail_record(scoreboard.next_comp_index, 2'b11);
  descriptor_error_cycle = 0;
  env.doorbell();
  wait_job(running, 100000);
  if (!running.write_failed) scoreboard.error("test setup: the running job's record did not fail");
  check_halt(failing.desc_index, 0, failing.desc_index);
  check_first_failure("descriptor read error, then completion write error");
  env.memory.read_errors.delete();
  env.memory.write_errors.delete();
  restart(failing.desc_index);
  env.wait_jobs();

  // two completion write errors
  env.check_interrupts();
  repeat (6) jobs.push_back(env.post_item(clean_item(300)));
  env.fail_record((scoreboard.next_comp_index + 1) % env.comp_size, 2'b10);
  env.fail_record((scoreboard.next_comp_index + 2) % env.comp_size, 2'b11);
  env.doorbell();
  wait_job(jobs[1], 20000);
  wait_cycles(3000);
  env.registers.read(TOPP_REG_DESC_HEAD, head);
  if (!jobs[2].write_failed)
    scoreboard.error("test setup: the second record in the halt did not fail");
  check_halt(jobs[1].comp_index, 1, int'(head[15:0]));
  foreach (jobs[i]) begin
    if (jobs[i].completed != (jobs[i].desc_index < int'(head[15:0]))) begin
      scoreboard.error($sformatf(
                       "job %0d at descriptor %0d %s its record with DESC_HEAD %0d",
                       jobs[i].number,
                       jobs[i].desc_index,
                       jobs[i].completed ? "has" : "lacks",
                       head[15:0]
                       ));
    end
  end
  check_first_failure("two completion write errors");
  env.memory.write_errors.delete();
  restart(int'(head[15:0]));
  env.wait_jobs();
  void'(env.post_item(clean_item(300)));
  env.run_batch();
endtask

// CLEAR RACES
// A write-one-to-clear and a write of ERR_INFO are swept cycle by cycle
// across the record's B and the failing R beat. The cycle at which a cause
// or a capture sets inside the block is not visible at the ports, so every
// offset is run: a write that completes at or before the edge of the
// response must leave the new cause or failure set, the outcome must change
// once from set to clear as the write moves later, and a cause cleared at
// any offset must first have shown on the pin, so that none is lost.
localparam int RACE_EARLIEST = -4;
localparam int RACE_LATEST = 10;

task clear_races();
  port_view_start();
  irq_clear_race(TOPP_IRQ_DONE);
  irq_clear_race(TOPP_IRQ_ERROR);
  capture_clear_race(0);
  capture_clear_race(1);
  env.registers.write(TOPP_REG_IRQ_ENABLE, 32'(env.irq_enable));
  env.monitor.irq_enable = env.irq_enable;
endtask

// Waits at edges until the cycle count reaches a value.
task wait_until_cycle(longint unsigned cycle);
  while (env.axi.cycle < cycle) @(posedge env.axi.clk);
endtask

// Checks the outcomes of one sweep of offsets: set for offsets up to 0,
// one change from set to clear, and both outcomes seen.
function void check_race_outcomes(string what, int outcomes[int]);
  int last_set;
  int first_clear;
  last_set = RACE_EARLIEST - 1;
  first_clear = RACE_LATEST + 1;
  foreach (outcomes[offset]) begin
    if (outcomes[offset] == 1 && offset > last_set) last_set = offset;
    if (outcomes[offset] == 0 && offset < first_clear) first_clear = offset;
  end
  $display("%s: set up to offset %0d, clear from offset %0d", what, last_set, first_clear);
  if (first_clear < last_set) scoreboard.error($sformatf("%s: outcome not monotonic", what));
  if (first_clear > RACE_LATEST || last_set < RACE_EARLIEST)
    scoreboard.error($sformatf("test setup: %s: the offsets do not span the set", what));
endfunction

task irq_clear_race(logic [2:0] cause);
  int outcomes[int];
  longint unsigned delay;
  string what;
  what = cause == TOPP_IRQ_DONE ? "cause DONE against its clear" : "cause ERROR against its clear";
  env.registers.write(TOPP_REG_IRQ_ENABLE, 32'(cause));
  env.monitor.irq_enable = cause;
  delay = 0;
  for (int round = RACE_EARLIEST - 1; round <= RACE_LATEST; round++) begin
    shr_topp_job job;
    shr_topp_row row;
    logic [31:0] status;
    longint unsigned w_edge;
    int offset;
    int writes_before;
    int waited;
    env.check_interrupts();
    row = env.new_row(env.rng.range(1, 16));
    env.fill_row(row, PROFILE_SPREAD);
    job = env.greedy_job(row, what);
    job.desc.irq = cause == TOPP_IRQ_DONE;
    if (cause == TOPP_IRQ_ERROR) job.desc.opcode = 4'd0;
    void'(env.post(job));
    writes_before = w_count;
    env.doorbell();
    waited = 0;
    while (w_count == writes_before && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    w_edge = w_cycle;

    // the first round measures the delay from W to B
    if (round < RACE_EARLIEST) begin
      wait_job(job, 5000);
      wait_cycles(1);
      delay = b_cycle - w_edge;
      env.wait_jobs();
      continue;
    end

    // a write completes three edges after the edge it is called at
    wait_until_cycle(w_edge + delay + longint'(round) - 3);
    env.registers.write(TOPP_REG_IRQ_STATUS, 32'(cause));
    wait_job(job, 5000);
    wait_cycles(12);
    env.registers.read(TOPP_REG_IRQ_STATUS, status);
    scoreboard.irq_expected = status[2:0] & cause;
    offset = int'(longint'(apb_write_cycle) - longint'(b_cycle));
    outcomes[offset] = (status[2:0] & cause) != 0;
    if (offset <= 0 && !outcomes[offset]) begin
      scoreboard.error($sformatf("%s: a clear at offset %0d from the B lost the cause", what, offset));
    end
    if (!outcomes[offset] && irq_last_high < w_edge) begin
      scoreboard.error($sformatf("%s: the clear at offset %0d removed a cause the pin never showed",
                                 what, offset));
    end
    env.wait_jobs();
  end
  check_race_outcomes(what, outcomes);
  env.check_interrupts();
endtask

// A read error on a one-beat greedy row against a write of ERR_INFO, with
// the capture registers clear or holding an older failure.
task capture_clear_race(bit with_older);
  int outcomes[int];
  longint unsigned delay;
  string what;
  what = with_older ? "new failure against ERR_INFO with an older one held" :
      "new failure against ERR_INFO";
  delay = 0;
  for (int round = RACE_EARLIEST - 1; round <= RACE_LATEST; round++) begin
    shr_topp_job older;
    shr_topp_job job;
    shr_topp_row row;
    logic [31:0] info;
    logic [31:0] addr;
    longint unsigned ar_edge;
    int offset;
    int waited;
    env.registers.write(TOPP_REG_ERR_INFO, 32'd0);
    if (with_older) begin
      row = env.new_row(env.rng.range(1, 16));
      env.fill_row(row, PROFILE_SPREAD);
      older = env.greedy_job(row, "older failure");
      env.fail_beat(older, 1, 0, 2'b11);
      void'(env.post(older));
      env.run_batch();
    end
    row = env.new_row(env.rng.range(1, 16));
    env.fill_row(row, PROFILE_SPREAD);
    job = env.greedy_job(row, what);
    env.fail_beat(job, 1, 0, 2'b10);
    void'(env.post(job));
    env.doorbell();
    waited = 0;
    while (job.first_read_cycle == 0 && waited < 5000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    ar_edge = job.first_read_cycle;
    if (round < RACE_EARLIEST) begin
      wait_job(job, 5000);
      wait_cycles(1);
      delay = first_beat_cycle(job, 1) - ar_edge;
      env.wait_jobs();
      continue;
    end
    wait_until_cycle(ar_edge + delay + longint'(round) - 3);
    env.registers.write(TOPP_REG_ERR_INFO, 32'd0);
    wait_job(job, 5000);
    env.registers.read(TOPP_REG_ERR_INFO, info);
    env.registers.read(TOPP_REG_ERR_ADDR_LO, addr);
    offset = int'(longint'(apb_write_cycle) - longint'(first_beat_cycle(job, 1)));
    outcomes[offset] = info[0];
    if (info[0] && ((info & 32'h0000_0f3f) != (32'h1 | (32'h2 << 2) | (32'(job.tag) << 4) |
                                               (32'(TOPP_SOURCE_LOGITS) << 8)) ||
                    addr != 32'(job.row_addr))) begin
      scoreboard.error($sformatf(
                       "%s: offset %0d leaves ERR_INFO %h and ERR_ADDR_LO %h, not the new failure",
                       what,
                       offset,
                       info,
                       addr
                       ));
    end
    if (offset <= 0 && !info[0]) begin
      scoreboard.error($sformatf("%s: a write at offset %0d from the R beat lost the failure", what,
                                 offset));
    end
    env.wait_jobs();
  end
  env.registers.write(TOPP_REG_ERR_INFO, 32'd0);
  failure_seen = 0;
  check_race_outcomes(what, outcomes);
  env.check_interrupts();
endtask

// DOORBELLS AGAINST FETCHES
// DESC_TAIL written while a descriptor read is presented, outstanding or
// returning, on a ring of eight entries. Each descriptor up to the new tail
// must be read once in ring order, never past it, and run once.
task doorbell_races();
  int during;
  env.registers.write(TOPP_REG_CTRL, 32'd0);
  env.desc_size = 8;
  env.configure();
  env.axi_memory.backpressure = 1;
  foreach (env.axi_memory.stall_percent[i]) env.axi_memory.stall_percent[i] = 0;
  env.axi_memory.stall_percent[CHANNEL_AR] = 60;
  port_view_start();
  during = 0;
  for (int round = 0; round < 64; round++) begin
    int mode;
    int delay;
    int reads;
    int waited;
    mode  = round % 4;
    delay = (round / 4) % 5;
    waited = 0;
    while (scoreboard.pending_jobs() >= 6 && waited < 20000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    void'(env.post_item(clean_item(40)));
    reads  = descriptor_ars;
    waited = 0;
    case (mode)
      // cycles after the previous descriptor read was accepted
      0: begin
        while (descriptor_ars == reads && waited < 400 && scoreboard.pending_jobs() > 0) begin
          @(posedge env.axi.clk);
          waited++;
        end
        wait_cycles(delay);
      end
      // a descriptor read presented and not yet accepted
      1: begin
        while (!(env.axi.arvalid === 1'b1 && env.axi.arid == 7'(TOPP_ID_DESCRIPTOR) &&
                 env.axi.arready !== 1'b1) && waited < 400) begin
          @(posedge env.axi.clk);
          waited++;
        end
      end
      // around the return of the last descriptor read
      2: wait_until_cycle(descriptor_ar_cycle + 299 + longint'(delay));
      default: ;
    endcase
    env.doorbell();
    if ((port_reads.exists(TOPP_ID_DESCRIPTOR) && port_reads[TOPP_ID_DESCRIPTOR].size() > 0) ||
        (env.axi.arvalid === 1'b1 && env.axi.arid == 7'(TOPP_ID_DESCRIPTOR)))
      during++;
  end
  env.wait_jobs();
  $display("doorbells: %0d of 64 tail writes landed during a descriptor fetch", during);
  if (during < 16) scoreboard.error("test setup: too few tail writes landed during a fetch");
  check_first_failure("doorbells");
endtask

// RECORDS OVER A ROW IN FLIGHT
// A job whose row lies over the completion slots of the jobs ahead of it,
// so that their records land in the row while it is read. The memory view
// keeps what each sweep was served, and the model's record is taken again
// from those values, so the job must complete with exactly that record. In
// half the rounds the records hold only values below the row's maximum, so
// that they change the keys rather than end the job at once.
task record_overlap();
  int changed_jobs;

  // the ring in the middle of its region, so that a row can start below it
  env.registers.write(TOPP_REG_CTRL, 32'd0);
  env.comp_base = env.comp_base + 64'h10_0000;
  env.configure();
  port_view_start();
  changed_jobs = 0;
  for (int round = 0; round < 8; round++) begin
    shr_topp_job job;
    shr_topp_row row;
    shr_topp_row_slot slot;
    bit quiet_records;
    bit greedy;
    int first_slot;
    int below;
    quiet_records = round >= 4;
    greedy = round % 4 == 3;
    first_slot = scoreboard.next_comp_index;
    repeat (4) begin
      shr_topp_job ahead;
      ahead = env.build(clean_item(200));
      if (quiet_records) ahead.desc.cookie = fp32_of(env.uniform(-100.0, -1.0));
      void'(env.post(ahead));
    end

    // long enough that later sweeps are issued after the records land
    row = env.new_row(16 * (greedy ? 1500 : env.rng.range(600, 1500)));
    if (quiet_records) begin
      foreach (row.logits[i]) row.logits[i] = fp32_of(env.uniform(35.0, 40.0));
    end else begin
      env.fill_row(row, round % 2 == 0 ? PROFILE_SPREAD : PROFILE_INTEGERS);
    end
    below = greedy ? env.rng.range(900, 1300) : env.rng.range(0, 500);
    job = env.make_job(
        greedy ? TOPP_OP_GREEDY : TOPP_OP_SAMPLE,
        row,
        FP32_LOG2E,
        env.rng.range(30000, 65536),
        32'(env.rng.next()),
        "row over completion slots",
        env.comp_base + 64 * longint'(first_slot) - 64 * longint'(below)
    );
    slot = env.view.slot_of(job.row_addr);
    slot.keep_served = 1;
    void'(env.post(job));
    void'(env.post_item(clean_item(200)));
    fork
      begin
        shr_topp_job watched;
        shr_topp_row_slot watched_slot;
        int seen;
        watched = job;
        watched_slot = slot;
        seen = 0;
        while (!watched.issued) begin
          @(posedge env.axi.clk);
          if (watched_slot.served_changes != seen) begin
            seen = watched_slot.served_changes;
            watched.expect_ = env.model.predict(topp_desc_decode(watched.desc_beat),
                                                watched.desc_index, watched.row);
          end
        end
      end
    join_none
    env.run_batch();
    $display("record overlap %0d: %0d logits served changed, record status %h pass %0d token %0d",
             round, slot.served_changes, job.expect_.status, job.expect_.pass, job.expect_.token);
    if (slot.served_changes > 0) changed_jobs++;
  end
  if (changed_jobs < 6) scoreboard.error("test setup: too few rows saw a record land while read");
endtask
