// Directed and random cases of the front-end testbench, included in its module.

// HELPERS
task automatic post_when_room(input tdesc_t d, input int unsigned done_status = 0);
  bit [31:0] head;
  int waited;
  waited = 0;
  forever begin
    reg_read(HDR_DESC_HEAD, head);
    if (((sw_tail + 1) % desc_size) != head) break;
    wait_cycles(10);
    waited++;
    if (waited > 2000) begin
      fail("descriptor ring never drained");
      return;
    end
  end
  post(d, done_status);
  doorbell();
endtask

task automatic wait_dispatches(input int count, input string what);
  int waited;
  waited = 0;
  while (dispatches < count && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  check(dispatches >= count, $sformatf("%s: %0d dispatches, want %0d", what, dispatches, count));
endtask

task automatic wait_halted(input string what);
  bit [31:0] status;
  int polls;
  polls = 0;
  do begin
    wait_cycles(5);
    reg_read(HDR_STATUS, status);
    polls++;
  end while (!field(
      status, HDR_STATUS_HALTED_MASK, HDR_STATUS_HALTED_SHIFT
  ) && polls < 2000);
  check(field(status, HDR_STATUS_HALTED_MASK, HDR_STATUS_HALTED_SHIFT) == 1, {what, ": halted"});
endtask

task automatic resume();
  bit [31:0] head;
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_FATAL_MASK);
  reg_read(HDR_DESC_HEAD, head);
  expect_fetch = head;
  fatal_armed  = 1'b0;
  reg_write(HDR_CTRL, HDR_CTRL_ENABLE_MASK);
  reg_read(HDR_STATUS, head);
  check_eq(field(head, HDR_STATUS_HALTED_MASK, HDR_STATUS_HALTED_SHIFT), 0,
           "halted clears on enable");
endtask

