// Assertions on the output unit's handshakes, accumulator reuse and job sequence.
module shr_output_checker
  import shr_pkg::*;
  import shr_fp_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input job_params_t [                  JOBS-1:0]      fe_all_job_params,
    input logic                                          mul_output_product_valid,
    input logic                                          output_mul_product_ready,
    input product_t                                      mul_output_product,
    input logic                                          softmax_output_sums_valid,
    input logic                                          output_softmax_sums_ready,
    input sums_t                                         softmax_output_sums,
    input logic                                          output_axi_wr_valid,
    input logic                                          axi_output_wr_ready,
    input wr_beat_t                                      output_axi_wr,
    input logic                                          axi_output_b_valid,
    input logic                                          output_fe_done_valid,
    input logic                                          accumulating,
    input logic        [                 HEADS-1:0]      lane_issue,
    input logic        [FP32_ADD_ROUND_LATENCY-1:0]      adds_valid,
    input logic        [FP32_ADD_ROUND_LATENCY-1:0][1:0] adds_group,
    input job_t                                          marker_job,
    input logic                                          recip_start,
    input job_t                                          sums_job,
    input logic                                          writer_busy
);

  // Properties start one edge after reset, so that $past and |=> never reach
  // back into reset or across the stopped clock before it.
  logic warm;
  logic armed;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      warm  <= 1'b0;
      armed <= 1'b0;
    end else begin
      warm  <= 1'b1;
      armed <= warm;
    end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  logic product_take;
  logic beat_take;
  logic sums_take;
  logic wr_take;

  assign product_take = mul_output_product_valid && output_mul_product_ready;
  assign beat_take = product_take && !mul_output_product.end_marker;
  assign sums_take = softmax_output_sums_valid && output_softmax_sums_ready;
  assign wr_take = output_axi_wr_valid && axi_output_wr_ready;

  // RESET
  // Checked from the second edge in reset, as a random start state may hold rst_n low with no edge.
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;
  always @(posedge clk) begin
    if (!rst_n && reset_edges != 0) begin
      ready_low_in_reset :
      assert (!output_mul_product_ready && !output_softmax_sums_ready && !output_axi_wr_valid &&
              !output_fe_done_valid);
    end
  end

  // INPUT HANDSHAKES
  product_held :
  assert property (mul_output_product_valid && !output_mul_product_ready |=>
                   mul_output_product_valid && $stable(
      mul_output_product
  ));

  sums_held :
  assert property (softmax_output_sums_valid && !output_softmax_sums_ready |=>
                   softmax_output_sums_valid && $stable(
      softmax_output_sums
  ));

  sums_of_marker_job :
  assert property (recip_start |-> sums_job == marker_job);

  masked_beat_has_no_rescale :
  assert property (beat_take && mul_output_product.skip |-> !mul_output_product.rescale);

  // JOB SEQUENCE
  // Once a marker is taken, nothing more enters until the accumulators have been read out.
  next_job_held_back :
  assert property (!accumulating |-> !output_mul_product_ready);

  marker_closes_intake :
  assert property (product_take && mul_output_product.end_marker |=> !output_mul_product_ready);

  // ACCUMULATORS
  // An add must not read a group whose previous add is still in the adders, but for the one
  // whose sum is written at this edge, which the read takes straight from the adder.
  for (genvar stage = 0; stage + 1 < FP32_ADD_ROUND_LATENCY; stage++) begin : g_stage
    group_reuse_distance :
    assert property (lane_issue != '0 |->
                     !(adds_valid[stage] && adds_group[stage] == mul_output_product.group));
  end

  for (genvar head = 0; head < HEADS; head++) begin : g_head
    inactive_head_idle :
    assert property (lane_issue[head] |->
                     3'(head) < fe_all_job_params[mul_output_product.job].heads);
  end

  // WRITE CHANNEL
  logic burst_open;
  addr_t burst_addr;
  len_t burst_len;
  logic [2:0] burst_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open  <= 1'b0;
      burst_beats <= '0;
    end else if (wr_take) begin
      burst_open  <= !output_axi_wr.last;
      burst_beats <= output_axi_wr.last ? '0 : burst_beats + 1'b1;
      burst_addr  <= output_axi_wr.addr;
      burst_len   <= output_axi_wr.len;
    end
  end

  write_held :
  assert property (output_axi_wr_valid && !axi_output_wr_ready |=> output_axi_wr_valid && $stable(
      output_axi_wr
  ));

  burst_fields_held :
  assert property (wr_take && burst_open |->
                   output_axi_wr.addr == burst_addr && output_axi_wr.len == burst_len);

  last_on_last_beat :
  assert property (wr_take |-> output_axi_wr.last == (3'(burst_beats) == 3'(output_axi_wr.len)));

  response_only_when_written :
  assert property (axi_output_b_valid |-> writer_busy);

endmodule

bind shr_output shr_output_checker u_output_checker (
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
    .output_fe_done_valid     (output_fe_done_valid),
    .accumulating             (state == STATE_ACCUMULATE),
    .lane_issue               (lane_issue),
    .adds_valid               (u_group_line.valid_q),
    .adds_group               (u_group_line.data_q),
    .marker_job               (marker_job),
    .recip_start              (recip_start),
    .sums_job                 (sums_job),
    .writer_busy              (writer_busy)
);
