// Unit clock edges and the conversion lanes' operand loads of the quantizer.

// Counts that the quantizer's top-level tests read between jobs and at the end.
package shr_kvq_power_pkg;

  longint unsigned unit_edges[4];  // rising edges of each unit clock out of reset
  longint unsigned operand_loads;  // quantizer edges that load lane operands
  longint unsigned valid_words;  // quantizer edges with a valid word for the lanes

  function automatic longint unsigned all_unit_edges();
    longint unsigned total;
    total = 0;
    foreach (unit_edges[unit]) total += unit_edges[unit];
    return total;
  endfunction

endpackage

module shr_kvq_power_monitor
  import shr_kvq_pkg::*;
(
    input logic                       rst_n,
    input logic [KVQ_GATED_UNITS-1:0] unit_clk,
    input logic                       operand_load,
    input logic                       word_valid
);

  // Every rising edge of a gated clock counts, a glitch between edges of the
  // free clock too. Edges in reset are left out, as the clocks run then.
  for (genvar unit = 0; unit < KVQ_GATED_UNITS; unit++) begin : g_unit_edges
    initial shr_kvq_power_pkg::unit_edges[unit] = 0;
    always @(posedge unit_clk[unit]) if (rst_n === 1'b1) shr_kvq_power_pkg::unit_edges[unit]++;
  end

  initial begin
    shr_kvq_power_pkg::operand_loads = 0;
    shr_kvq_power_pkg::valid_words   = 0;
  end

  always @(posedge unit_clk[KVQ_UNIT_QUANT]) begin
    if (rst_n === 1'b1) begin
      if (operand_load === 1'b1) shr_kvq_power_pkg::operand_loads++;
      if (word_valid === 1'b1) shr_kvq_power_pkg::valid_words++;
    end
  end

endmodule

bind shr_kvq shr_kvq_power_monitor u_power_monitor (
    .rst_n       (rst_sync_n),
    .unit_clk    (unit_clk),
    .operand_load(u_quant.operand_load_s1),
    .word_valid  (u_quant.word_valid_s1)
);
