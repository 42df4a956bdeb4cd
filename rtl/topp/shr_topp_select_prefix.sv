// Inclusive prefix sums of the sixteen lane weights of a beat, in two stages.
module shr_topp_select_prefix
  import shr_topp_pkg::*;
#(
    parameter  int unsigned TAG_W    = 8,
    localparam int unsigned PREFIX_W = WEIGHT_W + LANE_W
) (
    input logic clk,
    input logic rst_n,

    input logic                in_valid,
    input weight_t [LANES-1:0] in_weight,
    input logic    [TAG_W-1:0] in_tag,

    output logic                           out_valid,   // two cycles after in_valid
    output logic [LANES-1:0][PREFIX_W-1:0] out_prefix,  // lane i holds the sum of lanes 0 to i
    output logic [TAG_W-1:0]               out_tag,
    output logic                           busy
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned LOCAL_W = WEIGHT_W + 2;  // sum of one group

  // STAGE 1: SUMS WITHIN EACH GROUP OF FOUR
  logic valid_s1;
  logic [LANES-1:0][LOCAL_W-1:0] local_s0;
  logic [LANES-1:0][LOCAL_W-1:0] local_s1;
  logic [TAG_W-1:0] tag_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      local_s0[lane] = '0;
      for (int other = lane - lane % GROUP; other <= lane; other++) begin
        local_s0[lane] += LOCAL_W'(in_weight[other]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      local_s1 <= local_s0;
      tag_s1   <= in_tag;
    end
  end

  // STAGE 2: TOTALS OF THE GROUPS BELOW
  logic valid_s2;
  logic [LANES-1:0][PREFIX_W-1:0] prefix_s1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      prefix_s1[lane] = PREFIX_W'(local_s1[lane]);
      for (int group = 0; group < lane / GROUP; group++) begin
        prefix_s1[lane] += PREFIX_W'(local_s1[GROUP*group+GROUP-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_prefix <= prefix_s1;
      out_tag <= tag_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  assign out_valid = valid_s2;
  assign busy = valid_s1 || valid_s2;

endmodule
