// Append hazard table: one frame a job tag, checked by every summary read.
module shr_walker_hazard
  import shr_pkg::*;
#(
    parameter int unsigned FRAME_HI_BITS = ADDR_W - 9  // frame addresses in 512-byte units
) (
    input logic clk,
    input logic rst_n,
    input job_t own_job, // the job being issued, left out of its own checks

    // ENTRIES
    input  logic                                        make_valid,
    input  logic [FRAME_HI_BITS-1:0]                    make_frame_hi,
    input  logic                                        clear_valid,
    input  job_t                                        clear_job,
    output logic [         JOBS-1:0][FRAME_HI_BITS-1:0] frame_hi,

    // CHECKS
    input  logic [FRAME_HI_BITS-1:0] summary_frame_hi,
    output logic                     summary_hit,
    input  logic [FRAME_HI_BITS-1:0] append_frame_hi,
    output logic                     append_hit
);

  logic [JOBS-1:0] valid_q;

  function automatic logic match(input logic [JOBS-1:0] valid_entries,
                                 input logic [JOBS-1:0][FRAME_HI_BITS-1:0] frames, input job_t own,
                                 input logic [FRAME_HI_BITS-1:0] frame);
    logic hit;
    hit = 1'b0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (valid_entries[entry] && job_t'(entry) != own && frames[entry] == frame) hit = 1'b1;
    end
    return hit;
  endfunction

  assign summary_hit = match(valid_q, frame_hi, own_job, summary_frame_hi);
  assign append_hit  = match(valid_q, frame_hi, own_job, append_frame_hi);

  // ENTRIES
  // An entry is made at the append's key read and cleared on its summary B or its failed end
  // marker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (clear_valid) valid_q[clear_job] <= 1'b0;
      if (make_valid) valid_q[own_job] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (make_valid) frame_hi[own_job] <= make_frame_hi;
  end

endmodule
