// Beat and token reductions: key partials (P0+P1)+(P2+P3), summary partials in a balanced tree of eight.
module shr_mul_reduce
  import shr_pkg::*;
  import shr_mul_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic       [HEADS-1:0] in_head_valid,
    input  tree_meta_t             in_meta,
    input  fp32_t      [HEADS-1:0] in_partial,
    output logic                   logit_valid,
    output logic       [HEADS-1:0] logit_head_valid,
    output item_meta_t             logit_meta,
    output fp32_t      [HEADS-1:0] logit_sum,
    output logic                   score_valid,
    output logic       [HEADS-1:0] score_head_valid,
    output item_meta_t             score_meta,
    output fp32_t      [HEADS-1:0] score_sum,
    output logic                   busy
);

  // Partial i is held when even and added to its even neighbour when odd. Sums of level a
  // and b pair up the same way, so every node keeps the fixed order of the balanced tree.
  typedef struct packed {
    logic summary;
    logic [1:0] pair;  // index of this level-a sum
    item_meta_t item;
  } pair_meta_t;

  typedef struct packed {
    logic summary;
    logic half;  // index of this level-b sum
    item_meta_t item;
  } half_meta_t;

  // LEVEL A: PAIRS OF PARTIALS
  fp32_t [HEADS-1:0] hold_a_q;
  logic [HEADS-1:0] add_a_in_valid;
  logic [HEADS-1:0] add_a_valid;
  fp32_t [HEADS-1:0] add_a_sum;
  logic meta_a_valid;
  pair_meta_t meta_a;
  logic busy_a;

  for (genvar head = 0; head < HEADS; head++) begin : g_level_a
    always_ff @(posedge clk) begin
      if (in_valid && !in_meta.index[0] && in_head_valid[head]) hold_a_q[head] <= in_partial[head];
    end

    assign add_a_in_valid[head] = in_valid && in_meta.index[0] && in_head_valid[head];

    shr_fp32_add #(
        .ROUND_STAGE(1'b1)
    ) u_add_a (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (add_a_in_valid[head]),
        .in_a     (hold_a_q[head]),
        .in_b     (in_partial[head]),
        .out_valid(add_a_valid[head]),
        .out_sum  (add_a_sum[head])
    );
  end

  shr_delay_line #(
      .WIDTH ($bits(pair_meta_t)),
      .STAGES(ADD_STAGES)
  ) u_meta_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && in_meta.index[0]),
      .in_data  ({in_meta.summary, in_meta.index[2:1], in_meta.item}),
      .out_valid(meta_a_valid),
      .out_data (meta_a),
      .busy     (busy_a)
  );

  // LEVEL B: PAIRS OF LEVEL-A SUMS
  fp32_t [HEADS-1:0] hold_b_q;
  logic [HEADS-1:0] add_b_in_valid;
  logic [HEADS-1:0] add_b_valid;
  fp32_t [HEADS-1:0] add_b_sum;
  logic meta_b_valid;
  half_meta_t meta_b;
  logic busy_b;

  for (genvar head = 0; head < HEADS; head++) begin : g_level_b
    always_ff @(posedge clk) begin
      if (meta_a_valid && !meta_a.pair[0] && add_a_valid[head]) hold_b_q[head] <= add_a_sum[head];
    end

    assign add_b_in_valid[head] = meta_a_valid && meta_a.pair[0] && add_a_valid[head];

    shr_fp32_add #(
        .ROUND_STAGE(1'b1)
    ) u_add_b (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (add_b_in_valid[head]),
        .in_a     (hold_b_q[head]),
        .in_b     (add_a_sum[head]),
        .out_valid(add_b_valid[head]),
        .out_sum  (add_b_sum[head])
    );
  end

  shr_delay_line #(
      .WIDTH ($bits(half_meta_t)),
      .STAGES(ADD_STAGES)
  ) u_meta_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_a_valid && meta_a.pair[0]),
      .in_data  ({meta_a.summary, meta_a.pair[1], meta_a.item}),
      .out_valid(meta_b_valid),
      .out_data (meta_b),
      .busy     (busy_b)
  );

  // KEY RESULT
  assign logit_valid = meta_b_valid && !meta_b.summary;
  assign logit_head_valid = add_b_valid;
  assign logit_meta = meta_b.item;
  assign logit_sum = add_b_sum;

  // LEVEL C: THE TWO HALVES OF A SUMMARY PAGE
  fp32_t [HEADS-1:0] hold_c_q;
  logic [HEADS-1:0] add_c_in_valid;
  logic meta_c_valid;
  logic busy_c;
  logic level_c_pass;

  assign level_c_pass = meta_b_valid && meta_b.summary;

  for (genvar head = 0; head < HEADS; head++) begin : g_level_c
    always_ff @(posedge clk) begin
      if (level_c_pass && !meta_b.half && add_b_valid[head]) hold_c_q[head] <= add_b_sum[head];
    end

    assign add_c_in_valid[head] = level_c_pass && meta_b.half && add_b_valid[head];

    shr_fp32_add #(
        .ROUND_STAGE(1'b1)
    ) u_add_c (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (add_c_in_valid[head]),
        .in_a     (hold_c_q[head]),
        .in_b     (add_b_sum[head]),
        .out_valid(score_head_valid[head]),
        .out_sum  (score_sum[head])
    );
  end

  shr_delay_line #(
      .WIDTH ($bits(item_meta_t)),
      .STAGES(ADD_STAGES)
  ) u_meta_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (level_c_pass && meta_b.half),
      .in_data  (meta_b.item),
      .out_valid(meta_c_valid),
      .out_data (score_meta),
      .busy     (busy_c)
  );

  // SUMMARY RESULT
  assign score_valid = meta_c_valid;

  assign busy = busy_a || busy_b || busy_c;

endmodule