// RESET AND FIRST-CYCLE ACCESS
task automatic test_reset_access();
  int waits;
  // an access started in reset is held and completes once out of reset
  rst_n <= 1'b0;
  @(posedge clk);
  apb_lock.get();
  apb_psel <= 1'b1;
  apb_pwrite <= 1'b0;
  apb_paddr <= APB_ADDR_W'(HDR_ID);
  apb_penable <= 1'b0;
  @(posedge clk);
  apb_penable <= 1'b1;
  repeat (4) begin
    @(posedge clk);
    check(!apb_pready && !apb_pslverr && !irq, "pready, pslverr and irq low in reset");
    check(!fe_axi_rd_valid && !fe_axi_wr_valid && !fe_walker_dispatch_valid,
          "valid outputs low in reset");
  end
  rst_n <= 1'b1;
  waits = 0;
  do begin
    @(posedge clk);
    waits++;
  end while (!apb_pready && waits < 10);
  check_eq(apb_prdata, HDR_ID_VALUE, "access held over reset returns ID");
  check(waits <= 2, "access held over reset completes after release");
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;

  // a read whose setup phase is the first cycle after reset
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  apb_psel <= 1'b1;
  apb_pwrite <= 1'b0;
  apb_paddr <= APB_ADDR_W'(HDR_VERSION);
  @(posedge clk);
  apb_penable <= 1'b1;
  @(posedge clk);
  check(apb_pready, "zero wait states in the first access after reset");
  check_eq(apb_prdata, HDR_VERSION_VALUE, "first read after reset");
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;

  // a write whose setup phase is the first cycle after reset
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  apb_psel <= 1'b1;
  apb_pwrite <= 1'b1;
  apb_pstrb <= 4'hF;
  apb_paddr <= APB_ADDR_W'(HDR_IRQ_ENABLE);
  apb_pwdata <= 32'(HDR_IRQ_ERROR_MASK);
  @(posedge clk);
  apb_penable <= 1'b1;
  @(posedge clk);
  check(apb_pready && !apb_pslverr, "first write after reset");
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;
  apb_lock.put();
  reg_expect(HDR_IRQ_ENABLE, 32'(HDR_IRQ_ERROR_MASK), "first write after reset took");
  reg_write(HDR_IRQ_ENABLE, 0);
endtask

// HEADER AGAINST THE SHARED PACKAGE
task automatic test_header_codes();
  check_eq(HDR_OP_ATTEND, OP_ATTEND, "header OP_ATTEND");
  check_eq(HDR_OP_APPEND, OP_APPEND, "header OP_APPEND");
  check_eq(HDR_STATUS_OK, STATUS_OK, "header STATUS_OK");
  check_eq(HDR_STATUS_BAD_OPCODE, STATUS_BAD_OPCODE, "header STATUS_BAD_OPCODE");
  check_eq(HDR_STATUS_BAD_HEADS, STATUS_BAD_HEADS, "header STATUS_BAD_HEADS");
  check_eq(HDR_STATUS_BAD_TOPK, STATUS_BAD_TOPK, "header STATUS_BAD_TOPK");
  check_eq(HDR_STATUS_BAD_LENGTH, STATUS_BAD_LENGTH, "header STATUS_BAD_LENGTH");
  check_eq(HDR_STATUS_BAD_ALIGN, STATUS_BAD_ALIGN, "header STATUS_BAD_ALIGN");
  check_eq(HDR_STATUS_BAD_ADDRESS, STATUS_BAD_ADDRESS, "header STATUS_BAD_ADDRESS");
  check_eq(HDR_STATUS_ADDRESS_FAULT, STATUS_ADDRESS_FAULT, "header STATUS_ADDRESS_FAULT");
  check_eq(HDR_STATUS_READ_SLVERR, STATUS_READ_SLVERR, "header STATUS_READ_SLVERR");
  check_eq(HDR_STATUS_READ_DECERR, STATUS_READ_DECERR, "header STATUS_READ_DECERR");
  check_eq(HDR_STATUS_WRITE_SLVERR, STATUS_WRITE_SLVERR, "header STATUS_WRITE_SLVERR");
  check_eq(HDR_STATUS_WRITE_DECERR, STATUS_WRITE_DECERR, "header STATUS_WRITE_DECERR");
  check_eq(HDR_CLASS_DESC, CLASS_DESC, "header CLASS_DESC");
  check_eq(HDR_CLASS_BT_PASS1, CLASS_BT_PASS1, "header CLASS_BT_PASS1");
  check_eq(HDR_CLASS_BT_PASS2, CLASS_BT_PASS2, "header CLASS_BT_PASS2");
  check_eq(HDR_CLASS_BT_APPEND, CLASS_BT_APPEND, "header CLASS_BT_APPEND");
  check_eq(HDR_CLASS_QUERY, CLASS_QUERY, "header CLASS_QUERY");
  check_eq(HDR_CLASS_SUMMARY, CLASS_SUMMARY, "header CLASS_SUMMARY");
  check_eq(HDR_CLASS_KEY, CLASS_KEY, "header CLASS_KEY");
  check_eq(HDR_CLASS_VALUE, CLASS_VALUE, "header CLASS_VALUE");
  check_eq(HDR_CLASS_APPEND_KEY, CLASS_APPEND_KEY, "header CLASS_APPEND_KEY");
  check_eq(HDR_CLASS_APPEND_SUMMARY, CLASS_APPEND_SUMMARY, "header CLASS_APPEND_SUMMARY");
  check_eq(HDR_WRITE_OUTPUT, WCLIENT_OUTPUT + 1, "header WRITE_OUTPUT");
  check_eq(HDR_WRITE_SUMMARY, WCLIENT_SUMMARY + 1, "header WRITE_SUMMARY");
  check_eq(HDR_WRITE_PAGE_LIST, WCLIENT_PAGE_LIST + 1, "header WRITE_PAGE_LIST");
  check_eq(HDR_WRITE_COMPLETION, WCLIENT_COMPLETION + 1, "header WRITE_COMPLETION");
  check_eq(read_status(CLASS_VALUE, RESP_DECERR), HDR_STATUS_READ_DECERR | HDR_CLASS_VALUE,
           "header read status composition");
  check_eq(write_status(WCLIENT_PAGE_LIST, RESP_SLVERR),
           HDR_STATUS_WRITE_SLVERR | HDR_WRITE_PAGE_LIST, "header write status composition");
  check_eq(HDR_MAX_HEADS, HEADS, "header MAX_HEADS");
  check_eq(HDR_MAX_TOPK, TOPK_MAX, "header MAX_TOPK");
  check_eq(HDR_FORCED_PAGES, FORCED_PAGES, "header FORCED_PAGES");
  check_eq(HDR_PAGE_TOKENS, TOKENS, "header PAGE_TOKENS");
endtask

// REGISTER MAP
typedef struct {
  longint unsigned offset;
  bit [31:0] reset;
  bit [31:0] mask;  // writable bits, all ones written
  bit ring_config;
} reg_spec_t;

task automatic test_registers();
  reg_spec_t regs[$];
  bit [31:0] data;
  bit error;
  longint unsigned unmapped[$];

  regs = '{
      '{HDR_ID, HDR_ID_VALUE, 0, 0},
      '{HDR_VERSION, HDR_VERSION_VALUE, 0, 0},
      '{HDR_CTRL, 0, 0, 0},
      '{HDR_STATUS, HDR_STATUS_ASLEEP_MASK, 0, 0},
      '{HDR_DESC_BASE_LO, 0, HDR_RING_BASE_LO_MASK, 1},
      '{HDR_DESC_BASE_HI, 0, HDR_RING_BASE_HI_MASK, 1},
      '{HDR_DESC_SIZE, 0, HDR_RING_INDEX_MASK, 1},
      '{HDR_DESC_HEAD, 0, 0, 0},
      '{HDR_DESC_TAIL, 0, 0, 0},
      '{HDR_COMP_BASE_LO, 0, HDR_RING_BASE_LO_MASK, 1},
      '{HDR_COMP_BASE_HI, 0, HDR_RING_BASE_HI_MASK, 1},
      '{HDR_COMP_SIZE, 0, HDR_RING_INDEX_MASK, 1},
      '{HDR_COMP_HEAD, 0, 0, 0},
      '{HDR_COMP_TAIL, 0, 0, 0},
      '{HDR_IRQ_STATUS, 0, 0, 0},
      '{HDR_IRQ_ENABLE, 0, HDR_IRQ_ALL_MASK, 0},
      '{HDR_ERR_ADDR_LO, 0, 0, 0},
      '{HDR_ERR_ADDR_HI, 0, 0, 0},
      '{HDR_ERR_INFO, 0, 0, 0},
      '{HDR_FATAL_INFO, 0, 0, 0},
      '{HDR_PERF_PASS1, 0, 0, 0},
      '{HDR_PERF_PASS2, 0, 0, 0},
      '{HDR_PERF_READ_BEATS, 0, 0, 0},
      '{HDR_PERF_JOBS, 0, 0, 0}
  };

  // reset values
  foreach (regs[i])
    reg_expect(regs[i].offset, regs[i].reset, $sformatf("reset value at 0x%0h", regs[i].offset));

  // writable fields, all ones then zero; a ring size below two is refused
  foreach (regs[i]) begin
    if (regs[i].mask != 0) begin
      reg_write(regs[i].offset, 32'hFFFF_FFFF);
      reg_expect(regs[i].offset, regs[i].mask, $sformatf("ones at 0x%0h", regs[i].offset));
      if (regs[i].offset == HDR_DESC_SIZE || regs[i].offset == HDR_COMP_SIZE) begin
        for (int size = 0; size < HDR_RING_MIN_ENTRIES; size++) begin
          apb_access(1'b1, regs[i].offset, size, 4'hF, data, error);
          check(error, $sformatf("pslverr on ring size %0d", size));
        end
        reg_expect(regs[i].offset, regs[i].mask, $sformatf("0x%0h kept", regs[i].offset));
        reg_write(regs[i].offset, HDR_RING_MIN_ENTRIES);
        reg_expect(regs[i].offset, HDR_RING_MIN_ENTRIES, $sformatf(
                   "smallest ring at 0x%0h", regs[i].offset));
      end else begin
        reg_write(regs[i].offset, 32'h0);
        reg_expect(regs[i].offset, 0, $sformatf("zero at 0x%0h", regs[i].offset));
      end
    end
  end

  // CTRL: CLEAR_COUNTERS reads zero
  reg_write(HDR_CTRL, HDR_CTRL_CLEAR_COUNTERS_MASK);
  reg_expect(HDR_CTRL, 0, "CLEAR_COUNTERS reads zero");

  // read-only registers keep their value
  foreach (regs[i]) begin
    if (regs[i].mask == 0 && regs[i].offset != HDR_CTRL && regs[i].offset != HDR_ERR_INFO &&
          regs[i].offset != HDR_IRQ_STATUS && regs[i].offset != HDR_DESC_TAIL &&
          regs[i].offset != HDR_COMP_HEAD) begin
      apb_access(1'b1, regs[i].offset, 32'hFFFF_FFFF, 4'hF, data, error);
      reg_expect(regs[i].offset, regs[i].reset, $sformatf(
                 "read-only 0x%0h after a write", regs[i].offset));
    end
  end

  // partial strobes change nothing and answer pslverr
  reg_write(HDR_DESC_SIZE, 6);
  for (int strobe = 0; strobe < 15; strobe++) begin
    apb_access(1'b1, HDR_DESC_SIZE, 32'h0000_0003, 4'(strobe), data, error);
    check(error, $sformatf("pslverr with pstrb 0x%0h", strobe));
    apb_access(1'b1, HDR_IRQ_ENABLE, 32'h7, 4'(strobe), data, error);
    check(error, $sformatf("pslverr with pstrb 0x%0h", strobe));
  end
  reg_expect(HDR_DESC_SIZE, 6, "size unchanged by partial strobes");
  reg_expect(HDR_IRQ_ENABLE, 0, "enable unchanged by partial strobes");

  // unmapped offsets
  unmapped = '{
      12'h001,
      12'h002,
      12'h038,
      12'h03C,
      12'h048,
      12'h04C,
      12'h070,
      12'h100,
      12'h800,
      12'hFFC
  };
  foreach (unmapped[i]) begin
    apb_access(1'b0, unmapped[i], 0, 0, data, error);
    check(error && data == 0, $sformatf("unmapped read 0x%0h", unmapped[i]));
    apb_access(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, data, error);
    check(error, $sformatf("unmapped write 0x%0h", unmapped[i]));
  end

  // tail and head at or past the size are ignored, a size write zeroes both
  reg_write(HDR_DESC_SIZE, 6);
  reg_write(HDR_DESC_TAIL, 6);
  reg_expect(HDR_DESC_TAIL, 0, "tail equal to the size ignored");
  reg_write(HDR_DESC_TAIL, 5);
  reg_expect(HDR_DESC_TAIL, 5, "tail below the size");
  reg_write(HDR_DESC_SIZE, 7);
  reg_expect(HDR_DESC_TAIL, 0, "size write zeroes the tail");
  reg_expect(HDR_DESC_HEAD, 0, "size write zeroes the head");
  reg_write(HDR_COMP_SIZE, 4);
  reg_write(HDR_COMP_HEAD, 9);
  reg_expect(HDR_COMP_HEAD, 0, "comp head past the size ignored");
  reg_write(HDR_COMP_HEAD, 3);
  reg_expect(HDR_COMP_HEAD, 3, "comp head below the size");
  reg_write(HDR_COMP_SIZE, 4);
  reg_expect(HDR_COMP_HEAD, 0, "size write zeroes the comp head");

  // ring configuration is locked while enabled
  reg_write(HDR_CTRL, HDR_CTRL_ENABLE_MASK);
  reg_expect(HDR_CTRL, HDR_CTRL_ENABLE_MASK, "enable set");
  foreach (regs[i]) begin
    if (regs[i].ring_config) begin
      bit [31:0] previous;
      reg_read(regs[i].offset, previous);
      apb_access(1'b1, regs[i].offset, ~previous, 4'hF, data, error);
      check(error, $sformatf("pslverr on 0x%0h while enabled", regs[i].offset));
      reg_expect(regs[i].offset, previous, $sformatf("0x%0h locked while enabled", regs[i].offset));
    end
  end
  reg_write(HDR_CTRL, 0);

  // W1C and the level interrupt with no cause set
  reg_write(HDR_IRQ_ENABLE, HDR_IRQ_ALL_MASK);
  wait_cycles(2);
  check(!irq, "irq low with no cause");
  reg_write(HDR_IRQ_ENABLE, 0);
endtask

// ERROR CAPTURE
// Register fields against the model, which the caller keeps free of events.
task automatic expect_err_regs(input string what);
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] info;
  reg_read(HDR_ERR_ADDR_LO, low);
  reg_read(HDR_ERR_ADDR_HI, high);
  reg_read(HDR_ERR_INFO, info);
  check_eq(field(info, HDR_ERR_INFO_VALID_MASK, HDR_ERR_INFO_VALID_SHIFT), err_model.valid, {
           what, ": ERR_INFO.VALID"});
  if (err_model.valid) begin
    check_eq(low, err_model.addr[31:0], {what, ": ERR_ADDR_LO"});
    check_eq(high, 32'(err_model.addr[39:32]), {what, ": ERR_ADDR_HI"});
    check_eq(field(info, HDR_ERR_INFO_WRITE_MASK, HDR_ERR_INFO_WRITE_SHIFT), err_model.write, {
             what, ": ERR_INFO.WRITE"});
    check_eq(field(info, HDR_ERR_INFO_RESP_MASK, HDR_ERR_INFO_RESP_SHIFT), err_model.resp, {
             what, ": ERR_INFO.RESP"});
    check_eq(field(info, HDR_ERR_INFO_JOB_MASK, HDR_ERR_INFO_JOB_SHIFT), err_model.job, {
             what, ": ERR_INFO.JOB"});
    check_eq(field(info, HDR_ERR_INFO_SOURCE_MASK, HDR_ERR_INFO_SOURCE_SHIFT), err_model.source, {
             what, ": ERR_INFO.SOURCE"});
  end
  check_eq(
      info & ~(HDR_ERR_INFO_VALID_MASK | HDR_ERR_INFO_WRITE_MASK | HDR_ERR_INFO_RESP_MASK |
                      HDR_ERR_INFO_JOB_MASK | HDR_ERR_INFO_SOURCE_MASK),
      0, {what, ": ERR_INFO reserved bits"});
endtask

// One event, driven in the cycle after the edge this task waits for.
task automatic err_pulse(input err_capture_t event_);
  @(posedge clk);
  check(axi_fe_busy, "error event driven without engine busy");
  axi_fe_err <= event_;
  @(posedge clk);
  axi_fe_err <= idle_err_event();
endtask

// An ERR_INFO write with an event offset cycles from its transfer cycle.
task automatic err_write_with_event(input err_capture_t event_, input int offset);
  apb_lock.get();
  fork
    begin
      repeat (4) @(posedge clk);
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b1;
      apb_paddr <= APB_ADDR_W'(HDR_ERR_INFO);
      apb_pwdata <= 32'($urandom());
      apb_pstrb <= 4'hF;
      @(posedge clk);
      apb_penable <= 1'b1;
      @(posedge clk);
      check(apb_pready && !apb_pslverr, "ERR_INFO write completes at once");
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
    end
    begin
      repeat (5 + offset) @(posedge clk);
      axi_fe_err <= event_;
      @(posedge clk);
      axi_fe_err <= idle_err_event();
    end
  join
  apb_lock.put();
endtask

// The engine wakes for a job, and its busy then holds the enables until sleep_engine.
task automatic wake_engine();
  post(rand_valid_desc(), 0);
  doorbell();
  while (fe_top_clock_enable != '1) @(posedge clk);
  busy_extra = 1'b1;
endtask

task automatic sleep_engine(input string what);
  busy_extra = 1'b0;
  wait_jobs_done(what);
  expect_asleep(what);
endtask

task automatic test_error_capture();
  err_capture_t first;
  err_capture_t second;
  err_capture_t late;
  bit [31:0] data;
  bit error;
  int met;

  configure(40'h00_0003_0000, 8, 40'h00_0004_0000, 8);
  expect_err_regs("empty after reset");
  wake_engine();

  // the first failure is kept and a later one is dropped
  first = '{
      valid: 1'b1,
      write: 1'b0,
      resp: RESP_DECERR,
      job: 2'd2,
      source: 4'd7,
      addr: 40'hA5_1234_5678
  };
  second = '{
      valid: 1'b1,
      write: 1'b1,
      resp: RESP_SLVERR,
      job: 2'd0,
      source: 4'd3,
      addr: 40'h3C_8765_4300
  };
  err_pulse(first);
  reg_expect(HDR_ERR_ADDR_LO, 32'h1234_5678, "ERR_ADDR_LO");
  reg_expect(HDR_ERR_ADDR_HI, 32'hA5, "ERR_ADDR_HI");
  reg_read(HDR_ERR_INFO, data);
  check_eq(field(data, HDR_ERR_INFO_VALID_MASK, HDR_ERR_INFO_VALID_SHIFT), 1, "ERR_INFO.VALID");
  check_eq(field(data, HDR_ERR_INFO_WRITE_MASK, HDR_ERR_INFO_WRITE_SHIFT), 0, "ERR_INFO.WRITE");
  check_eq(field(data, HDR_ERR_INFO_RESP_MASK, HDR_ERR_INFO_RESP_SHIFT), 3, "ERR_INFO.RESP");
  check_eq(field(data, HDR_ERR_INFO_JOB_MASK, HDR_ERR_INFO_JOB_SHIFT), 2, "ERR_INFO.JOB");
  check_eq(field(data, HDR_ERR_INFO_SOURCE_MASK, HDR_ERR_INFO_SOURCE_SHIFT), 7, "ERR_INFO.SOURCE");
  err_pulse(second);
  reg_expect(HDR_ERR_ADDR_LO, 32'h1234_5678, "ERR_ADDR_LO keeps the first failure");
  expect_err_regs("second failure");

  // a partial write is refused and clears nothing
  apb_access(1'b1, HDR_ERR_INFO, 0, 4'h3, data, error);
  check(error, "pslverr on a partial write to ERR_INFO");
  expect_err_regs("after a refused write");

  // a clear against an event from two cycles before to two cycles after it
  met = err_clears_met;
  for (int offset = -2; offset <= 2; offset++) begin
    if (!err_model.valid) err_pulse(random_err_event());
    err_write_with_event(random_err_event(), offset);
    wait_cycles(2);
    expect_err_regs($sformatf("clear with an event %0d cycles from it", offset));
  end
  check_eq(err_clears_met - met, 1, "one clear met an event in its cycle");
  reg_write(HDR_ERR_INFO, 0);
  expect_err_regs("cleared with no event");
  check(!err_model.valid, "capture empty after a clear");

  // the capture lives in the front end, so it holds and clears while the engine sleeps
  err_pulse(random_err_event());
  sleep_engine("failure held");
  expect_err_regs("failure held while asleep");
  check(err_model.valid, "capture valid while asleep");
  reg_write(HDR_ERR_INFO, 32'hFFFF_FFFF);
  check_eq(fe_top_clock_enable, 0, "engine asleep through the clear");
  expect_err_regs("cleared while asleep");
  check(!err_model.valid, "capture empty after a clear while asleep");

  // after that clear, a new failure is taken when the engine next runs
  wake_engine();
  err_pulse(random_err_event());
  sleep_engine("new failure");
  expect_err_regs("new failure held while asleep");
  check(err_model.valid, "new failure kept after a clear while asleep");

  // a clear that meets a failure, then sleep
  wake_engine();
  late = random_err_event();
  err_write_with_event(late, 0);
  sleep_engine("clear against a failure");
  expect_err_regs("failure that met a clear, held while asleep");
  check(err_model == late, "the failure that met the clear is held");
  reg_write(HDR_ERR_INFO, 0);
  expect_err_regs("cleared again while asleep");
endtask

// COUNTERS
task automatic test_counters();
  reg_write(HDR_CTRL, HDR_CTRL_CLEAR_COUNTERS_MASK);
  @(posedge clk);
  walker_fe_pass1 <= 1'b1;
  repeat (37) @(posedge clk);
  walker_fe_pass1 <= 1'b0;
  walker_fe_pass2 <= 1'b1;
  repeat (23) @(posedge clk);
  walker_fe_pass2 <= 1'b0;
  repeat (11) begin
    axi_fe_read_beat <= 1'b1;
    @(posedge clk);
    axi_fe_read_beat <= 1'b0;
    @(posedge clk);
  end
  reg_expect(HDR_PERF_PASS1, 37, "PERF_PASS1");
  reg_expect(HDR_PERF_PASS2, 23, "PERF_PASS2");
  reg_expect(HDR_PERF_READ_BEATS, 11, "PERF_READ_BEATS");
  reg_write(HDR_CTRL, HDR_CTRL_CLEAR_COUNTERS_MASK);
  reg_expect(HDR_PERF_PASS1, 0, "PERF_PASS1 cleared");
  reg_expect(HDR_PERF_PASS2, 0, "PERF_PASS2 cleared");
  reg_expect(HDR_PERF_READ_BEATS, 0, "PERF_READ_BEATS cleared");
endtask

// BASIC JOBS AND INTERRUPTS
task automatic test_basic();
  tdesc_t d;
  bit [31:0] data;
  int start_b;

  configure(40'h12_3456_7800, 8, 40'h0A_0000_1000, 8);
  reg_write(HDR_CTRL, HDR_CTRL_ENABLE_MASK | HDR_CTRL_CLEAR_COUNTERS_MASK);
  reg_write(HDR_IRQ_ENABLE, HDR_IRQ_DONE_MASK);
  start_b = b_seen;
  for (int i = 0; i < 3; i++) begin
    d = rand_valid_desc();
    d.irq = i == 2;
    post(d, 0);
  end
  doorbell();
  wait_jobs_done("basic");
  reg_expect(HDR_PERF_JOBS, 3, "PERF_JOBS");
  reg_read(HDR_IRQ_STATUS, data);
  check_eq(data, HDR_IRQ_DONE_MASK, "DONE after a job with the IRQ flag");
  check(irq, "irq high with DONE enabled");
  reg_write(HDR_IRQ_STATUS, 0);
  reg_expect(HDR_IRQ_STATUS, HDR_IRQ_DONE_MASK, "writing zero keeps DONE");
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_DONE_MASK);
  reg_expect(HDR_IRQ_STATUS, 0, "W1C clears DONE");
  wait_cycles(1);
  check(!irq, "irq low after W1C");
  reg_expect(HDR_COMP_TAIL, 3, "COMP_TAIL after three records");
  reg_expect(HDR_DESC_HEAD, 3, "DESC_HEAD after three jobs");

  // an ERROR cause from a job that ends with an error status
  reg_write(HDR_IRQ_ENABLE, HDR_IRQ_ERROR_MASK);
  d = rand_valid_desc();
  d.irq = 0;
  post(d, 32'(HDR_STATUS_READ_SLVERR) + 6);
  doorbell();
  wait_jobs_done("error status");
  reg_expect(HDR_IRQ_STATUS, HDR_IRQ_ERROR_MASK, "ERROR after a failed job");
  check(irq, "irq high with ERROR enabled");
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_ALL_MASK);
  reg_write(HDR_IRQ_ENABLE, 0);
  expect_asleep("after basic jobs");
endtask

// CAUSE SET AGAINST A WRITE-ONE-TO-CLEAR
task automatic test_w1c_race();
  tdesc_t d;
  configure(40'h00_0001_0000, 4, 40'h00_0002_0000, 4);
  hold_b = 1'b1;
  d = rand_valid_desc();
  d.irq = 1;
  post(d, 0);
  doorbell();
  while (b_queue.size() == 0) @(posedge clk);
  wait_cycles(b_latency_max + 2);
  apb_lock.get();
  @(posedge clk);
  apb_psel <= 1'b1;
  apb_penable <= 1'b0;
  apb_pwrite <= 1'b1;
  apb_pstrb <= 4'hF;
  apb_paddr <= APB_ADDR_W'(HDR_IRQ_STATUS);
  apb_pwdata <= 32'(HDR_IRQ_DONE_MASK);
  b_release_at = cycle + 1;
  @(posedge clk);
  apb_penable <= 1'b1;
  @(posedge clk);
  check(apb_pready && axi_fe_b_valid, "W1C transfer and B in the same cycle");
  apb_psel <= 1'b0;
  apb_penable <= 1'b0;
  apb_lock.put();
  hold_b = 1'b0;
  wait_jobs_done("w1c race");
  reg_expect(HDR_IRQ_STATUS, HDR_IRQ_DONE_MASK, "DONE set against its W1C stays set");
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_ALL_MASK);
endtask

// VALIDATION
task automatic test_validation();
  tdesc_t base;
  tdesc_t d;
  int unsigned want[$];
  tdesc_t cases[$];

  base = rand_valid_desc();
  base.opcode = 32'(HDR_OP_ATTEND);
  base.block_table = 40'h10_0000_0000;
  base.pool = 40'h20_0000_0000;
  base.query = 40'h30_0000_0000;
  base.output_addr = 40'h40_0000_0000;
  base.page_list_addr = 40'h50_0000_0000;
  base.page_list = 1;
  base.heads = 4;
  base.topk = 256;
  base.length = 131072;
  base.irq = 0;

  d = base;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.opcode = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_OPCODE);
  d = base;
  d.opcode = 3;
  d.heads = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_OPCODE);
  d = base;
  d.opcode = 15;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_OPCODE);
  d = base;
  d.heads = 0;
  d.topk = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_HEADS);
  d = base;
  d.heads = 5;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_HEADS);
  d = base;
  d.heads = 7;
  d.length = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_HEADS);
  d = base;
  d.topk = 0;
  d.length = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_TOPK);
  d = base;
  d.topk = 257;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_TOPK);
  d = base;
  d.topk = 511;
  d.pool = 3;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_TOPK);
  d = base;
  d.length = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_LENGTH);
  d = base;
  d.length = 131073;
  d.query = 8;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_LENGTH);
  d = base;
  d.length = 262143;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_LENGTH);
  d = base;
  d.block_table += 128;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ALIGN);
  d = base;
  d.pool += 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ALIGN);
  d = base;
  d.query += 64;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ALIGN);
  d = base;
  d.output_addr += 1;
  d.block_table = LIMIT - 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ALIGN);
  d = base;
  d.page_list_addr += 32;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ALIGN);
  d = base;
  d.page_list_addr += 32;
  d.page_list = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  // block table of 8192 entries ends exactly at the limit, then one beat past it
  d = base;
  d.block_table = LIMIT - 32768;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.block_table = LIMIT - 32512;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ADDRESS);
  d = base;
  d.length = 17;
  d.block_table = LIMIT - 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.query = LIMIT - 1024;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.query = LIMIT - 768;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ADDRESS);
  d = base;
  d.heads = 1;
  d.output_addr = LIMIT - 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.heads = 2;
  d.output_addr = LIMIT - 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ADDRESS);
  // 261 selected pages need 9 list beats, 576 bytes
  d = base;
  d.page_list_addr = LIMIT - 576;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.page_list_addr = LIMIT - 512;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ADDRESS);
  d = base;
  d.page_list_addr = LIMIT - 512;
  d.page_list = 0;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  // 40 pages with k = 100 select all 40, two list beats
  d = base;
  d.length = 640;
  d.topk = 100;
  d.page_list_addr = LIMIT - 128;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.length = 640;
  d.topk = 100;
  d.page_list_addr = LIMIT - 64;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ADDRESS);
  // appends ignore the attend fields and check their own block-table entry
  d = base;
  d.opcode = 32'(HDR_OP_APPEND);
  d.heads = 0;
  d.topk = 0;
  d.length = 0;
  d.query = 3;
  d.page_list_addr = 5;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.opcode = 32'(HDR_OP_APPEND);
  d.pool += 64;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ALIGN);
  d = base;
  d.opcode = 32'(HDR_OP_APPEND);
  d.append_page = 63;
  d.block_table = LIMIT - 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.opcode = 32'(HDR_OP_APPEND);
  d.append_page = 64;
  d.block_table = LIMIT - 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_BAD_ADDRESS);
  // selection bookkeeping at the full-select boundary
  d = base;
  d.length = 16 * 261;
  d.topk = 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.length = 16 * 261 + 1;
  d.topk = 256;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);
  d = base;
  d.length = 1;
  d.topk = 1;
  cases.push_back(d);
  want.push_back(HDR_STATUS_OK);

  configure(40'h00_4000_0040, 16, 40'h00_5000_0000, 16);
  reg_write(HDR_IRQ_ENABLE, HDR_IRQ_ERROR_MASK);
  foreach (cases[i]) begin
    check_eq(ref_status(cases[i]), want[i], $sformatf("testbench rule for case %0d", i));
    post_when_room(cases[i], 0);
  end
  wait_jobs_done("validation");
  reg_expect(HDR_IRQ_STATUS, HDR_IRQ_ERROR_MASK, "ERROR after rejected descriptors");
  check(irq, "irq for rejected descriptors");
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_ALL_MASK);
  reg_write(HDR_IRQ_ENABLE, 0);
