// Output queue whose head entry is the output flop; space is reserved ahead by the caller.
module shr_mul_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 3,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic [COUNT_BITS-1:0]            count_q;
  logic                             valid_q;
  logic [     DEPTH-1:0][WIDTH-1:0] entry_q;
  logic                             pop;
  logic [COUNT_BITS-1:0]            count_d;
  logic [COUNT_BITS-1:0]            write_slot;

  assign pop = valid_q && out_ready;
  assign count_d = count_q + COUNT_BITS'(push_valid) - COUNT_BITS'(pop);
  assign write_slot = count_q - COUNT_BITS'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      count_q <= count_d;
      valid_q <= count_d != '0;
    end
  end

  // SHIFT TOWARDS THE HEAD
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (pop && slot + 1 < DEPTH && COUNT_BITS'(slot + 1) < count_q) begin
        entry_q[slot] <= entry_q[slot+1];
      end else if (push_valid && COUNT_BITS'(slot) == write_slot) begin
        entry_q[slot] <= push_data;
      end
    end
  end

  assign out_valid = valid_q;
  assign out_data  = entry_q[0];

endmodule
