// Append and design-review tests, included in shr_tests.

localparam int BIG_EXPONENT = 130;  // keys near 8, far above the hashed fill
localparam int TINY_EXPONENT = 110;  // keys near 2^-17, far below it

// CONTEXT HELPERS
function logic [15:0] make_bf16(bit negative, int exponent);
  return {negative, 8'(exponent), 7'(env.rng.next())};
endfunction

// Every channel of the page's summary gets the same bounds.
function void write_summary(shr_context context_, int page, logic [15:0] low, logic [15:0] high);
  for (int beat = 0; beat < 8; beat++) begin
    shr_line_t line;
    for (int i = 0; i < 16; i++) begin
      line[16*i+:16] = low;
      line[256+16*i+:16] = high;
    end
    env.memory.write_line(context_.frame_addr(page) + 8192 + 64 * beat, line);
  end
endfunction

// Key row of one slot. A sign of 2 picks a random sign per channel.
function void write_key(shr_context context_, int page, int slot, int exponent, int sign);
  for (int group = 0; group < 4; group++) begin
    shr_line_t line;
    for (int i = 0; i < 32; i++) begin
      line[16*i+:16] = make_bf16(sign == 2 ? env.rng.chance(50) : sign[0], exponent);
    end
    env.memory.write_line(context_.frame_addr(page) + 256 * slot + 64 * group, line);
  end
endfunction

function bit selects(shr_ref_job job, int page);
  foreach (job.selected[i]) if (job.selected[i] == page) return 1;
  return 0;
endfunction

// The job as a model that has seen none of the posted appends would predict it.
function shr_ref_job predict_without_appends(shr_ref_job job);
  shr_ref_model scratch;
  scratch = new(env.memory);
  return scratch.predict(
      env.desc_base + 64 * job.desc_index, job.desc_index, job.comp_addr, job.comp_index
  );
endfunction