endtask

// FOUR JOBS IN FLIGHT AND OUT-OF-ORDER DONES
task automatic test_in_flight();
  bit [31:0] status;
  int first;
  int first_records;
  configure(40'h00_0300_0000, 8, 40'h00_0400_0000, 8);
  hold_dones = 1'b1;
  first = dispatches;
  first_records = records_seen;
  for (int i = 0; i < 6; i++) post(rand_valid_desc(), random_done_status());
  doorbell();
  wait_dispatches(first + 4, "four in flight");
  wait_cycles(100);
  check_eq(dispatches - first, 4, "dispatch stops at four jobs");
  reg_read(HDR_STATUS, status);
  check_eq(field(status, HDR_STATUS_IN_FLIGHT_MASK, HDR_STATUS_IN_FLIGHT_SHIFT), 4,
           "IN_FLIGHT at four");
  check_eq(field(status, HDR_STATUS_BUSY_MASK, HDR_STATUS_BUSY_SHIFT), 1, "BUSY with jobs");
  reg_expect(HDR_DESC_HEAD, 4, "DESC_HEAD counts the four taken");
  check_eq(records_seen - first_records, 0, "no record before any done");
  // dones in reverse job order, across both ports
  foreach (done_list[i]) done_list[i].due = cycle + 10 * (done_list.size() - i);
  hold_dones = 1'b0;
  wait_jobs_done("reverse dones");
