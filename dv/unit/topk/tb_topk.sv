// Unit testbench of the top-k selector: score streams in, scanned pages checked against a sort.
module tb_topk;
  import shr_pkg::*;

  localparam int unsigned JOB_TIMEOUT = 400_000;  // cycles
  localparam int unsigned GAP_SPEC = 0;
  localparam int unsigned READY_ALWAYS = 0;
  localparam int unsigned READY_RANDOM = 1;
  localparam int unsigned END_DURING_SCAN = 1;
  localparam int unsigned RESET_NONE = 0;
  localparam int unsigned RESET_IN_PASS1 = 1;
  localparam int unsigned RESET_IN_SCAN = 2;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  job_params_t [JOBS-1:0] job_params;
  logic score_valid;
  logic score_ready;
  score_t score;
  logic scan_valid;
  logic scan_ready;
  scan_t scan;

  always #1 clk = !clk;

  shr_topk dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fe_all_job_params     (job_params),
      .mul_topk_score_valid  (score_valid),
      .topk_mul_score_ready  (score_ready),
      .mul_topk_score        (score),
      .topk_walker_scan_valid(scan_valid),
      .walker_topk_scan_ready(scan_ready),
      .topk_walker_scan      (scan)
  );

  // BOOKKEEPING
  longint unsigned cycle;
  string test_name;
  int passed;
  int failed;
  int ready_mode;
  job_t current_job;
  scan_t received[$];
  bit got_last;
  longint unsigned last_score_cycle;
  longint unsigned first_scan_cycle;
  longint unsigned last_scan_cycle;
  bit seen_scan_valid;

  always @(posedge clk) cycle <= cycle + 1;

  // WALKER
  int stall_left;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_ready <= 1'b0;
      stall_left <= 0;
    end else begin
      case (ready_mode)
        READY_ALWAYS: scan_ready <= 1'b1;
        READY_RANDOM: scan_ready <= ($urandom_range(99) < 60);
        default: begin
          if (stall_left > 0) begin
            stall_left <= stall_left - 1;
            scan_ready <= 1'b0;
          end else if ($urandom_range(99) < 5) begin
            stall_left <= $urandom_range(60, 1);
            scan_ready <= 1'b0;
          end else begin
            scan_ready <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n && scan_valid && !seen_scan_valid) begin
      seen_scan_valid  <= 1'b1;
      first_scan_cycle <= cycle;
    end
    if (rst_n && scan_valid && scan_ready) begin
      received.push_back(scan);
      last_scan_cycle <= cycle;
      if (scan.job != current_job) begin
        $error("scan item of job %0d while job %0d runs", scan.job, current_job);
      end
      if (got_last) $error("scan item after the last one of job %0d", current_job);
      if (scan.last) got_last <= 1'b1;
    end
  end

  // SCORE DRIVER
  // Valid stays high from one score to the next when there is no gap, and drops only before a
  // wait. Dropping it and raising it again in one time step would leave it low under Verilator,
  // whose timing mode commits the two assignments of a resumed process out of order, and the
  // selector would never see a score that the driver counts as taken.
  task automatic release_score();
    score_valid <= 1'b0;
    score <= 'x;
  endtask

  task automatic send(input score_t item, input int gap);
    int unsigned waited;
    if (gap > 0) begin
      release_score();
      repeat (gap) @(posedge clk);
    end
    score_valid <= 1'b1;
    score <= item;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!score_ready && waited < JOB_TIMEOUT);
    if (!score_ready) begin
      $display("%s: score of job %0d page %0d not taken within %0d cycles", test_name, item.job,
               item.page, JOB_TIMEOUT);
      $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
      $fatal(1, "cycle watchdog");
    end
  endtask

  task automatic wait_last(input int job_index);
    int unsigned waited;
    waited = 0;
    while (!got_last && waited < JOB_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!got_last) $error("job %0d: no last scan item within %0d cycles", job_index, JOB_TIMEOUT);
  endtask

  // JOBS
  initial begin
    string path;
    int file;
    int jobs;
    int tag, topk, full_select, abort, end_mode, gap_mode, measure, reset_mode, reuse, count;
    int expected_count;
    logic [31:0] bits;
    int page;
    logic [31:0] scores[$];
    int expected[$];
    bit job_ok;

    score_valid = 1'b0;
    score = 'x;
    ready_mode = READY_ALWAYS;
    passed = 0;
    failed = 0;
    cycle = 0;
    got_last = 1'b0;
    current_job = '0;
    for (int index = 0; index < JOBS; index++) job_params[index] = '0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (!$value$plusargs("name=%s", test_name)) test_name = "test-topk";
    if (!$value$plusargs("jobs=%s", path)) $fatal(1, "no +jobs= file given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "%d", jobs) != 1) $fatal(1, "bad job file %s", path);

    for (int job_index = 0; job_index < jobs; job_index++) begin
      if ($fscanf(
              file,
              "%d %d %d %d %d %d %d %d %d %d %d",
              tag,
              topk,
              full_select,
              abort,
              end_mode,
              gap_mode,
              ready_mode,
              measure,
              reset_mode,
              reuse,
              count
          ) != 11) begin
        $fatal(1, "bad job header %0d", job_index);
      end
      scores.delete();
      expected.delete();
      for (int index = 0; index < count; index++) begin
        if ($fscanf(file, "%h", bits) != 1) $fatal(1, "bad score in job %0d", job_index);
        scores.push_back(bits);
      end
      if ($fscanf(file, "%d", expected_count) != 1) $fatal(1, "bad expectation %0d", job_index);
      for (int index = 0; index < expected_count; index++) begin
        if ($fscanf(file, "%d", page) != 1) $fatal(1, "bad page in job %0d", job_index);
        expected.push_back(page);
      end

      job_params[tag].topk <= TOPK_W'(topk);
      job_params[tag].full_select <= full_select[0];
      job_params[tag].opcode <= OP_ATTEND;
      current_job <= job_t'(tag);
      received.delete();
      got_last <= 1'b0;
      seen_scan_valid <= 1'b0;
      @(posedge clk);

      // scores
      for (int index = 0; index < count; index++) begin
        score_t item;
        item = '0;
        item.job = job_t'(tag);
        item.page = page_t'(index + 1);
        item.score = scores[index];
        item.last = abort < 0 && index == count - 1;
        send(item, gap_mode == GAP_SPEC ? $urandom_range(11, 7) : 0);
        if (item.last) begin
          last_score_cycle = cycle;
          seen_scan_valid <= 1'b0;
        end
      end

      // reset in mid-traffic; the next job's first score is offered as reset ends
      if (reset_mode != RESET_NONE) begin
        int unsigned waited;
        waited = 0;
        release_score();
        if (reset_mode == RESET_IN_SCAN) begin
          while (received.size() == 0 && waited < JOB_TIMEOUT) begin
            @(posedge clk);
            waited++;
          end
          repeat ($urandom_range(6, 0)) @(posedge clk);
        end
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        if (scan_valid || score_ready) $error("job %0d: valid or ready high in reset", job_index);
        rst_n <= 1'b1;
        if (reset_mode == RESET_IN_SCAN && received.size() == 0) begin
          $error("job %0d: scan never began before the reset", job_index);
          failed++;
        end else begin
          passed++;
        end
        $display("job %0d: tag %0d k %0d scores %0d, reset %s after %0d items", job_index, tag,
                 topk, count, reset_mode == RESET_IN_SCAN ? "in the scan" : "in pass 1",
                 received.size());
        continue;
      end

      // end marker
      begin
        score_t marker;
        marker = '0;
        marker.job = job_t'(tag);
        marker.end_marker = 1'b1;
        if (reuse) begin
          job_params[tag].full_select <= !full_select[0];
          job_params[tag].topk <= TOPK_W'(topk % TOPK_MAX + 1);
        end
        if (full_select || abort >= 0 || end_mode == END_DURING_SCAN) begin
          send(marker, $urandom_range(40, 0));
          release_score();
          wait_last(job_index);
        end else begin
          // The scan has not begun yet, so this wait takes at least one cycle.
          release_score();
          wait_last(job_index);
          send(marker, $urandom_range(5, 0));
          release_score();
        end
      end

      // check
      job_ok = 1'b1;
      if (expected_count < 0) begin
        if (received.size() != 1 || !received[0].none || !received[0].last) begin
          $error("job %0d: %0d items, want one with none and last", job_index, received.size());
          job_ok = 1'b0;
        end
      end else begin
        if (received.size() != expected.size()) begin
          $error("job %0d: %0d pages scanned, want %0d", job_index, received.size(),
                 expected.size());
          job_ok = 1'b0;
        end
        for (int index = 0; index < received.size() && index < expected.size(); index++) begin
          if (received[index].none || int'(received[index].page) != expected[index] ||
              received[index].last != (index == expected.size() - 1)) begin
            if (job_ok) begin
              $error("job %0d item %0d: page %0d none %0b last %0b, want page %0d", job_index,
                     index, received[index].page, received[index].none, received[index].last,
                     expected[index]);
            end
            job_ok = 1'b0;
          end
        end
      end
      if (job_ok) passed++;
      else failed++;

      $display("job %0d: tag %0d k %0d scores %0d%s%s%s, %0d items, %s", job_index, tag, topk,
               count, full_select ? " full select" : "", abort >= 0 ? " aborted" : "",
               reuse ? " tag reused" : "", received.size(), job_ok ? "ok" : "MISMATCH");
      if (measure && abort < 0 && !full_select) begin
        $display(
            "job %0d: drain %0d cycles (last score to first page), scan %0d cycles (first to last page), %0d in all",
            job_index, first_scan_cycle - last_score_cycle, last_scan_cycle - first_scan_cycle + 1,
            last_scan_cycle - last_score_cycle + 1);
      end
    end

    $fclose(file);
    repeat (10) @(posedge clk);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

endmodule
