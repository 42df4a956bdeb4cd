// Pipelined min-heap of the top-k selector, one stage per level.
module shr_topk_heap
  import shr_pkg::*;
  import shr_topk_pkg::*;
#(
    parameter int unsigned HEAP_SIZE = HEAP_SIZE_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic     enter_valid,
    input heap_op_t enter_op,

    output entry_t root,
    output logic   busy,
    output logic   ram_conflict
);

  // The tail holds the last flop level, the RAM level and the leaf.
  localparam int unsigned STAGES = $clog2(HEAP_SIZE) - 2;

  logic                       level0_valid;
  heap_op_t                   level0_op;
  logic     [STAGES-1:0]      next_valid;
  heap_op_t [STAGES-1:0]      next_op;
  node_t    [STAGES-1:0]      child_node;
  entry_t   [STAGES-1:0][1:0] child_entries;
  logic     [STAGES-1:0]      write_busy;
  // Both words of the level-0 read port hold the root.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t   [       1:0]      root_entries;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       tail_busy;

  // LEVEL 0 INPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level0_valid <= 1'b0;
    end else begin
      level0_valid <= enter_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enter_valid) level0_op <= enter_op;
  end

  // LEVELS IN FRONT OF THE TAIL
  for (genvar level = 0; level < STAGES; level++) begin : g_level
    logic op_valid;
    heap_op_t op;
    node_t read_node;
    entry_t [1:0] read_entries;

    if (level == 0) begin : g_root
      assign op_valid = level0_valid;
      assign op = level0_op;
      assign read_node = node_t'(1);
      assign root_entries = read_entries;
    end else begin : g_inner
      assign op_valid = next_valid[level-1];
      assign op = next_op[level-1];
      assign read_node = child_node[level-1];
      assign child_entries[level-1] = read_entries;
    end

    shr_topk_level #(
        .LEVEL(level)
    ) u_level (
        .clk          (clk),
        .rst_n        (rst_n),
        .op_valid     (op_valid),
        .op           (op),
        .child_node   (child_node[level]),
        .child_entries(child_entries[level]),
        .child0_below (1'b0),
        .read_node    (read_node),
        .read_entries (read_entries),
        .next_valid   (next_valid[level]),
        .next_op      (next_op[level]),
        .write_busy   (write_busy[level])
    );
  end

  // LAST THREE LEVELS
  shr_topk_tail #(
      .HEAP_SIZE(HEAP_SIZE)
  ) u_tail (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (next_valid[STAGES-1]),
      .op          (next_op[STAGES-1]),
      .read_node   (child_node[STAGES-1]),
      .read_entries(child_entries[STAGES-1]),
      .busy        (tail_busy),
      .ram_conflict(ram_conflict)
  );

  assign root = root_entries[0];
  assign busy = level0_valid || |next_valid || |write_busy || tail_busy;

endmodule
