// Output write-back: acc * r rounded once to BF16, one burst of four beats per head, B count.
module shr_output_writer
  import shr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input job_t job,
    input logic [2:0] heads,
    input addr_t output_addr,
    input fp32_t [HEADS-1:0] recip,
    input fp32_t [HEADS-1:0][GROUPS-1:0][GROUP_CHANNELS-1:0] accumulators,
    output logic read_out,  // last accumulator taken
    output logic busy,
    output logic done,
    output done_t done_report,
    output logic output_axi_wr_valid,
    input logic axi_output_wr_ready,
    output wr_beat_t output_axi_wr,
    input logic axi_output_b_valid,
    input resp_t axi_output_b_resp
);

  localparam int unsigned LANES = 8;
  localparam int unsigned CHUNKS = GROUP_CHANNELS / LANES;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned HEAD_W = $clog2(HEADS);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned BEAT_W = HEAD_W + GROUP_W;
  localparam int unsigned BF16_W = 16;
  localparam int unsigned CHUNK_BITS = LANES * BF16_W;
  localparam len_t BURST_LEN = len_t'(GROUPS - 1);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_ISSUE,
    STATE_FILL,
    STATE_RESPONSES
  } state_e;

  state_e state;
  job_t job_q;
  logic [2:0] heads_q;
  addr_t output_addr_q;
  fp32_t [HEADS-1:0] recip_q;
  logic [BEAT_W-1:0] beat;  // head and group of the beat being built
  logic [CHUNK_W-1:0] issue_chunk;
  logic [CHUNK_W-1:0] fill_chunk;
  logic [2:0] responses;
  status_t status_q;

  logic [HEAD_W-1:0] beat_head;
  logic [GROUP_W-1:0] beat_group;
  logic last_beat;
  logic wr_accept;
  logic issue;

  assign beat_head = beat[BEAT_W-1:GROUP_W];
  assign beat_group = beat[GROUP_W-1:0];
  assign last_beat = 3'(beat_head) == heads_q - 3'd1 && beat_group == GROUP_W'(GROUPS - 1);
  assign wr_accept = output_axi_wr_valid && axi_output_wr_ready;
  assign issue = state == STATE_ISSUE;

  // JOB FIELDS
  always_ff @(posedge clk) begin
    if (start) begin
      job_q <= job;
      heads_q <= heads;
      output_addr_q <= output_addr;
      recip_q <= recip;
    end
  end

  // MULTIPLIERS
  // Eight lanes build a beat in four chunks; the beat register itself collects them, so a
  // new beat starts only once the previous one has been taken.
  fp32_t [LANES-1:0] lane_acc;
  logic  [LANES-1:0] lane_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t [LANES-1:0] lane_out_product;  // only the BF16 result is written
  /* verilator lint_on UNUSEDSIGNAL */
  bf16_t [LANES-1:0] lane_out_bf16;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_acc[lane] = accumulators[beat_head][beat_group][issue_chunk*LANES+lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    shr_fp32_mul u_mul (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (issue),
        .in_a            (lane_acc[lane]),
        .in_b            (recip_q[beat_head]),
        .out_valid       (lane_out_valid[lane]),
        .out_product     (lane_out_product[lane]),
        .out_product_bf16(lane_out_bf16[lane])
    );
  end

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      beat <= '0;
      issue_chunk <= '0;
      fill_chunk <= '0;
      output_axi_wr_valid <= 1'b0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (start) begin
            state <= STATE_ISSUE;
            beat <= '0;
            issue_chunk <= '0;
            fill_chunk <= '0;
          end
        end
        STATE_ISSUE: begin
          issue_chunk <= issue_chunk + 1'b1;
          if (issue_chunk == CHUNK_W'(CHUNKS - 1)) state <= STATE_FILL;
        end
        STATE_FILL: begin
          if (wr_accept) begin
            output_axi_wr_valid <= 1'b0;
            if (last_beat) begin
              state <= STATE_RESPONSES;
            end else begin
              state <= STATE_ISSUE;
              beat  <= beat + 1'b1;
            end
          end else if (lane_out_valid[0] && fill_chunk == CHUNK_W'(CHUNKS - 1)) begin
            output_axi_wr_valid <= 1'b1;
          end
        end
        default: begin
          if (done) state <= STATE_IDLE;
        end
      endcase
      if (lane_out_valid[0]) fill_chunk <= fill_chunk + 1'b1;
    end
  end

  assign read_out = issue && issue_chunk == CHUNK_W'(CHUNKS - 1) && last_beat;
  assign busy = state != STATE_IDLE;

  // BEAT REGISTER
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_out_valid[lane]) begin
        output_axi_wr.data[fill_chunk*CHUNK_BITS+lane*BF16_W+:BF16_W] <= lane_out_bf16[lane];
      end
    end
    if (issue && issue_chunk == '0) begin
      output_axi_wr.addr <= output_addr_q + addr_t'({beat_head, 8'h00});
      output_axi_wr.len  <= BURST_LEN;
      output_axi_wr.job  <= job_q;
      output_axi_wr.last <= beat_group == GROUP_W'(GROUPS - 1);
    end
  end

  // WRITE RESPONSES
  // The first failing response of the job gives its status.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responses <= '0;
      status_q  <= STATUS_OK;
    end else if (start) begin
      responses <= '0;
      status_q  <= STATUS_OK;
    end else if (axi_output_b_valid) begin
      responses <= responses + 1'b1;
      if (axi_output_b_resp != RESP_OKAY && status_q == STATUS_OK) begin
        status_q <= write_status(WCLIENT_OUTPUT, axi_output_b_resp);
      end
    end
  end

  assign done = busy && axi_output_b_valid && responses == heads_q - 3'd1;

  always_comb begin
    done_report.job = job_q;
    done_report.status = status_q;
    if (axi_output_b_resp != RESP_OKAY && status_q == STATUS_OK) begin
      done_report.status = write_status(WCLIENT_OUTPUT, axi_output_b_resp);
    end
  end

endmodule
