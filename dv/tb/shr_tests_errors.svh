// Error, halt and limit tests, chosen by name from the top-level test list.

// Port traffic kept for checks that need addresses and times, such as a job
// that must issue nothing or a completion slot that must not be written yet.
class shr_port_log;

  shr_env env;
  longint unsigned read_addr[$];
  longint unsigned read_cycle[$];
  longint unsigned write_addr[$];
  longint unsigned write_cycle[$];
  longint unsigned awaiting_response[$];
  longint unsigned descriptor_beats;  // descriptor beats requested
  longint unsigned completion_writes;  // completion bursts accepted
  bit write_error_seen;
  longint unsigned write_error_addr;  // first write answered with an error

  function new(shr_env env);
    this.env = env;
    descriptor_beats = 0;
    completion_writes = 0;
    write_error_seen = 0;
  endfunction

  task run();
    forever begin
      @(posedge env.axi.clk);
      if (env.axi.rst_n !== 1'b1) awaiting_response.delete();
      else sample ();
    end
  endtask

  function bit in_descriptor_ring(longint unsigned addr);
    return addr >= env.desc_base && addr < env.desc_base + 64 * env.desc_size;
  endfunction

  function bit in_completion_ring(longint unsigned addr);
    return addr >= env.comp_base && addr < env.comp_base + 64 * env.comp_size;
  endfunction

  function void sample ();
    longint unsigned addr;
    if (env.axi.arvalid && env.axi.arready) begin
      addr = 64'(env.axi.araddr);
      read_addr.push_back(addr);
      read_cycle.push_back(env.axi.cycle);
      if (in_descriptor_ring(addr)) descriptor_beats += 64'(env.axi.arlen) + 1;
    end
    if (env.axi.awvalid && env.axi.awready) begin
      addr = 64'(env.axi.awaddr);
      write_addr.push_back(addr);
      write_cycle.push_back(env.axi.cycle);
      awaiting_response.push_back(addr);
      if (in_completion_ring(addr)) completion_writes++;
    end
    if (env.axi.bvalid && env.axi.bready && awaiting_response.size() > 0) begin
      addr = awaiting_response.pop_front();
      if (env.axi.bresp != 2'b00 && !write_error_seen) begin
        write_error_seen = 1;
        write_error_addr = addr;
      end
    end
  endfunction

  // COUNTS SINCE A CYCLE
  function int reads_outside_rings(longint unsigned since);
    int count;
    count = 0;
    foreach (read_addr[i]) begin
      if (read_cycle[i] >= since && !in_descriptor_ring(read_addr[i])) count++;
    end
    return count;
  endfunction

  function int writes_outside_rings(longint unsigned since);
    int count;
    count = 0;
    foreach (write_addr[i]) begin
      if (write_cycle[i] >= since && !in_completion_ring(write_addr[i])) count++;
    end
    return count;
  endfunction

  function int writes_in(longint unsigned base, longint unsigned bytes, longint unsigned since);
    int count;
    count = 0;
    foreach (write_addr[i]) begin
      if (write_cycle[i] >= since && write_addr[i] >= base && write_addr[i] < base + bytes) count++;
    end
    return count;
  endfunction

  function int transfers_since(longint unsigned since);
    int count;
    count = 0;
    foreach (read_cycle[i]) if (read_cycle[i] >= since) count++;
    foreach (write_cycle[i]) if (write_cycle[i] >= since) count++;
    return count;
  endfunction

endclass

// Answers one read of a given address and length with an error, so that a
// block-table beat can fail on its pass-2 read after pass 1 read it without
// error.
class shr_burst_error extends shr_read_source;

  longint unsigned addr;
  int beats;  // 0 while disarmed
  logic [1:0] resp;
  int hits;

  function new();
    beats = 0;
    hits  = 0;
  endfunction

  function void arm(longint unsigned addr, int beats, logic [1:0] resp);
    this.addr = addr;
    this.beats = beats;
    this.resp = resp;
    hits = 0;
  endfunction

  virtual function void fill(shr_read_burst burst);
    if (beats == 0 || burst.addr != addr || burst.beats != beats) return;
    for (int beat = 0; beat < burst.beats; beat++) burst.resp[beat] = resp;
    hits++;
  endfunction

endclass

class shr_error_tests;

  shr_env env;
  shr_port_log ports;
  string test_name;

  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // Each edge context gets its own pool, placed so that frame EDGE_FRAME +
  // 1000 x (its number) ends exactly at the top of the address space.
  localparam longint unsigned EDGE_FRAME = 100000;
  int edge_contexts;

  function new(shr_env env, string test_name);
    this.env = env;
    this.test_name = test_name;
    ports = new(env);
    edge_contexts = 0;
  endfunction

  static task run_test(shr_env env, string test_name);
    shr_error_tests tests;
    tests = new(env, test_name);
    fork
      tests.ports.run();
    join_none
    case (test_name)
      "validation": tests.validation();
      "read-errors": tests.read_errors();
      "write-errors": tests.write_errors();
      "fatal-halt": tests.fatal_halt();
      "address-fault": tests.address_fault();
      "table-end": tests.table_end();
      "desc-ring": tests.descriptor_ring();
      "comp-ring": tests.completion_ring();
      "in-flight": tests.in_flight();
      "limits": tests.limits();
      "lengths": tests.lengths();
      "long-context": tests.long_context();
      "selection-after-failure": tests.selection_after_failure();
      "selection-tag-reuse": tests.selection_tag_reuse();
      default: env.scoreboard.error($sformatf("no error test named %s", test_name));
    endcase
  endtask

  // HELPERS
  function void check(bit condition, string text);
    if (condition) env.scoreboard.pass(text);
    else env.scoreboard.error(text);
  endfunction

  function shr_ref_job attend(shr_context context_, int heads, int topk, int length,
                              bit page_list = 0, bit irq = 0);
    shr_descriptor descriptor;
    descriptor = env.attend_descriptor(context_, heads, topk, length);
    descriptor.page_list = page_list;
    descriptor.irq = irq;
    return env.post(descriptor);
  endfunction

  function shr_ref_job append(shr_context context_, int page, int slot, bit irq = 0);
    shr_descriptor descriptor;
    descriptor = env.append_descriptor(context_, page, slot);
    descriptor.irq = irq;
    return env.post(descriptor);
  endfunction

  // The status the test means, against the model's prediction.
  function void expect_status(shr_ref_job job, logic [7:0] status);
    if (job.status != status) begin
      env.scoreboard.error(
          $sformatf(
          "job %0d: test meant status %02h, model predicts %02h", job.desc_index, status, job.status
          ));
    end
  endfunction

  static function logic [7:0] read_code(int cls, logic [1:0] resp);
    return 8'((resp == DECERR ? 8'h20 : 8'h10) + cls);
  endfunction

  static function logic [7:0] write_code(int point, logic [1:0] resp);
    return 8'((resp == DECERR ? 8'h40 : 8'h30) + point);
  endfunction

  // A context whose edge frame ends exactly at 2^40.
  function shr_context edge_context(int pages, int heads, int length);
    shr_context context_;
    context_ = new();
    context_.place(shr_env::CONTEXT_BASE + shr_env::CONTEXT_STRIDE * env.contexts, pages, heads,
                   length);
    env.contexts++;
    context_.pool = SHR_ADDR_LIMIT - SHR_FRAME_BYTES * (EDGE_FRAME + 1000 * edge_contexts + 1);
    edge_contexts++;
    context_.build(env.memory, env.rng, SUMMARY_RANDOM, 0);
    return context_;
  endfunction

  // Points a page at the edge frame plus an offset. Every edge context shares
  // the top frames, so their summaries are left as the hashed fill.
  function void remap(shr_context context_, int page, int offset);
    longint unsigned frame;
    frame = (SHR_ADDR_LIMIT - context_.pool) / SHR_FRAME_BYTES - 1 + 64'(offset);
    context_.frames[page] = frame;
    env.memory.write_word(context_.block_table + 4 * page, 32'(frame));
  endfunction

  function void copy_lines(longint unsigned from, longint unsigned to, int bytes);
    for (int offset = 0; offset < bytes; offset += 64) begin
      env.memory.write_line(to + offset, env.memory.read_line(from + offset));
    end
  endfunction

  function shr_job_record record_of(shr_ref_job job);
    foreach (env.scoreboard.records[i]) begin
      if (env.scoreboard.records[i].job == job) return env.scoreboard.records[i];
    end
    return null;
  endfunction

  // ERROR CAPTURE
  // Reads leave the job tag out of the comparison. Writes compare it with the
  // tag that the scoreboard gives the failing job.
  task check_read_capture(int cls, logic [1:0] resp);
    logic [31:0] low;
    logic [31:0] high;
    env.registers.check(SHR_REG_ERR_INFO, 32'h1 | (32'(resp) << 2) | (32'(cls) << 8),
                        32'h0000_0f0f);
    env.registers.read(SHR_REG_ERR_ADDR_LO, low);
    env.registers.read(SHR_REG_ERR_ADDR_HI, high);
    if (!env.monitor.error_seen) begin
      env.scoreboard.error("no read error seen at the port for the capture check");
    end else if ({high[7:0], low} !== 40'(env.monitor.error_beat_addr) &&
                 {high[7:0], low} !== 40'(env.monitor.error_burst_addr)) begin
      env.scoreboard.error($sformatf(
                           "ERR_ADDR %h names neither the failing beat %h nor its burst %h",
                           {
                             high[7:0], low
                           },
                           env.monitor.error_beat_addr,
                           env.monitor.error_burst_addr
                           ));
    end
  endtask

  task check_write_capture(int point, logic [1:0] resp, shr_ref_job job);
    int tag;
    tag = env.scoreboard.job_tag(job);
    if (tag < 0) begin
      env.scoreboard.error("failing write's job was never rung, so its tag is unknown");
      tag = 0;
    end
    env.registers.check(SHR_REG_ERR_INFO,
                        32'h3 | (32'(resp) << 2) | (32'(tag) << 4) | (32'(point - 1) << 8),
                        32'h0000_0f3f);
    if (!ports.write_error_seen) begin
      env.scoreboard.error("no write error seen at the port for the capture check");
      return;
    end
    env.registers.check(SHR_REG_ERR_ADDR_LO, 32'(ports.write_error_addr));
    env.registers.check(SHR_REG_ERR_ADDR_HI, 32'(ports.write_error_addr >> 32), 32'h0000_00ff);
  endtask

  task clear_capture();
    env.registers.write(SHR_REG_ERR_INFO, 32'd0);
    env.registers.check(SHR_REG_ERR_INFO, 32'd0, 32'h0000_0001);
    env.monitor.error_seen = 0;
    ports.write_error_seen = 0;
  endtask

  task check_capture_empty(string after);
    logic [31:0] data;
    env.registers.read(SHR_REG_ERR_INFO, data);
    check(data[0] == 1'b0, $sformatf("error capture empty after %s (ERR_INFO %h)", after, data));
  endtask

  // DESCRIPTOR VALIDATION
  task validation();
    shr_context context_;
    shr_context spare;
    shr_descriptor descriptor;
    shr_ref_job job;
    logic [7:0] status;

    // each failing rule alone: it completes without any traffic of its own
    context_ = env.new_context(64, 4, 64 * 16, SUMMARY_RANDOM);
    for (int rule = 0; rule < 25; rule++) begin
      if (rule < 22) begin
        descriptor = env.attend_descriptor(context_, 2, 2, 190);
        descriptor.page_list = 0;
      end else begin
        descriptor = env.append_descriptor(context_, 5, 3);
      end
      descriptor.irq = rule % 2;
      case (rule)
        0:  descriptor.opcode = 4'd0;
        1:  descriptor.opcode = 4'd3;
        2: begin
          descriptor.opcode = 4'd15;
          descriptor.heads  = 3'd0;
        end
        3:  descriptor.heads = 3'd0;
        4:  descriptor.heads = 3'd5;
        5: begin
          descriptor.heads = 3'd7;
          descriptor.topk  = 9'd0;
        end
        6:  descriptor.topk = 9'd0;
        7:  descriptor.topk = 9'd257;
        8: begin
          descriptor.topk   = 9'd511;
          descriptor.length = 18'd0;
        end
        9:  descriptor.length = 18'd0;
        10: descriptor.length = 18'd131073;
        11: begin
          descriptor.length = 18'h3ffff;
          descriptor.query  = descriptor.query + 64;
        end
        12: descriptor.block_table = descriptor.block_table + 64;
        13: descriptor.pool = descriptor.pool + 256;
        14: descriptor.query = descriptor.query + 128;
        15: descriptor.output_addr = descriptor.output_addr + 64;
        16: begin
          descriptor.page_list = 1;
          descriptor.page_list_addr = descriptor.page_list_addr + 32;
        end
        17: descriptor.output_addr = SHR_ADDR_LIMIT - 256 + 64;
        18: begin
          descriptor.block_table = SHR_ADDR_LIMIT - 256;
          descriptor.length = 18'(65 * 16);
        end
        19: descriptor.query = SHR_ADDR_LIMIT - 256;
        20: descriptor.output_addr = SHR_ADDR_LIMIT - 256;
        21: begin
          descriptor.page_list = 1;
          descriptor.page_list_addr = SHR_ADDR_LIMIT - 64;
          descriptor.topk = 9'd40;
          descriptor.length = 18'(60 * 16);
        end
        22: descriptor.block_table = descriptor.block_table + 64;
        23: descriptor.pool = descriptor.pool + 256;
        default: begin
          descriptor.block_table = SHR_ADDR_LIMIT - 256;
          descriptor.append_page = 13'd64;
        end
      endcase
      if (rule <= 2) status = 8'h01;
      else if (rule <= 5) status = 8'h02;
      else if (rule <= 8) status = 8'h03;
      else if (rule <= 11) status = 8'h04;
      else if (rule <= 17 || rule == 22 || rule == 23) status = 8'h05;
      else status = 8'h06;
      invalid_alone(descriptor, status);
    end

    // failures among good jobs, which run as if the failures were not there
    spare = env.new_context(30, 3, 470, SUMMARY_RANDOM);
    void'(attend(spare, 3, 4, 470, 1, 1));
    descriptor = env.attend_descriptor(context_, 2, 2, 190);
    descriptor.heads = 3'd6;
    expect_status(env.post(descriptor), 8'h02);
    void'(append(spare, 7, 0));
    descriptor = env.append_descriptor(context_, 5, 3);
    descriptor.pool = descriptor.pool + 64;
    expect_status(env.post(descriptor), 8'h05);
    void'(attend(spare, 2, 6, 470, 0, 1));
    descriptor = env.attend_descriptor(context_, 2, 2, 190);
    descriptor.opcode = 4'd8;
    expect_status(env.post(descriptor), 8'h01);
    void'(append(spare, 7, 1));
    env.run_batch();

    // fields an opcode does not use are not checked
    descriptor = env.append_descriptor(context_, 9, 2);
    descriptor.heads = 3'd0;
    descriptor.topk = 9'd0;
    descriptor.length = 18'd0;
    descriptor.query = SHR_ADDR_LIMIT - 32;
    descriptor.output_addr = descriptor.output_addr + 8;
    descriptor.page_list = 1;
    descriptor.page_list_addr = 64'd1;
    expect_status(env.post(descriptor), 8'h00);
    descriptor = env.attend_descriptor(context_, 2, 3, 300);
    descriptor.page_list = 0;
    descriptor.page_list_addr = SHR_ADDR_LIMIT - 32;
    descriptor.append_page = 13'h1fff;
    expect_status(env.post(descriptor), 8'h00);
    env.run_batch();

    // regions that end exactly at 2^40 are in range
    copy_lines(context_.block_table, SHR_ADDR_LIMIT - 256, 256);
    descriptor = env.attend_descriptor(context_, 2, 4, 64 * 16);
    descriptor.block_table = SHR_ADDR_LIMIT - 256;
    descriptor.page_list = 0;
    expect_status(env.post(descriptor), 8'h00);
    env.run_batch();
    descriptor = env.append_descriptor(context_, 63, 3);
    descriptor.block_table = SHR_ADDR_LIMIT - 256;
    expect_status(env.post(descriptor), 8'h00);
    env.run_batch();
    copy_lines(context_.query, SHR_ADDR_LIMIT - 512, 512);
    descriptor = env.attend_descriptor(context_, 2, 3, 40 * 16);
    descriptor.query = SHR_ADDR_LIMIT - 512;
    descriptor.page_list = 0;
    expect_status(env.post(descriptor), 8'h00);
    env.run_batch();
    descriptor = env.attend_descriptor(context_, 2, 40, 60 * 16);
    descriptor.page_list = 1;
    descriptor.page_list_addr = SHR_ADDR_LIMIT - 128;
    expect_status(env.post(descriptor), 8'h00);
    env.run_batch();
    descriptor = env.attend_descriptor(context_, 2, 3, 40 * 16);
    descriptor.output_addr = SHR_ADDR_LIMIT - 512;
    descriptor.page_list = 0;
    expect_status(env.post(descriptor), 8'h00);
    env.run_batch();

    check_capture_empty("validation failures");
  endtask

  // Runs one failing descriptor alone and checks that it ends at once.
  task invalid_alone(shr_descriptor descriptor, logic [7:0] status);
    shr_ref_job job;
    shr_job_record record;
    longint unsigned start;
    longint unsigned limit;
    job = env.post(descriptor);
    expect_status(job, status);
    start = env.axi.cycle;
    env.run_batch();
    check(ports.reads_outside_rings(start) == 0 && ports.writes_outside_rings(start) == 0,
          $sformatf(
          "status %02h: no read or write besides the descriptor and the completion", status));
    record = record_of(job);
    limit  = 64'(env.axi_memory.read_latency + env.axi_memory.write_latency + 100);
    if (record != null && record.completed) begin
      check(record.completion_cycle - record.doorbell_cycle <= limit, $sformatf(
            "status %02h: record %0d cycles after the doorbell (at most %0d)",
            status,
            record.completion_cycle - record.doorbell_cycle,
            limit
            ));
    end
  endtask

  // READ ERRORS
  task read_errors();
    for (int resp = 2; resp <= 3; resp++) begin
      for (int cls = 1; cls <= 9; cls++) read_error_case(cls, 2'(resp));
    end
  endtask

  // One failing read between other jobs: an attend ahead of it and an attend
  // and an append behind it.
  task read_error_case(int cls, logic [1:0] resp);
    shr_context ahead;
    shr_context failing;
    shr_context behind;
    shr_ref_job job;
    longint unsigned start;
    longint unsigned summary_addr;
    int heads;
    int pages;

    start = env.axi.cycle;
    ahead = env.new_context(40, 2, 40 * 16 - 5, SUMMARY_RANDOM);
    void'(attend(ahead, 2, 6, 40 * 16 - 5, 1, 1));

    heads = 2;
    case (cls)
      SHR_CLASS_BT_PASS1: begin
        pages   = 150;
        failing = env.new_context(pages, heads, 16 * pages - 3, SUMMARY_RANDOM);
        env.memory.add_read_error(failing.block_table + 64 * 4, 64, resp);
        job = attend(failing, heads, 4, 16 * pages - 3, 1);
      end
      SHR_CLASS_BT_PASS2: begin
        // after pass 1, and with every page selected
        pages   = (resp == SLVERR) ? 20 : 10;
        failing = env.new_context(pages, heads, 16 * pages, SUMMARY_RANDOM);
        env.memory.add_read_error(failing.block_table + ((resp == SLVERR) ? 64 : 0), 64, resp);
        job = attend(failing, heads, (resp == SLVERR) ? 4 : 8, 16 * pages, 1);
      end
      SHR_CLASS_QUERY: begin
        pages   = 60;
        heads   = 3;
        failing = env.new_context(pages, heads, 16 * pages, SUMMARY_RANDOM);
        env.memory.add_read_error(failing.query + 256 * 2 + 128, 64, resp);
        job = attend(failing, heads, 5, 16 * pages, 1);
      end
      SHR_CLASS_SUMMARY: begin
        pages   = 60;
        failing = env.new_context(pages, heads, 16 * pages - 9, SUMMARY_RANDOM);
        env.memory.add_read_error(failing.frame_addr((resp == SLVERR) ? 1 : 55) + 8192 + 192, 64,
                                  resp);
        job = attend(failing, heads, 5, 16 * pages - 9, 1);
      end
      SHR_CLASS_KEY: begin
        pages   = 30;
        failing = env.new_context(pages, heads, 16 * pages - 2, SUMMARY_RANDOM);
        if (resp == SLVERR) env.memory.add_read_error(failing.frame_addr(0), 64, resp);
        else env.memory.add_read_error(failing.frame_addr(pages - 3) + 512 * 7 + 192, 64, resp);
        job = attend(failing, heads, 3, 16 * pages - 2, 1);
      end
      SHR_CLASS_VALUE: begin
        pages   = 30;
        failing = env.new_context(pages, heads, 16 * pages - 2, SUMMARY_RANDOM);
        if (resp == SLVERR) env.memory.add_read_error(failing.frame_addr(0) + 4096 + 448, 64, resp);
        else env.memory.add_read_error(failing.frame_addr(pages - 1) + 8192 - 64, 64, resp);
        job = attend(failing, heads, 3, 16 * pages - 2, 1);
      end
      SHR_CLASS_BT_APPEND: begin
        failing = env.new_context(40, 1, 640, SUMMARY_RANDOM);
        env.memory.add_read_error(failing.block_table + 64, 64, resp);
        job = append(failing, 20, 3, 1);
      end
      SHR_CLASS_APPEND_KEY: begin
        failing = env.new_context(40, 1, 640, SUMMARY_RANDOM);
        env.memory.add_read_error(failing.frame_addr(12) + 256 * 7 + 128, 64, resp);
        job = append(failing, 12, 7, 1);
      end
      default: begin
        failing = env.new_context(40, 1, 640, SUMMARY_RANDOM);
        env.memory.add_read_error(failing.frame_addr(13) + 8192 + 320, 64, resp);
        job = append(failing, 13, 9, 1);
      end
    endcase
    expect_status(job, read_code(cls, resp));
    summary_addr = job.is_attend() ? 0 :
        failing.frame_addr(int'(job.descriptor.append_page)) + 8192;

    behind = env.new_context(24, 4, 24 * 16 - 15, SUMMARY_RANDOM);
    void'(attend(behind, 4, 3, 24 * 16 - 15, 0, 0));
    void'(append(behind, 6, 0));
    void'(append(behind, 6, 1));
    env.doorbell();
    fork
      check_drained(job);
    join_none
    env.wait_jobs();

    // nothing of the failed job is written, and every read has returned
    if (job.is_attend()) begin
      check(ports.writes_in(failing.output_addr, 256 * heads, start) == 0, $sformatf(
            "class %0d resp %0d: no output written", cls, resp));
    end else begin
      check(ports.writes_in(summary_addr, 512, start) == 0, $sformatf(
            "class %0d resp %0d: no summary written", cls, resp));
    end
    check(env.monitor.reads.size() == 0, $sformatf(
          "class %0d resp %0d: no read outstanding after the batch", cls, resp));
    check_read_capture(cls, resp);
    clear_capture();
    env.memory.read_errors.delete();
  endtask

  // The failed job's record comes after every read it issued has returned.
  task check_drained(shr_ref_job job);
    shr_job_record record;
    int index;
    int outstanding;
    record = record_of(job);
    if (record == null) return;
    wait (record.completed);
    index = -1;
    foreach (env.scoreboard.records[i]) if (env.scoreboard.records[i] == record) index = i;
    outstanding = 0;
    foreach (env.monitor.reads[id]) if (env.monitor.reads[id].job == index) outstanding++;
    check(outstanding == 0, $sformatf(
          "job %0d (status %02h) completed with %0d of its reads outstanding",
          job.desc_index,
          job.status,
          outstanding
          ));
  endtask

  // WRITE ERRORS
  task write_errors();
    for (int resp = 2; resp <= 3; resp++) begin
      for (int point = SHR_WRITE_OUTPUT; point <= SHR_WRITE_PAGE_LIST; point++) begin
        write_error_case(point, 2'(resp));
      end
    end
  endtask

  task write_error_case(int point, logic [1:0] resp);
    shr_context ahead;
    shr_context failing;
    shr_context behind;
    shr_ref_job job;
    longint unsigned start;

    start = env.axi.cycle;
    ahead = env.new_context(30, 3, 30 * 16 - 7, SUMMARY_RANDOM);
    void'(attend(ahead, 3, 5, 30 * 16 - 7, 1, 1));
    case (point)
      SHR_WRITE_OUTPUT: begin
        failing = env.new_context(20, 4, 320, SUMMARY_RANDOM);
        env.memory.add_write_error(failing.output_addr + ((resp == SLVERR) ? 0 : 768 + 192), 64,
                                   resp);
        job = attend(failing, 4, 2, 320, 1);
      end
      SHR_WRITE_SUMMARY: begin
        // the attend behind it reads the summary that the failed write left
        failing = env.new_context(20, 2, 320, SUMMARY_RANDOM);
        env.memory.add_write_error(failing.frame_addr(6) + 8192 + 128, 64, resp);
        job = append(failing, 6, (resp == SLVERR) ? 4 : 0, 1);
        void'(attend(failing, 2, 14, 320, 1));
      end
      default: begin
        // a one-beat list failing at its only beat, a two-beat list at its second
        if (resp == SLVERR) begin
          failing = env.new_context(20, 2, 320, SUMMARY_RANDOM);
          env.memory.add_write_error(failing.page_list_addr, 64, resp);
          job = attend(failing, 2, 2, 320, 1);
        end else begin
          failing = env.new_context(60, 2, 960, SUMMARY_RANDOM);
          env.memory.add_write_error(failing.page_list_addr + 64, 64, resp);
          job = attend(failing, 2, 40, 960, 1);
        end
      end
    endcase
    expect_status(job, write_code(point, resp));
    behind = env.new_context(16, 1, 250, SUMMARY_RANDOM);
    void'(attend(behind, 1, 2, 250, 1, 0));
    env.run_batch();

    if (point == SHR_WRITE_PAGE_LIST) begin
      check(ports.writes_in(failing.output_addr, 512, start) == 0, $sformatf(
            "page-list resp %0d: no output written", resp));
    end
    check_write_capture(point, resp, job);
    clear_capture();
    env.memory.write_errors.delete();
  endtask

  // FATAL HALTS
  task fatal_halt();
    descriptor_read_halt(SLVERR);
    descriptor_read_halt(DECERR);
    completion_write_halt(SLVERR);
    completion_write_halt(DECERR);
  endtask

  // Waits for STATUS.HALTED.
  task wait_halt(int limit);
    logic [31:0] data;
    longint unsigned start;
    start = env.axi.cycle;
    do begin
      repeat (20) @(posedge env.axi.clk);
      env.registers.read(SHR_REG_STATUS, data);
    end while (!data[1] && env.axi.cycle - start < 64'(limit));
    if (!data[1]) env.scoreboard.error($sformatf("no halt within %0d cycles", limit));
  endtask

  // Waits until the scoreboard holds the given number of completed jobs.
  task wait_completed(int count, int limit);
    longint unsigned start;
    start = env.axi.cycle;
    while (env.scoreboard.completed_jobs < count && env.axi.cycle - start < 64'(limit)) begin
      @(posedge env.axi.clk);
    end
    if (env.scoreboard.completed_jobs < count) begin
      env.scoreboard.error(
          $sformatf(
          "%0d of %0d jobs completed in %0d cycles", env.scoreboard.completed_jobs, count, limit));
    end
  endtask

  // The interrupt causes are read from IRQ_STATUS while the pin is disabled,
  // so that the order in which the causes set can be checked exactly.
  task set_irq_enable(logic [2:0] enable);
    env.registers.write(SHR_REG_IRQ_ENABLE, 32'(enable));
    env.monitor.irq_enable = enable;
  endtask

  task check_halted(logic [31:0] fatal_info, logic [2:0] causes);
    env.registers.check(SHR_REG_STATUS, 32'h0000_0002, 32'h0000_0073);
    env.registers.check(SHR_REG_CTRL, 32'd0, 32'h0000_0001);
    env.registers.check(SHR_REG_IRQ_STATUS, 32'(causes));
    env.registers.check(SHR_REG_FATAL_INFO, fatal_info, 32'h0001_ffff);
  endtask

  // Clears the halt and its capture and enables the engine again.
  task resume();
    env.scoreboard.irq_expected = 3'b100;
    set_irq_enable(3'b100);
    repeat (8) @(posedge env.axi.clk);
    check(env.apb.irq === 1'b1, "irq high for FATAL once its enable is set");
    env.registers.write(SHR_REG_IRQ_STATUS, 32'h0000_0007);
    env.scoreboard.irq_expected  = 3'b000;
    env.scoreboard.fatal_pending = 0;
    clear_capture();
    set_irq_enable(env.irq_enable);
    env.registers.write(SHR_REG_CTRL, 32'd1);
    env.registers.check(SHR_REG_STATUS, 32'h0000_0000, 32'h0000_0002);
  endtask

  // A descriptor read fails behind two long jobs and ahead of two more
  // descriptors. The long jobs finish, the rest wait for the resume.
  task descriptor_read_halt(logic [1:0] resp);
    shr_context context_;
    shr_ref_job held[$];
    shr_ref_job job;
    logic [31:0] data;
    longint unsigned start;
    longint unsigned halted;
    int first;
    int failing;

    set_irq_enable(3'b000);
    env.registers.write(SHR_REG_IRQ_STATUS, 32'h0000_0007);
    env.scoreboard.irq_expected = 3'b000;
    first = env.scoreboard.completed_jobs;
    for (int i = 0; i < 5; i++) begin
      context_ = env.new_context((i < 2) ? 120 : 20, 4, (i < 2) ? 1900 : 310, SUMMARY_RANDOM);
      if (i == 2) begin
        failing = env.desc_tail;
        env.memory.add_read_error(env.desc_base + 64 * failing, 64, resp);
      end
      job = attend(context_, 4, (i < 2) ? 12 : 3, (i < 2) ? 1900 : 310, 1, i >= 2);
      if (i >= 2) held.push_back(job);
    end
    repeat (3) void'(env.unrung.pop_back());
    env.doorbell();

    // the halt waits for the jobs already taken
    start = env.axi.cycle;
    while (!env.monitor.error_seen && env.axi.cycle - start < 20000) @(posedge env.axi.clk);
    repeat (50) @(posedge env.axi.clk);
    check(env.scoreboard.completed_jobs < first + 2, "descriptor error seen while jobs still run");
    env.registers.check(SHR_REG_CTRL, 32'd1, 32'h0000_0001);
    env.registers.check(SHR_REG_STATUS, 32'h0000_0001, 32'h0000_0003);
    env.registers.check(SHR_REG_IRQ_STATUS, 32'd0, 32'h0000_0004);
    if (resp == DECERR) begin
      // ENABLE written during the drain is set, then cleared by the halt
      env.registers.write(SHR_REG_CTRL, 32'd1);
      env.registers.check(SHR_REG_CTRL, 32'd1, 32'h0000_0001);
    end
    wait_completed(first + 2, 100000);
    wait_halt(20000);
    halted = env.axi.cycle;
    check_halted(32'(failing), 3'b100);
    env.registers.check(SHR_REG_DESC_HEAD, 32'(failing), 32'h0000_ffff);
    env.registers.check(SHR_REG_COMP_TAIL, 32'(env.comp_tail - 3), 32'h0000_ffff);
    check_read_capture(SHR_CLASS_DESC, resp);

    // nothing is fetched while halted
    repeat (500) @(posedge env.axi.clk);
    check(ports.transfers_since(halted) == 0, "no AXI traffic while halted");

    // the resume starts at the failed descriptor
    env.memory.read_errors.delete();
    foreach (held[i]) env.scoreboard.add_job(held[i], env.axi.cycle);
    resume();
    env.wait_jobs();
  endtask

  // A completion write fails while three more jobs are in the job table and
  // two descriptors wait behind them. With DECERR the second record fails too,
  // and FATAL_INFO keeps the first.
  task completion_write_halt(logic [1:0] resp);
    shr_context context_;
    shr_descriptor descriptor;
    shr_ref_job jobs[$];
    logic [31:0] data;
    int slot;
    int head;

    set_irq_enable(3'b000);
    env.registers.write(SHR_REG_IRQ_STATUS, 32'h0000_0007);
    env.scoreboard.irq_expected = 3'b000;
    slot = env.comp_tail;
    env.memory.add_write_error(env.comp_base + 64 * slot, 64, resp);
    if (resp == DECERR) env.memory.add_write_error(env.comp_base + 64 * (slot + 1), 64, resp);
    for (int i = 0; i < 6; i++) begin
      context_ = env.new_context((i == 0) ? 120 : 15, 2, (i == 0) ? 1900 : 230, SUMMARY_RANDOM);
      descriptor = env.attend_descriptor(context_, 2, 4, (i == 0) ? 1900 : 230);
      descriptor.page_list = 0;
      descriptor.irq = (i < 2);
      if (i == 1 && resp == DECERR) descriptor.topk = 9'd0;
      jobs.push_back(env.post(descriptor));
    end
    if (resp == DECERR) expect_status(jobs[1], 8'h03);
    env.doorbell();

    // a failed record raises neither DONE nor ERROR, a written one DONE
    wait_halt(100000);
    check_halted(32'h0001_0000 | 32'(slot), (resp == SLVERR) ? 3'b101 : 3'b100);
    check_write_capture(SHR_WRITE_COMPLETION, resp, jobs[0]);
    env.registers.read(SHR_REG_DESC_HEAD, data);
    head = int'(data[15:0]);
    check(head == jobs[4].desc_index || head == jobs[5].desc_index, $sformatf(
          "DESC_HEAD %0d after the halt: jobs up to the fourth taken, at most one more", head));
    foreach (jobs[i]) begin
      shr_job_record record;
      record = record_of(jobs[i]);
      if (jobs[i].desc_index < head) begin
        check(record.completed, $sformatf(
              "job %0d, taken before the halt, completed", jobs[i].desc_index));
      end else begin
        check(!record.completed && record.bytes_read == 0, $sformatf(
              "job %0d, not taken before the halt, issued nothing", jobs[i].desc_index));
      end
    end
    env.registers.check(SHR_REG_COMP_TAIL, 32'(slot + head - jobs[0].desc_index), 32'h0000_ffff);

    env.memory.write_errors.delete();
    resume();
    env.wait_jobs();
  endtask

  // ADDRESS FAULTS
  task address_fault();
    shr_context ahead;
    shr_context context_;
    shr_context faulting[$];
    longint unsigned start;

    // frames that end exactly at 2^40 are read in both passes and appended
    ahead = env.new_context(40, 2, 635, SUMMARY_RANDOM);
    context_ = edge_context(40, 2, 640);
    remap(context_, 17, 0);
    remap(context_, 0, -1);
    expect_status(attend(context_, 2, 30, 640, 1), 8'h00);
    context_ = edge_context(8, 1, 120);
    remap(context_, 7, 0);
    expect_status(attend(context_, 1, 4, 120, 0), 8'h00);
    expect_status(append(context_, 7, 3), 8'h00);
    expect_status(append(context_, 7, 0), 8'h00);
    expect_status(attend(context_, 1, 3, 120, 0), 8'h00);
    env.run_batch();

    // appends to a frame past the edge
    context_ = edge_context(12, 1, 190);
    remap(context_, 9, 1);
    start = env.axi.cycle;
    expect_status(append(context_, 9, 2), 8'h08);
    expect_status(append(context_, 9, 0), 8'h08);
    void'(attend(ahead, 2, 3, 635, 0, 0));
    env.run_batch();
    check(ports.writes_outside_rings(start) == ports.writes_in(ahead.output_addr, 512, start),
          "a faulting append writes no summary");
    check_capture_empty("faulting appends");

    // a read error ahead of the fault in issue order decides the status, one
    // behind it does not
    context_ = edge_context(40, 2, 640);
    remap(context_, 20, 1);
    env.memory.add_read_error(context_.query + 256 + 64, 64, SLVERR);
    expect_status(attend(context_, 2, 4, 640, 0), 8'h14);
    env.run_batch();
    check_read_capture(SHR_CLASS_QUERY, SLVERR);
    clear_capture();
    env.memory.read_errors.delete();
    context_ = edge_context(40, 2, 640);
    remap(context_, 20, 1);
    env.memory.add_read_error(context_.frame_addr(10) + 8192, 64, DECERR);
    expect_status(attend(context_, 2, 4, 640, 0), 8'h25);
    env.run_batch();
    check_read_capture(SHR_CLASS_SUMMARY, DECERR);
    clear_capture();
    env.memory.read_errors.delete();
    context_ = edge_context(40, 2, 640);
    remap(context_, 20, 1);
    env.memory.add_read_error(context_.frame_addr(30) + 8192, 64, DECERR);
    expect_status(attend(context_, 2, 4, 640, 0), 8'h08);
    env.run_batch();
    env.memory.read_errors.delete();
    clear_capture();

    // faults in pass 1, at a forced page read only in pass 2 and with every
    // page selected, behind a good job and ahead of the next batch
    start = env.axi.cycle;
    void'(attend(ahead, 2, 8, 635, 1, 1));
    context_ = edge_context(40, 2, 640);
    remap(context_, 10, 0);
    remap(context_, 20, 1);
    expect_status(attend(context_, 2, 4, 640, 1), 8'h08);
    faulting.push_back(context_);
    context_ = edge_context(20, 1, 318);
    remap(context_, 19, 1);
    expect_status(attend(context_, 1, 4, 318, 1), 8'h08);
    faulting.push_back(context_);
    context_ = edge_context(6, 3, 90);
    remap(context_, 3, 1);
    expect_status(attend(context_, 3, 4, 90, 1), 8'h08);
    faulting.push_back(context_);
    env.run_batch();
    foreach (faulting[i]) begin
      check(ports.writes_in(faulting[i].output_addr, 1024, start) == 0, $sformatf(
            "address fault %0d: no output written", i));
    end
    check_capture_empty("address faults");
    context_ = env.new_context(40, 2, 640, SUMMARY_RANDOM);
    expect_status(attend(context_, 2, 30, 640, 1), 8'h00);
    env.run_batch();
  endtask

  // BLOCK-TABLE END
  // Pass-1 bursts stop at beat floor((n - 5) / 16). The lines before the table
  // and after its last entry answer DECERR, so a read past the end fails the job.
  task table_end();
    int sizes[8] = '{7, 21, 22, 37, 53, 69, 100, 117};
    foreach (sizes[i]) begin
      shr_context context_;
      int pages;
      pages = sizes[i];
      context_ = env.new_context(pages, 1, 16 * pages - i, SUMMARY_RANDOM);
      env.memory.add_read_error(context_.block_table - 256, 256, DECERR);
      env.memory.add_read_error(context_.block_table + 64 * ((pages + 15) / 16),
                                4096 - 64 * ((pages + 15) / 16), DECERR);
      expect_status(attend(context_, 1, 1 + i % 2, 16 * pages - i, i % 2, 1), 8'h00);
      if (i % 4 == 3) env.run_batch();
    end
    check_capture_empty("reads that end at the table");
  endtask

  // DESCRIPTOR RING LIMITS
  task set_rings(int desc_size, int comp_size);
    env.registers.write(SHR_REG_CTRL, 32'd0);
    env.registers.write(SHR_REG_DESC_SIZE, 32'(desc_size));
    env.registers.write(SHR_REG_COMP_SIZE, 32'(comp_size));
    env.desc_size = desc_size;
    env.desc_tail = 0;
    env.comp_size = comp_size;
    env.comp_tail = 0;
    env.scoreboard.desc_bytes = 64 * desc_size;
    env.scoreboard.comp_bytes = 64 * comp_size;
    env.registers.write(SHR_REG_CTRL, 32'd1);
  endtask

  // A doorbell that posts nothing wakes nothing and fetches nothing.
  task empty_doorbell();
    longint unsigned start;
    start = env.axi.cycle;
    env.registers.write(SHR_REG_DESC_TAIL, 32'(env.desc_tail));
    repeat (40) @(posedge env.axi.clk);
    env.registers.check(SHR_REG_STATUS, 32'h0000_0004, 32'h0000_0077);
    repeat (600) @(posedge env.axi.clk);
    check(ports.transfers_since(start) == 0, $sformatf(
          "doorbell at tail %0d with the ring empty issues nothing", env.desc_tail));
  endtask

  task small_jobs(int count);
    for (int i = 0; i < count; i++) begin
      shr_context context_;
      int pages;
      pages = 8 + i;
      context_ = env.new_context(pages, 1 + i % 4, 16 * pages - i, SUMMARY_RANDOM);
      void'(attend(context_, 1 + i % 4, 1 + i % 3, 16 * pages - i, i % 2, i % 2));
    end
  endtask

  task descriptor_ring();
    empty_doorbell();

    // five entries: four posted fill the ring, then the indices wrap
    set_rings(5, 8);
    small_jobs(4);
    env.run_batch();
    small_jobs(3);
    env.run_batch();
    empty_doorbell();

    // a second doorbell while the first descriptors are being fetched
    small_jobs(2);
    env.doorbell();
    repeat (60) @(posedge env.axi.clk);
    small_jobs(2);
    env.run_batch();
    small_jobs(4);
    env.run_batch();
    empty_doorbell();

    // the smallest ring holds one descriptor at a time
    set_rings(2, 2);
    for (int i = 0; i < 3; i++) begin
      small_jobs(1);
      env.run_batch();
    end
    empty_doorbell();
  endtask

  // COMPLETION RING LIMITS
  // With COMP_HEAD held, at most COMP_SIZE - 1 records are unread or reserved,
  // so the records written stop at COMP_HEAD + COMP_SIZE - 1.
  task completion_ring();
    fill_completion_ring(3, 7);
    fill_completion_ring(2, 4);
  endtask

  task fill_completion_ring(int size, int jobs);
    int consumed;
    int allowed;
    int completed_before;
    bit done;
    logic [31:0] tail;
    logic [31:0] status;
    longint unsigned writes_before;
    set_rings(env.desc_size, size);
    small_jobs(jobs);
    writes_before = ports.completion_writes;
    completed_before = env.scoreboard.completed_jobs;
    consumed = 0;
    done = 0;
    env.doorbell();
    fork
      // no record is written into an unread slot
      while (!done) begin
        @(posedge env.axi.clk);
        if (ports.completion_writes - writes_before > 64'(consumed + size - 1)) begin
          env.scoreboard.error($sformatf(
                               "record %0d written with COMP_HEAD %0d in a ring of %0d",
                               ports.completion_writes - writes_before,
                               consumed % size,
                               size
                               ));
          done = 1;
        end
      end
      begin
        while (consumed < jobs) begin
          allowed = (consumed + size - 1 < jobs) ? consumed + size - 1 : jobs;
          wait_completed(completed_before + allowed, 60000);
          repeat (6000) @(posedge env.axi.clk);
          check(env.scoreboard.completed_jobs - completed_before == allowed, $sformatf(
                "ring of %0d with %0d read: %0d records",
                size,
                consumed,
                env.scoreboard.completed_jobs - completed_before
                ));

          // COMP_TAIL first, so a record written in between cannot show twice
          env.registers.read(SHR_REG_COMP_TAIL, tail);
          env.registers.read(SHR_REG_STATUS, status);
          check(32'(allowed % size) == tail[15:0], $sformatf(
                "COMP_TAIL %0d with %0d records", tail[15:0], allowed));
          check(int'(status[6:4]) + allowed - consumed <= size - 1, $sformatf(
                "%0d jobs in flight and %0d unread records in a ring of %0d",
                status[6:4],
                allowed - consumed,
                size
                ));
          consumed++;
          env.registers.write(SHR_REG_COMP_HEAD, 32'(consumed % size));
        end
        done = 1;
      end
    join
    env.axi.jobs_pending <= 1'b0;
    repeat (40) @(posedge env.axi.clk);
    env.registers.check(SHR_REG_DESC_HEAD, 32'(env.desc_tail), 32'h0000_ffff);
  endtask

  // FOUR JOBS IN FLIGHT
  // The job tag in ERR_INFO has two bits, so at most four jobs are in flight,
  // and at most two descriptors are fetched past them.
  task in_flight();
    logic [31:0] status;
    logic [31:0] head;
    longint unsigned fetched;
    int most;
    int most_prefetched;
    for (int i = 0; i < 8; i++) begin
      shr_context context_;
      context_ = env.new_context(50 + 3 * i, 4, 16 * (50 + 3 * i) - i, SUMMARY_RANDOM);
      void'(attend(context_, 1 + i % 4, 6 + i, 16 * (50 + 3 * i) - i, i % 2, 1));
    end
    most = 0;
    most_prefetched = 0;
    env.doorbell();
    while (env.scoreboard.pending_jobs() > 0) begin
      fetched = ports.descriptor_beats;
      env.registers.read(SHR_REG_STATUS, status);
      env.registers.read(SHR_REG_DESC_HEAD, head);
      if (int'(status[6:4]) > most) most = int'(status[6:4]);
      if (int'(fetched) - int'(head[15:0]) > most_prefetched) begin
        most_prefetched = int'(fetched) - int'(head[15:0]);
      end
      if (status[6:4] != 0 && !status[0]) begin
        env.scoreboard.error($sformatf("STATUS %h: jobs in flight but BUSY clear", status));
      end
      repeat (25) @(posedge env.axi.clk);
    end
    check(most == 4, $sformatf("%0d jobs in flight at most (expected 4)", most));
    check(most_prefetched <= 2, $sformatf(
          "at most %0d descriptors fetched past the job table (limit 2)", most_prefetched));
    env.wait_jobs();
  endtask

  // K, H AND L LIMITS
  task limits();
    shr_context context_;
    context_ = env.new_context(40, 1, 640, SUMMARY_RANDOM);
    void'(attend(context_, 1, 1, 640, 1, 1));
    context_ = env.new_context(7, 4, 97, SUMMARY_RANDOM);
    void'(attend(context_, 4, 1, 97, 1, 0));
    context_ = env.new_context(300, 4, 4795, SUMMARY_KEYS);
    void'(attend(context_, 4, 256, 4795, 1, 1));
    env.run_batch();
    context_ = env.new_context(261, 1, 4176, SUMMARY_RANDOM);
    void'(attend(context_, 1, 256, 4176, 1, 0));
    context_ = env.new_context(262, 3, 4177, SUMMARY_RANDOM);
    context_.poison_unused_rows(env.memory);
    void'(attend(context_, 3, 256, 4177, 1, 1));
    context_ = env.new_context(270, 2, 4310, SUMMARY_EQUAL);
    void'(attend(context_, 2, 255, 4310, 1, 0));
    env.run_batch();
  endtask

  task lengths();
    int cases[10][2] = '{
        '{1, 3},
        '{16, 3},
        '{17, 3},
        '{80, 1},
        '{128, 3},
        '{129, 3},
        '{96, 1},
        '{97, 1},
        '{336, 16},
        '{337, 16}
    };
    foreach (cases[i]) begin
      shr_context context_;
      int length;
      int topk;
      int pages;
      length = cases[i][0];
      topk = cases[i][1];
      pages = (length + 15) / 16;
      context_ = env.new_context(pages, 1 + i % 4, length, SUMMARY_RANDOM);
      context_.poison_unused_rows(env.memory);
      void'(attend(context_, 1 + i % 4, topk, length, 1, i % 2));
      if (i % 3 == 2) env.run_batch();
    end
    env.run_batch();
  endtask

  task long_context();
    shr_context context_;
    env.watchdog_cycles = 300000;
    context_ = env.new_context(8192, 1, 131072, SUMMARY_RANDOM);
    void'(attend(context_, 1, 2, 131072, 1, 1));
    context_ = env.new_context(20, 2, 310, SUMMARY_RANDOM);
    void'(attend(context_, 2, 3, 310, 0, 0));
    env.run_batch();
  endtask

  // SELECTION AFTER A FAILED JOB
  // An attend fails on a pass-2 block-table read while most of its selection
  // is still to come from the selector. Short attends with the page list run
  // behind it, and each must list and read exactly its own selection. The
  // memory answers in 10 to 150 cycles with R beats interleaved.
  task selection_after_failure();
    shr_burst_error failure;
    failure = new();
    env.axi_memory.read_latency = 10;
    env.axi_memory.read_latency_max = 150;
    env.axi_memory.reorder = 1;
    env.axi_memory.interleave = 1;
    env.axi_memory.source = failure;
    for (int resp = 2; resp <= 3; resp++) begin
      for (int arrangement = 0; arrangement < 6; arrangement++) begin
        selection_case(failure, 2'(resp), arrangement);
      end
    end
    env.axi_memory.source = null;
  endtask

  // The failing job's pages, k and failing block-table beat, and the short
  // jobs as pages, k, heads and tokens missing from the last page. The failing
  // job goes in at position place among the short jobs.
  task selection_case(shr_burst_error failure, logic [1:0] resp, int arrangement);
    int pages;
    int topk;
    int line;
    int place;
    int shapes[$][4];
    shr_ref_job failed;
    shr_ref_job later[$];
    longint unsigned start;

    place = 0;
    line  = 1;
    case (arrangement)
      0: begin
        pages  = 60;
        topk   = 40;
        shapes = '{'{7, 1, 1, 0}};
      end
      1: begin
        pages  = 280;
        topk   = 256;
        shapes = '{'{7, 1, 1, 0}};
      end
      2: begin
        pages  = 280;
        topk   = 256;
        shapes = '{'{7, 1, 1, 0}, '{9, 2, 2, 5}, '{12, 3, 1, 15}};
      end
      3: begin
        pages  = 280;
        topk   = 256;
        place  = 1;
        shapes = '{'{8, 1, 1, 3}, '{10, 2, 1, 0}, '{6, 1, 2, 9}, '{7, 1, 3, 0}};
      end
      4: begin
        pages  = 300;
        topk   = 256;
        line   = 2;
        shapes = '{'{7, 1, 1, 12}, '{6, 1, 1, 0}, '{13, 4, 3, 7}};
      end
      default: begin
        pages  = 280;
        topk   = 200;
        shapes = '{'{7, 1, 2, 0}, '{11, 2, 4, 1}};
      end
    endcase

    start = env.axi.cycle;
    foreach (shapes[i]) begin
      shr_context context_;
      shr_ref_job job;
      int length;
      if (i == place) failed = failing_attend(pages, topk, line, resp, failure);
      length = 16 * shapes[i][0] - shapes[i][3];
      context_ = env.new_context(shapes[i][0], shapes[i][2], length, SUMMARY_RANDOM);
      job = attend(context_, shapes[i][2], shapes[i][1], length, 1, i % 2);
      expect_status(job, 8'h00);
      if (i >= place) later.push_back(job);
    end
    env.run_batch();

    check(failure.hits == 1, $sformatf(
          "arrangement %0d: %s on the pass-2 read of block-table beat %0d alone (%0d reads)",
          arrangement,
          resp == DECERR ? "DECERR" : "SLVERR",
          line,
          failure.hits
          ));
    check(ports.writes_in(failed.descriptor.output_addr, 512, start) == 0, $sformatf(
          "arrangement %0d: no output of the failed job", arrangement));
    foreach (later[i]) check_selection(later[i]);
    check_read_capture(SHR_CLASS_BT_PASS2, resp);
    clear_capture();
    failure.arm(0, 0, 2'b00);
  endtask

  // An attend with H = 2 and the page list whose pages below block-table beat
  // line have zero summaries, so that its first selected page after page 0
  // sits on that beat and the pass-2 read of the beat goes out with little
  // else in flight. That read fails.
  function shr_ref_job failing_attend(int pages, int topk, int line, logic [1:0] resp,
                                      shr_burst_error failure);
    shr_context context_;
    shr_ref_job job;

    context_ = env.new_context(pages, 2, 16 * pages, SUMMARY_RANDOM);
    for (int page = 1; page < 16 * line; page++) begin
      for (int beat = 0; beat < 8; beat++) begin
        env.memory.write_line(context_.frame_addr(page) + 8192 + 64 * beat, '0);
      end
    end

    job = table_failing_attend(context_, 2, topk, 16 * pages, 1, 1, line, resp, failure);
    if (job.selected.size() < 2 || job.selected[1] / 16 != line) begin
      env.scoreboard.error(
          $sformatf("job %0d: first scored page selected is not on beat %0d", job.desc_index, line
          ));
    end
    return job;
  endfunction

  // An attend whose one-beat pass-2 read of block-table beat line fails. The
  // model's responses depend on the address alone, so it cannot fail a pass-2
  // read of a beat that pass 1 read without error. The job is predicted with
  // its last V beat failing instead, which keeps every read and no output,
  // and then given the status of the pass-2 block-table read.
  function shr_ref_job table_failing_attend(shr_context context_, int heads, int topk, int length,
                                            bit page_list, bit irq, int line, logic [1:0] resp,
                                            shr_burst_error failure);
    shr_ref_job job;
    env.memory.add_read_error(context_.frame_addr(context_.pages - 1) + 8192 - 64, 64, resp);
    job = attend(context_, heads, topk, length, page_list, irq);
    env.memory.read_errors.delete();
    expect_status(job, read_code(SHR_CLASS_VALUE, resp));
    restate(job, read_code(SHR_CLASS_BT_PASS2, resp));
    failure.arm(context_.block_table + 64 * line, 1, resp);
    return job;
  endfunction

  // Gives a failing job another status, in its record and in the model's ring.
  function void restate(shr_ref_job job, logic [7:0] status);
    job.status = status;
    job.record[32+:8] = status;
    foreach (job.writes[i]) begin
      if (job.writes[i].point == SHR_WRITE_COMPLETION) begin
        job.write_lines[job.writes[i].first_line] = job.record;
      end
    end
    env.model.image.write_line(job.comp_addr, job.record);
  endfunction

  // A job behind the failed one lists and reads its whole selection.
  function void check_selection(shr_ref_job job);
    shr_job_record record;
    bit listed;
    record = record_of(job);
    if (record == null || !record.completed) begin
      env.scoreboard.error($sformatf("job %0d never completed", job.desc_index));
      return;
    end
    listed = 1;
    foreach (job.writes[i]) begin
      if (job.writes[i].point == SHR_WRITE_PAGE_LIST && !record.write_seen[i]) listed = 0;
    end
    check(listed && record.reads_complete(), $sformatf(
          "job %0d: %0d pages listed and read after the failed job",
          job.desc_index,
          job.selected.size()
          ));
  endfunction

  // SELECTION AFTER A TAG IS REUSED
  // An attend with k = 256 over 2,000 pages fails in pass 2 at page 0, with
  // almost all of its selection still to come from the selector. Three quick
  // jobs take the other tags, so the next attend gets the failed job's tag,
  // and three more give that tag to a second attend. Every job behind the
  // failed one must end with its own record, and every attend must list, read
  // and attend over exactly its own selection.
  localparam int REUSE_PAGES = 2000;
  localparam int REUSE_TOPK = 256;
  localparam int REUSE_WATCHDOG = 40000;  // cycles from a batch's doorbell

  // failure of the long attend
  localparam int REUSE_FRAME = 0;  // page 0's frame ends past 2^40
  localparam int REUSE_KEY = 1;  // first K beat of page 0 fails
  localparam int REUSE_TABLE = 2;  // pass-2 read of block-table beat 0 fails

  // quick jobs
  localparam int QUICK_INVALID = 0;
  localparam int QUICK_APPEND = 1;
  localparam int QUICK_FULL = 2;
  localparam string QUICK_NAMES[3] = '{"invalid", "append", "full-selection"};

  // Failure, response, quick jobs, read latency, per-burst latency limit (0
  // for a fixed latency) and whether the first attend on the reused tag
  // selects every page.
  localparam int REUSE_BATCHES = 15;
  localparam int REUSE_ARRANGEMENTS[REUSE_BATCHES][6] = '{
      '{REUSE_FRAME, 0, QUICK_INVALID, 300, 0, 0},
      '{REUSE_FRAME, 0, QUICK_APPEND, 40, 0, 1},
      '{REUSE_FRAME, 0, QUICK_FULL, 10, 150, 0},
      '{REUSE_KEY, SLVERR, QUICK_INVALID, 40, 0, 0},
      '{REUSE_KEY, SLVERR, QUICK_APPEND, 10, 150, 0},
      '{REUSE_KEY, SLVERR, QUICK_FULL, 300, 0, 1},
      '{REUSE_KEY, DECERR, QUICK_INVALID, 10, 150, 0},
      '{REUSE_KEY, DECERR, QUICK_APPEND, 300, 0, 1},
      '{REUSE_KEY, DECERR, QUICK_FULL, 40, 0, 0},
      '{REUSE_TABLE, SLVERR, QUICK_INVALID, 300, 0, 0},
      '{REUSE_TABLE, SLVERR, QUICK_APPEND, 40, 0, 0},
      '{REUSE_TABLE, SLVERR, QUICK_FULL, 10, 150, 1},
      '{REUSE_TABLE, DECERR, QUICK_INVALID, 40, 0, 0},
      '{REUSE_TABLE, DECERR, QUICK_APPEND, 10, 150, 1},
      '{REUSE_TABLE, DECERR, QUICK_FULL, 300, 0, 0}
  };

  task selection_tag_reuse();
    shr_burst_error table_error;
    table_error = new();
    env.axi_memory.source = table_error;
    env.watchdog_cycles = REUSE_WATCHDOG;
    for (int batch = 0; batch < REUSE_BATCHES; batch++) begin
      tag_reuse_batch(batch, table_error);
    end
    env.axi_memory.source = null;
  endtask

  task tag_reuse_batch(int batch, shr_burst_error table_error);
    int failure;
    logic [1:0] resp;
    int quick;
    bit full_first;
    int tag;
    string latency;
    shr_context failing;
    shr_ref_job failed;
    shr_ref_job quick_jobs[$];
    shr_ref_job reusing[$];
    longint unsigned start;

    failure = REUSE_ARRANGEMENTS[batch][0];
    resp = 2'(REUSE_ARRANGEMENTS[batch][1]);
    quick = REUSE_ARRANGEMENTS[batch][2];
    env.axi_memory.read_latency = REUSE_ARRANGEMENTS[batch][3];
    env.axi_memory.read_latency_max = REUSE_ARRANGEMENTS[batch][4];
    env.axi_memory.interleave = REUSE_ARRANGEMENTS[batch][4] > 0;
    full_first = REUSE_ARRANGEMENTS[batch][5] != 0;

    // the failing attend, then two rounds of three quick jobs and an attend
    tag = (env.scoreboard.records.size() + env.unrung.size()) % 4;
    start = env.axi.cycle;
    failed = reuse_failing_attend(failure, resp, table_error, failing);
    for (int round = 0; round < 2; round++) begin
      for (int index = 0; index < 3; index++) begin
        quick_jobs.push_back(quick_job(quick, batch, 3 * round + index));
      end
      reusing.push_back(reusing_attend(full_first ^ round[0], batch));
    end
    if (env.axi_memory.read_latency_max > 0) begin
      latency =
          $sformatf("%0d to %0d", env.axi_memory.read_latency, env.axi_memory.read_latency_max);
    end else begin
      latency = $sformatf("%0d", env.axi_memory.read_latency);
    end
    $display(
        "%s: batch %0d: job %0d (tag %0d) ends with status %02h, %s quick jobs, read latency %s",
        env.test_name, batch, failed.desc_index, tag, failed.status, QUICK_NAMES[quick], latency);
    $display("%s: batch %0d: jobs %0d and %0d take tag %0d, the %s first", env.test_name, batch,
             reusing[0].desc_index, reusing[1].desc_index, tag,
             full_first ? "full selection" : "pass-1 attend");
    env.run_batch();

    // records, selections and outputs
    check_reuse_job(batch, "failed", failed);
    foreach (quick_jobs[i]) check_reuse_job(batch, "quick", quick_jobs[i]);
    foreach (reusing[i]) check_reuse_job(batch, "same-tag", reusing[i]);
    check(ports.writes_in(failing.output_addr, 256, start) == 0, $sformatf(
          "batch %0d: no output of the failed job", batch));
    if (failure == REUSE_TABLE) begin
      check(table_error.hits == 1, $sformatf(
            "batch %0d: %0d failing pass-2 reads of block-table beat 0", batch, table_error.hits));
    end
    table_error.arm(0, 0, 2'b00);
    env.memory.read_errors.delete();

    // A job that never ends holds the job table, so the next batch starts
    // from a reset.
    if (env.scoreboard.pending_jobs() > 0) begin
      env.reset();
      env.configure();
      env.axi.jobs_pending <= 1'b0;
      env.monitor.error_seen = 0;
      ports.write_error_seen = 0;
    end else if (failure == REUSE_FRAME) begin
      check_capture_empty($sformatf("batch %0d", batch));
    end else begin
      check_read_capture(failure == REUSE_KEY ? SHR_CLASS_KEY : SHR_CLASS_BT_PASS2, resp);
      env.registers.check(SHR_REG_ERR_INFO, 32'(tag) << 4, 32'h0000_0030);
      clear_capture();
    end
  endtask

  // H = 1 without the page list. Page 0 is selected whatever pass 1 finds,
  // so its K is the first K read of pass 2.
  function shr_ref_job reuse_failing_attend(
      int failure, logic [1:0] resp, shr_burst_error table_error, output shr_context context_);
    shr_ref_job job;
    context_ = env.new_context(REUSE_PAGES, 1, 16 * REUSE_PAGES, SUMMARY_RANDOM);
    case (failure)
      REUSE_FRAME: begin
        env.memory.write_word(context_.block_table, 32'hffff_fff0);
        job = attend(context_, 1, REUSE_TOPK, 16 * REUSE_PAGES);
        expect_status(job, 8'h08);
      end
      REUSE_KEY: begin
        env.memory.add_read_error(context_.frame_addr(0), 64, resp);
        job = attend(context_, 1, REUSE_TOPK, 16 * REUSE_PAGES);
        expect_status(job, read_code(SHR_CLASS_KEY, resp));
      end
      default: begin
        job = table_failing_attend(context_, 1, REUSE_TOPK, 16 * REUSE_PAGES, 0, 0, 0, resp,
                                   table_error);
      end
    endcase
    return job;
  endfunction

  // An append, a descriptor that fails validation or an attend that selects
  // every page, each on a small context of its own.
  function shr_ref_job quick_job(int kind, int batch, int index);
    logic [7:0] invalid_status[4] = '{8'h01, 8'h02, 8'h03, 8'h04};
    shr_context context_;
    shr_descriptor descriptor;
    shr_ref_job job;
    int pages;
    int heads;
    int rule;
    case (kind)
      QUICK_APPEND: begin
        context_ = env.new_context(8, 1, 128, SUMMARY_RANDOM);
        job = append(context_, 1 + index, (5 * index + batch) % 16);
        expect_status(job, 8'h00);
      end
      QUICK_FULL: begin
        pages = 1 + index % 3;
        heads = 1 + (index + batch) % 4;
        context_ = env.new_context(pages, heads, 16 * pages - index, SUMMARY_RANDOM);
        job = attend(context_, heads, 1 + index % 2, 16 * pages - index, 1);
        expect_status(job, 8'h00);
      end
      default: begin
        rule = (index + batch) % 4;
        context_ = env.new_context(8, 1, 128, SUMMARY_RANDOM);
        descriptor = env.attend_descriptor(context_, 1, 2, 128);
        descriptor.page_list = 0;
        case (rule)
          0: descriptor.opcode = 4'd0;
          1: descriptor.heads = 3'd0;
          2: descriptor.topk = 9'd0;
          default: descriptor.length = 18'd0;
        endcase
        job = env.post(descriptor);
        expect_status(job, invalid_status[rule]);
      end
    endcase
    return job;
  endfunction

  // n = 12 with k = 3, or n = 6 with k = 2 so that every page is selected.
  function shr_ref_job reusing_attend(bit full, int batch);
    shr_context context_;
    shr_ref_job job;
    int pages;
    int heads;
    pages = full ? 6 : 12;
    heads = 1 + batch % 2;
    context_ = env.new_context(pages, heads, 16 * pages - batch % 16, SUMMARY_RANDOM);
    job = attend(context_, heads, full ? 2 : 3, 16 * pages - batch % 16, 1, 1);
    expect_status(job, 8'h00);
    return job;
  endfunction

  // The record in the ring, and for a good attend its page list, its pass-2
  // reads and its output.
  function void check_reuse_job(int batch, string role, shr_ref_job job);
    shr_job_record record;
    shr_line_t line;
    bit written;
    record = record_of(job);
    if (record == null || !record.completed) begin
      env.scoreboard.error($sformatf(
                           "batch %0d: %s job %0d never completed", batch, role, job.desc_index));
      return;
    end
    line = env.memory.read_line(job.comp_addr);
    check(line[32+:8] == job.status && line[64+:14] == 14'(job.reported_pages), $sformatf(
          "batch %0d: %s job %0d: record status %02h with %0d pages (expected %02h with %0d)",
          batch,
          role,
          job.desc_index,
          line[32+:8],
          line[64+:14],
          job.status,
          job.reported_pages
          ));
    if (!job.is_attend() || job.status != 8'h00) return;
    written = 1;
    foreach (job.writes[i]) begin
      if ((job.writes[i].point == SHR_WRITE_PAGE_LIST || job.writes[i].point == SHR_WRITE_OUTPUT)
          && !record.write_seen[i]) begin
        written = 0;
      end
    end
    check(written && record.reads_complete(), $sformatf(
          "batch %0d: %s job %0d: %0d pages listed, read and attended",
          batch,
          role,
          job.desc_index,
          job.selected.size()
          ));
  endfunction

endclass
