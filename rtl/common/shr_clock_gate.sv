// Latch-based clock gate.
module shr_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

endmodule
