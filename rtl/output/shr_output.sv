// Output unit: accumulators, per-page rescale, reciprocal, BF16 rounding and write-back.
module shr_output
  import shr_pkg::*;
  import shr_fp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input job_params_t [JOBS-1:0] fe_all_job_params,

    input  logic     mul_output_product_valid,
    output logic     output_mul_product_ready,
    input  product_t mul_output_product,

    input  logic  softmax_output_sums_valid,
    output logic  output_softmax_sums_ready,
    input  sums_t softmax_output_sums,

    output logic     output_axi_wr_valid,
    input  logic     axi_output_wr_ready,
    output wr_beat_t output_axi_wr,
    input  logic     axi_output_b_valid,
    input  resp_t    axi_output_b_resp,

    output logic  output_fe_done_valid,
    output done_t output_fe_done
);

  localparam int unsigned GROUP_W = $clog2(GROUPS);

  typedef enum logic [2:0] {
    STATE_ACCUMULATE,
    STATE_DRAIN,
    STATE_DISCARD,  // error reported, its sums still to come
    STATE_RECIP,
    STATE_READOUT
  } state_e;

  state_e state;
  logic product_take;
  logic beat_take;
  logic marker_take;
  logic sums_take;
  logic [2:0] beat_heads;
  logic [HEADS-1:0] lane_issue;

  assign product_take = mul_output_product_valid && output_mul_product_ready;
  assign beat_take = product_take && !mul_output_product.end_marker;
  assign marker_take = product_take && mul_output_product.end_marker;
  assign sums_take = softmax_output_sums_valid && output_softmax_sums_ready;
  assign beat_heads = fe_all_job_params[mul_output_product.job].heads;

  // Inactive heads and masked tokens leave their adders unloaded.
  always_comb begin
    for (int unsigned head = 0; head < HEADS; head++) begin
      lane_issue[head] = beat_take && !mul_output_product.skip && 3'(head) < beat_heads;
    end
  end

  // ACCUMULATORS
  // A group's accumulators are reused every four beats. The adders round in a fourth stage,
  // so a sum is written back on the edge that ends the cycle in which the next beat of its
  // group may already read it, and that read takes the sum straight from the adder. The
  // last adder stage then drives only a flop and this select, because the adder with the
  // accumulator's write select behind it did not fit in the cycle. A group not yet written
  // in this job reads as +0, so no clear of the whole array is needed between jobs.
  fp32_t [HEADS-1:0][GROUPS-1:0][GROUP_CHANNELS-1:0] accumulators;
  logic [HEADS-1:0][GROUPS-1:0] fresh;
  logic release_job;
  logic bypass;
  fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] add_in_acc;
  fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] beat_products;
  logic [HEADS-1:0][GROUP_CHANNELS-1:0] add_out_valid;
  fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] add_out_sum;
  logic group_valid;
  logic [GROUP_W-1:0] group_done;

  assign beat_products = mul_output_product.products;
  assign bypass = group_valid && group_done == mul_output_product.group;

  always_comb begin
    for (int unsigned head = 0; head < HEADS; head++) begin
      for (int unsigned lane = 0; lane < GROUP_CHANNELS; lane++) begin
        if (fresh[head][mul_output_product.group]) add_in_acc[head][lane] = '0;
        else if (bypass && add_out_valid[head][lane])
          add_in_acc[head][lane] = add_out_sum[head][lane];
        else add_in_acc[head][lane] = accumulators[head][mul_output_product.group][lane];
        if (mul_output_product.rescale) begin
          add_in_acc[head][lane] =
              fp32_rescale(add_in_acc[head][lane], mul_output_product.shift[head]);
        end
      end
    end
  end

  for (genvar head = 0; head < HEADS; head++) begin : g_head
    for (genvar lane = 0; lane < GROUP_CHANNELS; lane++) begin : g_lane
      shr_fp32_add #(
          .ROUND_STAGE(1'b1)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (lane_issue[head]),
          .in_a     (add_in_acc[head][lane]),
          .in_b     (beat_products[head][lane]),
          .out_valid(add_out_valid[head][lane]),
          .out_sum  (add_out_sum[head][lane])
      );
    end
  end

  // Group of each beat beside the adders
  logic adds_busy;

  shr_delay_line #(
      .WIDTH (GROUP_W),
      .STAGES(FP32_ADD_ROUND_LATENCY)
  ) u_group_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_issue != '0),
      .in_data  (mul_output_product.group),
      .out_valid(group_valid),
      .out_data (group_done),
      .busy     (adds_busy)
  );

  always_ff @(posedge clk) begin
    for (int unsigned head = 0; head < HEADS; head++) begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        for (int unsigned lane = 0; lane < GROUP_CHANNELS; lane++) begin
          if (add_out_valid[head][lane] && group_done == GROUP_W'(group)) begin
            accumulators[head][group][lane] <= add_out_sum[head][lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '1;
    end else if (release_job) begin
      fresh <= '1;
    end else begin
      for (int unsigned head = 0; head < HEADS; head++) begin
        if (lane_issue[head]) fresh[head][mul_output_product.group] <= 1'b0;
      end
    end
  end

  // END MARKER AND SUMS
  // The softmax unit sends one sums item for every marker, in job order, and they are taken
  // whenever none are held. An error marker reports done at once, but when its sums have not
  // come yet the next job's products wait until they have come and been dropped. Sums held
  // past their own marker would block the softmax unit's next sums, and behind them its pages.
  job_t marker_job;
  status_t marker_status;
  logic sums_held;
  job_t sums_job;
  fp32_t [HEADS-1:0] sums;
  logic sums_match;
  logic sums_drop;

  always_ff @(posedge clk) begin
    if (marker_take) begin
      marker_job <= mul_output_product.job;
      marker_status <= mul_output_product.status;
    end
    if (sums_take) begin
      sums_job <= softmax_output_sums.job;
      sums <= softmax_output_sums.totals;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_softmax_sums_ready <= 1'b0;
      sums_held <= 1'b0;
    end else begin
      output_softmax_sums_ready <= !sums_take && !(sums_held && !sums_drop);
      if (sums_take) sums_held <= 1'b1;
      else if (sums_drop) sums_held <= 1'b0;
    end
  end

  // JOB SEQUENCE
  // Products of the next job wait in the multiply array until this job's accumulators have
  // been read into the output multipliers. A marker also waits for the previous job's write
  // responses, so that done reports leave in job order.
  logic drained;
  logic error_done;
  logic discard_done;
  logic recip_start;
  logic recip_done;
  fp32_t [HEADS-1:0] recip;
  logic writer_start;
  logic writer_read_out;
  logic writer_busy;
  logic writer_done;
  done_t writer_report;

  assign sums_match = sums_held && sums_job == marker_job;
  assign drained = state == STATE_DRAIN && !adds_busy && !writer_busy;
  assign error_done = drained && marker_status != STATUS_OK;
  assign recip_start = drained && marker_status == STATUS_OK && sums_match;
  assign writer_start = state == STATE_RECIP && recip_done;
  assign discard_done = (error_done || state == STATE_DISCARD) && sums_match;
  assign release_job = error_done || (state == STATE_READOUT && writer_read_out);
  assign sums_drop = discard_done || writer_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_ACCUMULATE;
      output_mul_product_ready <= 1'b0;
    end else begin
      case (state)
        STATE_ACCUMULATE: begin
          output_mul_product_ready <= !marker_take;
          if (marker_take) state <= STATE_DRAIN;
        end
        STATE_DRAIN: begin
          if (discard_done) begin
            state <= STATE_ACCUMULATE;
            output_mul_product_ready <= 1'b1;
          end else if (error_done) begin
            state <= STATE_DISCARD;
          end else if (recip_start) begin
            state <= STATE_RECIP;
          end
        end
        STATE_DISCARD: begin
          if (discard_done) begin
            state <= STATE_ACCUMULATE;
            output_mul_product_ready <= 1'b1;
          end
        end
        STATE_RECIP: begin
          if (recip_done) state <= STATE_READOUT;
        end
        STATE_READOUT: begin
          if (writer_read_out) begin
            state <= STATE_ACCUMULATE;
            output_mul_product_ready <= 1'b1;
          end
        end
        default: state <= STATE_ACCUMULATE;
      endcase
    end
  end

  // RECIPROCAL AND WRITE-BACK
  shr_output_recip u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(recip_start),
      .heads(fe_all_job_params[marker_job].heads),
      .sums (sums),
      .done (recip_done),
      .recip(recip)
  );

  shr_output_writer u_writer (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (writer_start),
      .job                (marker_job),
      .heads              (fe_all_job_params[marker_job].heads),
      .output_addr        (fe_all_job_params[marker_job].output_addr),
      .recip              (recip),
      .accumulators       (accumulators),
      .read_out           (writer_read_out),
      .busy               (writer_busy),
      .done               (writer_done),
      .done_report        (writer_report),
      .output_axi_wr_valid(output_axi_wr_valid),
      .axi_output_wr_ready(axi_output_wr_ready),
      .output_axi_wr      (output_axi_wr),
      .axi_output_b_valid (axi_output_b_valid),
      .axi_output_b_resp  (axi_output_b_resp)
  );

  // DONE REPORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) output_fe_done_valid <= 1'b0;
    else output_fe_done_valid <= error_done || writer_done;
  end

  always_ff @(posedge clk) begin
    if (error_done) begin
      output_fe_done.job <= marker_job;
      output_fe_done.status <= marker_status;
    end else if (writer_done) begin
      output_fe_done <= writer_report;
    end
  end

endmodule
