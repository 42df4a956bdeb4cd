// Push and pop counts of a queue and the one entry that a proof tracks.
module shr_queue_tracker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned INDEX_BITS = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     WIDTH-1:0] push_data,
    input  logic                  pop,
    input  logic [INDEX_BITS-1:0] track_index,
    output logic [INDEX_BITS-1:0] push_index,
    output logic [INDEX_BITS-1:0] pop_index,
    output logic                  track_held,   // pushed and not yet popped
    output logic [     WIDTH-1:0] track_data
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_index <= '0;
      pop_index  <= '0;
      track_held <= 1'b0;
    end else begin
      if (push) push_index <= push_index + 1'b1;
      if (pop) pop_index <= pop_index + 1'b1;
      if (push && push_index == track_index) track_held <= 1'b1;
      else if (pop && pop_index == track_index) track_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push && push_index == track_index) track_data <= push_data;
  end

endmodule
