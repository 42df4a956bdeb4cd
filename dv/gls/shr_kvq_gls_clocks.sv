// Unit clock edges of the quantizer's netlist, counted for the tests in place of the power monitor.
module shr_kvq_gls_clocks (
    input logic       rst_n,
    input logic [3:0] unit_clk
);

  // The monitor's rule: every rising edge out of reset counts.
  for (genvar unit = 0; unit < 4; unit++) begin : g_unit_edges
    initial shr_kvq_power_pkg::unit_edges[unit] = 0;
    always @(posedge unit_clk[unit]) if (rst_n === 1'b1) shr_kvq_power_pkg::unit_edges[unit]++;
  end

endmodule

// Synthesis keeps the units as modules with their clock and reset pins, while
// the top's own nets lose their names.
bind shr_kvq shr_kvq_gls_clocks u_gls_clocks (
    .rst_n   (u_reader.rst_n),
    .unit_clk({u_writer.clk, u_quant.clk, u_buffer.clk, u_reader.clk})
);
