// Unit clock enables: one registered wake for every gated unit.
module shr_clock_enable #(
    parameter int unsigned UNITS = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wake,
    output logic [UNITS-1:0] clock_enable,
    output logic             awake,
    output logic             awake_settled
);

  // awake_settled is high from the second cycle of a wake on, once every
  // gated unit has seen at least one edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake <= 1'b0;
      awake_settled <= 1'b0;
    end else begin
      awake <= wake;
      awake_settled <= awake;
    end
  end

  // The gated units are clocked while reset is held, so that their flops reset
  // even when simulation sees no falling edge of the reset. The enables drop at
  // the edge that releases reset, before any unit leaves it.
  assign clock_enable = {UNITS{awake || !rst_n}};

endmodule
