// Testbench of the softmax unit against pages and sums from the specification's reference.
module tb_softmax;
  import shr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned BUDGET_CYCLES = 64;  // last logit of a page to its probabilities
  localparam int unsigned PACED_GAP = 3;  // four K beats per token
  localparam int unsigned PACED_V_CYCLES = 64;  // V of the previous page between two K pages
  localparam int unsigned SHOW_MISMATCHES = 20;
  localparam int unsigned MAX_JOBS = 1024;
  localparam int unsigned MAX_PAGES_PER_JOB = 4096;
  localparam int unsigned NO_REFUSAL = 'hffff;
  localparam int unsigned RESET_AFTER = 300;  // cycles of unchecked traffic before the reset
  localparam int unsigned RESET_CYCLES = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  string test_name = "test-softmax-unit";

  initial void'($value$plusargs("test_name=%s", test_name));
  int unsigned failed = 0;

  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  job_params_t [JOBS-1:0] fe_all_job_params = '0;
  logic mul_softmax_logit_valid = 1'b0;
  logic softmax_mul_logit_ready;
  logit_t mul_softmax_logit = '0;
  logic softmax_mul_prob_valid;
  logic mul_softmax_prob_ready = 1'b0;
  prob_page_t softmax_mul_prob;
  logic softmax_output_sums_valid;
  logic output_softmax_sums_ready = 1'b0;
  sums_t softmax_output_sums;

  shr_softmax u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_all_job_params        (fe_all_job_params),
      .mul_softmax_logit_valid  (mul_softmax_logit_valid),
      .softmax_mul_logit_ready  (softmax_mul_logit_ready),
      .mul_softmax_logit        (mul_softmax_logit),
      .softmax_mul_prob_valid   (softmax_mul_prob_valid),
      .mul_softmax_prob_ready   (mul_softmax_prob_ready),
      .softmax_mul_prob         (softmax_mul_prob),
      .softmax_output_sums_valid(softmax_output_sums_valid),
      .output_softmax_sums_ready(output_softmax_sums_ready),
      .softmax_output_sums      (softmax_output_sums)
  );

  // STIMULUS AND EXPECTED VALUES
  typedef enum int {
    ITEM_JOB,
    ITEM_TOKEN,
    ITEM_MARKER
  } item_kind_e;

  typedef enum int {
    PACE_NONE,
    PACE_FREE,
    PACE_STREAM
  } pace_e;

  typedef struct {
    item_kind_e kind;
    int unsigned number;
    int unsigned heads;
    int unsigned refuse;
    pace_e pace;
    logit_t logit;
  } item_t;

  typedef struct {
    int unsigned number;
    int unsigned index;
    prob_page_t  page;
  } expected_page_t;

  item_t items[$];
  expected_page_t expected_pages[$];
  sums_t expected_sums[$];
  int unsigned expected_page_total;
  int unsigned expected_sums_total;

  task automatic load_stimulus(string path);
    int file;
    string kind;
    int unsigned field[10];
    item_t item;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      item = '{default: 0, kind: ITEM_JOB, logit: '0};
      case (kind)
        "J": begin
          if ($fscanf(
                  file, "%h %h %h %h %h", field[0], field[1], field[2], field[3], field[4]
              ) != 5)
            $fatal(1, "bad job line in %s", path);
          item.kind   = ITEM_JOB;
          item.number = field[0];
          item.heads  = field[2];
          item.refuse = field[3];
          item.pace   = pace_e'(field[4]);
        end
        "L": begin
          for (int position = 0; position < 10; position++) begin
            if ($fscanf(file, "%h", field[position]) != 1) $fatal(1, "bad token line in %s", path);
          end
          item.kind = ITEM_TOKEN;
          item.logit.job = job_t'(field[0]);
          item.logit.page = page_t'(field[1]);
          item.logit.token = 4'(field[2]);
          item.logit.masked = field[3][0];
          item.logit.last_token = field[4][0];
          item.logit.last_page = field[5][0];
          for (int head = 0; head < HEADS; head++) item.logit.logit[head] = field[6+head];
        end
        "E": begin
          if ($fscanf(file, "%h %h", field[0], field[1]) != 2)
            $fatal(1, "bad marker line in %s", path);
          item.kind = ITEM_MARKER;
          item.logit.job = job_t'(field[0]);
          item.logit.end_marker = 1'b1;
          item.logit.status = status_t'(field[1]);
        end
        default: $fatal(1, "unknown line kind %s in %s", kind, path);
      endcase
      items.push_back(item);
    end
    $fclose(file);
  endtask

  task automatic load_expected(string path);
    int file;
    string kind;
    int unsigned field[4];
    int unsigned value;
    expected_page_t page;
    fp32_t [HEADS-1:0] sum_values;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      case (kind)
        "P": begin
          if ($fscanf(file, "%h %h %h %h", field[0], field[1], field[2], field[3]) != 4)
            $fatal(1, "bad page line in %s", path);
          page.number = field[0];
          page.index = field[1];
          page.page = '0;
          page.page.job = job_t'(field[2]);
          page.page.page = page_t'(field[3]);
          for (int head = 0; head < HEADS; head++) begin
            if ($fscanf(file, "%h", value) != 1) $fatal(1, "bad shift in %s", path);
            page.page.shift[head] = 8'(value);
          end
          for (int token = 0; token < TOKENS; token++) begin
            for (int head = 0; head < HEADS; head++) begin
              if ($fscanf(file, "%h", value) != 1) $fatal(1, "bad probability in %s", path);
              page.page.prob[token][head] = value;
            end
          end
          expected_pages.push_back(page);
        end
        "S": begin
          if ($fscanf(file, "%h", value) != 1) $fatal(1, "bad sums line in %s", path);
          field[0] = value;
          for (int head = 0; head < HEADS; head++) begin
            if ($fscanf(file, "%h", value) != 1) $fatal(1, "bad sum in %s", path);
            sum_values[head] = value;
          end
          expected_sums.push_back('{job: job_t'(field[0]), totals: sum_values});
        end
        default: $fatal(1, "unknown line kind %s in %s", kind, path);
      endcase
    end
    $fclose(file);
    expected_page_total = expected_pages.size();
    expected_sums_total = expected_sums.size();
  endtask

  // JOB BOOKKEEPING
  int unsigned job_refuse[MAX_JOBS];
  pace_e job_pace[MAX_JOBS];
  bit job_marker_sent[MAX_JOBS];
  int unsigned pages_taken[MAX_JOBS];
  int unsigned sums_received = 0;
  int unsigned last_token_cycle[int unsigned];  // by job number and page index
  bit driver_done = 1'b0;
  bit offer_open = 1'b0;
  bit offer_refused = 1'b0;
  expected_page_t offer;
  bit checking = 1'b0;
  int unsigned warmup_closes = 0;
  int unsigned warmup_pages = 0;

  localparam int unsigned UNKNOWN = 32'hffff_ffff;

  function automatic int unsigned page_key(int unsigned number, int unsigned index);
    return number * MAX_PAGES_PER_JOB + index;
  endfunction

  // V(p) follows K(p + 1) on the stream, and V(p - 1) on the last page.
  function automatic int unsigned v_start(expected_page_t page);
    if (last_token_cycle.exists(page_key(page.number, page.index + 1)))
      return last_token_cycle[page_key(page.number, page.index+1)];
    if (job_marker_sent[page.number] && last_token_cycle.exists(page_key(page.number, page.index)))
      return last_token_cycle[page_key(page.number, page.index)] + PACED_V_CYCLES;
    return UNKNOWN;
  endfunction

  // DRIVER
  task automatic send(logit_t logit);
    mul_softmax_logit_valid <= 1'b1;
    mul_softmax_logit <= logit;
    do @(posedge clk); while (!softmax_mul_logit_ready);
    if (!checking && logit.last_token && !logit.end_marker) warmup_closes++;
    mul_softmax_logit_valid <= 1'b0;
    mul_softmax_logit <= logit_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // Unchecked traffic takes every page at once and waits on nothing.
  task automatic drive_items(bit checked);
    int unsigned number;
    int unsigned page_index;
    number = 0;
    page_index = 0;
    foreach (items[position]) begin
      item_t item;
      item = items[position];
      case (item.kind)
        ITEM_JOB: begin
          number = item.number;
          page_index = 0;
          job_refuse[number] = checked ? item.refuse : NO_REFUSAL;
          job_pace[number] = checked ? item.pace : PACE_NONE;
          job_marker_sent[number] = 1'b0;
          // a job tag is reused only once its earlier job's sums are out
          while (number >= JOBS && sums_received < number - JOBS + 1) @(posedge clk);
          fe_all_job_params[number%JOBS].heads <= 3'(item.heads);
        end
        ITEM_TOKEN: begin
          // The array sends K(q) only after V(q - 2), so an aborted job waits for that page.
          if (item.logit.token == 0 && job_refuse[number] != NO_REFUSAL && page_index >= 2) begin
            while (pages_taken[number] < page_index - 1) @(posedge clk);
          end
          if (job_pace[number] != PACE_NONE) repeat (PACED_GAP) @(posedge clk);
          else if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 4)) @(posedge clk);
          send(item.logit);
          if (item.logit.last_token) begin
            last_token_cycle[page_key(number, page_index)] = cycle;
            page_index++;
            if (job_pace[number] != PACE_NONE) repeat (PACED_V_CYCLES) @(posedge clk);
          end
        end
        default: begin
          if ($urandom_range(0, 1) == 0) repeat ($urandom_range(1, 8)) @(posedge clk);
          send(item.logit);
          job_marker_sent[number] = 1'b1;
        end
      endcase
    end
  endtask

  initial begin
    string stimulus_path;
    string expected_path;
    if (!$value$plusargs("stimulus=%s", stimulus_path)) $fatal(1, "no +stimulus= file given");
    if (!$value$plusargs("expected=%s", expected_path)) $fatal(1, "no +expected= file given");
    load_stimulus(stimulus_path);
    load_expected(expected_path);
    if (items.size() == 0 || expected_pages.size() == 0) $fatal(1, "empty vector files");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Unchecked traffic, cut by an asynchronous reset in mid-cycle
    fork
      drive_items(1'b0);
      repeat (RESET_AFTER + $urandom_range(0, RESET_AFTER)) @(posedge clk);
    join_any
    disable fork;
    #3 rst_n = 1'b0;
    $display("softmax: reset at cycle %0d with %0d pages closed and %0d taken", cycle,
             warmup_closes, warmup_pages);
    if (warmup_closes <= warmup_pages) begin
      failed++;
      $display("softmax: the reset did not meet a page in flight");
    end
    mul_softmax_logit_valid <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    foreach (pages_taken[number]) pages_taken[number] = 0;
    last_token_cycle.delete();
    sums_received = 0;
    offer_open = 1'b0;
    checking = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    // Checked traffic, whose first token is offered in the first cycle after reset
    drive_items(1'b1);
    driver_done = 1'b1;
  end

  // PROBABILITY CONSUMER
  int unsigned offers_seen = 0;
  int unsigned worst_latency = 0;
  int unsigned latency_pages = 0;
  int unsigned shown = 0;
  int unsigned withdrawals = 0;
  int unsigned offer_cycle = 0;
  int unsigned stream_inner_pages = 0;
  int unsigned stream_inner_wait = 0;
  int unsigned stream_last_pages = 0;
  int unsigned stream_last_wait = 0;
  int unsigned input_stalls = 0;
  int unsigned sums_stalls = 0;

  int unsigned reset_cycles_checked = 0;

  // Nothing is accepted or offered while the unit is in reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles_checked++;
      if (softmax_mul_logit_ready !== 1'b0 || softmax_mul_prob_valid !== 1'b0 ||
          softmax_output_sums_valid !== 1'b0) begin
        failed++;
        $display("cycle %0d: a ready or valid output is not low in reset", cycle);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && checking && mul_softmax_logit_valid && !softmax_mul_logit_ready) input_stalls++;
    if (rst_n && checking && softmax_output_sums_valid && !output_softmax_sums_ready) sums_stalls++;
  end

  task automatic compare_page(expected_page_t expected);
    int unsigned errors;
    errors = 0;
    if (softmax_mul_prob.job !== expected.page.job || softmax_mul_prob.page !== expected.page.page)
      errors++;
    for (int head = 0; head < HEADS; head++) begin
      if (softmax_mul_prob.shift[head] !== expected.page.shift[head]) begin
        errors++;
        if (shown++ < SHOW_MISMATCHES)
          $display(
              "job %0d page %0d head %0d: shift %0d, expected %0d",
              expected.number,
              expected.index,
              head,
              softmax_mul_prob.shift[head],
              expected.page.shift[head]
          );
      end
    end
    for (int token = 0; token < TOKENS; token++) begin
      for (int head = 0; head < HEADS; head++) begin
        if (softmax_mul_prob.prob[token][head] !== expected.page.prob[token][head]) begin
          errors++;
          if (shown++ < SHOW_MISMATCHES)
            $display(
                "job %0d page %0d token %0d head %0d: probability %08h, expected %08h",
                expected.number,
                expected.index,
                token,
                head,
                softmax_mul_prob.prob[token][head],
                expected.page.prob[token][head]
            );
        end
      end
    end
    if (errors == 0) passed++;
    else begin
      failed++;
      $display("job %0d page %0d: %0d fields differ (job %0d page %0d, expected %0d and %0d)",
               expected.number, expected.index, errors, softmax_mul_prob.job,
               softmax_mul_prob.page, expected.page.job, expected.page.page);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !checking) begin
      if (softmax_mul_prob_valid && mul_softmax_prob_ready) warmup_pages++;
      mul_softmax_prob_ready <= 1'b1;
    end else if (rst_n) begin
      bit taken;
      taken = softmax_mul_prob_valid && mul_softmax_prob_ready;
      if (offer_open && !softmax_mul_prob_valid) begin
        // only a page that the array refused may be withdrawn
        if (!offer_refused) begin
          failed++;
          $display("job %0d page %0d withdrawn without being taken", offer.number, offer.index);
        end
        withdrawals++;
        offer_open = 1'b0;
      end
      if (softmax_mul_prob_valid && !offer_open) begin
        if (expected_pages.size() == 0) begin
          failed++;
          $display("unexpected page offered: job %0d page %0d", softmax_mul_prob.job,
                   softmax_mul_prob.page);
        end else begin
          offer = expected_pages.pop_front();
          offers_seen++;
          offer_open = 1'b1;
          offer_refused = offer.index >= job_refuse[offer.number];
          compare_page(offer);
          offer_cycle = cycle;
          if (job_pace[offer.number] == PACE_FREE) begin
            int unsigned latency;
            latency = cycle - last_token_cycle[page_key(offer.number, offer.index)];
            latency_pages++;
            if (latency > worst_latency) worst_latency = latency;
          end
        end
      end
      if (taken && offer_open) begin
        if (offer_refused) begin
          failed++;
          $display("job %0d page %0d taken after refusal", offer.number, offer.index);
        end
        pages_taken[offer.number]++;
        if (job_pace[offer.number] == PACE_STREAM) begin
          int unsigned start;
          int unsigned wait_cycles;
          start = v_start(offer);
          wait_cycles = offer_cycle > start ? offer_cycle - start : 0;
          if (last_token_cycle.exists(page_key(offer.number, offer.index + 1))) begin
            stream_inner_pages++;
            stream_inner_wait += wait_cycles;
          end else begin
            stream_last_pages++;
            stream_last_wait += wait_cycles;
          end
        end
        offer_open = 1'b0;
      end
      // Refused pages are never taken, paced jobs' pages at once and others at random. The
      // page seen at the next edge is the open offer or, failing that, the next expected one.
      begin
        bit next_known;
        expected_page_t next_page;
        next_known = offer_open || expected_pages.size() != 0;
        next_page  = offer_open ? offer : (expected_pages.size() != 0 ? expected_pages[0] : offer);
        if (next_known && next_page.index >= job_refuse[next_page.number])
          mul_softmax_prob_ready <= 1'b0;
        else if (next_known && job_pace[next_page.number] == PACE_FREE)
          mul_softmax_prob_ready <= 1'b1;
        else if (next_known && job_pace[next_page.number] == PACE_STREAM)
          mul_softmax_prob_ready <= offer_open && v_start(
              next_page
          ) != UNKNOWN && cycle + 1 >= v_start(
              next_page
          ) + PACED_V_CYCLES;
        else mul_softmax_prob_ready <= $urandom_range(0, 2) == 0;
      end
    end
  end

  // SUMS CONSUMER
  always @(posedge clk) begin
    if (rst_n && !checking) begin
      if (softmax_output_sums_valid && output_softmax_sums_ready) sums_received++;
      output_softmax_sums_ready <= 1'b1;
    end else if (rst_n) begin
      if (softmax_output_sums_valid && output_softmax_sums_ready) begin
        if (expected_sums.size() == 0) begin
          failed++;
          $display("unexpected sums for job %0d", softmax_output_sums.job);
        end else begin
          sums_t expected;
          fp32_t [HEADS-1:0] got;
          fp32_t [HEADS-1:0] want;
          expected = expected_sums.pop_front();
          got = softmax_output_sums.totals;
          want = expected.totals;
          if (softmax_output_sums !== expected) begin
            failed++;
            $display("sums of job %0d (tag %0d): %08h %08h %08h %08h, expected %08h %08h %08h %08h",
                     sums_received, expected.job, got[0], got[1], got[2], got[3], want[0], want[1],
                     want[2], want[3]);
          end else passed++;
        end
        sums_received++;
      end
      output_softmax_sums_ready <= $urandom_range(0, 1) != 0;
    end
  end

  // END OF TEST
  initial begin
    wait (driver_done && sums_received == expected_sums_total && expected_pages.size() == 0);
    repeat (200) @(posedge clk);
    if (softmax_mul_prob_valid && !offer_open) begin
      failed++;
      $display("a page was offered after the last expected one");
    end
    if (softmax_output_sums_valid) begin
      failed++;
      $display("sums were offered after the last expected ones");
    end
    $display("softmax: %0d pages offered, %0d withdrawn, %0d sums", offers_seen, withdrawals,
             sums_received);
    $display("softmax: %0d input stall cycles, %0d sums stall cycles", input_stalls, sums_stalls);
    // the traffic must reach the buffer-full stall and the withdrawal of a refused page
    if (input_stalls == 0 || withdrawals == 0 || reset_cycles_checked < RESET_CYCLES + 3) begin
      failed++;
      $display("softmax: stimulus missed the buffer-full stall, a withdrawal or the reset");
    end
    $display(
        "softmax: worst latency from a page's last logit to its probabilities %0d cycles over %0d paced pages (budget %0d)",
        worst_latency, latency_pages, BUDGET_CYCLES);
    if (latency_pages == 0 || worst_latency > BUDGET_CYCLES) begin
      failed++;
      $display("softmax: latency budget not met");
    end else passed++;
    $display(
        "softmax: in stream order V waited %0d cycles over %0d inner pages, %0d over %0d last pages",
        stream_inner_wait, stream_inner_pages, stream_last_wait, stream_last_pages);
    if (stream_inner_pages == 0 || stream_inner_wait != 0) begin
      failed++;
      $display("softmax: V of an inner page waited for its probabilities");
    end else passed++;
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "softmax unit test failed");
    $finish;
  end

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("softmax watchdog: %0d pages and %0d sums left", expected_pages.size(),
             expected_sums.size());
    $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
    $fatal(1, "softmax unit test watchdog at %0d cycles", cycle);
  end

endmodule
