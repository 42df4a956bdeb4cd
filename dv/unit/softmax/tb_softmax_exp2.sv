// Testbench of the exp2 pipeline: bit-exact against the reference and relative error against 2^x.
module tb_softmax_exp2;
  import shr_pkg::*;

  localparam int unsigned LATENCY = 12;
  localparam int unsigned MAX_VECTORS = 600000;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam real ERROR_LIMIT = 1.0 / 1048576.0;  // 2^-20
  localparam int unsigned SHOW_MISMATCHES = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic  in_valid = 1'b0;
  fp32_t in_x = '0;
  logic  out_valid;
  fp32_t out_result;

  shr_softmax_exp2 u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_x      (in_x),
      .out_valid (out_valid),
      .out_result(out_result)
  );

  // VECTORS
  fp32_t vector_x[MAX_VECTORS];
  fp32_t vector_expected[MAX_VECTORS];
  int unsigned vector_count = 0;

  task automatic load_vectors();
    string path;
    int file;
    fp32_t x;
    fp32_t expected;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        file, "%h %h\n", x, expected
    ) == 2) begin
      if (vector_count == MAX_VECTORS) $fatal(1, "more than %0d vectors", MAX_VECTORS);
      vector_x[vector_count] = x;
      vector_expected[vector_count] = expected;
      vector_count++;
    end
    $fclose(file);
    if (vector_count == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // ISSUE AND LATENCY
  int unsigned issue_cycle  [$];
  int unsigned issued = 0;
  int unsigned received = 0;

  initial begin
    load_vectors();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    while (issued < vector_count) begin
      @(posedge clk);
      if ($urandom_range(0, 9) < 8) begin
        in_valid <= 1'b1;
        in_x <= vector_x[issued];
        issue_cycle.push_back(cycle + 1);
        issued++;
      end else begin
        in_valid <= 1'b0;
        in_x <= $urandom();
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;
  end

  // CHECK
  real worst_error = 0.0;
  fp32_t worst_x = '0;
  int unsigned measured = 0;

  function automatic real fp32_to_real(fp32_t value);
    return real'($bitstoshortreal(value));
  endfunction

  always @(posedge clk) begin
    if (out_valid) begin
      int unsigned index;
      int unsigned latency;
      real exact;
      real error;
      index   = received;
      latency = cycle - issue_cycle.pop_front();
      if (latency != LATENCY) begin
        failed++;
        $display("exp2 vector %0d: latency %0d, expected %0d", index, latency, LATENCY);
      end
      if (out_result !== vector_expected[index]) begin
        failed++;
        if (failed <= SHOW_MISMATCHES)
          $display(
              "exp2 mismatch %0d: x %08h gave %08h, expected %08h",
              index,
              vector_x[index],
              out_result,
              vector_expected[index]
          );
      end else passed++;
      // relative error where 2^x and the result are normal numbers
      exact = $pow(2.0, fp32_to_real(vector_x[index]));
      if (out_result[30:23] != 8'h00 && out_result[30:23] != 8'hff && exact >= 2.0 ** (-126) &&
          exact < 2.0 ** 128) begin
        error = (fp32_to_real(out_result) - exact) / exact;
        if (error < 0.0) error = -error;
        measured++;
        if (error > worst_error) begin
          worst_error = error;
          worst_x = vector_x[index];
        end
      end
      received++;
    end
  end

  initial begin
    wait (vector_count != 0 && received == vector_count);
    repeat (LATENCY + 2) @(posedge clk);
    if (out_valid) begin
      failed++;
      $display("exp2: a result appeared after the last vector");
    end
    $display("exp2: worst relative error %.3e (2^%.2f) at x = %08h over %0d results", worst_error,
             $ln(worst_error) / $ln(2.0), worst_x, measured);
    if (measured == 0 || worst_error >= ERROR_LIMIT) begin
      failed++;
      $display("exp2: relative error limit 2^-20 not met");
    end else passed++;
    $display("test-softmax-exp2: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "exp2 test failed");
    $finish;
  end

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("test-softmax-exp2: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "exp2 test watchdog at %0d cycles, %0d of %0d results", cycle, received,
           vector_count);
  end

endmodule
