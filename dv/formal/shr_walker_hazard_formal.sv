// Formal harness of the append hazard table against a model of its entries.
module shr_walker_hazard_formal
  import shr_pkg::*;
#(
    parameter int unsigned FRAME_HI_BITS = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input job_t                     own_job,
    input logic                     make_valid,
    input logic [FRAME_HI_BITS-1:0] make_frame_hi,
    input logic                     clear_valid,
    input job_t                     clear_job,
    input logic                     summary_request,
    input logic [FRAME_HI_BITS-1:0] summary_frame_hi,
    input logic [FRAME_HI_BITS-1:0] append_frame_hi
);

  logic [JOBS-1:0][FRAME_HI_BITS-1:0] frame_hi;
  logic                               summary_hit;
  logic                               append_hit;

  shr_walker_hazard #(
      .FRAME_HI_BITS(FRAME_HI_BITS)
  ) u_hazard (
      .clk             (clk),
      .rst_n           (rst_n),
      .own_job         (own_job),
      .make_valid      (make_valid),
      .make_frame_hi   (make_frame_hi),
      .clear_valid     (clear_valid),
      .clear_job       (clear_job),
      .frame_hi        (frame_hi),
      .summary_frame_hi(summary_frame_hi),
      .summary_hit     (summary_hit),
      .append_frame_hi (append_frame_hi),
      .append_hit      (append_hit)
  );

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // ENVIRONMENT
  // A job makes its entry once, and its own clear never meets its make.
  logic [JOBS-1:0] live;
  logic [JOBS-1:0][FRAME_HI_BITS-1:0] live_frame;

  always_comb begin
    if (make_valid) assume (!live[own_job]);
    if (make_valid && clear_valid) assume (clear_job != own_job);
  end

  // ENTRY MODEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int entry = 0; entry < JOBS; entry++) begin
        if (make_valid && own_job == job_t'(entry)) live[entry] <= 1'b1;
        if (clear_valid && clear_job == job_t'(entry)) live[entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (make_valid) live_frame[own_job] <= make_frame_hi;
  end

  logic summary_expected;
  logic append_expected;

  always_comb begin
    summary_expected = 1'b0;
    append_expected  = 1'b0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (live[entry] && own_job != job_t'(entry)) begin
        if (live_frame[entry] == summary_frame_hi) summary_expected = 1'b1;
        if (live_frame[entry] == append_frame_hi) append_expected = 1'b1;
      end
    end
  end

  // The summary read issues only without a hit, as the walker's scheduler does.
  logic summary_issue;
  assign summary_issue = summary_request && !summary_hit;

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(summary_issue && summary_expected));
      assert (summary_hit == summary_expected);
      assert (append_hit == append_expected);
      for (int entry = 0; entry < JOBS; entry++) begin
        if (live[entry]) assert (frame_hi[entry] == live_frame[entry]);
      end
    end
  end
`endif

endmodule
