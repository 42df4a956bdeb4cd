// Unit testbench of the multiply array against vectors from the specification's arithmetic.
module tb_mul_array;
  import shr_pkg::*;

  localparam int MAX_BEATS = 4096;
  localparam int MAX_PROBS = 64;
  localparam int MAX_ITEMS = 2048;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int DRAIN_CYCLES = 64;

  // VECTORS
  logic [555:0] beat_mem[MAX_BEATS];
  logic [19:0] beat_ctl_mem[MAX_BEATS];
  logic [2095:0] prob_mem[MAX_PROBS];
  logic [15:0] prob_ctl_mem[MAX_PROBS];
  logic [59:0] score_mem[MAX_ITEMS];
  logic [159:0] logit_mem[MAX_ITEMS];
  logic [4143:0] product_mem[MAX_ITEMS];
  logic [31:0] count_mem[15];

  int num_beats, num_probs, num_scores, num_logits, num_products;
  int section_beats, section_scores, section_logits, section_products;
  int expected_lane_loads;
  int reset_beats, reset_probs, reset_scores, reset_logits, reset_products;

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) dir = "build/mul/vectors";
    $readmemh({dir, "/beats.hex"}, beat_mem);
    $readmemh({dir, "/beat_ctl.hex"}, beat_ctl_mem);
    $readmemh({dir, "/probs.hex"}, prob_mem);
    $readmemh({dir, "/prob_ctl.hex"}, prob_ctl_mem);
    $readmemh({dir, "/scores.hex"}, score_mem);
    $readmemh({dir, "/logits.hex"}, logit_mem);
    $readmemh({dir, "/products.hex"}, product_mem);
    $readmemh({dir, "/counts.hex"}, count_mem);
    num_beats = count_mem[0];
    num_probs = count_mem[1];
    num_scores = count_mem[2];
    num_logits = count_mem[3];
    num_products = count_mem[4];
    section_beats = count_mem[5];
    section_scores = count_mem[6];
    section_logits = count_mem[7];
    section_products = count_mem[8];
    expected_lane_loads = count_mem[9];
    reset_beats = count_mem[10];
    reset_probs = count_mem[11];
    reset_scores = count_mem[12];
    reset_logits = count_mem[13];
    reset_products = count_mem[14];
    if (num_beats == 0 || num_beats > MAX_BEATS)
      $fatal(1, "vectors missing or too large in %s", dir);
  end

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  int   cycle;

  always #1 clk = !clk;


  // DUT
  job_params_t [JOBS-1:0] fe_all_job_params;
  logic axi_mul_beat_valid;
  logic mul_axi_beat_ready;
  stream_t axi_mul_beat;
  logic mul_topk_score_valid;
  logic topk_mul_score_ready;
  score_t mul_topk_score;
  logic mul_softmax_logit_valid;
  logic softmax_mul_logit_ready;
  logit_t mul_softmax_logit;
  logic softmax_mul_prob_valid;
  logic mul_softmax_prob_ready;
  prob_page_t softmax_mul_prob;
  logic mul_output_product_valid;
  logic output_mul_product_ready;
  product_t mul_output_product;

  shr_mul_array dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .fe_all_job_params       (fe_all_job_params),
      .axi_mul_beat_valid      (axi_mul_beat_valid),
      .mul_axi_beat_ready      (mul_axi_beat_ready),
      .axi_mul_beat            (axi_mul_beat),
      .mul_topk_score_valid    (mul_topk_score_valid),
      .topk_mul_score_ready    (topk_mul_score_ready),
      .mul_topk_score          (mul_topk_score),
      .mul_softmax_logit_valid (mul_softmax_logit_valid),
      .softmax_mul_logit_ready (softmax_mul_logit_ready),
      .mul_softmax_logit       (mul_softmax_logit),
      .softmax_mul_prob_valid  (softmax_mul_prob_valid),
      .mul_softmax_prob_ready  (mul_softmax_prob_ready),
      .softmax_mul_prob        (softmax_mul_prob),
      .mul_output_product_valid(mul_output_product_valid),
      .output_mul_product_ready(output_mul_product_ready),
      .mul_output_product      (mul_output_product)
  );

  // STATISTICS
  int passed, failed;
  int beat_index, prob_index, score_index, logit_index, product_index;
  int valid_beats, lane_load_cycles;
  int valid_beats_before_reset, lane_loads_before_reset;
  int summary_first, summary_last, summary_count;
  int pass2_first, pass2_last, pass2_count;
  int   prob_wait_cycles;
  logic in_section;

  assign in_section = beat_index < section_beats;

  // BEAT DRIVER
  // Inputs change with nonblocking assignments so that the design samples them a cycle later.
  task automatic present(int index);
    stream_t beat;
    beat = beat_mem[index][551:0];
    axi_mul_beat <= beat;
    fe_all_job_params[beat.tag.job].heads <= beat_ctl_mem[index][16:14];
    fe_all_job_params[beat.tag.job].pages <= beat_ctl_mem[index][13:0];
  endtask

  // The last section waits for every earlier result, runs with outputs stalled, is reset in
  // mid-traffic and is then replayed from its first beat, presented in the first cycle after reset.
  localparam int RESET_AFTER_CYCLES = 40;
  localparam int RESET_CYCLES = 3;

  typedef enum logic [1:0] {
    PHASE_RUN,
    PHASE_STALLED,
    PHASE_REPLAY
  } phase_e;

  phase_e phase;
  logic earlier_done;
  int reset_count;

  assign earlier_done = score_index >= reset_scores && logit_index >= reset_logits &&
      product_index >= reset_products && prob_index >= reset_probs;

  initial begin
    int stalled_cycles;
    fe_all_job_params = '0;
    axi_mul_beat_valid = 1'b0;
    axi_mul_beat = '0;
    beat_index = 0;
    summary_count = 0;
    pass2_count = 0;
    valid_beats = 0;
    reset_count = 0;
    phase = PHASE_RUN;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    present(0);
    axi_mul_beat_valid <= 1'b1;
    forever begin
      @(posedge clk);
      if (axi_mul_beat_valid && mul_axi_beat_ready) begin
        valid_beats++;
        if (beat_index < section_beats) begin
          if (axi_mul_beat.tag.cls == CLASS_SUMMARY) begin
            if (summary_count == 0) summary_first = cycle;
            summary_last = cycle;
            summary_count++;
          end
          if (axi_mul_beat.tag.cls == CLASS_KEY || axi_mul_beat.tag.cls == CLASS_VALUE) begin
            if (pass2_count == 0) pass2_first = cycle;
            pass2_last = cycle;
            pass2_count++;
          end
        end
        beat_index++;
        axi_mul_beat_valid <= 1'b0;
      end

      if (phase == PHASE_STALLED && ++stalled_cycles == RESET_AFTER_CYCLES) begin
        rst_n <= 1'b0;
        axi_mul_beat_valid <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        reset_count++;
        beat_index = reset_beats;
        phase = PHASE_REPLAY;
        rst_n <= 1'b1;
        present(beat_index);
        axi_mul_beat_valid <= 1'b1;
      end else if ((!axi_mul_beat_valid || mul_axi_beat_ready) && beat_index < num_beats) begin
        if (beat_index == reset_beats && phase == PHASE_RUN) begin
          if (earlier_done) begin
            valid_beats_before_reset = valid_beats;
            lane_loads_before_reset = lane_load_cycles;
            phase = PHASE_STALLED;
            stalled_cycles = 0;
            present(beat_index);
            axi_mul_beat_valid <= 1'b1;
          end
        end else if (beat_index < section_beats || $urandom_range(99) < 75) begin
          present(beat_index);
          axi_mul_beat_valid <= 1'b1;
        end
      end
    end
  end

  // PROBABILITY PAGES
  int prob_wait;

  initial begin
    softmax_mul_prob_valid = 1'b0;
    softmax_mul_prob = '0;
    prob_index = 0;
    prob_wait = -1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        softmax_mul_prob_valid <= 1'b0;
        if (phase != PHASE_RUN) prob_index = reset_probs;
        prob_wait = -1;
      end else if (softmax_mul_prob_valid && mul_softmax_prob_ready) begin
        prob_index++;
        softmax_mul_prob_valid <= 1'b0;
        prob_wait = -1;
      end else if (!softmax_mul_prob_valid && prob_index < num_probs &&
                   (prob_index < reset_probs || phase != PHASE_RUN)) begin
        if (prob_wait < 0) begin
          if (prob_ctl_mem[prob_index] != 16'hffff) prob_wait = prob_ctl_mem[prob_index];
          else prob_wait = in_section ? 0 : $urandom_range(30);
        end
        if (prob_wait == 0) begin
          softmax_mul_prob <= prob_mem[prob_index][2094:0];
          softmax_mul_prob_valid <= 1'b1;
        end else begin
          prob_wait--;
        end
      end
    end
  end

  // OUTPUT CHECKS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      topk_mul_score_ready <= 1'b0;
      softmax_mul_logit_ready <= 1'b0;
      output_mul_product_ready <= 1'b0;
    end else begin
      if (|dut.head_load_s0) lane_load_cycles++;
      // A V beat at the head of the array with no probabilities of its page on offer.
      if (in_section && pass2_count > 0 && dut.beat_valid_s0 && dut.is_value_s0 &&
          !dut.prob_match_s0)
        prob_wait_cycles++;

      if (mul_topk_score_valid && topk_mul_score_ready) begin
        if (score_index >= num_scores) begin
          $display("MISMATCH score %0d: unexpected %h", score_index, mul_topk_score);
          failed++;
        end else if (mul_topk_score !== score_mem[score_index][56:0]) begin
          $display("MISMATCH score %0d: got %h expected %h", score_index, mul_topk_score,
                   score_mem[score_index][56:0]);
          failed++;
        end else begin
          passed++;
        end
        score_index++;
      end

      if (mul_softmax_logit_valid && softmax_mul_logit_ready) begin
        if (logit_index >= num_logits) begin
          $display("MISMATCH logit %0d: unexpected %h", logit_index, mul_softmax_logit);
          failed++;
        end else if (mul_softmax_logit !== logit_mem[logit_index][158:0]) begin
          $display("MISMATCH logit %0d: got %h expected %h", logit_index, mul_softmax_logit,
                   logit_mem[logit_index][158:0]);
          failed++;
        end else begin
          passed++;
        end
        logit_index++;
      end

      if (mul_output_product_valid && output_mul_product_ready) begin
        if (product_index >= num_products) begin
          $display("MISMATCH product %0d: unexpected item", product_index);
          failed++;
        end else if (mul_output_product !== product_mem[product_index][4142:0]) begin
          $display("MISMATCH product %0d: header got %h expected %h", product_index,
                   mul_output_product[4142:4096], product_mem[product_index][4142:4096]);
          for (int lane = 0; lane < HEADS * GROUP_CHANNELS; lane++) begin
            if (mul_output_product[32*lane+:32] !== product_mem[product_index][32*lane+:32]) begin
              $display("  head %0d lane %0d: got %h expected %h", lane / GROUP_CHANNELS,
                       lane % GROUP_CHANNELS, mul_output_product[32*lane+:32],
                       product_mem[product_index][32*lane+:32]);
            end
          end
          failed++;
        end else begin
          passed++;
        end
        product_index++;
      end

      // Section A outputs see no backpressure; later ones see random stalls.
      topk_mul_score_ready <= phase != PHASE_STALLED &&
          (score_index < section_scores || $urandom_range(
          99
      ) < 60);
      softmax_mul_logit_ready <= phase != PHASE_STALLED &&
          (logit_index < section_logits || $urandom_range(
          99
      ) < 60);
      output_mul_product_ready <= phase != PHASE_STALLED &&
          (product_index < section_products || $urandom_range(
          99
      ) < 60);
    end
  end

  // RESULTS
  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  initial begin
    real summary_rate, pass2_rate, pass2_busy_rate, load_ratio;
    passed = 0;
    failed = 0;
    lane_load_cycles = 0;
    prob_wait_cycles = 0;
    score_index = 0;
    logit_index = 0;
    product_index = 0;
    cycle = 0;
    wait (rst_n === 1'b1);
    while (cycle < WATCHDOG_CYCLES && !(beat_index >= num_beats && prob_index >= num_probs &&
           score_index >= num_scores && logit_index >= num_logits && product_index >= num_products))
    @(posedge clk);
    if (cycle >= WATCHDOG_CYCLES) begin
      $display(
          "FAIL watchdog at cycle %0d: beats %0d/%0d probs %0d/%0d scores %0d/%0d logits %0d/%0d products %0d/%0d",
          cycle, beat_index, num_beats, prob_index, num_probs, score_index, num_scores,
          logit_index, num_logits, product_index, num_products);
      failed++;
    end
    repeat (DRAIN_CYCLES) @(posedge clk);
    check(score_index == num_scores && logit_index == num_logits && product_index == num_products,
          "item counts after drain");

    summary_rate = real'(summary_count) / real'(summary_last - summary_first + 1);
    pass2_rate = real'(pass2_count) / real'(pass2_last - pass2_first + 1);
    pass2_busy_rate = real'(pass2_count) / real'(pass2_last - pass2_first + 1 - prob_wait_cycles);
    load_ratio = real'(lane_loads_before_reset) / real'(valid_beats_before_reset);
    $display("pass-1 accepted-beat rate: %0d beats in %0d cycles (%0.4f a cycle)", summary_count,
             summary_last - summary_first + 1, summary_rate);
    $display(
        "pass-2 K/V accepted-beat rate: %0d beats in %0d cycles (%0.4f a cycle), %0d cycles waiting for probabilities, %0.4f a cycle without them",
        pass2_count, pass2_last - pass2_first + 1, pass2_rate, prob_wait_cycles, pass2_busy_rate);
    $display(
        "operand-register enable cycles before the reset: %0d against %0d valid beats (%0.4f), expected %0d",
        lane_loads_before_reset, valid_beats_before_reset, load_ratio, expected_lane_loads);
    check(summary_count > 0 && summary_count == summary_last - summary_first + 1,
          "pass-1 rate below one beat a cycle");
    check(pass2_count > 0 && pass2_count == pass2_last - pass2_first + 1 - prob_wait_cycles,
          "pass-2 rate below one beat a cycle outside probability waits");
    check(lane_loads_before_reset == expected_lane_loads, "operand-register enable count");
    check(load_ratio <= 1.02, "operand-register enables above 1.02 of valid beats");

    check(reset_count == 1, "reset in mid-traffic");
    check(dut.u_shr_mul_array_checker.errors == 0, "checker assertions");
    $display("test-mul_array: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("test-mul_array failed");
    $finish;
  end

endmodule
