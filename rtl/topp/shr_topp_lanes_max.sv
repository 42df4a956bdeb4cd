// Largest finite logit of a beat and its lowest lane, in a four-stage tree.
module shr_topp_lanes_max
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   in_valid,     // a valid beat of pass 1
    input lane_mask_t             in_found,     // valid lanes holding a finite logit
    input order_t     [LANES-1:0] in_order,
    input lane_mask_t             in_sign,
    input logic                   in_nonfinite,

    // four cycles after in_valid
    output logic                out_found,
    output order_t              out_order,
    output logic                out_zero_sign,  // sign of the winner when it is a zero
    output logic   [LANE_W-1:0] out_lane,
    output logic                out_nonfinite
);

  typedef struct packed {
    logic found;
    order_t order;
    logic sign;
    logic [LANE_W-1:0] lane;
  } node_t;

  // The lower lane wins a tie, as every node has its lower lanes on side a.
  function automatic node_t larger(input node_t a, input node_t b);
    return b.found && (!a.found || b.order > a.order) ? b : a;
  endfunction

  // LEAVES
  node_t [LANES-1:0] leaf;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      leaf[lane] = '{
          found: in_found[lane],
          order: in_order[lane],
          sign: in_sign[lane],
          lane: LANE_W'(lane)
      };
    end
  end

  // VALIDS
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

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

  // TREE
  // One level a stage, since a level is a 32-bit compare and a mux.
  node_t [LANES/2-1:0] level_s1;
  node_t [LANES/4-1:0] level_s2;
  node_t [LANES/8-1:0] level_s3;
  node_t level_s4;
  logic nonfinite_s1;
  logic nonfinite_s2;
  logic nonfinite_s3;
  logic nonfinite_s4;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int node = 0; node < LANES / 2; node++) begin
        level_s1[node] <= larger(leaf[2*node], leaf[2*node+1]);
      end
      nonfinite_s1 <= in_nonfinite;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int node = 0; node < LANES / 4; node++) begin
        level_s2[node] <= larger(level_s1[2*node], level_s1[2*node+1]);
      end
      nonfinite_s2 <= nonfinite_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int node = 0; node < LANES / 8; node++) begin
        level_s3[node] <= larger(level_s2[2*node], level_s2[2*node+1]);
      end
      nonfinite_s3 <= nonfinite_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      level_s4 <= larger(level_s3[0], level_s3[1]);
      nonfinite_s4 <= nonfinite_s3;
    end
  end

  assign out_found = level_s4.found;
  assign out_order = level_s4.order;
  assign out_zero_sign = level_s4.sign;
  assign out_lane = level_s4.lane;
  assign out_nonfinite = nonfinite_s4;

endmodule
