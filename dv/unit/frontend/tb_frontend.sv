// Unit testbench of the front end, playing the AXI engine, walker and output unit.
`timescale 1ns / 1ps

module tb_frontend;
  import shr_pkg::*;

  // Register map, descriptor and record layout as the software header gives them.
  `include "shr_attn_regs.svh"

  localparam int unsigned WATCHDOG = 200000;
  localparam longint unsigned LIMIT = 64'd1 << 40;

  int   passed = 0;
  int   failed = 0;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("MISMATCH: cycle watchdog expired at %0d", cycle);
      $display("test-frontend: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // DUT PORTS
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [APB_DATA_W/8-1:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic fe_axi_rd_valid;
  logic axi_fe_rd_ready = 1'b0;
  rd_req_t fe_axi_rd_req;
  logic axi_fe_beat_valid = 1'b0;
  logic fe_axi_beat_ready;
  stream_t axi_fe_beat = '0;
  logic fe_axi_wr_valid;
  logic axi_fe_wr_ready = 1'b0;
  wr_beat_t fe_axi_wr;
  logic axi_fe_b_valid = 1'b0;
  resp_t axi_fe_b_resp = RESP_OKAY;
  err_capture_t axi_fe_err = '0;
  logic axi_fe_busy = 1'b0;
  logic axi_fe_read_beat = 1'b0;
  logic fe_walker_dispatch_valid;
  logic walker_fe_dispatch_ready = 1'b0;
  job_t fe_walker_dispatch_job;
  job_params_t [JOBS-1:0] fe_all_job_params;
  logic walker_fe_done_valid = 1'b0;
  done_t walker_fe_done = '0;
  logic output_fe_done_valid = 1'b0;
  done_t output_fe_done = '0;
  logic walker_fe_pass1 = 1'b0;
  logic walker_fe_pass2 = 1'b0;
  logic [GATED_UNITS-1:0] fe_top_clock_enable;

  shr_frontend dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .fe_axi_rd_valid         (fe_axi_rd_valid),
      .axi_fe_rd_ready         (axi_fe_rd_ready),
      .fe_axi_rd_req           (fe_axi_rd_req),
      .axi_fe_beat_valid       (axi_fe_beat_valid),
      .fe_axi_beat_ready       (fe_axi_beat_ready),
      .axi_fe_beat             (axi_fe_beat),
      .fe_axi_wr_valid         (fe_axi_wr_valid),
      .axi_fe_wr_ready         (axi_fe_wr_ready),
      .fe_axi_wr               (fe_axi_wr),
      .axi_fe_b_valid          (axi_fe_b_valid),
      .axi_fe_b_resp           (axi_fe_b_resp),
      .axi_fe_err              (axi_fe_err),
      .axi_fe_busy             (axi_fe_busy),
      .axi_fe_read_beat        (axi_fe_read_beat),
      .fe_walker_dispatch_valid(fe_walker_dispatch_valid),
      .walker_fe_dispatch_ready(walker_fe_dispatch_ready),
      .fe_walker_dispatch_job  (fe_walker_dispatch_job),
      .fe_all_job_params       (fe_all_job_params),
      .walker_fe_done_valid    (walker_fe_done_valid),
      .walker_fe_done          (walker_fe_done),
      .output_fe_done_valid    (output_fe_done_valid),
      .output_fe_done          (output_fe_done),
      .walker_fe_pass1         (walker_fe_pass1),
      .walker_fe_pass2         (walker_fe_pass2),
      .fe_top_clock_enable     (fe_top_clock_enable)
  );

  // RESULTS
  function automatic void fail(input string message);
    failed++;
    $display("MISMATCH @%0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (condition) passed++;
    else fail(message);
  endfunction

  function automatic void check_eq(input longint unsigned got, input longint unsigned want,
                                   input string message);
    if (got == want) passed++;
    else fail($sformatf("%s: got 0x%0h, want 0x%0h", message, got, want));
  endfunction

  function automatic longint unsigned field(
      input longint unsigned value, input longint unsigned mask, input longint unsigned shift);
    return (value & mask) >> shift;
  endfunction

  function automatic longint unsigned place(
      input longint unsigned value, input longint unsigned mask, input longint unsigned shift);
    return (value << shift) & mask;
  endfunction

  // DESCRIPTORS
  typedef struct {
    int unsigned opcode;
    bit page_list;
    bit irq;
    int unsigned cookie;
    int unsigned heads;
    int unsigned topk;
    int unsigned length;
    longint unsigned block_table;
    longint unsigned pool;
    longint unsigned query;
    longint unsigned output_addr;
    longint unsigned page_list_addr;
    int unsigned append_page;
    int unsigned append_slot;
  } tdesc_t;

  typedef struct {
    tdesc_t desc;
    int unsigned index;
    int unsigned status;  // validation, then the status the job ends with
    int unsigned pages;
    bit runs;
  } tb_job_t;

  function automatic bit [511:0] desc_beat(input tdesc_t d);
    bit [15:0][31:0] words;
    words = '0;
    words[HDR_DESC_W_CONTROL] =
        32'(place(d.opcode, HDR_DESC_OPCODE_MASK, HDR_DESC_OPCODE_SHIFT) |
            place(d.page_list, HDR_DESC_PAGE_LIST_MASK, HDR_DESC_PAGE_LIST_SHIFT) |
            place(d.irq, HDR_DESC_IRQ_MASK, HDR_DESC_IRQ_SHIFT));
    words[HDR_DESC_W_COOKIE] = d.cookie;
    words[HDR_DESC_W_SHAPE] = 32'(place(d.heads, HDR_DESC_HEADS_MASK, HDR_DESC_HEADS_SHIFT) |
                                  place(d.topk, HDR_DESC_TOPK_MASK, HDR_DESC_TOPK_SHIFT));
    words[HDR_DESC_W_LENGTH] = 32'(place(d.length, HDR_DESC_LENGTH_MASK, HDR_DESC_LENGTH_SHIFT));
    words[HDR_DESC_W_BLOCK_TABLE_LO] = d.block_table[31:0];
    words[HDR_DESC_W_BLOCK_TABLE_HI] = 32'(d.block_table >> 32) & 32'(HDR_DESC_ADDR_HI_MASK);
    words[HDR_DESC_W_POOL_LO] = d.pool[31:0];
    words[HDR_DESC_W_POOL_HI] = 32'(d.pool >> 32) & 32'(HDR_DESC_ADDR_HI_MASK);
    words[HDR_DESC_W_QUERY_LO] = d.query[31:0];
    words[HDR_DESC_W_QUERY_HI] = 32'(d.query >> 32) & 32'(HDR_DESC_ADDR_HI_MASK);
    words[HDR_DESC_W_OUTPUT_LO] = d.output_addr[31:0];
    words[HDR_DESC_W_OUTPUT_HI] = 32'(d.output_addr >> 32) & 32'(HDR_DESC_ADDR_HI_MASK);
    words[HDR_DESC_W_PAGE_LIST_LO] = d.page_list_addr[31:0];
    words[HDR_DESC_W_PAGE_LIST_HI] = 32'(d.page_list_addr >> 32) & 32'(HDR_DESC_ADDR_HI_MASK);
    words[HDR_DESC_W_APPEND] =
        32'(place(d.append_page, HDR_DESC_APPEND_PAGE_MASK, HDR_DESC_APPEND_PAGE_SHIFT) |
            place(d.append_slot, HDR_DESC_APPEND_SLOT_MASK, HDR_DESC_APPEND_SLOT_SHIFT));
    // reserved bits carry noise
    words[HDR_DESC_W_CONTROL] |= 32'hF000_FC00 & $urandom();
    words[15] = $urandom();
    return words;
  endfunction

  function automatic longint unsigned ceil_div(input longint unsigned a, input longint unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint unsigned selected_pages(input tdesc_t d);
    longint unsigned n;
    n = ceil_div(d.length, HDR_PAGE_TOKENS);
    return (n < d.topk + HDR_FORCED_PAGES) ? n : d.topk + HDR_FORCED_PAGES;
  endfunction

  // Validation rules in the order the interface specification lists them.
  function automatic int unsigned ref_status(input tdesc_t d);
    bit attend;
    longint unsigned n;
    attend = d.opcode == HDR_OP_ATTEND;
    if (!attend && d.opcode != HDR_OP_APPEND) return 32'(HDR_STATUS_BAD_OPCODE);
    if (attend) begin
      if (d.heads < 1 || d.heads > HDR_MAX_HEADS) return 32'(HDR_STATUS_BAD_HEADS);
      if (d.topk < 1 || d.topk > HDR_MAX_TOPK) return 32'(HDR_STATUS_BAD_TOPK);
      if (d.length < 1 || d.length > HDR_MAX_LENGTH) return 32'(HDR_STATUS_BAD_LENGTH);
    end
    if (d.block_table % HDR_BLOCK_TABLE_ALIGN != 0 || d.pool % HDR_POOL_ALIGN != 0)
      return 32'(HDR_STATUS_BAD_ALIGN);
    if (attend && (d.query % HDR_QUERY_ALIGN != 0 || d.output_addr % HDR_OUTPUT_ALIGN != 0 ||
                   (d.page_list && d.page_list_addr % HDR_PAGE_LIST_ALIGN != 0)))
      return 32'(HDR_STATUS_BAD_ALIGN);
    if (attend) begin
      n = ceil_div(d.length, HDR_PAGE_TOKENS);
      if (d.block_table + 4 * n > LIMIT) return 32'(HDR_STATUS_BAD_ADDRESS);
      if (d.query + 256 * d.heads > LIMIT) return 32'(HDR_STATUS_BAD_ADDRESS);
      if (d.output_addr + 256 * d.heads > LIMIT) return 32'(HDR_STATUS_BAD_ADDRESS);
      if (d.page_list && d.page_list_addr + 64 * ceil_div(selected_pages(d), 32) > LIMIT)
        return 32'(HDR_STATUS_BAD_ADDRESS);
    end else begin
      if (d.block_table + 4 * (longint'(d.append_page) + 1) > LIMIT)
        return 32'(HDR_STATUS_BAD_ADDRESS);
    end
    return 32'(HDR_STATUS_OK);
  endfunction

  function automatic void check_params(input job_params_t got, input tdesc_t d, input string what);
    longint unsigned n;
    check_eq(got.opcode, d.opcode, {what, " opcode"});
    check_eq(got.block_table, d.block_table, {what, " block table"});
    check_eq(got.pool, d.pool, {what, " pool"});
    if (d.opcode == HDR_OP_APPEND) begin
      check_eq(got.append_page, d.append_page, {what, " append page"});
      check_eq(got.append_slot, d.append_slot, {what, " append slot"});
      return;
    end
    n = ceil_div(d.length, HDR_PAGE_TOKENS);
    check_eq(got.page_list, d.page_list, {what, " page list flag"});
    check_eq(got.heads, d.heads, {what, " heads"});
    check_eq(got.topk, d.topk, {what, " topk"});
    check_eq(got.length, d.length, {what, " length"});
    check_eq(got.pages, n, {what, " pages"});
    check_eq(got.last_tokens, d.length - 16 * (n - 1), {what, " last tokens"});
    check_eq(got.full_select, n <= d.topk + 5, {what, " full select"});
    check_eq(got.query, d.query, {what, " query"});
    check_eq(got.output_addr, d.output_addr, {what, " output"});
    check_eq(got.page_list_addr, d.page_list_addr, {what, " page list"});
  endfunction

  function automatic longint unsigned rand_addr(input int unsigned align);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    value = value % LIMIT;
    if ($urandom_range(3) == 0) value = LIMIT - 64'($urandom_range(65536));
    return value - value % align;
  endfunction

  function automatic tdesc_t rand_valid_desc();
    tdesc_t d;
    d.opcode = $urandom_range(3) == 0 ? 32'(HDR_OP_APPEND) : 32'(HDR_OP_ATTEND);
    d.page_list = $urandom_range(1);
    d.irq = $urandom_range(1);
    d.cookie = $urandom();
    d.heads = $urandom_range(4, 1);
    d.topk = $urandom_range(256, 1);
    d.length = $urandom_range(3) == 0 ? $urandom_range(131072, 1) : $urandom_range(5000, 1);
    d.append_page = $urandom_range(8191);
    d.append_slot = $urandom_range(15);
    d.block_table = rand_addr(256) % (LIMIT / 2);
    d.pool = rand_addr(512);
    d.query = rand_addr(256) % (LIMIT / 2);
    d.output_addr = rand_addr(256) % (LIMIT / 2);
    d.page_list_addr = rand_addr(64) % (LIMIT / 2);
    return d;
  endfunction

  // Any field in its full width, so a share fails validation.
  function automatic tdesc_t rand_any_desc();
    tdesc_t d;
    d = rand_valid_desc();
    case ($urandom_range(
        9
    ))
      0: d.opcode = $urandom_range(15);
      1: d.heads = $urandom_range(7);
      2: d.topk = $urandom_range(511);
      3: d.length = $urandom_range(262143);
      4: d.block_table = rand_addr(1);
      5: d.pool = rand_addr(1);
      6: d.query = rand_addr(1);
      7: d.page_list_addr = rand_addr(1);
      8: d.block_table = LIMIT - 64'($urandom_range(40000));
      default: ;
    endcase
    return d;
  endfunction

  // MEMORY AND SOFTWARE VIEW
  bit [511:0] memory[longint unsigned];
  bit read_error_at[longint unsigned];
  bit write_error_at[longint unsigned];
  longint unsigned desc_base;
  int unsigned desc_size;
  longint unsigned comp_base;
  int unsigned comp_size;
  int unsigned sw_tail;  // next descriptor index software posts
  int unsigned sw_comp_head;
  int unsigned model_comp_tail;  // slot of the next B
  int unsigned record_slot;  // slot of the next record write
  int unsigned expect_fetch;  // next descriptor index the block reads

  // JOBS IN POSTING ORDER
  tb_job_t jobs[int];
  int posted = 0;  // jobs posted since reset
  int dispatched_seq[$];  // valid jobs in order, waiting for dispatch
  int records_seen = 0;  // records written since reset
  int b_seen = 0;
  int dispatches = 0;
  bit [JOBS-1:0] active_tag = '0;
  int active_seq[JOBS];

  // TEST KNOBS
  int rd_ready_pct = 70;
  int beat_pct = 80;
  int wr_ready_pct = 70;
  int dispatch_pct = 70;
  int read_latency_max = 12;
  int b_latency_max = 10;
  int done_delay_min = 1;
  int done_delay_max = 40;
  int done_status_pct = 20;  // jobs that end with an error status
  bit hold_dones = 1'b0;
  bit hold_b = 1'b0;
  bit auto_consume = 1'b1;
  longint unsigned fatal_cycle = 0;
  bit fatal_armed = 1'b0;

  // APB MANAGER
  semaphore apb_lock = new(1);
  semaphore consume_lock = new(1);
  int apb_waits;

  task automatic apb_access(input bit write, input longint unsigned offset, input bit [31:0] data,
                            input bit [3:0] strobe, output bit [31:0] read_data, output bit error);
    apb_lock.get();
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= APB_ADDR_W'(offset);
    apb_pwdata <= write ? data : 32'($urandom());
    apb_pstrb <= write ? strobe : 4'd0;
    apb_pprot <= 3'($urandom());
    @(posedge clk);
    apb_penable <= 1'b1;
    apb_waits = 0;
    do begin
      @(posedge clk);
      if (!apb_pready) apb_waits++;
    end while (!apb_pready);
    read_data = apb_prdata;
    error = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    if (rst_n) check_eq(apb_waits, 0, $sformatf("wait states at offset 0x%0h", offset));
    apb_lock.put();
  endtask

  task automatic reg_write(input longint unsigned offset, input bit [31:0] data);
    bit [31:0] unused;
    bit error;
    apb_access(1'b1, offset, data, 4'hF, unused, error);
    check(!error, $sformatf("pslverr on write to 0x%0h", offset));
  endtask

  task automatic reg_read(input longint unsigned offset, output bit [31:0] data);
    bit error;
    apb_access(1'b0, offset, 32'd0, 4'h0, data, error);
    check(!error, $sformatf("pslverr on read of 0x%0h", offset));
  endtask

  task automatic reg_expect(input longint unsigned offset, input bit [31:0] want,
                            input string what);
    bit [31:0] data;
    reg_read(offset, data);
    check_eq(data, want, what);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // AXI READ MODEL
  typedef struct {
    longint unsigned addr;
    longint unsigned due;
  } pending_read_t;

  pending_read_t read_queue[$];
  logic [2:0] enable_history = '0;  // AXI engine enable, last three cycles
  bit request_was_pending = 1'b0;
  int reads_accepted = 0;

  always @(posedge clk) begin
    enable_history <= {enable_history[1:0], fe_top_clock_enable[UNIT_AXI]};
    if (rst_n) begin
      // request
      if (fe_axi_rd_valid && axi_fe_rd_ready) begin
        longint unsigned want;
        want = desc_base + 64 * expect_fetch;
        check_eq(fe_axi_rd_req.addr, want, "descriptor read address");
        check_eq(fe_axi_rd_req.len, 0, "descriptor read length");
        check_eq(fe_axi_rd_req.tag.cls, CLASS_DESC, "descriptor read class");
        check(enable_history[1:0] == 2'b11, "read issued within two cycles of the enables");
        if (fatal_armed && !request_was_pending && cycle > fatal_cycle + 1)
          fail("descriptor read issued after a fatal error");
        expect_fetch = (expect_fetch + 1 == desc_size) ? 0 : expect_fetch + 1;
        read_queue.push_back('{addr: fe_axi_rd_req.addr,
                             due: cycle + 64'($urandom_range(read_latency_max, 1))});
        reads_accepted++;
      end
      request_was_pending <= fe_axi_rd_valid && !axi_fe_rd_ready;
      axi_fe_rd_ready <= fe_top_clock_enable[UNIT_AXI] && $urandom_range(99) < rd_ready_pct;

      // beats, the head of the queue is the one presented
      begin
        bit accepted;
        accepted = axi_fe_beat_valid && fe_axi_beat_ready;
        if (accepted) void'(read_queue.pop_front());
        if (!axi_fe_beat_valid || accepted) begin
          if (read_queue.size() > 0 && read_queue[0].due <= cycle &&
              fe_top_clock_enable[UNIT_AXI] && $urandom_range(
                  99
              ) < beat_pct) begin
            stream_t beat;
            beat = '0;
            beat.tag.cls = CLASS_DESC;
            beat.data = memory.exists(read_queue[0].addr) ? memory[read_queue[0].addr] : '0;
            beat.error = read_error_at.exists(read_queue[0].addr);
            beat.status = beat.error ? STATUS_READ_SLVERR : STATUS_OK;
            axi_fe_beat <= beat;
            axi_fe_beat_valid <= 1'b1;
            if (beat.error && !fatal_armed) begin
              fatal_armed = 1'b1;
              fatal_cycle = cycle + 1;
            end
          end else begin
            axi_fe_beat_valid <= 1'b0;
          end
        end
      end
    end else begin
      read_queue.delete();
      axi_fe_beat_valid <= 1'b0;
      axi_fe_rd_ready <= 1'b0;
      request_was_pending <= 1'b0;
    end
  end

  // COMPLETION WRITE MODEL
  typedef struct {
    longint unsigned due;
    resp_t resp;
  } pending_b_t;

  pending_b_t b_queue[$];
  longint unsigned b_release_at = 0;  // a B to send in this cycle even while held
  bit [31:0] last_record_cookie;
  longint unsigned last_record_cycle = 0;

  function automatic bit slot_unread(input int unsigned slot);
    int unsigned distance;
    distance = (model_comp_tail + comp_size - sw_comp_head) % comp_size;
    return ((slot + comp_size - sw_comp_head) % comp_size) < distance;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (fe_axi_wr_valid && axi_fe_wr_ready) begin
        bit [15:0][31:0] words;
        tb_job_t job;
        longint unsigned addr;
        addr  = comp_base + 64 * record_slot;
        words = fe_axi_wr.data;
        check_eq(fe_axi_wr.addr, addr, "completion address");
        check_eq(fe_axi_wr.len, 0, "completion length");
        check(fe_axi_wr.last, "completion last");
        check(!slot_unread(record_slot), "completion written over an unread record");
        if (!jobs.exists(records_seen)) begin
          fail($sformatf("completion record with no job (record %0d)", records_seen));
        end else begin
          job = jobs[records_seen];
          check_eq(words[HDR_COMP_W_COOKIE], job.desc.cookie, $sformatf(
                   "record %0d cookie", records_seen));
          check_eq(field(words[HDR_COMP_W_STATUS], HDR_COMP_STATUS_MASK, HDR_COMP_STATUS_SHIFT),
                   job.status, $sformatf("record %0d status", records_seen));
          check_eq(field(words[HDR_COMP_W_STATUS], HDR_COMP_OPCODE_MASK, HDR_COMP_OPCODE_SHIFT),
                   job.desc.opcode, $sformatf("record %0d opcode", records_seen));
          check_eq(field(
                   words[HDR_COMP_W_STATUS], HDR_COMP_DESC_INDEX_MASK, HDR_COMP_DESC_INDEX_SHIFT),
                   job.index, $sformatf("record %0d descriptor index", records_seen));
          check_eq(fe_axi_wr.job, records_seen % JOBS, $sformatf("record %0d job tag", records_seen
                   ));
          check_eq(field(words[HDR_COMP_W_PAGES], HDR_COMP_PAGES_MASK, HDR_COMP_PAGES_SHIFT),
                   (job.status == 0 && job.desc.opcode == HDR_OP_ATTEND) ? selected_pages(job.desc
                   ) : 0, $sformatf("record %0d pages", records_seen));
          for (int w = 3; w < 16; w++) check_eq(words[w], 0, "record reserved word");
          check_eq(
              words[HDR_COMP_W_STATUS] & ~(HDR_COMP_STATUS_MASK | HDR_COMP_OPCODE_MASK |
                                                HDR_COMP_DESC_INDEX_MASK),
              0, "record word 1 reserved bits");
          if (active_tag[records_seen%JOBS] && active_seq[records_seen%JOBS] == records_seen)
            active_tag[records_seen%JOBS] <= 1'b0;
          last_record_cookie = job.desc.cookie;
        end
        b_queue.push_back('{due: cycle + 64'($urandom_range(b_latency_max, 1)),
                          resp: write_error_at.exists(addr) ? RESP_SLVERR : RESP_OKAY});
        if (write_error_at.exists(addr)) write_error_at.delete(addr);
        record_slot = (record_slot + 1 == comp_size) ? 0 : record_slot + 1;
        records_seen++;
        last_record_cycle = cycle;
      end
      axi_fe_wr_ready <= fe_top_clock_enable[UNIT_AXI] && $urandom_range(99) < wr_ready_pct;

      axi_fe_b_valid  <= 1'b0;
      if (b_queue.size() > 0 && b_queue[0].due <= cycle && fe_top_clock_enable[UNIT_AXI] &&
          (!hold_b || b_release_at == cycle)) begin
        pending_b_t b;
        b = b_queue.pop_front();
        axi_fe_b_valid <= 1'b1;
        axi_fe_b_resp  <= b.resp;
        if (b.resp != RESP_OKAY && !fatal_armed) begin
          fatal_armed = 1'b1;
          fatal_cycle = cycle + 1;
        end
        model_comp_tail = (model_comp_tail + 1 == comp_size) ? 0 : model_comp_tail + 1;
        b_seen++;
      end
    end else begin
      b_queue.delete();
      axi_fe_b_valid  <= 1'b0;
      axi_fe_wr_ready <= 1'b0;
    end
  end

  // AXI ENGINE BUSY AND GATING
  bit busy_extra = 1'b0;  // drives busy alone in the clock-enable test

  always @(posedge clk) begin
    if (rst_n) begin
      axi_fe_busy <= read_queue.size() > 0 || b_queue.size() > 0 || busy_extra ||
          (fe_axi_rd_valid && axi_fe_rd_ready) || (fe_axi_wr_valid && axi_fe_wr_ready);
      if (!fe_top_clock_enable[UNIT_AXI] &&
          (read_queue.size() > 0 || b_queue.size() > 0 || axi_fe_beat_valid))
        fail("AXI engine gated with a transaction outstanding");
      if (!fe_top_clock_enable[UNIT_WALKER] && fe_walker_dispatch_valid)
        fail("dispatch offered while the walker is gated");
      if (fe_top_clock_enable != '0 && fe_top_clock_enable != '1) fail("unit clock enables differ");
    end else begin
      axi_fe_busy <= 1'b0;
    end
  end

  // ERROR EVENTS AND CAPTURE MODEL
  // The engine raises an event only in a cycle after its busy was high, which
  // is when its clock runs. The model keeps an event when nothing is held, and
  // an accepted ERR_INFO write clears it unless an event arrives in the same
  // cycle.
  err_capture_t err_model = '0;
  int err_events = 0;
  int err_clears_met = 0;  // ERR_INFO writes that met an event in their cycle
  int err_event_pct = 0;  // random events while busy, 0 for directed tests

  function automatic err_capture_t random_err_event();
    err_capture_t event_;
    event_.valid = 1'b1;
    event_.write = 1'($urandom());
    event_.resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    event_.job = event_.write ? '0 : job_t'($urandom());
    event_.source = 4'($urandom_range(event_.write ? 3 : 9));
    event_.addr = {8'($urandom()), 32'($urandom())};
    return event_;
  endfunction

  // Fields without valid are driven with noise, which the front end must ignore.
  function automatic err_capture_t idle_err_event();
    err_capture_t event_;
    event_ = random_err_event();
    event_.valid = 1'b0;
    return event_;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      err_model <= '0;
    end else begin
      bit clear;
      clear = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
          apb_paddr == APB_ADDR_W'(HDR_ERR_INFO);
      if (axi_fe_err.valid) begin
        err_events++;
        if (clear) err_clears_met++;
      end
      if (axi_fe_err.valid && (!err_model.valid || clear)) err_model <= axi_fe_err;
      else if (clear) err_model.valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (err_event_pct != 0) begin
      if (rst_n && axi_fe_busy && $urandom_range(99) < err_event_pct)
        axi_fe_err <= random_err_event();
      else axi_fe_err <= idle_err_event();
    end
  end

  task automatic stop_random_errors();
    err_event_pct = 0;
    @(posedge clk);
    axi_fe_err <= idle_err_event();
  endtask

  // WALKER AND OUTPUT UNIT
  typedef struct {
    longint unsigned due;
    job_t tag;
    status_t status;
    bit attend;
  } pending_done_t;

  pending_done_t done_list[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fe_walker_dispatch_valid && walker_fe_dispatch_ready) begin
        if (dispatched_seq.size() == 0) begin
          fail("dispatch with no valid job expected");
        end else begin
          int seq;
          tb_job_t job;
          seq = dispatched_seq.pop_front();
          job = jobs[seq];
          check_eq(fe_walker_dispatch_job, seq % JOBS, $sformatf("job %0d tag", seq));
          check_params(fe_all_job_params[fe_walker_dispatch_job], job.desc, $sformatf("job %0d", seq
                       ));
          active_tag[seq%JOBS] <= 1'b1;
          active_seq[seq%JOBS] = seq;
          done_list.push_back('{due: cycle + 64'($urandom_range(done_delay_max, done_delay_min)),
                              tag: job_t'(seq % JOBS), status: status_t'(job.status),
                              attend: job.desc.opcode == HDR_OP_ATTEND});
          dispatches++;
        end
      end
      walker_fe_dispatch_ready <= fe_top_clock_enable[UNIT_WALKER] && $urandom_range(
          99
      ) < dispatch_pct;

      // at most one done a cycle on each port, in any job order
      walker_fe_done_valid <= 1'b0;
      output_fe_done_valid <= 1'b0;
      if (!hold_dones) begin
        bit walker_used;
        bit output_used;
        walker_used = 1'b0;
        output_used = 1'b0;
        for (int i = 0; i < done_list.size(); i++) begin
          if (done_list[i].due <= cycle) begin
            if (done_list[i].attend && !output_used) begin
              output_fe_done_valid <= 1'b1;
              output_fe_done <= '{job: done_list[i].tag, status: done_list[i].status};
              output_used = 1'b1;
              done_list.delete(i);
              i--;
            end else if (!done_list[i].attend && !walker_used) begin
              walker_fe_done_valid <= 1'b1;
              walker_fe_done <= '{job: done_list[i].tag, status: done_list[i].status};
              walker_used = 1'b1;
              done_list.delete(i);
              i--;
            end
          end
        end
      end
    end else begin
      done_list.delete();
      walker_fe_dispatch_ready <= 1'b0;
      walker_fe_done_valid <= 1'b0;
      output_fe_done_valid <= 1'b0;
    end
  end

  // Job fields must hold from dispatch until the record is written.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int tag = 0; tag < JOBS; tag++) begin
        if (active_tag[tag]) begin
          job_params_t got;
          got = fe_all_job_params[tag];
          if (got.block_table !== jobs[active_seq[tag]].desc.block_table ||
              got.pool !== jobs[active_seq[tag]].desc.pool ||
              got.opcode !== opcode_e'(jobs[active_seq[tag]].desc.opcode))
            fail($sformatf("job %0d fields changed before its record", active_seq[tag]));
        end
      end
    end
  end

  // SOFTWARE
  task automatic post(input tdesc_t d, input int unsigned done_status = 0);
    tb_job_t job;
    longint unsigned addr;
    addr = desc_base + 64 * sw_tail;
    memory[addr] = desc_beat(d);
    job.desc = d;
    job.index = sw_tail;
    job.status = ref_status(d);
    job.runs = job.status == 0;
    if (job.runs) job.status = done_status;
    job.pages = 0;
    jobs[posted] = job;
    if (job.runs) dispatched_seq.push_back(posted);
    posted++;
    sw_tail = (sw_tail + 1 == desc_size) ? 0 : sw_tail + 1;
  endtask

  function automatic int unsigned random_done_status();
    if ($urandom_range(99) >= done_status_pct) return 0;
    case ($urandom_range(
        3
    ))
      0: return 32'(HDR_STATUS_READ_SLVERR) + $urandom_range(9, 1);
      1: return 32'(HDR_STATUS_READ_DECERR) + $urandom_range(9, 1);
      2: return 32'(HDR_STATUS_WRITE_SLVERR) + $urandom_range(3, 1);
      default: return 32'(HDR_STATUS_ADDRESS_FAULT);
    endcase
  endfunction

  task automatic doorbell();
    reg_write(HDR_DESC_TAIL, sw_tail);
  endtask

  task automatic configure(input longint unsigned dbase, input int unsigned dsize,
                           input longint unsigned cbase, input int unsigned csize);
    consume_lock.get();
    reg_write(HDR_CTRL, 0);
    desc_base = dbase;
    desc_size = dsize;
    comp_base = cbase;
    comp_size = csize;
    reg_write(HDR_DESC_BASE_LO, dbase[31:0]);
    reg_write(HDR_DESC_BASE_HI, 32'(dbase >> 32));
    reg_write(HDR_DESC_SIZE, dsize);
    reg_write(HDR_COMP_BASE_LO, cbase[31:0]);
    reg_write(HDR_COMP_BASE_HI, 32'(cbase >> 32));
    reg_write(HDR_COMP_SIZE, csize);
    sw_tail = 0;
    sw_comp_head = 0;
    model_comp_tail = 0;
    record_slot = 0;
    expect_fetch = 0;
    reg_write(HDR_CTRL, HDR_CTRL_ENABLE_MASK);
    consume_lock.put();
  endtask

  // Software frees every written record as it sees it.
  initial begin
    forever begin
      wait_cycles($urandom_range(60, 10));
      consume_lock.get();
      if (auto_consume && rst_n && comp_size >= 2 && sw_comp_head != model_comp_tail) begin
        bit [31:0] tail;
        reg_read(HDR_COMP_TAIL, tail);
        sw_comp_head = tail;
        reg_write(HDR_COMP_HEAD, tail);
      end
      consume_lock.put();
    end
  end

  task automatic wait_jobs_done(input string what, input int limit = 20000);
    int waited;
    waited = 0;
    while ((b_seen < posted || dispatched_seq.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(b_seen >= posted, $sformatf("%s: %0d of %0d records answered", what, b_seen, posted));
    check(dispatched_seq.size() == 0, $sformatf(
          "%s: %0d jobs never dispatched", what, dispatched_seq.size()));
  endtask

  task automatic expect_asleep(input string what);
    bit [31:0] status;
    wait_cycles(4);
    reg_read(HDR_STATUS, status);
    check_eq(field(status, HDR_STATUS_ASLEEP_MASK, HDR_STATUS_ASLEEP_SHIFT), 1, {what, ": asleep"});
    check_eq(field(status, HDR_STATUS_BUSY_MASK, HDR_STATUS_BUSY_SHIFT), 0, {what, ": busy"});
    check_eq(fe_top_clock_enable, 0, {what, ": clock enables"});
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    wait_cycles(3);
    jobs.delete();
    posted = 0;
    records_seen = 0;
    b_seen = 0;
    dispatches = 0;
    dispatched_seq.delete();
    active_tag = '0;
    fatal_armed = 1'b0;
    hold_b = 1'b0;
    hold_dones = 1'b0;
    busy_extra = 1'b0;
    read_error_at.delete();
    write_error_at.delete();
    desc_size = 0;
    comp_size = 0;
    rst_n <= 1'b1;
  endtask

  `include "tb_frontend_tests.svh"

endmodule
