// Valid and sideband delay line that matches a fixed pipeline latency.
module shr_delay_line #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    output logic             busy
);

  logic [STAGES-1:0]            valid_q;
  logic [STAGES-1:0][WIDTH-1:0] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_valid;
      for (int stage = 1; stage < STAGES; stage++) valid_q[stage] <= valid_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) data_q[0] <= in_data;
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) data_q[stage] <= data_q[stage-1];
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_data = data_q[STAGES-1];
  assign busy = |valid_q;

endmodule
