// Testbench of the common cells against vectors from the specification's reference.
module tb_common;
  import shr_pkg::*;
  import shr_fp_pkg::*;

  localparam int unsigned ADD_LATENCY = FP32_ADD_LATENCY;
  localparam int unsigned ADD_ROUND_LATENCY = FP32_ADD_ROUND_LATENCY;
  localparam int unsigned DRAIN_CYCLES = 8;  // past the longest latency above
  localparam int unsigned LANE_LATENCY = LANE_MUL_LATENCY;
  localparam int unsigned MUL_LATENCY = FP32_MUL_LATENCY;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef enum int {
    OP_ADD = 0,
    OP_LANE_MUL = 1,
    OP_MUL = 2,
    OP_MAX = 3,
    OP_RANKS_ABOVE = 4,
    OP_BF16_TO_FP32 = 5,
    OP_FP32_TO_BF16 = 6,
    OP_RESCALE = 7,
    OP_CEIL_CLAMP = 8,
    OP_INT_TO_FP32 = 9,
    OP_BF16_MIN = 10,
    OP_BF16_MAX = 11
  } op_e;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
    logic [31:0] expected2;
    int unsigned issued;
  } pending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ARITHMETIC CELLS
  logic  add_in_valid = 1'b0;
  fp32_t add_in_a;
  fp32_t add_in_b;
  logic  add_out_valid;
  fp32_t add_out_sum;
  logic  add_round_out_valid;
  fp32_t add_round_out_sum;
  logic  lane_in_valid = 1'b0;
  bf16_t lane_in_stream;
  fp32_t lane_in_coeff;
  logic  lane_out_valid;
  fp32_t lane_out_product;
  logic  mul_in_valid = 1'b0;
  fp32_t mul_in_a;
  fp32_t mul_in_b;
  logic  mul_out_valid;
  fp32_t mul_out_product;
  bf16_t mul_out_product_bf16;

  shr_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .in_a     (add_in_a),
      .in_b     (add_in_b),
      .out_valid(add_out_valid),
      .out_sum  (add_out_sum)
  );

  // The adder with its round stage takes the same operands.
  shr_fp32_add #(
      .ROUND_STAGE(1'b1)
  ) u_add_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .in_a     (add_in_a),
      .in_b     (add_in_b),
      .out_valid(add_round_out_valid),
      .out_sum  (add_round_out_sum)
  );

  shr_lane_mul u_lane_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (lane_in_valid),
      .in_stream  (lane_in_stream),
      .in_coeff   (lane_in_coeff),
      .out_valid  (lane_out_valid),
      .out_product(lane_out_product)
  );

  shr_fp32_mul u_mul (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (mul_in_valid),
      .in_a            (mul_in_a),
      .in_b            (mul_in_b),
      .out_valid       (mul_out_valid),
      .out_product     (mul_out_product),
      .out_product_bf16(mul_out_product_bf16)
  );

  pending_t add_queue[$];
  pending_t add_round_queue[$];
  pending_t lane_queue[$];
  pending_t mul_queue[$];

  function automatic void check(input string what, input logic [31:0] a, input logic [31:0] b,
                                input logic [31:0] got, input logic [31:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      $error("%s a=%08h b=%08h got %08h expected %08h", what, a, b, got, expected);
    end
  endfunction

  task automatic check_output(input string what, input logic out_valid, ref pending_t queue[$],
                              input logic [31:0] got, input logic [31:0] got2,
                              input int unsigned latency, input bit has_second);
    pending_t item;
    if (!out_valid) return;
    if (queue.size() == 0) begin
      failed++;
      $error("%s: out_valid with nothing issued", what);
      return;
    end
    item = queue.pop_front();
    if (cycle - item.issued != latency) begin
      failed++;
      $error("%s: result after %0d cycles, expected %0d", what, cycle - item.issued, latency);
    end
    check(what, item.a, item.b, got, item.expected);
    if (has_second) check({what, " bf16"}, item.a, item.b, got2, item.expected2);
  endtask

  // Results are sampled on the falling edge, between the flops that make them.
  always @(negedge clk) begin
    if (rst_n) begin
      check_output("add", add_out_valid, add_queue, add_out_sum, '0, ADD_LATENCY, 1'b0);
      check_output("add_round", add_round_out_valid, add_round_queue, add_round_out_sum, '0,
                   ADD_ROUND_LATENCY, 1'b0);
      check_output("lane_mul", lane_out_valid, lane_queue, lane_out_product, '0, LANE_LATENCY,
                   1'b0);
      check_output("mul", mul_out_valid, mul_queue, mul_out_product, {16'h0, mul_out_product_bf16},
                   MUL_LATENCY, 1'b1);
    end
  end

  function automatic void check_function(input op_e op, input logic [31:0] a, input logic [31:0] b,
                                         input logic [31:0] expected);
    case (op)
      OP_MAX: check("fp32_max", a, b, fp32_max(a, b), expected);
      OP_RANKS_ABOVE: check("fp32_ranks_above", a, b, 32'(fp32_ranks_above(a, b)), expected);
      OP_BF16_TO_FP32: check("bf16_to_fp32", a, b, bf16_to_fp32(a[15:0]), expected);
      OP_FP32_TO_BF16: check("fp32_to_bf16", a, b, 32'(fp32_to_bf16(a)), expected);
      OP_RESCALE: check("fp32_rescale", a, b, fp32_rescale(a, b[7:0]), expected);
      OP_CEIL_CLAMP: check("fp32_ceil_clamp", a, b, {22'h0, fp32_ceil_clamp(a)}, expected);
      OP_INT_TO_FP32: check("int_to_fp32", a, b, int_to_fp32(a[9:0]), expected);
      OP_BF16_MIN: check("bf16_min", a, b, 32'(bf16_min(a[15:0], b[15:0])), expected);
      OP_BF16_MAX: check("bf16_max", a, b, 32'(bf16_max(a[15:0], b[15:0])), expected);
      default: begin
        failed++;
        $error("unknown operation %0d in the vectors", op);
      end
    endcase
  endfunction

  // VECTOR DRIVER
  // Idle cycles carry random operands with in_valid low, which must change nothing.
  task automatic run_vectors();
    string path;
    int file;
    int fields;
    int unsigned op;
    logic [31:0] a, b, expected, expected2;
    int unsigned vectors = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%h %h %h %h %h\n", op, a, b, expected, expected2);
      if (fields <= 0) break;
      if (fields != 5) $fatal(1, "bad vector line %0d in %s", vectors + 1, path);
      vectors++;
      @(negedge clk);
      add_in_valid = 1'b0;
      lane_in_valid = 1'b0;
      mul_in_valid = 1'b0;
      add_in_a = $urandom;
      add_in_b = $urandom;
      lane_in_stream = 16'($urandom);
      lane_in_coeff = $urandom;
      mul_in_a = $urandom;
      mul_in_b = $urandom;
      case (op_e'(op))
        OP_ADD: begin
          add_in_valid = 1'b1;
          add_in_a = a;
          add_in_b = b;
          add_queue.push_back('{a, b, expected, expected2, cycle});
          add_round_queue.push_back('{a, b, expected, expected2, cycle});
        end
        OP_LANE_MUL: begin
          lane_in_valid  = 1'b1;
          lane_in_stream = a[15:0];
          lane_in_coeff  = b;
          lane_queue.push_back('{a, b, expected, expected2, cycle});
        end
        OP_MUL: begin
          mul_in_valid = 1'b1;
          mul_in_a = a;
          mul_in_b = b;
          mul_queue.push_back('{a, b, expected, expected2, cycle});
        end
        default: check_function(op_e'(op), a, b, expected);
      endcase
    end
    $fclose(file);
    if (vectors == 0) $fatal(1, "no vectors read from %s", path);
    @(negedge clk);
    add_in_valid  = 1'b0;
    lane_in_valid = 1'b0;
    mul_in_valid  = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (add_queue.size() + add_round_queue.size() + lane_queue.size() + mul_queue.size() != 0) begin
      failed++;
      $error("results missing: %0d add, %0d add_round, %0d lane, %0d mul", add_queue.size(),
             add_round_queue.size(), lane_queue.size(), mul_queue.size());
    end
  endtask

  // FIFO AND RAM
  int unsigned fifo_passed;
  int unsigned fifo_failed;
  logic fifo_done;
  int unsigned control_passed;
  int unsigned control_failed;
  logic control_done;
  int unsigned ram_passed[3];
  int unsigned ram_failed[3];
  logic [2:0] ram_done;

  tb_fifo_probe #(
      .WIDTH(16),
      .DEPTH(3)
  ) u_fifo_probe (
      .clk   (clk),
      .start (rst_n),
      .passed(fifo_passed),
      .failed(fifo_failed),
      .done  (fifo_done)
  );

  tb_control_probe u_control_probe (
      .clk   (clk),
      .start (rst_n),
      .passed(control_passed),
      .failed(control_failed),
      .done  (control_done)
  );

  tb_ram_probe #(
      .WORDS(64),
      .WIDTH(32)
  ) u_ram_flops (
      .clk   (clk),
      .start (rst_n),
      .passed(ram_passed[0]),
      .failed(ram_failed[0]),
      .done  (ram_done[0])
  );

  tb_ram_probe #(
      .WORDS(128),
      .WIDTH(48)
  ) u_ram_small (
      .clk   (clk),
      .start (rst_n),
      .passed(ram_passed[1]),
      .failed(ram_failed[1]),
      .done  (ram_done[1])
  );

  tb_ram_probe #(
      .WORDS(256),
      .WIDTH(300)
  ) u_ram_large (
      .clk   (clk),
      .start (rst_n),
      .passed(ram_passed[2]),
      .failed(ram_failed[2]),
      .done  (ram_done[2])
  );

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_vectors();
    wait (fifo_done && control_done && ram_done == '1);
    passed += fifo_passed + control_passed + ram_passed[0] + ram_passed[1] + ram_passed[2];
    failed += fifo_failed + control_failed + ram_failed[0] + ram_failed[1] + ram_failed[2];
    $display("test-common: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test-common failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "test-common: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