endtask

// RING WRAP, FULL RINGS
task automatic test_rings();
  int first_records;
  bit [31:0] data;

  // descriptor ring of five entries, completion ring of four, many laps
  configure(40'h00_0500_0000, 5, 40'h00_0600_0000, 4);
  for (int i = 0; i < 23; i++) post_when_room(rand_valid_desc(), random_done_status());
  wait_jobs_done("ring wrap");

  // full descriptor ring
  configure(40'h00_0700_0000, 4, 40'h00_0800_0000, 8);
  reg_write(HDR_CTRL, 0);
  for (int i = 0; i < 3; i++) post(rand_valid_desc(), 0);
  doorbell();
  reg_expect(HDR_DESC_TAIL, 3, "tail of a full ring");
  reg_write(HDR_DESC_TAIL, 4);
  reg_expect(HDR_DESC_TAIL, 3, "tail past the size ignored");
  expect_asleep("posted but disabled");
  reg_write(HDR_CTRL, HDR_CTRL_ENABLE_MASK);
  wait_jobs_done("full descriptor ring");

  // full completion ring: two records fit, dispatch waits for COMP_HEAD
  auto_consume = 1'b0;
  configure(40'h00_0900_0000, 8, 40'h00_0A00_0000, 3);
  first_records = records_seen;
  for (int i = 0; i < 4; i++) post(rand_valid_desc(), 0);
  doorbell();
  wait_cycles(400);
  check_eq(records_seen - first_records, 2, "records while the completion ring is full");
  reg_expect(HDR_COMP_TAIL, 2, "COMP_TAIL of a full ring");
  reg_read(HDR_STATUS, data);
  check_eq(field(data, HDR_STATUS_IN_FLIGHT_MASK, HDR_STATUS_IN_FLIGHT_SHIFT), 0,
           "nothing in flight while the ring is full");
  check_eq(field(data, HDR_STATUS_BUSY_MASK, HDR_STATUS_BUSY_SHIFT), 1,
           "descriptors held while the ring is full");
  sw_comp_head = 1;
  reg_write(HDR_COMP_HEAD, 1);
  wait_cycles(300);
  check_eq(records_seen - first_records, 3, "one slot freed, one more record");
  sw_comp_head = 0;
  reg_read(HDR_COMP_TAIL, data);
  sw_comp_head = data;
  reg_write(HDR_COMP_HEAD, data);
  wait_jobs_done("full completion ring");
  auto_consume = 1'b1;
