// Two-entry input buffer with a registered ready.
module shr_mul_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic             spare_valid_q;
  logic             ready_q;
  logic [WIDTH-1:0] main_q;
  logic [WIDTH-1:0] spare_q;
  logic             in_take;
  logic             out_take;
  logic             main_load;
  logic             spare_load;
  logic             main_valid_d;
  logic             spare_valid_d;

  assign in_take = in_valid && ready_q;
  assign out_take = main_valid_q && out_ready;

  // NEXT STATE
  assign main_load = (!main_valid_q || out_take) && (spare_valid_q || in_take);
  assign spare_load = in_take && main_valid_q && !out_take;
  assign main_valid_d = spare_valid_q || in_take || (main_valid_q && !out_take);
  assign spare_valid_d = spare_valid_q ? !out_take : spare_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      spare_valid_q <= spare_valid_d;
      ready_q <= !spare_valid_d;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (main_load) main_q <= spare_valid_q ? spare_q : in_data;
    if (spare_load) spare_q <= in_data;
  end

  assign in_ready  = ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_q;

endmodule
