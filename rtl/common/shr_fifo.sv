// Flop-based FIFO with valid-ready on both sides.
module shr_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push_valid,
    output logic                  push_ready,
    input  logic [WIDTH-1:0]      push_data,
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [WIDTH-1:0]      pop_data,
    output logic [COUNT_BITS-1:0] count
);

endmodule
