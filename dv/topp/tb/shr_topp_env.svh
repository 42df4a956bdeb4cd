// Test environment of the sampler: memory, monitor, model and the software side of the rings.

class shr_topp_env;

  virtual shr_axi_if axi;
  virtual shr_apb_if apb;
  string test_name;
  shr_random rng;
  shr_memory_image memory;
  shr_axi_memory axi_memory;
  shr_topp_monitor monitor;
  shr_topp_scoreboard scoreboard;
  shr_apb_driver registers;
  shr_topp_memory_view view;
  shr_topp_model model;

  // RINGS
  longint unsigned desc_base;
  int desc_size;
  int desc_tail;
  int rung_tail;  // DESC_TAIL as last written
  longint unsigned comp_base;
  int comp_size;
  logic [2:0] irq_enable;
  shr_topp_job unrung[$];
  int jobs_posted;

  // LAYOUT
  // Rows take fresh 2 MB regions in turn and start at a random beat of a
  // 512-byte block, so that the first burst of a sweep has 1 to 8 beats.
  localparam longint unsigned ROW_POOL = 64'h01_0000_0000;
  longint unsigned region_next;

  // Bits of a descriptor beat that hold fields; the others are filled at random.
  logic [511:0] desc_fields;

  int watchdog_cycles;
  bit poll_status;  // read STATUS while waiting for records
  int most_in_flight;
  longint unsigned doorbell_cycle;

  function new(virtual shr_axi_if axi, virtual shr_apb_if apb, string test_name,
               longint unsigned seed);
    this.axi = axi;
    this.apb = apb;
    this.test_name = test_name;
    rng = new(seed);
    memory = new(seed);
    scoreboard = new(test_name);
    view = new();
    axi_memory = new(axi, memory, rng);
    axi_memory.read_latency = 300;
    axi_memory.interleave = 0;
    axi_memory.source = view;
    monitor = new(axi, apb, scoreboard);
    monitor.trace = $test$plusargs("TRACE");
    registers = new(apb, scoreboard);
    model = new();
    desc_base = 64'h00_0100_0000;
    desc_size = 256;
    comp_base = 64'h00_0200_0000;
    comp_size = 1024;
    irq_enable = 3'b011;
    jobs_posted = 0;
    region_next = 0;
    watchdog_cycles = 400000;
    poll_status = 0;
    most_in_flight = 0;
    desc_fields = '0;
    desc_fields[3:0] = '1;
    desc_fields[9] = 1'b1;
    desc_fields[103:32] = '1;
    desc_fields[146:128] = '1;
    desc_fields[191:160] = '1;
    desc_fields[208:192] = '1;
    desc_fields[255:224] = '1;
    set_rings();
  endfunction

  // A size write sets both rings' head and tail to 0.
  function void set_rings();
    scoreboard.desc_base = desc_base;
    scoreboard.desc_size = desc_size;
    scoreboard.comp_base = comp_base;
    scoreboard.comp_size = comp_size;
    scoreboard.next_comp_index = 0;
    scoreboard.comp_head = 0;
    scoreboard.desc_next_read = 0;
    scoreboard.desc_unread = 0;
  endfunction

  task write_comp_head(int head);
    registers.write(TOPP_REG_COMP_HEAD, 32'(head));
    scoreboard.comp_head = head;
  endtask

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
    registers.check(TOPP_REG_ID, TOPP_ID_VALUE);
    registers.check(TOPP_REG_VERSION, TOPP_VERSION_VALUE);
    registers.write(TOPP_REG_DESC_BASE_LO, 32'(desc_base));
    registers.write(TOPP_REG_DESC_BASE_HI, 32'(desc_base >> 32));
    registers.write(TOPP_REG_DESC_SIZE, 32'(desc_size));
    registers.write(TOPP_REG_COMP_BASE_LO, 32'(comp_base));
    registers.write(TOPP_REG_COMP_BASE_HI, 32'(comp_base >> 32));
    registers.write(TOPP_REG_COMP_SIZE, 32'(comp_size));
    registers.write(TOPP_REG_IRQ_ENABLE, 32'(irq_enable));
    monitor.irq_enable = irq_enable;
    registers.write(TOPP_REG_CTRL, 32'd1);
    desc_tail = 0;
    rung_tail = 0;
    set_rings();
  endtask

  // VALUES
  function real uniform(real low, real high);
    return low + (high - low) * real'(rng.next() >> 11) / 9007199254740992.0;
  endfunction

  function logic [31:0] subnormal(bit negative);
    return {negative, 8'h00, 23'(rng.range(1, 32'h7f_ffff))};
  endfunction

  function logic [31:0] nan_value();
    return {rng.chance(50) ? 1'b1 : 1'b0, 8'hff, 23'(rng.range(1, 32'h7f_ffff))};
  endfunction

  // Padding lanes of a row's last beat are read and ignored, so they hold
  // values that would fail the job if they were used.
  function logic [31:0] padding_value();
    case (rng.below(
        4
    ))
      0: return FP32_POS_INF;
      1: return nan_value();
      2: return 32'h7f7f_ffff;
      default: return 32'(rng.next());
    endcase
  endfunction

  function logic [31:0] scale_of(topp_scale_e scale_class);
    case (scale_class)
      SCALE_UNIT: return FP32_LOG2E;
      SCALE_RANDOM: return fp32_of(1.4426950408889634 / uniform(0.25, 4.0));
      SCALE_SMALLEST: return {1'b0, 8'(rng.range(1, 2)), 23'(rng.next())};
      default: return {1'b0, 8'(rng.range(250, 254)), 23'(rng.next())};
    endcase
  endfunction

  function logic [31:0] draw_of(topp_draw_e draw_class);
    case (draw_class)
      DRAW_ZERO: return 32'd0;
      DRAW_MAX:  return FP32_DRAW_MAX;
      default:   return 32'(rng.next());
    endcase
  endfunction

  // ROWS
  function shr_topp_row new_row(int length);
    shr_topp_row row;
    row = new(length);
    return row;
  endfunction

  function void fill_row(shr_topp_row row, topp_profile_e profile);
    int  length;
    real centre;
    real width;
    int  masked;
    length = int'(row.length);
    centre = uniform(-20.0, 20.0);
    width  = uniform(1.0, 12.0);
    case (profile)
      PROFILE_SPREAD:
      for (int i = 0; i < length; i++) row.logits[i] = fp32_of(centre + width * uniform(-1.0, 1.0));
      PROFILE_PEAKED: begin
        for (int i = 0; i < length; i++) row.logits[i] = fp32_of(uniform(-10.0, 0.0));
        repeat (rng.range(1, 8)) row.logits[rng.below(length)] = fp32_of(uniform(0.0, 5.0));
      end
      PROFILE_NARROW: begin
        centre = uniform(-5.0, 5.0);
        for (int i = 0; i < length; i++)
        row.logits[i] = fp32_of(centre - real'(rng.below(64)) / 4096.0);
      end
      PROFILE_WIDE: for (int i = 0; i < length; i++) row.logits[i] = fp32_of(uniform(-40.0, 10.0));
      PROFILE_MASKED: begin
        masked = rng.range(30, 95);
        for (int i = 0; i < length; i++) begin
          row.logits[i] = rng.chance(masked) ? FP32_NEG_INF :
              fp32_of(centre + width * uniform(-1.0, 1.0));
        end
        row.logits[rng.below(length)] = fp32_of(centre);
      end
      PROFILE_INTEGERS:
      for (int i = 0; i < length; i++) row.logits[i] = fp32_of(real'(rng.range(-8, 8)));
      PROFILE_EQUAL: begin
        logic [31:0] value;
        value = fp32_of(uniform(-30.0, 30.0));
        for (int i = 0; i < length; i++) row.logits[i] = value;
      end
      PROFILE_ZERO_TIES: begin
        for (int i = 0; i < length; i++) row.logits[i] = fp32_of(uniform(-10.0, -0.01));
        repeat (rng.range(
            1, 6
        )) begin
          case (rng.below(
              4
          ))
            0: row.logits[rng.below(length)] = 32'h0000_0000;
            1: row.logits[rng.below(length)] = 32'h8000_0000;
            2: row.logits[rng.below(length)] = subnormal(0);
            default: row.logits[rng.below(length)] = subnormal(1);
          endcase
        end
      end
      PROFILE_SPECIAL:
      for (int i = 0; i < length; i++) begin
        case (rng.below(
            10
        ))
          0: row.logits[i] = FP32_NEG_INF;
          1: row.logits[i] = rng.chance(50) ? 32'h0000_0000 : 32'h8000_0000;
          2: row.logits[i] = subnormal(rng.chance(50));
          3: row.logits[i] = {rng.chance(50) ? 1'b1 : 1'b0, 8'(rng.range(1, 3)), 23'(rng.next())};
          4:
          row.logits[i] = {rng.chance(50) ? 1'b1 : 1'b0, 8'(rng.range(252, 254)), 23'(rng.next())};
          default: row.logits[i] = fp32_of(uniform(-20.0, 20.0));
        endcase
      end
      default: begin
        for (int i = 0; i < length; i++) row.logits[i] = FP32_NEG_INF;
        row.logits[rng.below(length)] = fp32_of(uniform(-50.0, 50.0));
      end
    endcase
  endfunction

  function longint unsigned place_row();
    longint unsigned addr;
    addr = ROW_POOL + (region_next << shr_topp_memory_view::REGION_SHIFT) +
        64 * 64'(rng.range(0, 7));
    region_next++;
    return addr;
  endfunction

  function void write_row(shr_topp_job job);
    int length;
    length = job.length();
    if (int'(job.row.length) < length) length = int'(job.row.length);
    for (int beat = 0; beat < job.row_beats; beat++) begin
      shr_line_t line;
      for (int lane = 0; lane < 16; lane++) begin
        int index;
        index = 16 * beat + lane;
        line[32*lane+:32] = index < length ? job.row.logits[index] : padding_value();
      end
      memory.write_line(job.row_addr + 64 * beat, line);
    end
  endfunction

  // JOBS
  // A job on a row of its own, placed and mapped at once so that a test can
  // change its sweeps before it is posted.
  function shr_topp_job make_job(logic [3:0] opcode, shr_topp_row row, logic [31:0] scale,
                                 int top_p, logic [31:0] draw, string label = "",
                                 longint unsigned row_addr = 0);
    shr_topp_job job;
    job = new();
    job.label = label;
    job.row = row;
    job.row_addr = row_addr != 0 ? row_addr : place_row();
    job.row_beats = (int'(row.length) + 15) / 16;
    job.has_row = 1;
    job.desc.opcode = opcode;
    job.desc.irq = rng.chance(30);
    job.desc.cookie = 32'(rng.next());
    job.desc.row = 40'(job.row_addr);
    job.desc.length = 19'(row.length);
    job.desc.scale = scale;
    job.desc.top_p = 17'(top_p);
    job.desc.draw = draw;
    view.add(job.row_addr, int'(row.length), row);
    return job;
  endfunction

  function shr_topp_job sample_job(shr_topp_row row, logic [31:0] scale, int top_p,
                                   logic [31:0] draw, string label = "");
    return make_job(TOPP_OP_SAMPLE, row, scale, top_p, draw, label);
  endfunction

  function shr_topp_job greedy_job(shr_topp_row row, string label = "");
    return make_job(TOPP_OP_GREEDY, row, 32'(rng.next()), rng.range(0, 131071), 32'(rng.next()),
                    label);
  endfunction

  // FAULT HOOKS
  // A changed logit seen by one sweep only.
  function void change_logit(shr_topp_job job, int sweep, int index, logic [31:0] value);
    job.row.override(sweep, index, value);
    view.mark_change(job.row_addr, sweep, index);
  endfunction

  // Every logit of one sweep -inf.
  function void empty_sweep(shr_topp_job job, int sweep);
    for (int index = 0; index < int'(job.row.length); index++)
    change_logit(job, sweep, index, FP32_NEG_INF);
  endfunction

  // An error response on one beat of one sweep.
  function void fail_beat(shr_topp_job job, int sweep, int beat, logic [1:0] resp);
    job.row.set_error(sweep, beat, resp);
    view.mark_error(job.row_addr, sweep, beat);
    job.error_sweep = sweep;
    job.error_beat  = beat;
    job.error_resp  = resp;
  endfunction

  function void fail_descriptor(shr_topp_job job, logic [1:0] resp);
    memory.add_read_error(job.desc_addr, 64, resp);
  endfunction

  function void fail_record(int comp_index, logic [1:0] resp);
    memory.add_write_error(comp_base + 64 * comp_index, 64, resp);
  endfunction

  // A finite value just above m after the flush.
  static function logic [31:0] above(logic [31:0] m);
    if (m[30:0] == 31'd0) return 32'h0080_0000;
    if (!m[31]) return m + 32'd1;
    return m - 32'd1;
  endfunction

  // ITEMS
  function shr_topp_job build(shr_topp_job_item item);
    shr_topp_job job;
    shr_topp_row row;
    logic [31:0] scale;
    row = new_row(int'(item.length));
    fill_row(row, item.profile);
    scale = scale_of(item.scale_class);
    if (item.kind == KIND_GREEDY) job = greedy_job(row);
    else job = sample_job(row, scale, int'(item.top_p), draw_of(item.draw_class));
    job.item = item;
    case (item.fault)
      FAULT_VALIDATION: break_rule(job, int'(item.bad_rule));
      FAULT_NONFINITE: begin
        row.logits[rng.below(int'(row.length))] = rng.chance(50) ? FP32_POS_INF : nan_value();
      end
      FAULT_NO_FINITE: for (int i = 0; i < int'(row.length); i++) row.logits[i] = FP32_NEG_INF;
      FAULT_READ: place_read_error(job);
      FAULT_CHANGED: place_change(job);
      default: ;
    endcase
    return job;
  endfunction

  // Places the read error of an item in the pass it names, on a beat that
  // is judged, or on one that is never judged for a late error.
  function void place_read_error(shr_topp_job job);
    topp_record_t clean;
    shr_topp_job_item item;
    logic [1:0] resp;
    int pass;
    int sweep;
    int token_beat;
    int beat;
    item = job.item;
    resp = item.decerr ? 2'b11 : 2'b10;
    clean = model.predict(job.desc, 0, job.row);
    pass = job.greedy() ? 1 : int'(item.fault_pass);
    token_beat = int'(clean.token) / 16;
    if (clean.status != TOPP_OK) begin
      fail_beat(job, 1, rng.below(job.row_beats), resp);
      return;
    end
    if (item.late_error && !job.greedy()) begin
      // past the token in the sampling sweep, or in the sweep discarded after a skip
      if (clean.skipped) begin
        fail_beat(job, 4, rng.below(job.row_beats), resp);
      end else if (token_beat + 1 < job.row_beats) begin
        fail_beat(job, 4, rng.range(token_beat + 1, job.row_beats - 1), resp);
      end
      return;
    end
    sweep = pass;
    if (pass == 4) sweep = clean.skipped ? 3 : 4;
    if (pass >= 3 && sweep == 3 && clean.skipped) beat = rng.range(0, token_beat);
    else if (pass == 4) beat = rng.range(0, token_beat);
    else beat = rng.below(job.row_beats);
    fail_beat(job, sweep, beat, resp);
  endfunction

  function void place_change(shr_topp_job job);
    topp_record_t clean;
    shr_topp_job_item item;
    int pass;
    int sweep;
    int last_index;
    int index;
    item  = job.item;
    clean = model.predict(job.desc, 0, job.row);
    if (clean.status != TOPP_OK) return;
    pass  = int'(item.fault_pass);
    sweep = pass;
    if (pass >= 3 && clean.skipped) sweep = 3;
    last_index = int'(job.row.length) - 1;
    if (sweep == (clean.skipped ? 3 : 4)) begin
      last_index = 16 * (int'(clean.token) / 16) + 15;
      if (last_index >= int'(job.row.length)) last_index = int'(job.row.length) - 1;
    end
    index = rng.range(0, last_index);
    case (item.change)
      CHANGE_ABOVE: change_logit(job, sweep, index, above(clean.max));
      CHANGE_NAN: change_logit(job, sweep, index, nan_value());
      CHANGE_INFINITY: change_logit(job, sweep, index, FP32_POS_INF);
      default: empty_sweep(job, sweep);
    endcase
  endfunction

  // The first failing validation rule is the one asked for, and every
  // earlier rule holds.
  function void break_rule(shr_topp_job job, int rule);
    case (rule)
      1: job.desc.opcode = rng.chance(50) ? 4'd0 : 4'(rng.range(3, 15));
      2: job.desc.length = rng.chance(50) ? 19'd0 : 19'(rng.range(TOPP_V_MAX + 1, 524287));
      3: job.desc.row = job.desc.row + 40'(4 * rng.range(1, 15));
      4: begin
        // the row's last byte passes 2^40 by a few beats or by most of the row
        int length;
        int beats;
        length = rng.range(17, TOPP_V_MAX);
        beats = rng.chance(50) ? 1 : rng.range(1, length / 16);
        job.desc.length = 19'(length);
        job.desc.row = 40'(TOPP_ADDR_LIMIT - 64 * 64'(beats));
      end
      5:
      case (rng.below(
          8
      ))
        0: job.desc.scale = 32'h0000_0000;
        1: job.desc.scale = 32'h8000_0000;
        2: job.desc.scale = subnormal(0);
        3: job.desc.scale = subnormal(1);
        4: job.desc.scale = {1'b1, 8'(rng.range(1, 254)), 23'(rng.next())};
        5: job.desc.scale = FP32_POS_INF;
        6: job.desc.scale = FP32_NEG_INF;
        default: job.desc.scale = nan_value();
      endcase
      default: job.desc.top_p = rng.chance(50) ? 17'd0 : 17'(rng.range(65537, 131071));
    endcase
  endfunction

  // POSTING
  // Writes the row and the descriptor at the tail, and takes the model's
  // record for the descriptor as it lies in memory.
  function shr_topp_job post(shr_topp_job job);
    logic [511:0] fill;
    job.number = jobs_posted++;
    job.desc_index = desc_tail;
    job.desc_addr = desc_base + 64 * desc_tail;
    if (job.has_row) write_row(job);
    for (int word = 0; word < 8; word++) fill[64*word+:64] = rng.next();
    job.desc_beat = topp_desc_encode(job.desc) | (fill & ~desc_fields);
    memory.write_line(job.desc_addr, job.desc_beat);
    job.expect_ = model.predict(topp_desc_decode(job.desc_beat), job.desc_index, job.row);
    desc_tail   = (desc_tail + 1) % desc_size;
    scoreboard.add_job(job);
    unrung.push_back(job);
    check_setup(job);
    return job;
  endfunction

  function shr_topp_job post_item(shr_topp_job_item item);
    return post(build(item));
  endfunction

  // The model's outcome must be the one the item asked for, or the test
  // would not check what it claims.
  function void check_setup(shr_topp_job job);
    shr_topp_job_item item;
    topp_record_t expect_;
    logic [7:0] wanted[$];
    item = job.item;
    expect_ = job.expect_;
    if (item == null) return;
    case (item.fault)
      FAULT_NONE, FAULT_CHANGED: begin
        if (item.fault == FAULT_NONE) wanted = '{TOPP_OK};
        else wanted = '{TOPP_CHANGED};
        if (item.fault == FAULT_NONE && item.profile == PROFILE_ONE_FINITE) wanted = '{TOPP_OK};
      end
      FAULT_VALIDATION: begin
        logic [7:0] codes[6] = '{
            TOPP_BAD_OPCODE,
            TOPP_BAD_LENGTH,
            TOPP_BAD_ALIGN,
            TOPP_BAD_ADDRESS,
            TOPP_BAD_SCALE,
            TOPP_BAD_TOP_P
        };
        wanted = '{codes[item.bad_rule-1]};
      end
      FAULT_READ: begin
        if (item.late_error) wanted = '{TOPP_OK};
        else wanted = '{item.decerr ? TOPP_READ_DECERR : TOPP_READ_SLVERR};
      end
      FAULT_NONFINITE: wanted = '{TOPP_NONFINITE};
      default: wanted = '{TOPP_NO_FINITE};
    endcase
    if (!(expect_.status inside {wanted})) begin
      scoreboard.error($sformatf(
                       "test setup: the model gives job %0d status %h in pass %0d (%s)",
                       job.number,
                       expect_.status,
                       expect_.pass,
                       job.describe()
                       ));
    end
  endfunction

  task doorbell();
    registers.write(TOPP_REG_DESC_TAIL, 32'(desc_tail));
    rung_tail = desc_tail;
    doorbell_cycle = axi.cycle;
    foreach (unrung[i]) scoreboard.ring(unrung[i], doorbell_cycle);
    unrung.delete();
  endtask

  // Waits for every rung job's record, then moves COMP_HEAD.
  task wait_jobs(int limit = 0);
    longint unsigned start;
    logic [31:0] status;
    if (limit == 0) limit = watchdog_cycles;
    start = axi.cycle;
    while (scoreboard.pending_jobs() > 0) begin
      if (poll_status) begin
        int open;
        open = scoreboard.pending_jobs();
        registers.read(TOPP_REG_STATUS, status);
        if (int'(status[7:4]) > most_in_flight) most_in_flight = int'(status[7:4]);
        if (status[7:4] == 4'd4) scoreboard.coverage.hit("four_jobs_in_flight");
        if (status[7:4] > 4'd4 || int'(status[7:4]) > open) begin
          scoreboard.error($sformatf("STATUS.IN_FLIGHT %0d with %0d jobs open", status[7:4], open));
        end
      end else begin
        @(posedge axi.clk);
      end
      if (axi.cycle - start > 64'(limit)) begin
        scoreboard.error(
            $sformatf(
            "watchdog: %0d jobs pending after %0d cycles", scoreboard.pending_jobs(), limit));
        return;
      end
    end
    repeat (20) @(posedge axi.clk);
    registers.check(TOPP_REG_COMP_TAIL, 32'(scoreboard.next_comp_index), 32'h0000_ffff);
    if (unrung.size() == 0) begin
      registers.check(TOPP_REG_DESC_HEAD, 32'(desc_tail), 32'h0000_ffff);
      check_idle();
    end
    write_comp_head(scoreboard.next_comp_index);
  endtask

  // STATUS reads ASLEEP, with nothing busy or in flight.
  task check_idle();
    repeat (8) @(posedge axi.clk);
    registers.check(TOPP_REG_STATUS, TOPP_STATUS_ASLEEP, 32'h0000_00f7);
  endtask

  task run_batch(int limit = 0);
    doorbell();
    wait_jobs(limit);
  endtask

  // Checks IRQ_STATUS against the causes seen, then clears them.
  task check_interrupts();
    registers.check(TOPP_REG_IRQ_STATUS, 32'(scoreboard.irq_expected));
    registers.write(TOPP_REG_IRQ_STATUS, 32'h7);
    scoreboard.irq_expected = 3'b000;
    repeat (4) @(posedge axi.clk);
    if (apb.irq !== 1'b0) scoreboard.error("irq still high after clearing IRQ_STATUS");
  endtask

  // Counters against the traffic the monitor saw since the last reset or
  // clear. PERF_PASSES is the sum of the model's PASS over the records issued.
  task check_counters();
    registers.check(TOPP_REG_PERF_PASSES, 32'(scoreboard.perf_passes));
    registers.check(TOPP_REG_PERF_READ_BEATS, 32'(scoreboard.read_beats));
    registers.check(TOPP_REG_PERF_WRITE_BEATS, 32'(scoreboard.write_beats));
    registers.check(TOPP_REG_PERF_JOBS, 32'(scoreboard.perf_jobs));
  endtask

  // Final checks and the closing line.
  task finish();
    check_idle();
    if (monitor.reads_outstanding() != 0) begin
      scoreboard.error($sformatf("%0d reads outstanding at the end", monitor.reads_outstanding()));
    end
    scoreboard.report_jobs();
    $display("%s: at most %0d logits reads and %0d descriptor reads outstanding", test_name,
             monitor.most_logits_outstanding, monitor.most_descriptors_outstanding);
    scoreboard.coverage.report(test_name);
    if (scoreboard.errors != 0) $error("%s failed", test_name);
    $display("topp-%s: %0d passed, %0d failed", test_name, scoreboard.passes, scoreboard.errors);
    $finish;
  endtask

endclass
