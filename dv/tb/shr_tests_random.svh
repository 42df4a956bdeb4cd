// Constrained-random tests, included in shr_tests.

localparam int MIX_JOBS = 40;  // jobs of each random-mix test
localparam int MIX_PAGES = 96;
localparam int MIX_TOPK = 64;

shr_ref_job batch_jobs[$];  // jobs posted since the last capture check
int injected;
int injections_skipped;

// DRAWS
function shr_memory_profile draw_profile();
  shr_memory_profile profile;
  profile = new();
  profile.srandom(int'(env.rng.next()));
  for (int attempt = 0; attempt < RANDOMIZE_ATTEMPTS; attempt++) begin
    if (profile.randomize()) begin
      apply_profile(profile);
      return profile;
    end
  end
  env.scoreboard.error("memory profile: randomize failed");
  return profile;
endfunction

function void apply_profile(shr_memory_profile profile);
  env.axi_memory.read_latency = int'(profile.read_latency);
  env.axi_memory.write_latency = int'(profile.write_latency);
  env.axi_memory.backpressure = profile.backpressure;
  env.axi_memory.stall_percent[CHANNEL_AR] = int'(profile.ar_stall);
  env.axi_memory.stall_percent[CHANNEL_R] = int'(profile.r_stall);
  env.axi_memory.stall_percent[CHANNEL_AW] = int'(profile.aw_stall);
  env.axi_memory.stall_percent[CHANNEL_W] = int'(profile.w_stall);
  env.axi_memory.stall_percent[CHANNEL_B] = int'(profile.b_stall);
  env.axi_memory.aw_hold_percent = int'(profile.aw_hold);
  env.axi_memory.interleave = profile.interleave;
  env.axi_memory.reorder = profile.reorder;
endfunction

function shr_job_item draw_item(int max_pages, int max_topk, bit allow_append, bit allow_errors,
                                int fixed_pages = 0);
  shr_job_item item;
  item = new();
  item.srandom(int'(env.rng.next()));
  item.max_pages = max_pages;
  item.max_topk = max_topk;
  item.allow_append = allow_append;
  item.allow_errors = allow_errors;
  item.fixed_pages = fixed_pages;

  for (int attempt = 0; attempt < RANDOMIZE_ATTEMPTS; attempt++) if (item.randomize()) return item;
  env.scoreboard.error(
      $sformatf(
      "job item: randomize failed (pages %0d, k %0d, fixed %0d)", max_pages, max_topk, fixed_pages
      ));
  return null;
endfunction

// POSTING
// Every item gets a context of its own, so that no job posted before an
// injected error reads or writes its address. The attend behind an append
// shares the append's context and is predicted with the error in place.
function void post_item(shr_job_item item, int batch);
  shr_context context_;
  shr_descriptor descriptor;
  context_ =
      env.new_context(item.pages, item.heads, item.length, item.profile, item.negative_query);
  if (item.last_tokens < 16) context_.poison_unused_rows(env.memory);
  $display("%s: batch %0d job %0d: %s", env.test_name, batch, env.desc_tail, item.describe());
  if (item.append) begin
    descriptor = env.append_descriptor(context_, int'(item.append_page), int'(item.append_slot));
  end else begin
    descriptor =
        env.attend_descriptor(context_, int'(item.heads), int'(item.topk), int'(item.length));
    descriptor.page_list = item.page_list;
  end
  descriptor.irq = item.irq;
  inject_error(item, descriptor);
  batch_jobs.push_back(env.post(descriptor));
  if (item.append && item.attend_after) begin
    descriptor =
        env.attend_descriptor(context_, int'(item.heads), int'(item.topk), int'(item.length));
    descriptor.page_list = item.page_list;
    batch_jobs.push_back(env.post(descriptor));
  end
endfunction

// ERROR INJECTION
// A scratch model predicts the job without the error. One beat of the chosen
// burst of the chosen stream then answers SLVERR or DECERR, and the real
// prediction that follows sees it.
function void inject_error(shr_job_item item, shr_descriptor descriptor);
  shr_ref_model scratch;
  shr_ref_job job;
  longint unsigned desc_addr;
  longint unsigned addr;
  int candidates[$];
  int position;
  int chosen;
  logic [1:0] resp;
  if (item.inject == INJECT_NONE) return;
  scratch   = new(env.model.image);
  desc_addr = env.desc_base + 64 * env.desc_tail;
  scratch.image.write_line(desc_addr, descriptor.pack());
  job =
      scratch.predict(desc_addr, env.desc_tail, env.comp_base + 64 * env.comp_tail, env.comp_tail);
  if (job.status != 8'h00) begin
    env.scoreboard.error(
        $sformatf(
        "job %0d fails before any error is injected (status %02h)", env.desc_tail, job.status));
    return;
  end
  resp = item.decerr ? 2'b11 : 2'b10;
  if (item.inject == INJECT_READ) begin
    foreach (job.reads[i]) if (job.reads[i].cls == int'(item.stream)) candidates.push_back(i);
  end else begin
    foreach (job.writes[i]) if (job.writes[i].point == int'(item.stream)) candidates.push_back(i);
  end
  if (candidates.size() == 0) begin
    injections_skipped++;
    $display("%s: job %0d issues no burst of stream %0d, no error injected", env.test_name,
             env.desc_tail, item.stream);
    return;
  end

  // This index expression stops Verilator with an internal error when written
  // inside the brackets, so the position goes through a variable.
  position = int'(item.pick) * candidates.size() / 100;
  chosen   = candidates[position];
  if (item.inject == INJECT_READ) begin
    addr = job.reads[chosen].addr + 64 * env.rng.below(job.reads[chosen].beats);
    env.memory.add_read_error(addr, 64, resp);
  end else begin
    addr = job.writes[chosen].addr + 64 * env.rng.below(job.writes[chosen].beats);
    env.memory.add_write_error(addr, 64, resp);
  end
  injected++;
  $display("%s: job %0d: %s %s at %h", env.test_name, env.desc_tail,
           item.decerr ? "DECERR" : "SLVERR", item.inject == INJECT_READ ? "read" : "write", addr);
endfunction

// ERROR CAPTURE AFTER A BATCH
// The capture holds the first failing response in time, so with several
// failing jobs it may name any of them. JOB is the tag the scoreboard gives
// the job, SOURCE and RESP follow from the status the model predicts.
task check_batch_capture(int batch);
  logic [31:0] info;
  logic [31:0] expected[$];
  bit matched;
  foreach (batch_jobs[i]) begin
    logic [7:0] status;
    logic [31:0] fields;
    bit write;
    int tag;
    status = batch_jobs[i].status;
    if (status < 8'h10) continue;
    write = status >= 8'h30;
    tag = env.scoreboard.job_tag(batch_jobs[i]);
    fields = 32'h1 | (32'(write) << 1);
    fields |= 32'((status[7:4] == 4'h2 || status[7:4] == 4'h4) ? 2'b11 : 2'b10) << 2;
    fields |= 32'(tag) << 4;
    fields |= 32'(write ? status[3:0] - 4'd1 : status[3:0]) << 8;
    expected.push_back(fields);
  end
  env.registers.read(SHR_REG_ERR_INFO, info);
  if (expected.size() == 0) begin
    if (info[0] !== 1'b0) begin
      env.scoreboard.error($sformatf("batch %0d: no job failed, ERR_INFO %h", batch, info));
    end
  end else begin
    matched = 0;
    foreach (expected[i]) if ((info & 32'h0000_0f3f) === expected[i]) matched = 1;
    if (matched) begin
      env.scoreboard.pass($sformatf("batch %0d: ERR_INFO %h names a failing job", batch, info));
    end else begin
      env.scoreboard.error($sformatf(
                           "batch %0d: ERR_INFO %h names none of %p", batch, info, expected));
    end
  end
  env.registers.write(SHR_REG_ERR_INFO, 32'd0);
  env.monitor.error_seen = 0;
  env.memory.read_errors.delete();
  env.memory.write_errors.delete();
  batch_jobs.delete();
endtask

// RANDOM ATTENDS
// Eight batches of one to three attends with a memory profile each, no errors.
task random_jobs();
  for (int batch = 0; batch < 8; batch++) begin
    shr_memory_profile profile;
    profile = draw_profile();
    $display("%s: batch %0d memory: %s", env.test_name, batch, profile.describe());
    repeat (env.rng.range(
        1, 3
    )) begin
      shr_job_item item;
      item = draw_item(200, 256, 0, 0);
      if (item != null) post_item(item, batch);
    end
    env.run_batch();
    check_batch_capture(batch);
  end
endtask

// RANDOM MIX
// Attends and appends with injected read and write errors, in batches of one
// to four items, until MIX_JOBS jobs have run.
task random_mix();
  int jobs;
  int batch;
  jobs = 0;
  batch = 0;
  injected = 0;
  injections_skipped = 0;
  while (jobs < MIX_JOBS) begin
    shr_memory_profile profile;
    profile = draw_profile();
    $display("%s: batch %0d memory: %s", env.test_name, batch, profile.describe());
    repeat (env.rng.range(
        1, 4
    )) begin
      shr_job_item item;
      item = draw_item(MIX_PAGES, MIX_TOPK, 1, 1);
      if (item == null) continue;
      post_item(item, batch);
      jobs += (item.append && item.attend_after) ? 2 : 1;
    end
    env.run_batch();
    check_batch_capture(batch);
    batch++;
  end
  $display("%s: figure: %0d jobs in %0d batches, %0d errors injected, %0d injections skipped",
           env.test_name, jobs, batch, injected, injections_skipped);
endtask