// BF16 to real by the format's definition, with subnormals as zero.
function real bf16_value(logic [15:0] value);
  real magnitude;
  int  exponent;
  if (value[14:7] == 8'd0) return 0.0;

  // A cast inside the exponent of ** stops Verilator with an internal error,
  // so the unbiased exponent goes through a variable.
  exponent  = int'(value[14:7]) - 127;
  magnitude = (1.0 + real'(value[6:0]) / 128.0) * 2.0 ** exponent;
  return value[15] ? -magnitude : magnitude;
endfunction

// The summary that the design wrote must be exactly the channel-wise minimum
// and maximum of the keys of the given slots.
function void check_summary_bounds(shr_context context_, int page, int slots[$], string label);
  int mismatches;
  mismatches = 0;
  for (int channel = 0; channel < 128; channel++) begin
    real low;
    real high;
    real expected_low;
    real expected_high;
    longint unsigned line_addr;
    line_addr = context_.frame_addr(page) + 8192 + 64 * (channel / 16);
    low = bf16_value(env.memory.read_half(line_addr + 2 * (channel % 16)));
    high = bf16_value(env.memory.read_half(line_addr + 32 + 2 * (channel % 16)));
    foreach (slots[i]) begin
      real key;
      key = bf16_value(
          env.memory.read_half(context_.frame_addr(page) + 256 * slots[i] + 2 * channel));
      if (i == 0 || key < expected_low) expected_low = key;
      if (i == 0 || key > expected_high) expected_high = key;
    end
    if (low != expected_low || high != expected_high) begin
      if (mismatches < 4) begin
        env.scoreboard.error($sformatf(
                             "%s: page %0d channel %0d summary [%g, %g], keys span [%g, %g]",
                             label,
                             page,
                             channel,
                             low,
                             high,
                             expected_low,
                             expected_high
                             ));
      end
      mismatches++;
    end
  end
  if (mismatches == 0) env.scoreboard.pass($sformatf("%s: summary bounds the keys", label));
endfunction

function void expect_selection(shr_ref_job job, int page, bit selected, string label);
  if (selects(job, page) != selected) begin
    env.scoreboard.error($sformatf(
                         "%s: model %s page %0d, test meant the opposite",
                         label,
                         selected ? "leaves out" : "selects",
                         page
                         ));
  end
endfunction

// REVIEW FINDING 1: SLOT 0, SLOT 1 AND AN ATTEND ON ONE PAGE
// With a negative query the page ranks first only when the attend sees both
// keys (one all positive, one all negative). Its old summary is zero, and with
// key 0 alone every bound is negative.
task append_hazard();
  for (int round = 0; round < 4; round++) begin
    shr_context context_;
    shr_descriptor descriptor;
    shr_ref_job job;
    int page;
    env.axi_memory.write_latency = (round == 1) ? 300 : 20;
    env.axi_memory.backpressure = (round >= 2);
    env.axi_memory.interleave = (round == 3);
    env.axi_memory.aw_hold_percent = (round == 3) ? 3 : 0;
    page = 5 + 7 * round;
    context_ = env.new_context(40, 2, 40 * 16 - round, SUMMARY_RANDOM, 1);
    write_summary(context_, page, 16'h0000, 16'h0000);
    write_key(context_, page, 0, BIG_EXPONENT, 0);
    write_key(context_, page, 1, BIG_EXPONENT, 1);
    void'(env.post(env.append_descriptor(context_, page, 0)));
    void'(env.post(env.append_descriptor(context_, page, 1)));
    descriptor = env.attend_descriptor(context_, 2, 2, 40 * 16 - round);
    descriptor.page_list = round[0];
    job = env.post(descriptor);
    expect_status(job, 8'h00);
    expect_selection(job, page, 1, "hazard");
    expect_selection(predict_without_appends(job), page, 0, "hazard without appends");
    env.run_batch();
    check_summary_bounds(context_, page, '{0, 1}, "hazard");
  end
  if (env.scoreboard.coverage.hits["append_then_read_same_frame"] == 0) begin
    env.scoreboard.error("no summary read was issued behind an append to its frame");
  end
endtask

// REVIEW FINDING 2: FAILED APPEND READS, THEN AN APPEND AND AN ATTEND
task append_read_error();
  shr_context context_;
  shr_ref_job job;
  int key_page;
  int last_page;
  int summary_page;
  int pages[$];
  context_ = env.new_context(30, 1, 30 * 16, SUMMARY_RANDOM, 1);
  key_page = 11;
  last_page = 29;
  summary_page = 17;

  // failing key read, then an append and an attend of its frame
  write_summary(context_, key_page, 16'h0000, 16'h0000);
  write_key(context_, key_page, 6, TINY_EXPONENT, 2);
  env.memory.add_read_error(context_.frame_addr(key_page) + 256 * 5, 256, 2'b10);
  expect_status(env.post(env.append_descriptor(context_, key_page, 5)), 8'h18);
  expect_status(env.post(env.append_descriptor(context_, key_page, 6)), 8'h00);
  job = env.post(env.attend_descriptor(context_, 1, 2, 30 * 16));
  expect_status(job, 8'h00);
  expect_selection(job, key_page, 0, "key read error");

  // summary read fails on a forced page, which the attend reads only in pass 2
  env.memory.add_read_error(context_.frame_addr(last_page) + 8192, 512, 2'b10);
  expect_status(env.post(env.append_descriptor(context_, last_page, 3)), 8'h19);
  expect_status(env.post(env.append_descriptor(context_, last_page, 0)), 8'h00);
  expect_status(env.post(env.attend_descriptor(context_, 1, 3, 30 * 16)), 8'h00);
  env.run_batch();

  // summary read fails on a scored page, alone
  env.memory.add_read_error(context_.frame_addr(summary_page) + 8192, 512, 2'b10);
  expect_status(env.post(env.append_descriptor(context_, summary_page, 2)), 8'h19);
  env.run_batch();

  // with the errors gone, summary reads of all three frames must not stall
  env.memory.read_errors.delete();
  pages = '{key_page, last_page, summary_page};
  foreach (pages[i]) expect_status(env.post(env.append_descriptor(context_, pages[i], 7)), 8'h00);
  expect_status(env.post(env.attend_descriptor(context_, 1, 4, 30 * 16)), 8'h00);
  env.run_batch();
endtask

// SIXTEEN APPENDS FILL A PAGE, THEN AN ATTEND SELECTS BY THE NEW SUMMARY
// The leaving page starts with bounds of -8 and 8 and gets keys near 2^-17, the
// entering page starts with a zero summary and gets keys of both signs near 8.
task append_fill();
  shr_context context_;
  shr_descriptor descriptor;
  shr_ref_job job;
  shr_ref_job without;
  int leaving;
  int entering;
  int slots[$];
  env.axi_memory.write_latency = 40;
  context_ = env.new_context(48, 3, 48 * 16, SUMMARY_RANDOM, 1);
  leaving = 13;
  entering = 30;
  write_summary(context_, leaving, make_bf16(1, BIG_EXPONENT), make_bf16(0, BIG_EXPONENT));
  write_summary(context_, entering, 16'h0000, 16'h0000);
  for (int slot = 0; slot < 16; slot++) begin
    write_key(context_, leaving, slot, TINY_EXPONENT, 2);
    write_key(context_, entering, slot, BIG_EXPONENT, 2);
    slots.push_back(slot);
  end
  for (int slot = 0; slot < 16; slot++) begin
    void'(env.post(env.append_descriptor(context_, leaving, slot)));
    void'(env.post(env.append_descriptor(context_, entering, slot)));
  end
  descriptor = env.attend_descriptor(context_, 3, 2, 48 * 16);
  descriptor.page_list = 1;
  job = env.post(descriptor);
  without = predict_without_appends(job);
  expect_selection(job, entering, 1, "fill");
  expect_selection(job, leaving, 0, "fill");
  expect_selection(without, entering, 0, "fill without appends");
  expect_selection(without, leaving, 1, "fill without appends");
  env.run_batch();
  check_summary_bounds(context_, leaving, slots, "fill, leaving page");
  check_summary_bounds(context_, entering, slots, "fill, entering page");
endtask

// RANDOM APPENDS AND ATTENDS ON SHARED PAGES
task append_random();
  shr_context contexts[2];
  int shared[2][$];
  int next_slot[2][int];
  for (int c = 0; c < 2; c++) begin
    int pages;
    pages = env.rng.range(12, 60);
    contexts[c] = env.new_context(pages, 4, 16 * pages, SUMMARY_KEYS, env.rng.chance(30));
    shared[c] = '{0, pages - 1, env.rng.range(1, pages - 5), env.rng.range(1, pages - 5)};
    for (int i = 0; i < 4; i++) next_slot[c][shared[c][i]] = 0;
  end
  for (int batch = 0; batch < 10; batch++) begin
    shr_memory_profile profile;
    profile = new();
    profile.srandom(int'(env.rng.next()));
    begin
      bit drawn;
      drawn = 1'b0;
      for (int attempt = 0; attempt < RANDOMIZE_ATTEMPTS && !drawn; attempt++) begin
        drawn = profile.randomize() with {
          backpressure;
          interleave;
          aw_hold inside {[1 : 4]};
        };
      end
      if (!drawn) env.scoreboard.error("memory profile: randomize failed");
    end
    apply_profile(profile);
    $display("%s: batch %0d memory: %s", env.test_name, batch, profile.describe());

    // now and then a key read fails, and the attends around it may fail too
    if (env.rng.chance(30)) begin
      int c;
      int page;
      c = env.rng.below(2);
      page = shared[c][env.rng.below(4)];
      env.memory.add_read_error(contexts[c].frame_addr(page) + 256 * next_slot[c][page], 64, 2'b10);
    end
    repeat (env.rng.range(
        3, 12
    )) begin
      int c;
      c = env.rng.below(2);
      if (env.rng.chance(60)) begin
        int page;
        int slot;
        page = shared[c][env.rng.below(4)];
        slot = env.rng.chance(10) ? 0 : next_slot[c][page];
        next_slot[c][page] = (slot + 1) % 16;
        void'(env.post(env.append_descriptor(contexts[c], page, slot)));
      end else begin
        shr_job_item item;
        item = draw_item(contexts[c].pages, contexts[c].pages, 0, 0, contexts[c].pages);
        if (item != null) begin
          shr_descriptor descriptor;
          descriptor = env.attend_descriptor(contexts[c], int'(item.heads), int'(item.topk),
                                             int'(item.length));
          descriptor.page_list = item.page_list;
          descriptor.irq = item.irq;
          void'(env.post(descriptor));
        end
      end
    end
    env.run_batch();
    env.memory.read_errors.delete();
  end
endtask

// APPEND SPACING
// Appends to different pages, rung together against the 300-cycle memory.
// The figure is the number of cycles between consecutive appends'
// block-table reads at the AR port.
task append_spacing();
  shr_context context_;
  longint unsigned table_reads[$];
  longint unsigned start;
  longint unsigned low;
  longint unsigned high;
  real total;
  int appends;
  env.axi_memory.read_latency = 300;
  env.axi_memory.write_latency = 20;
  appends = 24;
  context_ = env.new_context(64, 1, 64 * 16, SUMMARY_RANDOM);
  for (int i = 0; i < appends; i++) begin
    void'(env.post(env.append_descriptor(context_, 1 + (i * 37) % 62, env.rng.below(16))));
  end
  env.doorbell();
  start = env.axi.cycle;
  while (env.scoreboard.pending_jobs() > 0 && env.axi.cycle - start < 400000) begin
    @(posedge env.axi.clk);
    if (env.axi.arvalid && env.axi.arready && env.axi.araddr >= context_.block_table &&
          env.axi.araddr < context_.block_table + 4 * 64) begin
      table_reads.push_back(env.axi.cycle);
    end
  end
  env.wait_jobs();
  if (table_reads.size() != appends) begin
    env.scoreboard.error($sformatf(
                         "%0d block-table reads for %0d appends", table_reads.size(), appends));
    return;
  end
  low   = '1;
  high  = 0;
  total = 0.0;
  for (int i = 1; i < appends; i++) begin
    longint unsigned gap;
    gap = table_reads[i] - table_reads[i-1];
    if (gap < low) low = gap;
    if (gap > high) high = gap;
    total += real'(gap);
  end
  $display(
      "%s: figure: append spacing %0.1f cycles (min %0d, max %0d) over %0d appends, %0d cycles from first to last block-table read, read latency %0d",
      env.test_name, total / real'(appends - 1), low, high, appends,
      table_reads[appends-1] - table_reads[0], env.axi_memory.read_latency);
endtask

// SECOND REVIEW CASE 1: LATE PAGE-LIST RESPONSES
// The page-list B comes 1,000 cycles late. With an error response the job ends
// with the page-list status and writes no output. With OKAY the output waits.
task review_late_list();
  shr_context context_;
  shr_descriptor descriptor;
  shr_ref_job job;
  shr_context failing[2];
  logic [1:0] responses[2] = '{2'b10, 2'b11};
  int lengths[2] = '{16, 80};

  for (int i = 0; i < 2; i++) begin
    failing[i] = env.new_context(lengths[i] / 16, 2, lengths[i], SUMMARY_RANDOM);
    env.memory.add_write_error(failing[i].page_list_addr, 64, responses[i]);
    env.axi_memory.add_write_delay(failing[i].page_list_addr, 64, 1000);
    descriptor = env.attend_descriptor(failing[i], 2, 4, lengths[i]);
    descriptor.page_list = 1;
    job = env.post(descriptor);
    expect_status(job, responses[i] == 2'b10 ? 8'h33 : 8'h43);
    env.run_batch();
    for (int line = 0; line < 8; line++) begin
      if (env.memory.holds(failing[i].output_addr + 64 * line)) begin
        env.scoreboard.error($sformatf(
                             "output line %0d written after a page-list %s",
                             line,
                             responses[i] == 2'b10 ? "SLVERR" : "DECERR"
                             ));
      end
    end
    if (i == 0) begin
      env.registers.check(SHR_REG_ERR_INFO, 32'h0000_020b, 32'h0000_0f3f);
      env.registers.check(SHR_REG_ERR_ADDR_LO, 32'(failing[i].page_list_addr));
    end
  end

  // a late OKAY holds the output back, and a job behind it still runs
  context_ = env.new_context(60, 3, 60 * 16 - 7, SUMMARY_RANDOM);
  env.axi_memory.add_write_delay(context_.page_list_addr, 128, 1000);
  descriptor = env.attend_descriptor(context_, 3, 40, 60 * 16 - 7);
  descriptor.page_list = 1;
  expect_status(env.post(descriptor), 8'h00);
  context_ = env.new_context(9, 1, 9 * 16, SUMMARY_RANDOM);
  attend(context_, 1, 2, 9 * 16, 1);
  env.run_batch();
  env.memory.write_errors.delete();
  env.axi_memory.write_delays.delete();
endtask

// SECOND REVIEW CASE 2: FAILED APPEND RETRIED FROM THE FAILED SLOT UP
task review_retry();
  shr_context context_;
  int page;

  // slot 0 fails with slot 1 in flight, then both are reissued in slot order
  context_ = env.new_context(24, 1, 24 * 16, SUMMARY_RANDOM);
  page = 7;
  env.axi_memory.write_latency = 100;
  env.memory.add_read_error(context_.frame_addr(page), 256, 2'b10);
  expect_status(env.post(env.append_descriptor(context_, page, 0)), 8'h18);
  expect_status(env.post(env.append_descriptor(context_, page, 1)), 8'h00);
  env.run_batch();
  env.memory.read_errors.delete();
  expect_status(env.post(env.append_descriptor(context_, page, 0)), 8'h00);
  expect_status(env.post(env.append_descriptor(context_, page, 1)), 8'h00);
  attend(context_, 1, 3, 24 * 16, 1);
  env.run_batch();
  check_summary_bounds(context_, page, '{0, 1}, "retry from slot 0");

  // slot 2 fails after slots 0 and 1 landed, with slot 3 in flight
  page = 15;
  expect_status(env.post(env.append_descriptor(context_, page, 0)), 8'h00);
  expect_status(env.post(env.append_descriptor(context_, page, 1)), 8'h00);
  env.run_batch();
  env.memory.add_read_error(context_.frame_addr(page) + 512 + 64, 64, 2'b10);
  expect_status(env.post(env.append_descriptor(context_, page, 2)), 8'h18);
  expect_status(env.post(env.append_descriptor(context_, page, 3)), 8'h00);
  env.run_batch();
  env.memory.read_errors.delete();
  expect_status(env.post(env.append_descriptor(context_, page, 2)), 8'h00);
  expect_status(env.post(env.append_descriptor(context_, page, 3)), 8'h00);
  env.run_batch();
  check_summary_bounds(context_, page, '{0, 1, 2, 3}, "retry from slot 2");
endtask

// SECOND REVIEW CASE 3: COMPLETION WRITE ERROR WITH JOBS IN FLIGHT
// The failing record's B comes 1,000 cycles late, and DESC_HEAD read just
// before it tells which jobs the job table took. Those run to completion and
// FATAL rises only after the last of them.
task review_fatal_drain();
  shr_context context_;
  shr_descriptor descriptor;
  int slot;
  int taken;
  int jobs;
  longint unsigned start;
  longint unsigned reads_at_halt;
  logic [31:0] data;
  jobs = 6;

  context_ = env.new_context(8, 1, 8 * 16, SUMMARY_RANDOM);
  descriptor = env.attend_descriptor(context_, 1, 1, 8 * 16);
  descriptor.irq = 1;
  slot = env.comp_tail;
  env.memory.add_write_error(env.comp_base + 64 * slot, 64, 2'b10);
  env.axi_memory.add_write_delay(env.comp_base + 64 * slot, 64, 1000);
  void'(env.post(descriptor));
  for (int job = 1; job < jobs; job++) begin
    context_ = env.new_context(job < 4 ? 200 : 20, 4, (job < 4 ? 200 : 20) * 16, SUMMARY_RANDOM);
    descriptor = env.attend_descriptor(context_, 4, 20, context_.length);
    descriptor.irq = 0;
    void'(env.post(descriptor));
  end
  env.doorbell();

  // which descriptors the job table holds when the failing B arrives
  start = env.axi.cycle;
  while (!env.monitor.completion_in_flight() && env.axi.cycle - start < 100000) begin
    @(posedge env.axi.clk);
  end
  repeat (900) @(posedge env.axi.clk);
  env.registers.read(SHR_REG_DESC_HEAD, data);
  taken = int'(data[15:0]);
  if (taken < 1 || taken > jobs) begin
    env.scoreboard.error($sformatf("DESC_HEAD %0d before the failing completion", taken));
    return;
  end
  env.scoreboard.halt_jobs = taken;
  $display("%s: %0d of %0d descriptors taken before the failing completion response",
           env.test_name, taken, jobs);

  // no halt while taken jobs are left
  start = env.axi.cycle;
  while (env.scoreboard.completed_jobs < taken && env.axi.cycle - start < 200000) begin
    logic [31:0] irq_status;
    logic [31:0] status;
    logic [31:0] control;
    env.registers.read(SHR_REG_IRQ_STATUS, irq_status);
    env.registers.read(SHR_REG_STATUS, status);
    env.registers.read(SHR_REG_CTRL, control);
    if (env.scoreboard.completed_jobs < taken && (irq_status[2] || status[1] || !control[0])) begin
      env.scoreboard.error($sformatf(
                           "halt with %0d of %0d taken jobs done: FATAL %0b, HALTED %0b, ENABLE %0b",
                           env.scoreboard.completed_jobs,
                           taken,
                           irq_status[2],
                           status[1],
                           control[0]
                           ));
      break;
    end
    repeat (50) @(posedge env.axi.clk);
  end
  env.wait_irq(2000);
  repeat (40) @(posedge env.axi.clk);
  reads_at_halt = env.monitor.read_order;

  // the halt state
  check_halt(32'(slot) | 32'h0001_0000, 32'h0000_030b, 0);
  env.registers.check(SHR_REG_IRQ_STATUS, 32'h0000_0004);
  env.registers.check(SHR_REG_ERR_ADDR_LO, 32'(env.comp_base + 64 * slot));
  env.registers.check(SHR_REG_DESC_HEAD, 32'(taken), 32'h0000_ffff);
  env.registers.check(SHR_REG_COMP_TAIL, 32'(slot + taken), 32'h0000_ffff);
  for (int job = taken; job < jobs; job++) begin
    shr_job_record record;
    record = env.scoreboard.records[job];
    for (int i = 0; i < record.consumed.size(); i++) begin
      if (record.consumed[i]) begin
        env.scoreboard.error($sformatf("descriptor %0d not taken but read its data", job));
        break;
      end
    end
  end
  repeat (200) @(posedge env.axi.clk);
  if (env.monitor.read_order != reads_at_halt) env.scoreboard.error("reads issued while halted");

  // clear, re-enable, and the rest run with one more job
  env.memory.write_errors.delete();
  env.axi_memory.write_delays.delete();
  env.scoreboard.halt_jobs = -1;
  resume();
  env.registers.write(SHR_REG_CTRL, 32'd1);
  context_ = env.new_context(10, 2, 150, SUMMARY_RANDOM);
  attend(context_, 2, 2, 150, 1);
  env.run_batch();
endtask