endtask

// FATAL HALT ON A DESCRIPTOR READ ERROR
task automatic test_fatal_descriptor();
  tdesc_t d;
  bit [31:0] data;
  int held_index;
  int error_index;
  int first_records;

  configure(40'h00_0B00_0000, 8, 40'h00_0C00_0000, 8);
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_ALL_MASK);
  reg_write(HDR_IRQ_ENABLE, HDR_IRQ_FATAL_MASK);
  hold_dones = 1'b1;
  first_records = records_seen;
  for (int i = 0; i < 6; i++) post(rand_valid_desc(), random_done_status());
  held_index = 4;
  error_index = 5;
  read_error_at[desc_base+64*error_index] = 1'b1;
  doorbell();
  wait_dispatches(dispatches + 4, "jobs before the fatal read");
  wait_cycles(100);
  check(fatal_armed, "descriptor error delivered");
  reg_read(HDR_STATUS, data);
  check_eq(field(data, HDR_STATUS_HALTED_MASK, HDR_STATUS_HALTED_SHIFT), 0,
           "not halted while jobs run");
  reg_expect(HDR_CTRL, HDR_CTRL_ENABLE_MASK, "enable held while jobs run");
  check(!irq, "no FATAL before the jobs finish");
  hold_dones = 1'b0;
  wait_halted("descriptor error");
  check(irq, "irq on FATAL");
  reg_expect(HDR_CTRL, 0, "enable cleared by the halt");
  reg_read(HDR_IRQ_STATUS, data);
  check_eq(field(data, HDR_IRQ_FATAL_MASK, HDR_IRQ_FATAL_SHIFT), 1, "FATAL cause");
  reg_expect(HDR_FATAL_INFO, 32'(place(
             error_index, HDR_FATAL_INFO_INDEX_MASK, HDR_FATAL_INFO_INDEX_SHIFT)),
             "FATAL_INFO descriptor");
  reg_expect(HDR_DESC_HEAD, held_index, "DESC_HEAD at the first not taken");
  check_eq(records_seen - first_records, 4, "records of the jobs taken before the halt");
  expect_asleep("halted");
  read_error_at.delete();
  resume();
  reg_write(HDR_IRQ_ENABLE, 0);
  wait_jobs_done("after descriptor halt");
