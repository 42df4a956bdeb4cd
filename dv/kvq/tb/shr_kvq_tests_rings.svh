// Ring tests of the quantizer, included in shr_kvq_tests.

// Sets both ring sizes with ENABLE clear and no job in flight, then enables.
task resize_rings(int desc_entries, int comp_entries);
  env.registers.write(KVQ_REG_CTRL, 32'd0);
  env.desc_size = desc_entries;
  env.comp_size = comp_entries;
  env.configure();
  scoreboard.next_comp_index = 0;
endtask

function shr_kvq_job post_short();
  return post_of(
      env.rng.chance(
          50
      ) ? DATA_WIDE : DATA_HASHED,
      env.rng.below(
          2
      ),
      env.rng.range(
          1, 3
      ),
      env.rng.range(
          1, 16)
  );
endfunction

// DESCRIPTOR RING WRAP
// Rings of three and two entries, so that at most two and one descriptors are
// posted. Software posts into each entry as soon as DESC_HEAD has passed it,
// then in batches that fill the ring, wrapping it many times.
task desc_wrap();
  localparam int JOBS = 24;
  int sizes[2] = '{3, 2};
  foreach (sizes[i]) begin
    int entries;
    int posted;
    int polls;
    entries = sizes[i];
    resize_rings(entries, 1024);

    // the tail chases the head
    posted = 0;
    polls  = 0;
    while (posted < JOBS && polls < 20000) begin
      logic [31:0] head;
      int free;
      env.registers.read(KVQ_REG_DESC_HEAD, head);
      free = entries - 1 - (env.desc_tail - int'(head[15:0]) + entries) % entries;
      if (free > 0) begin
        repeat (free) void'(post_short());
        posted += free;
        env.doorbell();
      end
      polls++;
    end
    if (posted < JOBS) scoreboard.error($sformatf("ring of %0d entries stayed full", entries));
    env.wait_jobs();

    // full batches, the ring idle between them
    repeat (JOBS / (entries - 1) / 2) begin
      repeat (entries - 1) void'(post_short());
      env.run_batch();
    end
  end
endtask

// COMPLETION RING FULL
// Four slots hold three records at most, counting the slots reserved for jobs
// in the job table. Software holds COMP_HEAD back: dispatch must stop with
// the ring full, no unread record may be overwritten, and each move of
// COMP_HEAD lets exactly as many more jobs through.
task comp_full();
  localparam int SLOTS = 4;
  localparam int JOBS = 11;
  localparam int SETTLE = 5000;
  shr_kvq_job jobs[$];
  int head;
  resize_rings(256, SLOTS);
  for (int index = 0; index < JOBS; index++) jobs.push_back(post_short());
  env.doorbell();

  head = 0;
  while (head < JOBS) begin
    int allowed;
    int step;
    int waited;
    logic [31:0] status;
    allowed = head + SLOTS - 1 < JOBS ? head + SLOTS - 1 : JOBS;
    waited  = 0;
    while (scoreboard.completed_jobs < allowed && waited < 100000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    repeat (SETTLE) @(posedge env.axi.clk);
    if (scoreboard.completed_jobs != allowed) begin
      scoreboard.error($sformatf(
                       "%0d records with COMP_HEAD %0d in a ring of %0d slots, expected %0d",
                       scoreboard.completed_jobs,
                       head % SLOTS,
                       SLOTS,
                       allowed
                       ));
      break;
    end

    // the ring holds: tail, taken descriptors, nothing in flight
    env.registers.check(KVQ_REG_COMP_TAIL, 32'(allowed % SLOTS), 32'h0000_ffff);
    env.registers.check(KVQ_REG_DESC_HEAD, 32'(allowed), 32'h0000_ffff);
    env.registers.read(KVQ_REG_STATUS, status);
    if (status[7:4] != 4'd0) begin
      scoreboard.error($sformatf("STATUS.IN_FLIGHT %0d with the completion ring full", status[7:4]
                       ));
    end
    if (allowed < JOBS && status[2]) scoreboard.error("ASLEEP with descriptors posted");
    for (int number = head; number < allowed; number++) begin
      shr_kvq_line_t line;
      line = env.memory.read_line(env.comp_base + 64 * (number % SLOTS));
      if (line !== jobs[number].expect_.record_line()) begin
        scoreboard.error(
            $sformatf("unread record of job %0d in slot %0d overwritten", number, number % SLOTS));
      end
    end

    // software reads one to three records
    step = env.rng.range(1, SLOTS - 1);
    if (head + step > allowed) step = allowed - head;
    if (step == 0) break;
    head += step;
    env.registers.write(KVQ_REG_COMP_HEAD, 32'(head % SLOTS));
  end
  env.wait_jobs();
endtask

// DESC_TAIL WRITE DURING A FETCH
// One job is rung, and once its descriptor read is issued more descriptors are
// posted at steps from the AR to past its data, so the tail moves while the
// fetch is under way. Descriptors must be read in ring order, each once.
task tail_fetch();
  longint unsigned fetched[$];
  int steps[$];
  int latency;
  int expected_index;
  int during_fetch;
  latency = env.axi_memory.read_latency;
  steps = '{
      0,
      1,
      2,
      3,
      5,
      latency / 2,
      latency - 3,
      latency - 1,
      latency,
      latency + 1,
      latency + 3
  };
  during_fetch = 0;
  fork
    forever begin
      @(posedge env.axi.clk);
      if (env.axi.arvalid === 1'b1 && env.axi.arready === 1'b1 && env.axi.arid == 7'd64)
        fetched.push_back(64'(env.axi.araddr));
    end
  join_none

  foreach (steps[i]) begin
    longint unsigned desc_bytes;
    int waited;
    void'(post_short());
    desc_bytes = scoreboard.desc_bytes_read;
    env.doorbell();
    waited = 0;
    while (scoreboard.desc_bytes_read == desc_bytes && waited < 1000) begin
      @(posedge env.axi.clk);
      waited++;
    end
    if (waited == 1000) scoreboard.error("no descriptor read after a doorbell");
    repeat (steps[i]) @(posedge env.axi.clk);
    repeat (1 + i % 3) void'(post_short());
    env.doorbell();
    if (env.monitor.reads_on(64) > 0) during_fetch++;
    env.wait_jobs();
  end

  $display("tail-fetch: %0d of %0d tail writes answered with a descriptor read outstanding",
           during_fetch, steps.size());
  if (during_fetch == 0) scoreboard.error("no tail write met a descriptor fetch");

  // ring order from entry 0
  expected_index = 0;
  foreach (fetched[i]) begin
    if (fetched[i] != env.desc_base + 64 * expected_index) begin
      scoreboard.error($sformatf(
                       "descriptor read %0d at %h, expected entry %0d at %h",
                       i,
                       fetched[i],
                       expected_index,
                       env.desc_base + 64 * expected_index
                       ));
      break;
    end
    expected_index = (expected_index + 1) % env.desc_size;
  end
  if (expected_index != env.desc_tail) begin
    scoreboard.error($sformatf(
                     "%0d descriptor reads for %0d descriptors", fetched.size(), env.jobs_posted));
  end
endtask
