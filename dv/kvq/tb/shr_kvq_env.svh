// Test environment of the quantizer: memory, monitor, model and the software side of the rings.

class shr_kvq_env;

  virtual shr_axi_if axi;
  virtual shr_apb_if apb;
  string test_name;
  shr_random rng;
  shr_memory_image memory;
  shr_axi_memory axi_memory;
  shr_kvq_monitor monitor;
  shr_kvq_scoreboard scoreboard;
  shr_apb_driver registers;
  shr_kvq_memory_view view;
  shr_kvq_ref_model model;

  // RINGS
  longint unsigned desc_base;
  int desc_size;
  int desc_tail;
  longint unsigned comp_base;
  int comp_size;
  logic [2:0] irq_enable;
  shr_kvq_job unrung[$];
  int jobs_posted;

  // LAYOUT
  // Tables sit 4 KB apart with nothing mapped between them, and every job
  // takes fresh frames, so each read and write belongs to one job.
  localparam longint unsigned TABLE_BASE = 64'h00_1000_0000;
  localparam longint unsigned SRC_POOL = 64'h01_0000_0000;
  localparam longint unsigned DST_POOL = 64'h08_0000_0200;
  localparam longint unsigned ADDR_LIMIT = 64'd1 << 40;
  longint unsigned table_next;
  longint unsigned src_frame_next;
  longint unsigned dst_frame_next;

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
    axi_memory.interleave = 1;
    monitor = new(axi, apb, scoreboard);
    monitor.trace = $test$plusargs("TRACE");
    registers = new(apb, scoreboard);
    view = new(memory);
    model = new(view);
    desc_base = 64'h00_0100_0000;
    desc_size = 256;
    comp_base = 64'h00_0200_0000;
    comp_size = 1024;
    irq_enable = 3'b111;
    jobs_posted = 0;
    table_next = TABLE_BASE;
    src_frame_next = 64'(rng.range(0, 1000));
    dst_frame_next = 64'(rng.range(0, 1000));
    watchdog_cycles = 400000;
    set_rings();
  endfunction

  function void set_rings();
    scoreboard.desc_base = desc_base;
    scoreboard.desc_size = desc_size;
    scoreboard.comp_base = comp_base;
    scoreboard.comp_size = comp_size;
  endfunction

  task start();
    registers.idle();
    apb.rst_n = 1'b1;
    fork
      axi_memory.run();
      monitor.run();
    join_none
  endtask

  // Asserts reset between edges, as it is asynchronous, and holds it for the
  // given number of cycles. The memory model drops its transactions with it.
  task reset(int cycles = 8);
    if (monitor.reads_outstanding() > 0) scoreboard.coverage.hit("reset_mid_traffic");
    monitor.reset_hold = cycles;
    if ($time == 0) #1ps;
    else #1;
    apb.rst_n <= 1'b0;
    repeat (cycles) @(posedge axi.clk);
    #1;
    apb.rst_n <= 1'b1;
    scoreboard.abandon();
    unrung.delete();
  endtask

  task configure();
    registers.check(KVQ_REG_ID, KVQ_ID_VALUE);
    registers.check(KVQ_REG_VERSION, KVQ_VERSION_VALUE);
    registers.write(KVQ_REG_DESC_BASE_LO, 32'(desc_base));
    registers.write(KVQ_REG_DESC_BASE_HI, 32'(desc_base >> 32));
    registers.write(KVQ_REG_DESC_SIZE, 32'(desc_size));
    registers.write(KVQ_REG_COMP_BASE_LO, 32'(comp_base));
    registers.write(KVQ_REG_COMP_BASE_HI, 32'(comp_base >> 32));
    registers.write(KVQ_REG_COMP_SIZE, 32'(comp_size));
    registers.write(KVQ_REG_IRQ_ENABLE, 32'(irq_enable));
    monitor.irq_enable = irq_enable;
    registers.write(KVQ_REG_CTRL, 32'd1);
    desc_tail = 0;
    set_rings();
  endtask

  // ITEMS
  function shr_kvq_job_item new_item();
    shr_kvq_job_item item;
    item = new();
    return item;
  endfunction

  // JOBS
  function longint unsigned next_table(int pages);
    longint unsigned base;
    base = table_next;
    table_next += ((64'(pages) * 4 + 4095) / 4096 + 1) * 4096;
    return base;
  endfunction

  // Builds a job from an item: descriptor, tables, source data and faults.
  function shr_kvq_job build(shr_kvq_job_item item);
    shr_kvq_job job;
    shr_kvq_desc desc;
    int pages;
    job = new();
    job.item = item;
    desc = new();
    desc.opcode = 4'd1;
    desc.irq = item.irq;
    desc.format = item.format;
    desc.cookie = 32'(rng.next());
    desc.pages = 16'(item.pages);
    desc.last_tokens = 5'(item.last_tokens);
    for (int word = 0; word < 8; word++) desc.reserved_fill[64*word+:64] = rng.next();
    pages = int'(item.pages);
    desc.src_table = next_table(pages);
    desc.dst_table = next_table(pages);
    desc.src_pool = SRC_POOL;
    desc.dst_pool = DST_POOL;
    job.desc = desc;
    job.table_beats = (pages + 15) / 16;
    if (item.fault == FAULT_VALIDATION) begin
      break_rule(desc, item.bad_rule);
      return job;
    end
    place_frames(job);
    write_data(job);
    place_fault(job);
    return job;
  endfunction

  // Frame numbers are fresh for every job and shuffled within it.
  function void place_frames(shr_kvq_job job);
    int pages;
    longint unsigned src_numbers[$];
    longint unsigned dst_numbers[$];
    pages = int'(job.desc.pages);
    for (int page = 0; page < pages; page++) begin
      src_numbers.push_back(src_frame_next + 64'(page));
      dst_numbers.push_back(dst_frame_next + 64'(page));
    end
    for (int swap = 0; swap < pages / 2; swap++) begin
      int first;
      int second;
      longint unsigned held;
      first = rng.below(pages);
      second = rng.below(pages);
      held = src_numbers[first];
      src_numbers[first] = src_numbers[second];
      src_numbers[second] = held;
      first = rng.below(pages);
      second = rng.below(pages);
      held = dst_numbers[first];
      dst_numbers[first] = dst_numbers[second];
      dst_numbers[second] = held;
    end
    src_frame_next += 64'(pages + rng.range(0, 3));
    dst_frame_next += 64'(pages + rng.range(0, 3));
    for (int page = 0; page < pages; page++)
    set_entry(job, page, src_numbers[page], dst_numbers[page]);
  endfunction

  function void set_entry(shr_kvq_job job, int page, longint unsigned src, longint unsigned dst);
    if (job.src_frames.size() <= page) begin
      job.src_frames.push_back(0);
      job.dst_frames.push_back(0);
    end
    memory.write_word(job.desc.src_table + 4 * page, 32'(src));
    memory.write_word(job.desc.dst_table + 4 * page, 32'(dst));
    job.src_frames[page] = job.desc.src_pool + 8704 * src;
    job.dst_frames[page] = job.desc.dst_pool + 4608 * dst;
  endfunction

  // Frame number of a page's source (0) or destination (1) frame.
  function longint unsigned frame_number(shr_kvq_job job, int page, bit destination);
    if (destination) return (job.dst_frames[page] - job.desc.dst_pool) / 4608;
    return (job.src_frames[page] - job.desc.src_pool) / 8704;
  endfunction

  // The first failing validation rule is the one asked for, and every earlier
  // rule holds.
  function void break_rule(shr_kvq_desc desc, int rule);
    case (rule)
      1: desc.opcode = rng.chance(50) ? 4'd0 : 4'(rng.range(2, 15));
      2: desc.format = 2'(rng.range(2, 3));
      3: desc.pages = 16'd0;
      4: desc.last_tokens = rng.chance(50) ? 5'd0 : 5'(rng.range(17, 31));
      5:
      case (rng.below(
          4
      ))
        0: desc.src_table += 4 * 64'(rng.range(1, 15));
        1: desc.dst_table += 4 * 64'(rng.range(1, 15));
        2: desc.src_pool += 64 * 64'(rng.range(1, 7));
        default: desc.dst_pool += 64 * 64'(rng.range(1, 7));
      endcase
      default: begin
        // the table's last entry ends past 2^40, by a beat or a few
        int beats;
        beats = rng.range(1, 3);
        if (rng.chance(50)) desc.src_table = ADDR_LIMIT - 64 * 64'(beats);
        else desc.dst_table = ADDR_LIMIT - 64 * 64'(beats);
        if (int'(desc.pages) <= 16 * beats) desc.pages = 16'(16 * beats + rng.range(1, 16));
      end
    endcase
  endfunction

  // SOURCE DATA
  // Written procedurally, one half at a time; a hashed half keeps the memory's fill.
  function void write_data(shr_kvq_job job);
    int pages;
    pages = int'(job.desc.pages);
    if (job.item.data == DATA_HASHED) begin
      job.input_classes[INPUT_ORDINARY] = 1;
      return;
    end
    for (int page = 0; page < pages; page++) begin
      int special_half;
      special_half = rng.below(2);
      for (int half = 0; half < 2; half++) begin
        logic [15:0] values[16][128];
        fill_half(job.item.data, half == special_half, values);
        if (job.item.data == DATA_PLACED && job.tokens_of(page) < 16 && rng.chance(50)) begin
          values[rng.range(job.tokens_of(page), 15)][rng.below(128)] = rng.chance(50) ? 16'h7f80 :
              16'hffc1;
        end
        write_half(job.src_frames[page] + 4096 * half, values);
        job.input_classes[classify(values, job.tokens_of(page))] = 1;
        if (masked_special(values, job.tokens_of(page)))
          job.input_classes[INPUT_MASKED_SPECIAL] = 1;
      end
    end
  endfunction

  function logic [15:0] ordinary(int low, int span);
    return rng.bf16(low, span);
  endfunction

  function logic [15:0] nan_value();
    logic [15:0] value;
    value = {rng.chance(50) ? 1'b1 : 1'b0, 8'hff, 7'(rng.range(1, 127))};
    return value;
  endfunction

  function logic [15:0] subnormal_value();
    return {rng.chance(50) ? 1'b1 : 1'b0, 8'h00, 7'(rng.range(1, 127))};
  endfunction

  function void fill_half(kvq_data_e data, bit special, output logic [15:0] values[16][128]);
    int low;
    int span;
    low  = 120;
    span = 10;
    case (data)
      DATA_WIDE: begin
        span = rng.range(8, 40);
        low  = rng.range(80, 170);
      end
      DATA_EXTREME: begin
        span = rng.range(1, 8);
        low  = rng.chance(50) ? 1 : 255 - span;
      end
      default: ;
    endcase
    foreach (values[token, channel]) begin
      case (data)
        DATA_SPECIALS: values[token][channel] = rng.special_bf16();
        DATA_ZERO_HALF:
        values[token][channel] = special ? {rng.chance(50) ? 1'b1 : 1'b0, 15'h0000} :
            ordinary(low, span);
        DATA_NAN_HALF: values[token][channel] = special ? nan_value() : ordinary(low, span);
        DATA_SUBNORMAL_HALF:
        values[token][channel] = special ? subnormal_value() : ordinary(low, span);
        default: values[token][channel] = ordinary(low, span);
      endcase
    end
    if (data == DATA_PLACED) begin
      repeat (rng.range(
          1, 6
      )) begin
        logic [15:0] value;
        case (rng.below(
            4
        ))
          0: value = rng.chance(50) ? 16'h7f80 : 16'hff80;
          1: value = nan_value();
          default: value = subnormal_value();
        endcase
        values[rng.below(16)][rng.below(128)] = value;
      end
    end
  endfunction

  function void write_half(longint unsigned base, const ref logic [15:0] values[16][128]);
    for (int word = 0; word < 64; word++) begin
      shr_line_t line;
      for (int lane = 0; lane < 32; lane++) line[16*lane+:16] = values[word/4][32*(word%4)+lane];
      memory.write_line(base + 64 * word, line);
    end
  endfunction

  // Input class of a half over its valid tokens.
  static function kvq_input_e classify(const ref logic [15:0] values[16][128], input int tokens);
    int normals;
    int zeros;
    int subnormals;
    int infinities;
    int nans;
    normals = 0;
    zeros = 0;
    subnormals = 0;
    infinities = 0;
    nans = 0;
    for (int token = 0; token < tokens; token++) begin
      for (int channel = 0; channel < 128; channel++) begin
        logic [15:0] value;
        value = values[token][channel];
        if (value[14:0] == 15'h0000) zeros++;
        else if (value[14:7] == 8'h00) subnormals++;
        else if (value[14:0] == 15'h7f80) infinities++;
        else if (value[14:7] == 8'hff) nans++;
        else normals++;
      end
    end
    if (normals == 0) begin
      if (nans != 0 && zeros + subnormals + infinities == 0) return INPUT_NAN;
      if (subnormals != 0 && nans + infinities == 0) return INPUT_SUBNORMAL;
      if (zeros != 0 && nans + infinities + subnormals == 0) return INPUT_ZERO;
      return INPUT_WITH_NAN;
    end
    if (infinities != 0) return INPUT_WITH_INFINITY;
    if (nans != 0) return INPUT_WITH_NAN;
    if (subnormals != 0) return INPUT_WITH_SUBNORMAL;
    return INPUT_ORDINARY;
  endfunction

  static function bit masked_special(const ref logic [15:0] values[16][128], input int tokens);
    for (int token = tokens; token < 16; token++) begin
      for (int channel = 0; channel < 128; channel++) begin
        if (values[token][channel][14:7] == 8'hff) return 1;
      end
    end
    return 0;
  endfunction

  // FAULTS
  function void place_fault(shr_kvq_job job);
    shr_kvq_job_item item;
    logic [1:0] resp;
    longint unsigned base;
    int page;
    item = job.item;
    resp = item.decerr ? 2'b11 : 2'b10;
    page = int'(item.fault_page);
    case (item.fault)
      FAULT_SRC_TABLE: memory.add_read_error(job.desc.src_table + 64 * item.fault_beat, 64, resp);
      FAULT_DST_TABLE: memory.add_read_error(job.desc.dst_table + 64 * item.fault_beat, 64, resp);
      FAULT_SRC_ADDRESS: begin
        longint unsigned frame;
        frame = (ADDR_LIMIT - 8191 - job.desc.src_pool + 8703) / 8704;
        if (item.decerr) frame = 64'hffff_ffff;
        else if (job.desc.src_pool + 8704 * frame < ADDR_LIMIT)
          scoreboard.coverage.hit("address_fault_wrap");
        set_entry(job, page, frame, (job.dst_frames[page] - job.desc.dst_pool) / 4608);
      end
      FAULT_DST_ADDRESS: begin
        longint unsigned frame;
        frame = (ADDR_LIMIT - 4415 - job.desc.dst_pool + 4607) / 4608;
        if (item.decerr) frame = 64'hffff_ffff;
        else if (job.desc.dst_pool + 4608 * frame < ADDR_LIMIT)
          scoreboard.coverage.hit("address_fault_wrap");
        set_entry(job, page, (job.src_frames[page] - job.desc.src_pool) / 8704, frame);
      end
      FAULT_READ_KEY, FAULT_READ_VALUE: begin
        base = job.src_frames[page] + (item.fault == FAULT_READ_VALUE ? 4096 : 0);
        if (item.whole_burst) memory.add_read_error(base + 512 * (item.error_beat / 8), 512, resp);
        else memory.add_read_error(base + 64 * item.error_beat, 64, resp);
      end
      FAULT_WRITE_KEY, FAULT_WRITE_VALUE: begin
        base = job.dst_frames[page] + (item.fault == FAULT_WRITE_VALUE ? 2048 : 0);
        memory.add_write_error(base + 512 * (item.error_beat % 4), 512, resp);
      end
      FAULT_WRITE_TRAILER: memory.add_write_error(job.dst_frames[page] + 4096, 320, resp);
      default: ;
    endcase
  endfunction

  // POSTING
  // Writes the descriptor at the tail and takes the model's outcome.
  function shr_kvq_job post(shr_kvq_job job);
    job.number = jobs_posted++;
    job.desc_index = desc_tail;
    job.desc_addr = desc_base + 64 * desc_tail;
    memory.write_line(job.desc_addr, job.desc.pack());
    // the model sees the descriptor as packed in memory
    job.expect_ = model.run(job.desc.copy(), job.desc_index);
    desc_tail   = (desc_tail + 1) % desc_size;
    scoreboard.add_job(job);
    unrung.push_back(job);
    return job;
  endfunction

  function shr_kvq_job post_item(shr_kvq_job_item item);
    return post(build(item));
  endfunction

  task doorbell();
    if (monitor.completion_in_flight()) scoreboard.coverage.hit("doorbell_during_completion");
    registers.write(KVQ_REG_DESC_TAIL, 32'(desc_tail));
    doorbell_cycle = axi.cycle;
    foreach (unrung[i]) scoreboard.ring(unrung[i], doorbell_cycle);
    unrung.delete();
  endtask

  // Waits for every rung job's record, then moves COMP_HEAD.
  task wait_jobs(int limit = 0);
    longint unsigned start;
    if (limit == 0) limit = watchdog_cycles;
    start = axi.cycle;
    while (scoreboard.pending_jobs() > 0) begin
      @(posedge axi.clk);
      if (scoreboard.pending_jobs() >= 4) scoreboard.coverage.hit("four_jobs_in_flight");
      if (axi.cycle - start > 64'(limit)) begin
        scoreboard.error(
            $sformatf(
            "watchdog: %0d jobs pending after %0d cycles", scoreboard.pending_jobs(), limit));
        return;
      end
    end
    repeat (20) @(posedge axi.clk);
    registers.check(KVQ_REG_COMP_TAIL, 32'(scoreboard.next_comp_index), 32'h0000_ffff);
    if (unrung.size() == 0) begin
      registers.check(KVQ_REG_DESC_HEAD, 32'(desc_tail), 32'h0000_ffff);
      check_idle("after a batch", 32);
    end
    registers.write(KVQ_REG_COMP_HEAD, 32'(scoreboard.next_comp_index));
  endtask

  // No unit clock edge in a window once the block has gone idle, and
  // STATUS reads ASLEEP.
  task check_idle(string when, int cycles = 200);
    longint unsigned edges;
    repeat (8) @(posedge axi.clk);
    registers.check(KVQ_REG_STATUS, KVQ_STATUS_ASLEEP, 32'h0000_00f7);
    edges = shr_kvq_power_pkg::all_unit_edges();
    repeat (cycles) @(posedge axi.clk);
    if (shr_kvq_power_pkg::all_unit_edges() != edges) begin
      scoreboard.error($sformatf(
                       "%0d unit clock edges in %0d idle cycles %s",
                       shr_kvq_power_pkg::all_unit_edges() - edges,
                       cycles,
                       when
                       ));
    end
  endtask

  task run_batch(int limit = 0);
    doorbell();
    wait_jobs(limit);
  endtask

  // Checks IRQ_STATUS against the causes seen, then clears them.
  task check_interrupts();
    registers.check(KVQ_REG_IRQ_STATUS, 32'(scoreboard.irq_expected));
    registers.write(KVQ_REG_IRQ_STATUS, 32'h7);
    scoreboard.irq_expected = 3'b000;
    repeat (4) @(posedge axi.clk);
    if (apb.irq !== 1'b0) scoreboard.error("irq still high after clearing IRQ_STATUS");
  endtask

  // Counters against the traffic the monitor saw since the last reset or
  // clear. PERF_PAGES is the sum of the model's PAGES over the records issued.
  task check_counters();
    registers.check(KVQ_REG_PERF_READ_BEATS, 32'(scoreboard.read_beats));
    registers.check(KVQ_REG_PERF_WRITE_BEATS, 32'(scoreboard.write_beats));
    registers.check(KVQ_REG_PERF_JOBS, 32'(scoreboard.perf_jobs));
    registers.check(KVQ_REG_PERF_PAGES, 32'(scoreboard.perf_pages));
  endtask

  // Final checks and the closing line.
  task finish();
    check_idle("at the end");
    if (monitor.reads_outstanding() != 0) begin
      scoreboard.error($sformatf("%0d reads outstanding at the end", monitor.reads_outstanding()));
    end
    scoreboard.report_jobs();
    registers.check(KVQ_REG_STATUS, KVQ_STATUS_ASLEEP, 32'h0000_00f7);
    scoreboard.coverage.report(test_name);
    if (scoreboard.errors != 0) $error("%s failed", test_name);
    $display("%s: %0d passed, %0d failed", test_name, scoreboard.passes, scoreboard.errors);
    $finish;
  endtask

endclass
