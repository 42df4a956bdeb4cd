// Top-level tests, one task each, chosen by name.

`include "shr_tests_errors.svh"
`include "shr_tests_power.svh"
`include "shr_tests_coverage.svh"

class shr_tests;

  shr_env env;

  // standard job targets
  localparam int STANDARD_CYCLES = 115000;
  localparam real PASS1_RATE = 0.90;
  localparam real PASS2_RATE = 0.85;
  localparam real BYTES_MARGIN = 0.01;
  localparam real WITHIN_ONE_ULP = 0.995;
  localparam real MAX_ULP = 4.0;

  // measured unit clock stop of the idle descriptor-error halt (known issue)
  localparam int IDLE_HALT_EDGES = 7;

  function new(shr_env env);
    this.env = env;
  endfunction

  task run(string name);
    env.start();
    env.reset();
    env.configure();
    case (name)
      "smoke", "random-start": smoke();
      "random": random_jobs();
      "random-mix-1", "random-mix-2", "random-mix-3": random_mix();
      "back-to-back": back_to_back();
      "short-context": short_context();
      "one-token": one_token();
      "equal-scores": equal_scores();
      "negative-query": negative_query();
      "new-line": new_line();
      "append": append();
      "append-hazard": append_hazard();
      "append-read-error": append_read_error();
      "append-fill": append_fill();
      "append-random": append_random();
      "append-spacing": append_spacing();
      "review-late-list": review_late_list();
      "review-retry": review_retry();
      "review-fatal-drain": review_fatal_drain();
      "errors": errors();
      "standard", "reset", "power": shr_power_tests::run_test(this, env, name);
      "fatal": fatal();
      "fatal-sleep": descriptor_halt(0);
      "registers": register_rules();
      "ring-full": ring_full();
      "validation", "read-errors", "write-errors", "fatal-halt", "address-fault", "table-end",
      "desc-ring", "comp-ring", "in-flight", "limits", "lengths", "long-context",
      "selection-after-failure", "selection-tag-reuse":
      shr_error_tests::run_test(env, name);
      "cover-shapes", "cover-wide": shr_coverage_tests::run_test(env, name);
      default: env.scoreboard.error($sformatf("no test named %s", name));
    endcase
    env.check_interrupts();
    env.finish();
  endtask

  task attend(shr_context context_, int heads, int topk, int length, bit page_list = 0,
              bit irq = 1);
    shr_descriptor descriptor;
    shr_ref_job job;
    descriptor = env.attend_descriptor(context_, heads, topk, length);
    descriptor.page_list = page_list;
    descriptor.irq = irq;
    job = env.post(descriptor);
  endtask

  // SMOKE
  task smoke();
    shr_context context_;
    context_ = env.new_context(8, 1, 120, SUMMARY_KEYS);
    attend(context_, 1, 1, 120, 1, 1);
    env.run_batch();
  endtask

  // BACK-TO-BACK JOBS
  task back_to_back();
    for (int job = 0; job < 8; job++) begin
      shr_context context_;
      int heads;
      int pages;
      heads = 1 + job % 4;
      pages = 12 + 7 * job;
      context_ = env.new_context(pages, heads, 16 * pages - job, SUMMARY_RANDOM);
      attend(context_, heads, 2 + job, 16 * pages - job, job % 2, 1);
    end
    env.run_batch();

    // a doorbell while the previous job's completion is being written
    for (int job = 0; job < 3; job++) begin
      shr_context context_;
      longint unsigned start;
      context_ = env.new_context(20, 2, 320, SUMMARY_RANDOM);
      attend(context_, 2, 4, 320, 0, 1);
      env.doorbell();
      context_ = env.new_context(20, 2, 320, SUMMARY_RANDOM);
      attend(context_, 2, 4, 320, 0, 1);
      start = env.axi.cycle;
      while (!env.monitor.completion_in_flight() && env.axi.cycle - start < 100000) begin
        @(posedge env.axi.clk);
      end
      repeat (job) @(posedge env.axi.clk);
      env.doorbell();
      env.wait_jobs();
    end
  endtask

  // CONTEXT SHORTER THAN K PLUS THE FORCED PAGES
  task short_context();
    shr_context context_;
    context_ = env.new_context(1, 2, 1, SUMMARY_RANDOM);
    attend(context_, 2, 1, 1, 1);
    context_ = env.new_context(5, 1, 70, SUMMARY_RANDOM);
    attend(context_, 1, 1, 70, 1);
    context_ = env.new_context(6, 3, 96, SUMMARY_RANDOM);
    attend(context_, 3, 1, 96, 1);
    context_ = env.new_context(10, 4, 150, SUMMARY_RANDOM);
    attend(context_, 4, 20, 150, 1);
    context_ = env.new_context(40, 4, 640, SUMMARY_RANDOM);
    attend(context_, 4, 35, 640, 1);
    env.run_batch();
  endtask

  // ONE VALID TOKEN IN THE LAST PAGE, INFINITIES AND NANS PAST IT
  task one_token();
    shr_context context_;
    context_ = env.new_context(40, 4, 16 * 39 + 1, SUMMARY_RANDOM);
    context_.poison_unused_rows(env.memory);
    attend(context_, 4, 8, 16 * 39 + 1, 1);
    context_ = env.new_context(6, 2, 16 * 5 + 1, SUMMARY_RANDOM);
    context_.poison_unused_rows(env.memory);
    attend(context_, 2, 3, 16 * 5 + 1, 1);
    env.run_batch();
  endtask

  // ALL SCORES EQUAL
  task equal_scores();
    shr_context context_;
    shr_ref_job job;
    shr_descriptor descriptor;
    context_ = env.new_context(100, 3, 1600, SUMMARY_EQUAL);
    descriptor = env.attend_descriptor(context_, 3, 10, 1600);
    descriptor.page_list = 1;
    job = env.post(descriptor);
    for (int i = 0; i < 11; i++) begin
      if (job.selected[i] != i) env.scoreboard.error("equal scores did not select pages 0 to 10");
    end
    env.run_batch();
  endtask

  // NEGATIVE QUERY CHANNELS
  task negative_query();
    shr_context context_;
    context_ = env.new_context(80, 4, 1275, SUMMARY_KEYS, 1);
    attend(context_, 4, 16, 1275, 1);
    context_ = env.new_context(30, 2, 470, SUMMARY_RANDOM, 1);
    attend(context_, 2, 5, 470, 0);
    env.run_batch();
  endtask

  // SELECTED PAGES EACH ON A NEW BLOCK-TABLE LINE
  task new_line();
    shr_context context_;
    shr_ref_job job;
    shr_descriptor descriptor;
    int lines;
    context_ = env.new_context(640, 2, 640 * 16, SUMMARY_LINE_LEADERS);
    descriptor = env.attend_descriptor(context_, 2, 39, 640 * 16);
    descriptor.page_list = 1;
    job = env.post(descriptor);
    lines = 0;
    foreach (job.reads[i]) if (job.reads[i].cls == SHR_CLASS_BT_PASS2) lines++;
    if (lines != 40) begin
      env.scoreboard.error($sformatf("new-line case reads %0d pass-2 lines, meant 40", lines));
    end
    env.run_batch();
  endtask

  // STANDARD JOB AND ITS TARGETS
  task standard();
    shr_context context_;
    shr_descriptor descriptor;
    shr_job_record record;
    longint unsigned bytes_before;
    longint unsigned bytes;
    longint unsigned ideal;
    longint unsigned cycles;
    real pass1_rate;
    real pass2_rate;
    real accuracy;
    env.axi_memory.read_latency = 300;
    env.axi_memory.backpressure = 0;
    env.axi_memory.interleave = 0;
    env.watchdog_cycles = 300000;
    context_ = env.new_context(8192, 4, 131072, SUMMARY_RANDOM);
    descriptor = env.attend_descriptor(context_, 4, 256, 131072);
    descriptor.page_list = 1;
    descriptor.irq = 1;
    void'(env.post(descriptor));
    bytes_before = env.monitor.read_bytes;
    env.run_batch();
    if (env.scoreboard.records.size() == 0 || !env.scoreboard.records[0].completed) begin
      env.scoreboard.error("standard job did not complete, targets not measured");
      return;
    end
    record = env.scoreboard.records[0];

    cycles = record.completion_cycle - record.doorbell_cycle;
    target(cycles <= STANDARD_CYCLES, $sformatf(
           "doorbell to completion %0d cycles (at most %0d)", cycles, STANDARD_CYCLES));

    pass1_rate = real'(record.pass1_beats_last - record.pass1_beats_first + 1) /
        real'(record.pass1_last - record.pass1_first + 1);
    pass2_rate = real'(record.pass2_beats_last - record.pass2_beats_first + 1) /
        real'(record.pass2_last - record.pass2_first + 1);
    target(record.pass1_first != 0 && pass1_rate >= PASS1_RATE, $sformatf(
           "pass-1 read beats on %0.2f%% of %0d cycles (at least 90%%)",
           100.0 * pass1_rate,
           record.pass1_last - record.pass1_first + 1
           ));
    target(record.pass2_first != 0 && pass2_rate >= PASS2_RATE, $sformatf(
           "pass-2 read beats on %0.2f%% of %0d cycles (at least 85%%)",
           100.0 * pass2_rate,
           record.pass2_last - record.pass2_first + 1
           ));

    // summaries of scored pages, K and V of selected pages, block-table entries
    bytes = env.monitor.read_bytes - bytes_before;
    ideal = 512 * (8192 - 5) + 8192 * record.job.selected.size() + 4 * 8192;
    target(
        real'(bytes) <= real'(ideal) * (1.0 + BYTES_MARGIN) &&
           real'(bytes) >= real'(ideal) * (1.0 - BYTES_MARGIN),
        $sformatf(
        "%0d bytes read against %0d (within 1%%: %0.3f%% over)",
        bytes,
        ideal,
        100.0 * (real'(bytes) - real'(ideal)) / real'(ideal)
        ));

    target(record.job.selected.size() == 261 && record.reads_complete(), $sformatf(
           "selection of %0d pages read as the model selected", record.job.selected.size()));
    accuracy = real'(env.scoreboard.ulp_within_one) / real'(env.scoreboard.ulp_elements);
    target(accuracy >= WITHIN_ONE_ULP && env.scoreboard.ulp_max <= MAX_ULP, $sformatf(
           "%0.3f%% of outputs within 1 ulp of float64 (at least 99.5%%), max %0.2f ulp (at most 4)",
           100.0 * accuracy,
           env.scoreboard.ulp_max
           ));
  endtask

  function void target(bit met, string text);
    if (met) env.scoreboard.pass($sformatf("target met: %s", text));
    else env.scoreboard.error($sformatf("target missed: %s", text));
  endfunction

  // APPENDS
  task append();
    shr_context context_;
    shr_descriptor descriptor;

    // slot 0, slot 1 and an attend on the same page back to back
    context_ = env.new_context(40, 2, 40 * 16, SUMMARY_RANDOM);
    void'(env.post(env.append_descriptor(context_, 17, 0)));
    void'(env.post(env.append_descriptor(context_, 17, 1)));
    attend(context_, 2, 3, 40 * 16, 1);
    env.run_batch();

    // sixteen appends, then an attend
    context_ = env.new_context(30, 4, 30 * 16, SUMMARY_RANDOM);
    for (int slot = 0; slot < 16; slot++) begin
      void'(env.post(env.append_descriptor(context_, 9, slot)));
    end
    attend(context_, 4, 2, 30 * 16, 1);
    env.run_batch();

    // a failed slot-0 append is retried with every later slot, in slot order
    context_ = env.new_context(24, 1, 24 * 16, SUMMARY_RANDOM);
    env.memory.add_read_error(context_.frame_addr(7), 64, 2'b10);
    expect_status(env.post(env.append_descriptor(context_, 7, 0)), 8'h18);
    void'(env.post(env.append_descriptor(context_, 7, 1)));
    env.run_batch();
    env.memory.read_errors.delete();
    void'(env.post(env.append_descriptor(context_, 7, 0)));
    void'(env.post(env.append_descriptor(context_, 7, 1)));
    attend(context_, 1, 3, 24 * 16, 1);
    env.run_batch();
  endtask

  // ERRORS
  task errors();
    shr_context context_;
    shr_descriptor descriptor;
    shr_ref_job job;

    // read error in pass 1: summary of a scored page
    context_ = env.new_context(60, 2, 960, SUMMARY_RANDOM);
    env.memory.add_read_error(context_.frame_addr(23) + 8192 + 128, 64, 2'b10);
    job = env.post(env.attend_descriptor(context_, 2, 4, 960));
    expect_status(job, 8'h15);
    context_ = env.new_context(20, 1, 320, SUMMARY_RANDOM);
    attend(context_, 1, 2, 320, 1);
    env.run_batch();
    check_capture(32'h0000_0509);

    // read error in pass 2: K of the last page, which is always selected
    context_ = env.new_context(50, 3, 800, SUMMARY_RANDOM);
    env.memory.add_read_error(context_.frame_addr(49) + 1024, 64, 2'b11);
    descriptor = env.attend_descriptor(context_, 3, 6, 800);
    descriptor.page_list = 1;
    job = env.post(descriptor);
    expect_status(job, 8'h26);
    env.run_batch();

    // descriptor validation, each followed by a good job
    context_ = env.new_context(12, 1, 190, SUMMARY_RANDOM);
    for (int rule = 0; rule < 9; rule++) begin
      descriptor = env.attend_descriptor(context_, 1, 2, 190);
      case (rule)
        0: descriptor.opcode = 4'd3;
        1: descriptor.heads = 3'd0;
        2: descriptor.heads = 3'd5;
        3: descriptor.topk = 9'd0;
        4: descriptor.topk = 9'd257;
        5: descriptor.length = 18'd0;
        6: descriptor.length = 18'd131073;
        7: descriptor.query = descriptor.query + 64;
        default: begin
          descriptor.heads = 3'd2;
          descriptor.output_addr = (64'd1 << 40) - 256;
        end
      endcase
      job = env.post(descriptor);
      case (rule)
        0: expect_status(job, 8'h01);
        1, 2: expect_status(job, 8'h02);
        3, 4: expect_status(job, 8'h03);
        5, 6: expect_status(job, 8'h04);
        7: expect_status(job, 8'h05);
        default: expect_status(job, 8'h06);
      endcase
      attend(context_, 1, 2, 190, 0);
    end
    env.run_batch();

    // failed append, then an append and an attend on the same page
    context_ = env.new_context(30, 1, 480, SUMMARY_RANDOM);
    env.memory.add_read_error(context_.frame_addr(11) + 256 * 5, 64, 2'b10);
    job = env.post(env.append_descriptor(context_, 11, 5));
    expect_status(job, 8'h18);
    void'(env.post(env.append_descriptor(context_, 11, 6)));
    attend(context_, 1, 2, 480, 0);
    env.run_batch();

    // DECERR past the last block-table beat, which no read may touch
    context_ = env.new_context(100, 2, 1600, SUMMARY_RANDOM);
    env.memory.add_read_error(context_.block_table + 448, 4096 - 448, 2'b11);
    job = env.post(env.attend_descriptor(context_, 2, 3, 1600));
    expect_status(job, 8'h00);
    context_ = env.new_context(7, 1, 100, SUMMARY_RANDOM);
    env.memory.add_read_error(context_.block_table + 64, 4096 - 64, 2'b11);
    job = env.post(env.attend_descriptor(context_, 1, 1, 100));
    expect_status(job, 8'h00);
    env.run_batch();

    // address fault from a block-table entry
    context_ = env.new_context(40, 1, 640, SUMMARY_RANDOM);
    env.memory.write_word(context_.block_table + 4 * 20, 32'hffff_fff0);
    job = env.post(env.attend_descriptor(context_, 1, 3, 640));
    expect_status(job, 8'h08);
    env.run_batch();

    // write errors on the output and on the page list
    context_ = env.new_context(20, 2, 320, SUMMARY_RANDOM);
    env.memory.add_write_error(context_.output_addr + 256, 64, 2'b10);
    job = env.post(env.attend_descriptor(context_, 2, 2, 320));
    expect_status(job, 8'h31);
    context_ = env.new_context(20, 2, 320, SUMMARY_RANDOM);
    env.memory.add_write_error(context_.page_list_addr, 64, 2'b11);
    descriptor = env.attend_descriptor(context_, 2, 2, 320);
    descriptor.page_list = 1;
    job = env.post(descriptor);
    expect_status(job, 8'h43);
    env.run_batch();
  endtask

  function void expect_status(shr_ref_job job, logic [7:0] status);
    if (job.status != status) begin
      env.scoreboard.error($sformatf(
                           "test meant status %02h, model predicts %02h", status, job.status));
    end
  endfunction

  // FATAL HALTS AND RESUME
  task fatal();
    shr_context context_;
    shr_descriptor descriptor;
    int slot;

    descriptor_halt(1);

    // completion write error
    context_ = env.new_context(20, 2, 320, SUMMARY_RANDOM);
    descriptor = env.attend_descriptor(context_, 2, 3, 320);
    descriptor.irq = 0;
    slot = env.comp_tail;
    env.memory.add_write_error(env.comp_base + 64 * slot, 64, 2'b10);
    void'(env.post(descriptor));
    env.run_batch();
    env.wait_irq(2000);
    repeat (40) @(posedge env.axi.clk);
    check_halt(32'(slot) | 32'h0001_0000, 32'h0000_030b, 0);
    env.registers.check(SHR_REG_ERR_ADDR_LO, 32'(env.comp_base + 64 * slot));
    env.memory.write_errors.delete();
    resume();
    env.registers.write(SHR_REG_CTRL, 32'd1);
    context_ = env.new_context(10, 1, 160, SUMMARY_RANDOM);
    attend(context_, 1, 2, 160, 1);
    env.run_batch();
  endtask

  // A descriptor read error with no job in flight, the halt state and the
  // resume that runs the failed descriptor again.
  task descriptor_halt(bit known_issue);
    shr_context context_;
    shr_descriptor descriptor;
    shr_ref_job job;
    longint unsigned halts;
    int index;

    context_ = env.new_context(20, 1, 320, SUMMARY_RANDOM);
    descriptor = env.attend_descriptor(context_, 1, 2, 320);
    index = env.desc_tail;
    env.memory.add_read_error(env.desc_base + 64 * index, 64, 2'b11);
    job = env.post(descriptor);
    env.unrung.delete();

    // The unit clocks stop 7 edges after this failing beat, against the Power
    // section's 3. That miss is a listed known issue, which top-fatal-sleep
    // keeps failing on, so top-fatal allows 7 edges for this halt alone.
    if (known_issue) shr_power_pkg::idle_halt_bound = IDLE_HALT_EDGES;
    halts = shr_power_pkg::halts;
    env.doorbell_unscored();
    env.wait_irq(5000);
    repeat (40) @(posedge env.axi.clk);
    shr_power_pkg::idle_halt_bound = 0;
    if (shr_power_pkg::halts != halts + 1) env.scoreboard.error("halt drain not timed");

    check_halt(32'(index), 32'h0000_000d, 1);
    env.registers.check(SHR_REG_DESC_HEAD, 32'(index), 32'h0000_ffff);
    env.registers.check(SHR_REG_COMP_TAIL, 32'd0, 32'h0000_ffff);

    // resume at the failed descriptor
    env.memory.read_errors.delete();
    resume();
    env.scoreboard.add_job(job, env.axi.cycle);
    env.registers.write(SHR_REG_CTRL, 32'd1);
    env.wait_jobs();
  endtask

  // The halt state: ENABLE clear, HALTED and FATAL set, the capture filled.
  task check_halt(logic [31:0] fatal_info, logic [31:0] error_info, bit descriptor_read);
    logic [31:0] data;
    env.registers.check(SHR_REG_STATUS, 32'h0000_0002, 32'h0000_0073);
    env.registers.check(SHR_REG_CTRL, 32'd0, 32'h0000_0001);
    env.registers.check(SHR_REG_IRQ_STATUS, 32'h0000_0004, 32'h0000_0004);
    env.registers.check(SHR_REG_FATAL_INFO, fatal_info, 32'h0001_ffff);

    // the job tag of a descriptor read is not defined, so it is not compared
    env.registers.check(SHR_REG_ERR_INFO, error_info, 32'h0000_0f0f);
    if (descriptor_read) begin
      env.registers.read(SHR_REG_ERR_ADDR_LO, data);
      if (data !== 32'(env.monitor.error_beat_addr) && data !== 32'(env.monitor.error_burst_addr))
      begin
        env.scoreboard.error($sformatf(
                             "ERR_ADDR_LO %h names neither the failing beat %h nor its burst %h",
                             data,
                             env.monitor.error_beat_addr,
                             env.monitor.error_burst_addr
                             ));
      end
    end
    if (env.apb.irq !== 1'b1) env.scoreboard.error("irq low while halted");
  endtask

  // The capture holds the first failing read; the job tag is not compared.
  task check_capture(logic [31:0] error_info);
    logic [31:0] data;
    env.registers.check(SHR_REG_ERR_INFO, error_info, 32'h0000_0f0f);
    env.registers.read(SHR_REG_ERR_ADDR_LO, data);
    if (data !== 32'(env.monitor.error_beat_addr) && data !== 32'(env.monitor.error_burst_addr)) begin
      env.scoreboard.error($sformatf(
                           "ERR_ADDR_LO %h names neither the failing beat %h nor its burst %h",
                           data,
                           env.monitor.error_beat_addr,
                           env.monitor.error_burst_addr
                           ));
    end
  endtask

  task resume();
    env.registers.write(SHR_REG_IRQ_STATUS, 32'h0000_0004);
    env.scoreboard.irq_expected[2] = 1'b0;
    env.registers.write(SHR_REG_ERR_INFO, 32'd0);
    env.registers.check(SHR_REG_ERR_INFO, 32'd0, 32'h0000_0001);
    env.monitor.error_seen = 0;
  endtask

  // REGISTER ACCESS RULES
  task register_rules();
    logic [31:0] data;
    shr_context context_;

    // strobes, unlisted offsets, ring registers while enabled
    env.registers.write_strobe(SHR_REG_IRQ_ENABLE, 32'd0, 4'b0111, 1);
    env.registers.check(SHR_REG_IRQ_ENABLE, 32'(env.irq_enable));
    env.registers.read(12'h038, data, 1);
    if (data !== 32'd0) env.scoreboard.error($sformatf("unlisted offset read %h", data));
    env.registers.read(12'hffc, data, 1);
    env.registers.write(12'h070, 32'hffff_ffff, 1);
    env.registers.write(SHR_REG_DESC_SIZE, 32'd16, 1);
    env.registers.check(SHR_REG_DESC_SIZE, 32'(env.desc_size), 32'h0000_ffff);

    // reserved bits and write-only actions
    env.registers.write(SHR_REG_IRQ_ENABLE, 32'hffff_ffff);
    env.registers.check(SHR_REG_IRQ_ENABLE, 32'h0000_0007);
    env.registers.write(SHR_REG_IRQ_ENABLE, 32'(env.irq_enable));
    env.registers.write(SHR_REG_CTRL, 32'd0);
    env.registers.write(SHR_REG_DESC_BASE_LO, 32'hffff_ffff);
    env.registers.check(SHR_REG_DESC_BASE_LO, 32'hffff_ffc0);
    env.registers.write(SHR_REG_DESC_BASE_LO, 32'(env.desc_base));
    env.registers.write(SHR_REG_CTRL, 32'd1);

    // tails and heads past the ring are ignored
    env.registers.write(SHR_REG_DESC_TAIL, 32'(env.desc_size));
    env.registers.check(SHR_REG_DESC_TAIL, 32'd0, 32'h0000_ffff);
    env.registers.write(SHR_REG_COMP_HEAD, 32'(env.comp_size));
    env.registers.check(SHR_REG_COMP_HEAD, 32'd0, 32'h0000_ffff);

    // counters
    context_ = env.new_context(12, 2, 190, SUMMARY_RANDOM);
    attend(context_, 2, 2, 190, 1);
    attend(context_, 2, 3, 190, 0);
    env.run_batch();
    env.registers.check(SHR_REG_PERF_JOBS, 32'd2);
    env.registers.check(SHR_REG_PERF_READ_BEATS, 32'(env.monitor.read_beats));
    env.registers.write(SHR_REG_CTRL, 32'd3);
    env.registers.check(SHR_REG_CTRL, 32'd1, 32'h0000_0003);
    env.registers.check(SHR_REG_PERF_JOBS, 32'd0);
  endtask

  // A FULL COMPLETION RING
  task ring_full();
    shr_context context_;
    longint unsigned start;
    env.registers.write(SHR_REG_CTRL, 32'd0);
    env.comp_size = 4;
    env.comp_tail = 0;
    env.scoreboard.comp_bytes = 64 * 4;
    env.registers.write(SHR_REG_COMP_SIZE, 32'd4);
    env.registers.write(SHR_REG_CTRL, 32'd1);
    for (int job = 0; job < 6; job++) begin
      context_ = env.new_context(8, 1, 128, SUMMARY_RANDOM);
      attend(context_, 1, 1, 128, 0);
    end
    env.doorbell();

    // three records fill the ring, and dispatch waits for COMP_HEAD
    start = env.axi.cycle;
    while (env.scoreboard.completed_jobs < 3 && env.axi.cycle - start < 100000) begin
      @(posedge env.axi.clk);
    end
    repeat (5000) @(posedge env.axi.clk);
    if (env.scoreboard.completed_jobs != 3) begin
      env.scoreboard.error(
          $sformatf("%0d records in a ring of 4 with COMP_HEAD at 0", env.scoreboard.completed_jobs
          ));
    end
    env.registers.check(SHR_REG_COMP_TAIL, 32'd3, 32'h0000_ffff);
    env.registers.write(SHR_REG_COMP_HEAD, 32'd3);
    env.wait_jobs();
  endtask

  // RESET IN MID-TRAFFIC
  task reset_traffic();
    shr_context context_;
    logic [31:0] data;
    bit slverr;
    context_ = env.new_context(300, 4, 4800, SUMMARY_RANDOM);
    attend(context_, 4, 40, 4800, 1);
    env.doorbell();
    repeat (3000) @(posedge env.axi.clk);
    if (env.monitor.reads.size() == 0) env.scoreboard.error("no read outstanding at reset");
    env.reset(5);

    // an access in the first cycle after reset is held until the block is out of reset
    env.registers.access(0, SHR_REG_ID, 32'd0, 4'h0, data, slverr, 1);
    if (data !== 32'h5348_5241 || slverr !== 1'b0) begin
      env.scoreboard.error($sformatf("first access after reset read %h, pslverr %0b", data, slverr
                           ));
    end
    env.configure();
    attend(context_, 4, 40, 4800, 1);
    env.run_batch();
  endtask

  // Under Verilator a dist bucket is drawn before the other constraints are solved, so a
  // draw whose bucket conflicts with them fails there and is tried again.
  localparam int RANDOMIZE_ATTEMPTS = 400;

  `include "shr_tests_append.svh"
  `include "shr_tests_random.svh"

endclass
