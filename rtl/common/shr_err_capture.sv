// First-failure capture register, cleared by a register write.
module shr_err_capture #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             event_valid,
    input  logic [WIDTH-1:0] event_info,
    input  logic             clear,
    output logic             capture_valid,
    output logic [WIDTH-1:0] capture_info
);

  // A failure that arrives with a clear is kept, so the clear drops only the
  // failures before it.
  logic capture_take;

  assign capture_take = event_valid && (!capture_valid || clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_info  <= '0;
    end else if (capture_take) begin
      capture_valid <= 1'b1;
      capture_info  <= event_info;
    end else if (clear) begin
      capture_valid <= 1'b0;
    end
  end

endmodule
