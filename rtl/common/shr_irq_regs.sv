// Interrupt status and enable registers with a registered level output.
module shr_irq_regs #(
    parameter int unsigned CAUSES = 3
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [CAUSES-1:0] cause_set,
    input  logic              write_status,
    input  logic              write_enable,
    input  logic [CAUSES-1:0] write_data,
    output logic [CAUSES-1:0] irq_status,
    output logic [CAUSES-1:0] irq_enable,
    output logic              irq
);

  logic [CAUSES-1:0] status_clear;
  logic [CAUSES-1:0] status_next;
  logic [CAUSES-1:0] enable_next;

  // A cause set against a write-one-to-clear of the same bit stays set.
  assign status_clear = write_status ? write_data : '0;
  assign status_next  = (irq_status & ~status_clear) | cause_set;
  assign enable_next  = write_enable ? write_data : irq_enable;

  // irq is a flop of the next values, so it equals status & enable in every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= status_next;
      irq_enable <= enable_next;
      irq <= |(status_next & enable_next);
    end
  end

endmodule
