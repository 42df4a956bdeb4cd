// Testbench of the output unit: scenario beats, sums and B responses in, writes and done out.
module tb_output;
  import shr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  typedef struct {
    bit is_params;
    bit is_gate;  // wait for sums_gate sums to be taken, as the softmax unit's pages do
    int unsigned sums_gate;
    job_t job;
    logic [2:0] heads;
    addr_t address;
    product_t beat;
  } product_item_t;

  typedef struct {
    addr_t address;
    len_t  len;
    logic  last;
    data_t data;
  } write_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit checking = 1'b0;  // low while the reset probe runs

  always #5 clk = ~clk;

  // DUT
  job_params_t [JOBS-1:0] fe_all_job_params;
  logic mul_output_product_valid = 1'b0;
  logic output_mul_product_ready;
  product_t mul_output_product;
  logic softmax_output_sums_valid = 1'b0;
  logic output_softmax_sums_ready;
  sums_t softmax_output_sums;
  logic output_axi_wr_valid;
  logic axi_output_wr_ready = 1'b0;
  wr_beat_t output_axi_wr;
  logic axi_output_b_valid = 1'b0;
  resp_t axi_output_b_resp = RESP_OKAY;
  logic output_fe_done_valid;
  done_t output_fe_done;

  shr_output u_output (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_all_job_params        (fe_all_job_params),
      .mul_output_product_valid (mul_output_product_valid),
      .output_mul_product_ready (output_mul_product_ready),
      .mul_output_product       (mul_output_product),
      .softmax_output_sums_valid(softmax_output_sums_valid),
      .output_softmax_sums_ready(output_softmax_sums_ready),
      .softmax_output_sums      (softmax_output_sums),
      .output_axi_wr_valid      (output_axi_wr_valid),
      .axi_output_wr_ready      (axi_output_wr_ready),
      .output_axi_wr            (output_axi_wr),
      .axi_output_b_valid       (axi_output_b_valid),
      .axi_output_b_resp        (axi_output_b_resp),
      .output_fe_done_valid     (output_fe_done_valid),
      .output_fe_done           (output_fe_done)
  );

  // SCENARIO
  product_item_t products[$];
  sums_t sums_queue[$];
  int unsigned sums_after[$];  // markers that must be taken before these sums are offered
  int unsigned sums_after_done[$];  // done reports that must be seen first
  int unsigned markers_taken = 0;
  int unsigned sums_taken = 0;
  write_item_t writes[$];
  resp_t responses[$];
  done_t dones[$];
  int unsigned jobs_total = 0;
  int unsigned dones_seen = 0;
  int unsigned done_count[JOBS];
  int unsigned job_round[JOBS];

  function automatic void fail(input string message);
    failed++;
    $error("%s", message);
  endfunction

  task automatic load_scenario();
    string path;
    string kind;
    int file;
    int fields;
    int unsigned value;
    if (!$value$plusargs("scenario=%s", path)) $fatal(1, "no +scenario= file given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      fields = $fscanf(file, "%s", kind);
      if (fields != 1) break;
      case (kind)
        "P": begin
          product_item_t item;
          item = '{default: '0};
          item.is_params = 1'b1;
          fields = $fscanf(file, "%h %h %h", item.job, item.heads, item.address);
          products.push_back(item);
          jobs_total++;
        end
        "B": begin
          product_item_t item;
          logic [31:0] shift;
          fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] beat_products;
          item = '{default: '0};
          fields = $fscanf(
              file,
              "%h %h %h %h %h",
              item.beat.job,
              item.beat.group,
              item.beat.skip,
              item.beat.rescale,
              shift
          );
          item.beat.shift = shift;
          for (int unsigned head = 0; head < HEADS; head++) begin
            for (int unsigned lane = 0; lane < GROUP_CHANNELS; lane++) begin
              fields = $fscanf(file, "%h", value);
              beat_products[head][lane] = value;
            end
          end
          item.beat.products = beat_products;
          products.push_back(item);
        end
        "E": begin
          product_item_t item;
          item = '{default: '0};
          fields = $fscanf(file, "%h %h", item.beat.job, item.beat.status);
          item.beat.end_marker = 1'b1;
          // The rest of a marker is don't-care; random bits check that nothing uses it.
          item.beat.group = 2'($urandom);
          item.beat.rescale = 1'($urandom);
          products.push_back(item);
        end
        "S": begin
          sums_t sums;
          fp32_t [HEADS-1:0] totals;
          int unsigned after;
          int unsigned after_done;
          fields = $fscanf(
              file,
              "%h %h %h %h %h %h %h",
              after,
              after_done,
              sums.job,
              totals[0],
              totals[1],
              totals[2],
              totals[3]
          );
          sums.totals = totals;
          sums_queue.push_back(sums);
          sums_after.push_back(after);
          sums_after_done.push_back(after_done);
        end
        "G": begin
          product_item_t item;
          item = '{default: '0};
          item.is_gate = 1'b1;
          fields = $fscanf(file, "%h", item.sums_gate);
          products.push_back(item);
        end
        "W": begin
          write_item_t write;
          fields = $fscanf(file, "%h %h %h %h", write.address, write.len, write.last, write.data);
          writes.push_back(write);
        end
        "R": begin
          fields = $fscanf(file, "%h", value);
          responses.push_back(resp_t'(value));
        end
        "D": begin
          done_t done;
          fields = $fscanf(file, "%h %h", done.job, done.status);
          dones.push_back(done);
        end
        default: $fatal(1, "unknown scenario line '%s'", kind);
      endcase
    end
    $fclose(file);
    if (jobs_total == 0) $fatal(1, "empty scenario %s", path);
  endtask

  // PRODUCT DRIVER
  // A job tag is reused only after the done report of its previous job, as the front end does.
  task automatic drive_products();
    int unsigned job_index = 0;
    while (products.size() != 0) begin
      product_item_t item;
      item = products.pop_front();
      if (item.is_params) begin
        wait (done_count[item.job] == job_round[item.job]);
        job_round[item.job]++;
        fe_all_job_params[item.job].heads = item.heads;
        fe_all_job_params[item.job].output_addr = item.address;
        fe_all_job_params[item.job].opcode = OP_ATTEND;
        job_index++;
        continue;
      end
      if (item.is_gate) begin
        wait (sums_taken >= item.sums_gate);
        continue;
      end
      if (products.size() != 0 && job_index > 1 && $urandom_range(99) < 20) begin
        mul_output_product = 'x;
        repeat ($urandom_range(6, 1)) @(negedge clk);
      end
      mul_output_product_valid = 1'b1;
      mul_output_product = item.beat;
      @(posedge clk);
      while (!output_mul_product_ready) @(posedge clk);
      if (item.beat.end_marker) markers_taken++;
      @(negedge clk);
      mul_output_product_valid = 1'b0;
      mul_output_product = 'x;
    end
  endtask

  task automatic drive_sums();
    while (sums_queue.size() != 0) begin
      int unsigned after;
      int unsigned after_done;
      after = sums_after.pop_front();
      after_done = sums_after_done.pop_front();
      wait (markers_taken >= after && dones_seen >= after_done);
      repeat ($urandom_range(40)) @(negedge clk);
      softmax_output_sums_valid = 1'b1;
      softmax_output_sums = sums_queue.pop_front();
      @(posedge clk);
      while (!output_softmax_sums_ready) @(posedge clk);
      sums_taken++;
      @(negedge clk);
      softmax_output_sums_valid = 1'b0;
      softmax_output_sums = 'x;
    end
  endtask

  // WRITE CHANNEL AND RESPONSES
  // Ready runs in phases of full rate, heavy backpressure and light backpressure.
  int unsigned bursts_waiting = 0;

  always @(negedge clk) begin
    int unsigned phase;
    phase = ($time / 2000) % 3;
    axi_output_wr_ready <= phase == 0 ? 1'b1 : phase == 1 ? $urandom_range(
        99
    ) < 25 : $urandom_range(
        99
    ) < 75;
  end

  always @(posedge clk) begin
    if (rst_n && checking && output_axi_wr_valid && axi_output_wr_ready) begin
      if (writes.size() == 0) begin
        fail($sformatf("unexpected write at %h", output_axi_wr.addr));
      end else begin
        write_item_t expected;
        expected = writes.pop_front();
        if (output_axi_wr.addr !== expected.address || output_axi_wr.len !== expected.len ||
            output_axi_wr.last !== expected.last) begin
          fail($sformatf(
               "write header addr %h len %0d last %0d, expected %h %0d %0d",
               output_axi_wr.addr,
               output_axi_wr.len,
               output_axi_wr.last,
               expected.address,
               expected.len,
               expected.last
               ));
        end else begin
          passed++;
        end

        // the tag names the job whose output buffer holds the write
        if (output_axi_wr.addr < fe_all_job_params[output_axi_wr.job].output_addr ||
            output_axi_wr.addr >= fe_all_job_params[output_axi_wr.job].output_addr + 1024) begin
          fail($sformatf(
               "write at %h carries tag %0d, whose output is at %h",
               output_axi_wr.addr,
               output_axi_wr.job,
               fe_all_job_params[output_axi_wr.job].output_addr
               ));
        end
        for (int unsigned lane = 0; lane < GROUP_CHANNELS; lane++) begin
          if (output_axi_wr.data[16*lane+:16] !== expected.data[16*lane+:16]) begin
            fail($sformatf(
                 "write %h lane %0d: %h expected %h",
                 expected.address,
                 lane,
                 output_axi_wr.data[16*lane+:16],
                 expected.data[16*lane+:16]
                 ));
          end else begin
            passed++;
          end
        end
      end
      if (output_axi_wr.last) bursts_waiting++;
    end
  end

  task automatic drive_responses();
    forever begin
      @(negedge clk);
      axi_output_b_valid = 1'b0;
      axi_output_b_resp  = resp_t'($urandom);
      if (bursts_waiting != 0 && $urandom_range(99) < 30) begin
        bursts_waiting--;
        if (responses.size() == 0) begin
          fail("a burst was written with no response planned for it");
        end else begin
          axi_output_b_valid = 1'b1;
          axi_output_b_resp  = responses.pop_front();
        end
      end
    end
  endtask

  // DONE REPORTS
  always @(posedge clk) begin
    if (rst_n && !checking && output_fe_done_valid) begin
      fail("done reported for the job cut by reset");
    end
    if (rst_n && checking && output_fe_done_valid) begin
      dones_seen++;
      done_count[output_fe_done.job]++;
      if (dones.size() == 0) begin
        fail($sformatf("unexpected done for job %0d", output_fe_done.job));
      end else begin
        done_t expected;
        expected = dones.pop_front();
        if (output_fe_done !== expected) begin
          fail($sformatf(
               "done job %0d status %h, expected job %0d status %h",
               output_fe_done.job,
               output_fe_done.status,
               expected.job,
               expected.status
               ));
        end else begin
          passed++;
        end
      end
    end
  end

  // RESET IN MID-WRITE
  // A job is cut by reset once its first output beat is offered. The unit must come out of
  // reset idle and run the scenario from clean state; the scenario's first beat is offered in
  // the first cycle after the reset ends.
  task automatic drive_one(input product_t item);
    mul_output_product_valid = 1'b1;
    mul_output_product = item;
    @(posedge clk);
    while (!output_mul_product_ready) @(posedge clk);
    @(negedge clk);
    mul_output_product_valid = 1'b0;
    mul_output_product = 'x;
  endtask

  task automatic reset_in_mid_write();
    product_t item;
    fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] beat_products;
    fe_all_job_params[0].heads = 3'd4;
    fe_all_job_params[0].output_addr = 40'h12_3456_7800;
    for (int unsigned beat = 0; beat < 2 * GROUPS; beat++) begin
      item = '0;
      item.group = 2'(beat);
      item.rescale = beat < GROUPS;
      for (int unsigned head = 0; head < HEADS; head++) begin
        for (int unsigned lane = 0; lane < GROUP_CHANNELS; lane++) begin
          beat_products[head][lane] = {1'($urandom), 8'd127, 23'($urandom)};
        end
      end
      item.products = beat_products;
      drive_one(item);
    end
    item = '0;
    item.end_marker = 1'b1;
    drive_one(item);
    softmax_output_sums_valid = 1'b1;
    softmax_output_sums.job   = '0;
    softmax_output_sums.totals = {HEADS{32'h4080_0000}};
    @(posedge clk);
    while (!output_softmax_sums_ready) @(posedge clk);
    @(negedge clk);
    softmax_output_sums_valid = 1'b0;
    wait (output_axi_wr_valid);
    repeat ($urandom_range(6)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    bursts_waiting = 0;
    checking = 1'b1;
    rst_n = 1'b1;
  endtask

  initial begin
    fe_all_job_params   = '0;
    mul_output_product  = 'x;
    softmax_output_sums = 'x;
    for (int unsigned job = 0; job < JOBS; job++) begin
      done_count[job] = 0;
      job_round[job]  = 0;
    end
    #1 rst_n = 1'b0;
    load_scenario();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    reset_in_mid_write();
    fork
      drive_products();
      drive_sums();
      drive_responses();
    join_none
    wait (dones_seen == jobs_total);
    repeat (50) @(negedge clk);
    if (writes.size() != 0) fail($sformatf("%0d expected write beats never came", writes.size()));
    if (dones.size() != 0) fail($sformatf("%0d expected done reports never came", dones.size()));
    if (responses.size() != 0) fail($sformatf("%0d responses left over", responses.size()));
    $display("test-output: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test-output failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("test-output: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "test-output: watchdog expired after %0d cycles, %0d of %0d jobs done",
           WATCHDOG_CYCLES, dones_seen, jobs_total);
  end

endmodule
