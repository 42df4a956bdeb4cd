// Error tests of the quantizer, included in shr_kvq_tests.

function shr_kvq_job_item fault_item(kvq_fault_e fault, kvq_position_e position, bit decerr,
                                     int low, int high);
  shr_kvq_job_item item;
  item = env.new_item();
  item.c_fault.constraint_mode(0);
  item.c_pages.constraint_mode(0);
  item.c_pages_dist.constraint_mode(0);
  if (!item.randomize() with {
        fault == local:: fault;
        position == local:: position;
        decerr == local:: decerr;
        pages inside {[low : high]};
      }) begin
    scoreboard.error("job item did not randomize");
  end
  return item;
endfunction

function shr_kvq_job_item clean_item(int high);
  shr_kvq_job_item item;
  item = env.new_item();
  item.c_pages_dist.constraint_mode(0);
  if (!item.randomize() with {pages <= high;}) scoreboard.error("job item did not randomize");
  return item;
endfunction

// CAPTURE REGISTERS
// The first failing response since the last clear, then a clear.
task check_capture(bit write, bit decerr, int job_tag, int source, longint unsigned addr);
  logic [31:0] expected;
  expected = 32'h1 | (32'(write) << 1) | (32'(decerr ? 2'b11 : 2'b10) << 2) |
        (32'(job_tag) << 4) | (32'(source) << 8);
  env.registers.check(KVQ_REG_ERR_INFO, expected, source == 0 ? 32'h0000_0f0f : 32'h0000_0f7f);
  env.registers.check(KVQ_REG_ERR_ADDR_LO, 32'(addr));
  env.registers.check(KVQ_REG_ERR_ADDR_HI, 32'(addr >> 32), 32'h0000_00ff);
  env.registers.write(KVQ_REG_ERR_INFO, 32'd0);
  env.registers.check(KVQ_REG_ERR_INFO, 32'd0, 32'h0000_0001);
endtask

// VALIDATION
// Every rule between clean jobs, in one batch, so that the failing jobs'
// records come in job order and nothing is read for them.
task validation();
  for (int rule = 1; rule <= 6; rule++) begin
    shr_kvq_job_item item;
    void'(env.post_item(clean_item(6)));
    item = env.new_item();
    item.c_fault.constraint_mode(0);
    item.c_pages_dist.constraint_mode(0);
    if (!item.randomize() with {
          fault == FAULT_VALIDATION;
          bad_rule == local:: rule;
          pages <= 20;
        }) begin
      scoreboard.error("job item did not randomize");
    end
    void'(env.post_item(item));
    if (rule % 2 == 0) env.run_batch();
  end
  void'(env.post_item(clean_item(4)));
  env.run_batch();
  env.registers.check(KVQ_REG_ERR_INFO, 32'd0, 32'h0000_0001);
endtask

// READ ERRORS ON K AND V
// SLVERR and DECERR at the first, a middle and the last page, each on the
// second of nine jobs, so that eight are in flight and a ninth waits.
task read_errors();
  kvq_fault_e faults[2] = '{FAULT_READ_KEY, FAULT_READ_VALUE};
  kvq_position_e position;
  foreach (faults[i]) begin
    position = position.first();
    repeat (position.num()) begin
      for (int decerr = 0; decerr < 2; decerr++) begin
        shr_kvq_job failing;
        void'(env.post_item(clean_item(6)));
        failing = env.post_item(fault_item(faults[i], position, decerr, 6, 20));
        repeat (7) void'(env.post_item(clean_item(6)));
        env.run_batch();
        check_read_capture(failing);
      end
      position = position.next();
    end
  end
  env.check_counters();
endtask

task check_read_capture(shr_kvq_job job);
  longint unsigned base;
  shr_kvq_job_item item;
  item = job.item;
  base = job.src_frames[item.fault_page] + (item.fault == FAULT_READ_VALUE ? 4096 : 0);
  check_capture(0, item.decerr, job.tag, item.fault == FAULT_READ_VALUE ? 4 : 3,
                base + 512 * (item.error_beat / 8));
endtask

// BLOCK-TABLE ERRORS
// Either table, several beats, both responses, under random backpressure.
task table_errors();
  kvq_fault_e faults[2] = '{FAULT_SRC_TABLE, FAULT_DST_TABLE};
  kvq_position_e position;
  env.axi_memory.backpressure = 1;
  env.axi_memory.interleave   = 1;
  foreach (faults[i]) begin
    position = position.first();
    repeat (position.num()) begin
      for (int decerr = 0; decerr < 2; decerr++) begin
        shr_kvq_job failing;
        failing = env.post_item(fault_item(faults[i], position, decerr, 33, 64));
        void'(env.post_item(clean_item(8)));
        env.run_batch();
        check_capture(0, decerr, failing.tag, i + 1,
                      (i == 0 ? failing.desc.src_table : failing.desc.dst_table) +
                        64 * failing.item.fault_beat);
      end
      position = position.next();
    end
  end
endtask

// ADDRESS FAULTS
// A frame whose last byte passes 2^40 while its first does not, and the
// largest frame number, on either frame at each position.
task address_fault();
  kvq_fault_e faults[2] = '{FAULT_SRC_ADDRESS, FAULT_DST_ADDRESS};
  kvq_position_e position;
  foreach (faults[i]) begin
    position = position.first();
    repeat (position.num()) begin
      for (int largest = 0; largest < 2; largest++) begin
        void'(env.post_item(fault_item(faults[i], position, largest, 4, 20)));
      end
      void'(env.post_item(clean_item(6)));
      env.run_batch();
      position = position.next();
    end
  end
  env.registers.check(KVQ_REG_ERR_INFO, 32'd0, 32'h0000_0001);
endtask

// WRITE ERRORS
// K, V and trailer bursts, both responses, at each position.
task write_errors();
  kvq_fault_e faults[3] = '{FAULT_WRITE_KEY, FAULT_WRITE_VALUE, FAULT_WRITE_TRAILER};
  kvq_position_e position;
  foreach (faults[i]) begin
    position = position.first();
    repeat (position.num()) begin
      for (int decerr = 0; decerr < 2; decerr++) begin
        shr_kvq_job failing;
        shr_kvq_job_item item;
        longint unsigned addr;
        item = fault_item(faults[i], position, decerr, 3, 16);
        failing = env.post_item(item);
        void'(env.post_item(clean_item(6)));
        env.run_batch();
        addr = failing.dst_frames[item.fault_page];
        case (faults[i])
          FAULT_WRITE_KEY: addr += 512 * (item.error_beat % 4);
          FAULT_WRITE_VALUE: addr += 2048 + 512 * (item.error_beat % 4);
          default: addr += 4096;
        endcase
        check_capture(1, decerr, failing.tag, i + 1, addr);
      end
      position = position.next();
    end
  end
  env.check_counters();
endtask

// A write error early in a long job stops its reads: the bytes read for the
// job after the failing response stay within the eight half-slots and a
// block-table beat of each table.
task write_error_long();
  localparam longint unsigned READ_BOUND = 8 * 4096 + 2 * 64;
  shr_kvq_job failing;
  shr_kvq_job_item item;
  longint unsigned after;
  item = fault_item(FAULT_WRITE_KEY, POSITION_FIRST, 0, 2048, 2048);
  item.fault_page = 1;
  failing = env.build(item);
  void'(env.post(failing));
  void'(env.post_item(clean_item(4)));
  env.run_batch();
  after = failing.bytes_read - failing.bytes_read_at_write_error;
  $display(
      "write-error-long: %0d bytes read for the job after its write error (bound %0d), %0d in all",
      after, READ_BOUND, failing.bytes_read);
  if (!failing.write_failed) scoreboard.error("the long job saw no write error");
  else if (after > READ_BOUND) scoreboard.error("reads went on after the write error");
endtask

// Unmapped memory (DECERR) just past each block table, with one page and 2,048.
task table_end();
  int sizes[2] = '{1, 2048};
  foreach (sizes[i]) begin
    shr_kvq_job job;
    job = env.build(item_of(DATA_HASHED, i, sizes[i], env.rng.range(1, 16)));
    env.memory.add_read_error(job.desc.src_table + 64 * job.table_beats, 4096, 2'b11);
    env.memory.add_read_error(job.desc.dst_table + 64 * job.table_beats, 4096, 2'b11);
    void'(env.post(job));
    env.run_batch(400000);
  end
  env.registers.check(KVQ_REG_ERR_INFO, 32'd0, 32'h0000_0001);
endtask

// The non-finite flag of a failed job counts its written pages only: an
// infinity before the failing page sets it, one at or after does not.
task nonfinite_error();
  for (int counted = 0; counted < 2; counted++) begin
    for (int decerr = 0; decerr < 2; decerr++) begin
      shr_kvq_job job;
      shr_kvq_job_item item;
      item = fault_item(FAULT_READ_VALUE, POSITION_MIDDLE, decerr, 8, 12);
      item.data = DATA_HASHED;
      job = env.build(item);
      env.memory.write_half(job.src_frames[counted?1 : item.fault_page+1] + 4096 + 2 * 5, 16'h7f80);
      env.memory.write_half(job.src_frames[item.fault_page] + 2 * 7, 16'hff81);
      void'(env.post(job));
      void'(env.post_item(clean_item(4)));
      env.run_batch();
      if (job.expect_.nonfinite != counted[0]) begin
        scoreboard.error($sformatf("test setup: model's non-finite flag %0b", job.expect_.nonfinite
                         ));
      end
      check_read_capture(job);
    end
  end
endtask

// FATAL ERRORS
// Waits for the halt: ENABLE clear, HALTED and FATAL set, FATAL_INFO.
task check_halt(int index, bit completion, int head);
  int waited;
  logic [31:0] status;
  waited = 0;
  do begin
    env.registers.read(KVQ_REG_STATUS, status);
    waited++;
  end while (!status[1] && waited < 2000);
  if (!status[1]) scoreboard.error("the block did not halt");
  if (env.monitor.reads_on(64) != 0) scoreboard.error("halted with a descriptor read outstanding");
  env.registers.check(KVQ_REG_CTRL, 32'd0, 32'h0000_0001);
  env.registers.check(KVQ_REG_IRQ_STATUS, 32'(KVQ_IRQ_FATAL), 32'(KVQ_IRQ_FATAL));
  env.registers.check(KVQ_REG_FATAL_INFO, (32'(completion) << 16) | 32'(index));
  env.registers.check(KVQ_REG_DESC_HEAD, 32'(head), 32'h0000_ffff);

  // the interrupt follows once FATAL is enabled, and clears with it
  env.irq_enable = 3'b111;
  env.monitor.irq_enable = env.irq_enable;
  scoreboard.irq_expected |= KVQ_IRQ_FATAL;
  env.registers.write(KVQ_REG_IRQ_ENABLE, 32'(env.irq_enable));
  repeat (8) @(posedge env.axi.clk);
  if (env.apb.irq !== 1'b1) scoreboard.error("no interrupt for a halt");
  env.check_interrupts();
endtask

task mask_fatal();
  env.irq_enable = 3'b011;
  env.monitor.irq_enable = env.irq_enable;
  env.registers.write(KVQ_REG_IRQ_ENABLE, 32'(env.irq_enable));
endtask

task restart();
  env.registers.write(KVQ_REG_ERR_INFO, 32'd0);
  env.registers.write(KVQ_REG_CTRL, 32'd1);
  env.registers.check(KVQ_REG_STATUS, 32'd0, KVQ_STATUS_HALTED);
endtask

// With FATAL clear, writes with bit 0 of PWDATA set to registers other than
// CTRL, and a CTRL write of ENABLE = 0, leave the block halted: HALTED stays,
// DESC_HEAD holds and no descriptor is read.
task check_held_halt(int head);
  logic [11:0] offsets[5] = '{
      KVQ_REG_IRQ_ENABLE,
      KVQ_REG_COMP_HEAD,
      KVQ_REG_ERR_INFO,
      KVQ_REG_IRQ_STATUS,
      KVQ_REG_CTRL
  };
  logic [31:0] values[5];
  longint unsigned desc_bytes;
  values = '{32'd1, 32'(scoreboard.next_comp_index), 32'd1, 32'd1, 32'd0};
  if (scoreboard.next_comp_index % 2 == 0) begin
    scoreboard.error($sformatf("test setup: COMP_HEAD %0d is even", scoreboard.next_comp_index));
  end
  desc_bytes = scoreboard.desc_bytes_read;
  foreach (offsets[i]) begin
    if (offsets[i] == KVQ_REG_IRQ_ENABLE) env.monitor.irq_enable = values[i][2:0];
    env.registers.write(offsets[i], values[i]);
    repeat (2 * env.axi_memory.read_latency) @(posedge env.axi.clk);
    env.registers.check(KVQ_REG_STATUS, KVQ_STATUS_HALTED | KVQ_STATUS_ASLEEP, 32'h0000_00f7);
    env.registers.check(KVQ_REG_CTRL, 32'd0, 32'h0000_0001);
    env.registers.check(KVQ_REG_DESC_HEAD, 32'(head), 32'h0000_ffff);
    if (scoreboard.desc_bytes_read != desc_bytes) begin
      scoreboard.error(
          $sformatf(
          "descriptor read after a write of %h to offset %h while halted", values[i], offsets[i]));
      desc_bytes = scoreboard.desc_bytes_read;
    end
  end
  env.monitor.irq_enable = env.irq_enable;
  env.registers.write(KVQ_REG_IRQ_ENABLE, 32'(env.irq_enable));
endtask

// A descriptor read error while an earlier job runs: that job completes,
// the block halts at the failing descriptor, and runs it after a restart.
task fatal_descriptor();
  shr_kvq_job running;
  shr_kvq_job failing;
  int waited;
  mask_fatal();
  running = post_of(DATA_HASHED, 0, 48, 16);
  env.doorbell();
  waited = 0;
  while (running.page_beats == 0 && waited < 5000) begin
    @(posedge env.axi.clk);
    waited++;
  end
  failing = env.post_item(clean_item(8));
  void'(env.post_item(clean_item(8)));
  env.memory.add_read_error(failing.desc_addr, 64, 2'b10);
  env.doorbell();
  wait_job(running, 100000);
  check_halt(failing.desc_index, 0, failing.desc_index);
  check_capture(0, 0, 0, 0, failing.desc_addr);
  check_held_halt(failing.desc_index);
  env.memory.read_errors.delete();
  restart();
  env.wait_jobs();
  void'(env.post_item(clean_item(8)));
  env.run_batch();
endtask

// A completion write error, DECERR then SLVERR: the jobs in the job table
// finish, then the block halts; it restarts at the first descriptor not taken.
task fatal_completion();
  for (int decerr = 1; decerr >= 0; decerr--) begin
    shr_kvq_job failing;
    logic [31:0] head;
    mask_fatal();
    scoreboard.fatal_seen = 0;
    void'(env.post_item(clean_item(4)));
    failing = env.post_item(clean_item(6));
    repeat (4) void'(env.post_item(clean_item(6)));
    env.memory.add_write_error(
        env.comp_base + 64 * ((scoreboard.next_comp_index + 1) % env.comp_size), 64,
        decerr ? 2'b11 : 2'b10);
    env.doorbell();
    wait_job(failing, 100000);
    repeat (2000) @(posedge env.axi.clk);
    env.registers.read(KVQ_REG_DESC_HEAD, head);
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
      shr_kvq_job job;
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
    check_capture(1, decerr, failing.tag, 4, env.comp_base + 64 * failing.comp_index);
    if (!scoreboard.fatal_seen) scoreboard.error("no completion write failed");
    env.memory.write_errors.delete();
    restart();
    env.wait_jobs();
    void'(env.post_item(clean_item(8)));
    env.run_batch();
  end
endtask
