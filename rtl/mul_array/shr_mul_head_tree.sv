// Adder tree of one head: 32 key products, or 16 pass-1 bounds entering at the second level.
module shr_mul_head_tree
  import shr_pkg::*;
  import shr_mul_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic  [GROUP_CHANNELS/2-1:0] key_valid,    // one per product pair
    input  fp32_t [  GROUP_CHANNELS-1:0] key_product,
    input  logic  [          BOUNDS-1:0] bound_valid,
    input  fp32_t [          BOUNDS-1:0] bound,
    output logic                         sum_valid,
    output fp32_t                        sum
);

  localparam int unsigned LEVEL1_ADDS = GROUP_CHANNELS / 2;

  // LEVEL 1, KEY PRODUCTS ONLY
  logic  [LEVEL1_ADDS-1:0] level1_valid;
  fp32_t [LEVEL1_ADDS-1:0] level1_sum;

  for (genvar add = 0; add < LEVEL1_ADDS; add++) begin : g_level1
    shr_fp32_add #(
        .ROUND_STAGE(1'b1)
    ) u_add (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (key_valid[add]),
        .in_a     (key_product[2*add]),
        .in_b     (key_product[2*add+1]),
        .out_valid(level1_valid[add]),
        .out_sum  (level1_sum[add])
    );
  end

  // LEVEL 2 INPUT SELECT
  // A summary and a key beat never meet here: a job's summaries all precede its keys,
  // and an end marker waits for the tree to drain.
  logic  [LEVEL1_ADDS-1:0] level2_in_valid;
  fp32_t [LEVEL1_ADDS-1:0] level2_in;

  for (genvar value = 0; value < LEVEL1_ADDS; value++) begin : g_level2_in
    assign level2_in_valid[value] = level1_valid[value] || bound_valid[value];
    assign level2_in[value] = level1_valid[value] ? level1_sum[value] : bound[value];
  end

  // LEVELS 2 TO 5
  // Level l (l = 2..5) holds 2^(5-l) adders; node n of a level reads nodes 2n and 2n+1 below.
  localparam int unsigned NODES = LEVEL1_ADDS - 1;

  logic  [NODES-1:0] node_valid;
  fp32_t [NODES-1:0] node_sum;
  logic  [NODES-1:0] node_in_valid;
  fp32_t [NODES-1:0] node_in_a;
  fp32_t [NODES-1:0] node_in_b;

  for (genvar level = 2; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned WIDTH = 1 << (TREE_LEVELS - level);
    localparam int unsigned BASE = LEVEL1_ADDS - (2 << (TREE_LEVELS - level));
    localparam int unsigned BELOW = BASE - 2 * WIDTH;
    for (genvar add = 0; add < WIDTH; add++) begin : g_add
      if (level == 2) begin : g_first
        assign node_in_valid[BASE+add] = level2_in_valid[2*add] && level2_in_valid[2*add+1];
        assign node_in_a[BASE+add] = level2_in[2*add];
        assign node_in_b[BASE+add] = level2_in[2*add+1];
      end else begin : g_upper
        assign node_in_valid[BASE+add] = node_valid[BELOW+2*add] && node_valid[BELOW+2*add+1];
        assign node_in_a[BASE+add] = node_sum[BELOW+2*add];
        assign node_in_b[BASE+add] = node_sum[BELOW+2*add+1];
      end

      shr_fp32_add #(
          .ROUND_STAGE(1'b1)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (node_in_valid[BASE+add]),
          .in_a     (node_in_a[BASE+add]),
          .in_b     (node_in_b[BASE+add]),
          .out_valid(node_valid[BASE+add]),
          .out_sum  (node_sum[BASE+add])
      );
    end
  end

  assign sum_valid = node_valid[NODES-1];
  assign sum = node_sum[NODES-1];

endmodule
