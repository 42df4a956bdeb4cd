// Largest finite normal BF16 magnitude of a page beat, in three stages.
module shr_kvq_buffer_max
  import shr_kvq_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input data_t              in_data,
    input logic               in_masked,  // the beat's token is past the valid count
    input logic  [SIDE_W-1:0] in_side,

    output logic              out_valid,
    output logic [      14:0] out_max,
    output logic [SIDE_W-1:0] out_side,
    output logic              busy
);

  localparam int unsigned MAG_W = 15;
  localparam int unsigned EXP_LSB = 7;

  typedef logic [MAG_W-1:0] magnitude_t;

  function automatic magnitude_t larger(input magnitude_t a, input magnitude_t b);
    return a > b ? a : b;
  endfunction

  // LANE FILTER
  // Zeros, subnormals, infinities, NaNs and masked tokens enter as 0.
  magnitude_t [LANES-1:0] lane;

  always_comb begin
    for (int index = 0; index < LANES; index++) begin
      lane[index] = in_data[16*index+:MAG_W];
      if (in_masked || in_data[16*index+EXP_LSB+:8] == 8'h00 ||
          in_data[16*index+EXP_LSB+:8] == 8'hFF) begin
        lane[index] = '0;
      end
    end
  end

  // TREE
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  magnitude_t [LANES/2-1:0] level_s1;
  magnitude_t [LANES/8-1:0] level_s2;
  magnitude_t level_s3;
  logic [SIDE_W-1:0] side_s1;
  logic [SIDE_W-1:0] side_s2;
  logic [SIDE_W-1:0] side_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int index = 0; index < LANES / 2; index++) begin
        level_s1[index] <= larger(lane[2*index], lane[2*index+1]);
      end
      side_s1 <= in_side;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int index = 0; index < LANES / 8; index++) begin
        level_s2[index] <= larger(
            larger(
                level_s1[4*index], level_s1[4*index+1]
            ),
            larger(
                level_s1[4*index+2], level_s1[4*index+3])
        );
      end
      side_s2 <= side_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      level_s3 <= larger(larger(level_s2[0], level_s2[1]), larger(level_s2[2], level_s2[3]));
      side_s3  <= side_s2;
    end
  end

  assign out_valid = valid_s3;
  assign out_max   = level_s3;
  assign out_side  = side_s3;
  assign busy      = valid_s1 || valid_s2 || valid_s3;

endmodule
