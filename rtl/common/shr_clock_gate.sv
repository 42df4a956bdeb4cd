// Latch-based clock gate.
module shr_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  // The latch is open while the clock is low, so the enable cannot change under a high phase.
  logic enable_latch;

  always_latch begin
    if (!clk) enable_latch = enable | test_enable;
  end

  assign clk_gated = clk & enable_latch;

endmodule