endtask

// FATAL HALT ON A COMPLETION WRITE ERROR
task automatic test_fatal_completion();
  bit [31:0] data;
  tdesc_t d;
  int first;
  int first_records;

  configure(40'h00_0D00_0000, 8, 40'h00_0E00_0000, 8);
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_ALL_MASK);
  hold_dones = 1'b1;
  first = dispatches;
  first_records = records_seen;
  for (int i = 0; i < 6; i++) begin
    d = rand_valid_desc();
    d.irq = 0;
    post(d, 0);
  end
  write_error_at[comp_base+64*0] = 1'b1;
  // a second failure during the drain must not replace the first
  write_error_at[comp_base+64*2] = 1'b1;
  doorbell();
  wait_dispatches(first + 4, "jobs before the failed record");
  foreach (done_list[i]) done_list[i].due = (i == 0) ? cycle : cycle + 300;
  hold_dones = 1'b0;
  wait_cycles(150);
  check(fatal_armed, "completion error delivered");
  reg_read(HDR_STATUS, data);
  check_eq(field(data, HDR_STATUS_HALTED_MASK, HDR_STATUS_HALTED_SHIFT), 0,
           "not halted while jobs run");
  wait_halted("completion error");
  reg_expect(HDR_FATAL_INFO, 32'(HDR_FATAL_INFO_COMPLETION_MASK), "FATAL_INFO completion slot 0");
  reg_expect(HDR_COMP_TAIL, 4, "failed slot counted in COMP_TAIL");
  reg_expect(HDR_DESC_HEAD, 4, "DESC_HEAD at the first not taken");
  reg_expect(HDR_IRQ_STATUS, HDR_IRQ_FATAL_MASK, "only FATAL set");
  check_eq(records_seen - first_records, 4, "records of the jobs in the table");
  resume();
  wait_jobs_done("after completion halt");
endtask

// ENABLE CLEARED WITH JOBS IN FLIGHT
task automatic test_disable();
  int first_records;
  int first;
  configure(40'h00_1300_0000, 16, 40'h00_1400_0000, 16);
  hold_dones = 1'b1;
  first = dispatches;
  first_records = records_seen;
  for (int i = 0; i < 9; i++) post(rand_valid_desc(), random_done_status());
  doorbell();
  wait_dispatches(first + 4, "jobs before disable");
  wait_cycles(50);
  reg_write(HDR_CTRL, 0);
  begin
    bit [31:0] data;
    bit error;
    apb_access(1'b1, HDR_COMP_SIZE, 5, 4'hF, data, error);
    check(error, "pslverr on a ring size write while busy");
    reg_expect(HDR_COMP_SIZE, 16, "ring size locked while busy");
  end
  hold_dones = 1'b0;
  wait_cycles(400);
  check_eq(records_seen - first_records, 6, "taken and fetched jobs finish after disable");
  reg_expect(HDR_DESC_HEAD, 6, "DESC_HEAD after disable");
  expect_asleep("disabled with descriptors posted");
  reg_write(HDR_CTRL, HDR_CTRL_ENABLE_MASK);
  wait_jobs_done("after enable");
endtask

// CLOCK ENABLES
task automatic test_clock_enables();
  tdesc_t d;
  int reads;
  expect_asleep("idle");

  // a doorbell on an empty ring wakes nothing
  configure(40'h00_1500_0000, 8, 40'h00_1600_0000, 8);
  reads = reads_accepted;
  doorbell();
  expect_asleep("empty ring");
  check_eq(reads_accepted, reads, "no read for an empty ring");

  // engine busy alone holds the enables after the last record
  configure(40'h00_0F00_0000, 8, 40'h00_1000_0000, 8);
  post(rand_valid_desc(), 0);
  doorbell();
  while (fe_top_clock_enable != '1) @(posedge clk);
  busy_extra = 1'b1;
  wait_jobs_done("job under engine busy");
  wait_cycles(20);
  check(fe_top_clock_enable == '1, "enables follow engine busy");
  reg_expect(HDR_STATUS, 0, "awake while the engine is busy");
  busy_extra = 1'b0;
  expect_asleep("engine idle");

  // a doorbell timed against the previous job's completion write
  b_latency_max = 6;
  for (int delay = 0; delay < 24; delay += 2) begin
    longint unsigned mark;
    d = rand_valid_desc();
    post(d, 0);
    doorbell();
    mark = last_record_cycle;
    while (last_record_cycle == mark) @(posedge clk);
    wait_cycles(delay);
    post(rand_valid_desc(), 0);
    doorbell();
    wait_jobs_done($sformatf("doorbell %0d cycles after a record", delay));
    wait_cycles($urandom_range(8));
  end
  b_latency_max = 10;
  expect_asleep("after doorbell sweep");
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset_mid_traffic();
  configure(40'h00_1100_0000, 8, 40'h00_1200_0000, 8);
  for (int i = 0; i < 7; i++) post(rand_valid_desc(), random_done_status());
  doorbell();
  wait_dispatches(dispatches + 2, "traffic before reset");
  apply_reset();
  reg_expect(HDR_ID, HDR_ID_VALUE, "read in the first cycle after reset");
  reg_expect(HDR_STATUS, HDR_STATUS_ASLEEP_MASK, "STATUS after reset");
  reg_expect(HDR_DESC_HEAD, 0, "DESC_HEAD after reset");
  reg_expect(HDR_CTRL, 0, "CTRL after reset");
  configure(40'h00_1100_0000, 8, 40'h00_1200_0000, 8);
  for (int i = 0; i < 5; i++) post(rand_valid_desc(), random_done_status());
  doorbell();
  wait_jobs_done("after reset");
endtask

// RANDOM MIX
task automatic test_random(input int count);
  int unsigned dsize;
  int unsigned csize;
  dsize = $urandom_range(9, 2);
  csize = $urandom_range(9, 2);
  configure(rand_addr(64) % (LIMIT - 64 * 16), dsize, rand_addr(64) % (LIMIT - 64 * 16), csize);
  reg_write(HDR_IRQ_ENABLE, HDR_IRQ_ALL_MASK);
  err_event_pct = 3;
  for (int i = 0; i < count; i++) begin
    rd_ready_pct = $urandom_range(100, 20);
    wr_ready_pct = $urandom_range(100, 20);
    dispatch_pct = $urandom_range(100, 20);
    beat_pct = $urandom_range(100, 30);
    done_delay_max = $urandom_range(80, 1);
    post_when_room($urandom_range(1) ? rand_valid_desc() : rand_any_desc(), random_done_status());
    if ($urandom_range(7) == 0) wait_cycles($urandom_range(60));
    if ($urandom_range(5) == 0) reg_write(HDR_ERR_INFO, $urandom());
    if (i % 50 == 49) begin
      stop_random_errors();
      expect_err_regs($sformatf("random, after %0d jobs", i + 1));
      err_event_pct = 3;
    end
  end
  wait_jobs_done("random", 50000);
  stop_random_errors();
  expect_err_regs("after random jobs");
  check(err_events > 0 && err_clears_met > 1, $sformatf(
        "random error events %0d, clears meeting an event %0d", err_events, err_clears_met));
  reg_write(HDR_IRQ_STATUS, HDR_IRQ_ALL_MASK);
  reg_write(HDR_IRQ_ENABLE, 0);
  expect_asleep("after random jobs");
endtask

// SEQUENCE
initial begin
  test_reset_access();
  test_header_codes();
  test_registers();
  test_counters();
  test_basic();
  test_error_capture();
  test_w1c_race();
  test_validation();
  test_in_flight();
  test_rings();
  test_fatal_descriptor();
  test_fatal_completion();
  test_disable();
  test_clock_enables();
  test_reset_mid_traffic();
  test_random(300);
  wait_cycles(20);
  expect_err_regs("end of test");
  $display("test-frontend: %0d passed, %0d failed", passed, failed);
  if (failed != 0) $error("test-frontend failed");
  $finish;
end
