// Test environment: memory, monitors, model and the software side of the rings.

class shr_env;

  virtual shr_axi_if axi;
  virtual shr_apb_if apb;
  string test_name;
  shr_random rng;
  shr_memory_image memory;
  shr_axi_memory axi_memory;
  shr_axi_monitor monitor;
  shr_scoreboard scoreboard;
  shr_apb_driver registers;
  shr_ref_model model;

  // RINGS
  longint unsigned desc_base;
  int desc_size;
  int desc_tail;
  longint unsigned comp_base;
  int comp_size;
  int comp_tail;
  logic [2:0] irq_enable;
  shr_ref_job unrung[$];  // posted, doorbell not yet written

  // CONTEXTS
  localparam longint unsigned CONTEXT_BASE = 64'h10_0000_0000;
  localparam longint unsigned CONTEXT_STRIDE = 64'h00_1000_0000;
  int contexts;

  int watchdog_cycles;
  longint unsigned doorbell_cycle;

  function new(virtual shr_axi_if axi, virtual shr_apb_if apb, string test_name,
               longint unsigned seed);
    this.axi = axi;
    this.apb = apb;
    this.test_name = test_name;
    rng = new(seed);
    memory = new(seed);
    scoreboard = new(test_name);
    axi_memory = new(axi, memory, rng);
    monitor = new(axi, apb, scoreboard);
    scoreboard.coverage.memory = axi_memory;
    registers = new(apb, scoreboard);
    model = new(memory);
    monitor.trace = $test$plusargs("TRACE");
    desc_base = 64'h00_0100_0000;
    desc_size = 256;
    comp_base = 64'h00_0200_0000;
    comp_size = 1024;
    irq_enable = 3'b111;
    contexts = 0;
    watchdog_cycles = 400000;
    scoreboard.desc_base = desc_base;
    scoreboard.desc_bytes = 64 * desc_size;
    scoreboard.comp_base = comp_base;
    scoreboard.comp_bytes = 64 * comp_size;
  endfunction

  task start();
    axi.jobs_pending <= 1'b0;
    registers.idle();
    apb.rst_n = 1'b1;
    fork
      axi_memory.run();
      monitor.run();
    join_none
  endtask

  // Asserts reset between edges, as it is asynchronous, and holds it for the
  // given number of cycles. The memory model drops its transactions with it.
  // At time zero rst_n falls one step after it rose, so the first reset also
  // starts with a falling edge.
  task reset(int cycles = 8);
    if (monitor.reads.size() > 0) scoreboard.coverage.hit("reset_mid_traffic");
    monitor.reset_hold = cycles;
    if ($time == 0) #1ps;
    else #1;
    apb.rst_n <= 1'b0;
    repeat (cycles) @(posedge axi.clk);
    #1;
    apb.rst_n <= 1'b1;
    scoreboard.abandon();
    model.forget();
    unrung.delete();
  endtask

  task configure();
    registers.check(SHR_REG_ID, 32'h5348_5241);
    registers.check(SHR_REG_VERSION, 32'h0001_0000);
    registers.write(SHR_REG_DESC_BASE_LO, 32'(desc_base));
    registers.write(SHR_REG_DESC_BASE_HI, 32'(desc_base >> 32));
    registers.write(SHR_REG_DESC_SIZE, 32'(desc_size));
    registers.write(SHR_REG_COMP_BASE_LO, 32'(comp_base));
    registers.write(SHR_REG_COMP_BASE_HI, 32'(comp_base >> 32));
    registers.write(SHR_REG_COMP_SIZE, 32'(comp_size));
    registers.write(SHR_REG_IRQ_ENABLE, 32'(irq_enable));
    monitor.irq_enable = irq_enable;
    registers.write(SHR_REG_CTRL, 32'd1);
    desc_tail = 0;
    comp_tail = 0;
  endtask

  // JOBS
  function shr_context new_context(int pages, int heads, int length, shr_summary_e profile,
                                   bit negative_query = 0);
    shr_context context_;
    context_ = new();
    context_.place(CONTEXT_BASE + CONTEXT_STRIDE * contexts, pages, heads, length);
    contexts++;
    context_.build(memory, rng, profile, negative_query);
    return context_;
  endfunction

  function shr_descriptor attend_descriptor(shr_context context_, int heads, int topk, int length);
    shr_descriptor descriptor;
    descriptor = new();
    descriptor.opcode = 4'd1;
    descriptor.cookie = 32'(rng.next());
    descriptor.heads = 3'(heads);
    descriptor.topk = 9'(topk);
    descriptor.length = 18'(length);
    descriptor.block_table = context_.block_table;
    descriptor.pool = context_.pool;
    descriptor.query = context_.query;
    descriptor.output_addr = context_.output_addr;
    descriptor.page_list_addr = context_.page_list_addr;
    descriptor.page_list = rng.chance(50);
    descriptor.irq = rng.chance(50);
    descriptor.fill_reserved(rng.next());
    return descriptor;
  endfunction

  function shr_descriptor append_descriptor(shr_context context_, int page, int slot);
    shr_descriptor descriptor;
    descriptor = new();
    descriptor.opcode = 4'd2;
    descriptor.cookie = 32'(rng.next());
    descriptor.block_table = context_.block_table;
    descriptor.pool = context_.pool;
    descriptor.append_page = 13'(page);
    descriptor.append_slot = 4'(slot);
    descriptor.irq = rng.chance(50);
    descriptor.fill_reserved(rng.next());
    return descriptor;
  endfunction

  // Writes the descriptor at the tail and predicts its job.
  function shr_ref_job post(shr_descriptor descriptor);
    shr_ref_job job;
    longint unsigned desc_addr;
    desc_addr = desc_base + 64 * desc_tail;
    memory.write_line(desc_addr, descriptor.pack());
    job = model.predict(desc_addr, desc_tail, comp_base + 64 * comp_tail, comp_tail);
    desc_tail = (desc_tail + 1) % desc_size;
    comp_tail = (comp_tail + 1) % comp_size;
    unrung.push_back(job);
    return job;
  endfunction

  task doorbell();
    registers.write(SHR_REG_DESC_TAIL, 32'(desc_tail));
    if (monitor.completion_in_flight()) scoreboard.coverage.hit("doorbell_during_completion");
    doorbell_cycle = axi.cycle;
    axi.jobs_pending <= 1'b1;
    foreach (unrung[i]) scoreboard.add_job(unrung[i], doorbell_cycle);
    unrung.delete();
  endtask

  // Waits for every rung job's completion, then moves COMP_HEAD.
  task wait_jobs();
    longint unsigned start;
    start = axi.cycle;
    while (scoreboard.pending_jobs() > 0) begin
      @(posedge axi.clk);
      if (axi.cycle - start > 64'(watchdog_cycles)) begin
        scoreboard.error($sformatf(
                         "watchdog: %0d jobs pending after %0d cycles",
                         scoreboard.pending_jobs(),
                         watchdog_cycles
                         ));
        return;
      end
    end
    axi.jobs_pending <= 1'b0;
    repeat (40) @(posedge axi.clk);
    registers.check(SHR_REG_COMP_TAIL, 32'(comp_tail), 32'h0000_ffff);
    registers.check(SHR_REG_DESC_HEAD, 32'(desc_tail), 32'h0000_ffff);
    registers.write(SHR_REG_COMP_HEAD, 32'(comp_tail));
  endtask

  task run_batch();
    doorbell();
    wait_jobs();
  endtask

  // Waits for the interrupt pin, or reports that it never rose.
  task wait_irq(int limit);
    int waited;
    waited = 0;
    while (apb.irq !== 1'b1 && waited < limit) begin
      @(posedge axi.clk);
      waited++;
    end
    if (apb.irq !== 1'b1) scoreboard.error($sformatf("no interrupt in %0d cycles", limit));
  endtask

  // Rings the doorbell for jobs that the scoreboard takes on later.
  task doorbell_unscored();
    registers.write(SHR_REG_DESC_TAIL, 32'(desc_tail));
  endtask

  // Checks IRQ_STATUS against the causes seen, then clears them.
  task check_interrupts();
    registers.check(SHR_REG_IRQ_STATUS, 32'(scoreboard.irq_expected));
    registers.write(SHR_REG_IRQ_STATUS, 32'h7);
    scoreboard.irq_expected = 3'b000;
    repeat (4) @(posedge axi.clk);
    if (apb.irq !== 1'b0) scoreboard.error("irq still high after clearing IRQ_STATUS");
  endtask

  // Final checks and the closing line.
  task finish();
    repeat (20) @(posedge axi.clk);
    if (monitor.reads.size() != 0) begin
      scoreboard.error($sformatf("%0d reads outstanding at the end", monitor.reads.size()));
    end
    if (scoreboard.pending_jobs() != 0) begin
      scoreboard.error($sformatf("%0d jobs never completed", scoreboard.pending_jobs()));
    end
    registers.check(SHR_REG_STATUS, 32'h0000_0004, 32'h0000_0077);
    scoreboard.report_accuracy();
    scoreboard.coverage.report(test_name);
    if (scoreboard.errors != 0) $error("%s failed", test_name);
    $display("%s: %0d passed, %0d failed", test_name, scoreboard.passes, scoreboard.errors);
    $finish;
  endtask

endclass
