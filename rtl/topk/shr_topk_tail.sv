// Last three heap levels: one in flops, one in a one-port RAM and the single leaf in flops.
module shr_topk_tail
  import shr_pkg::*;
  import shr_topk_pkg::*;
#(
    parameter int unsigned HEAP_SIZE = HEAP_SIZE_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic     op_valid,
    input heap_op_t op,

    input  node_t        read_node,
    output entry_t [1:0] read_entries,

    output logic busy,
    output logic ram_conflict
);

  // The flop level, RAM level and leaf of the 256-entry heap are levels 6, 7 and 8, and the
  // names below follow them.
  localparam int unsigned LEAF_LEVEL = $clog2(HEAP_SIZE);
  localparam int unsigned FLOP_LEVEL = LEAF_LEVEL - 2;
  localparam int unsigned RAM_LEVEL = LEAF_LEVEL - 1;
  localparam int unsigned RAM_WORDS = HEAP_SIZE / 2;
  localparam int unsigned RAM_ADDR_W = LEAF_LEVEL - 1;

  // RAM LEVEL READS
  // Two reads fetch the sibling pair a flop-level step compares, since a RAM word holds one entry.
  logic fetch_valid;
  heap_op_t fetch_op;
  logic step_valid;
  heap_op_t step_op;
  entry_t child0;
  entry_t child1;
  logic child0_below;  // child 0 ranks below the item, compared as it arrives
  logic [RAM_ADDR_W-1:0] pair_base;

  logic ram_read0;
  logic ram_read1;
  logic ram_write;
  logic [RAM_ADDR_W-1:0] ram_address;
  entry_t ram_write_entry;
  entry_t ram_read_entry;

  assign pair_base = {op.node[RAM_ADDR_W-2:0], 1'b0};
  assign ram_read0 = op_valid;
  assign ram_read1 = fetch_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      step_valid  <= 1'b0;
    end else begin
      fetch_valid <= op_valid;
      step_valid  <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) fetch_op <= op;
    if (fetch_valid) step_op <= fetch_op;
    if (fetch_valid) child0 <= ram_read_entry;
    if (fetch_valid) child0_below <= entry_below(ram_read_entry, fetch_op.item);
    if (step_valid) child1 <= ram_read_entry;
  end

  // LAST FLOP LEVEL
  logic level7_valid;
  // Only the first node of the RAM level leads on, always to its left child, so the path is not
  // read here.
  /* verilator lint_off UNUSEDSIGNAL */
  heap_op_t level7_op;
  /* verilator lint_on UNUSEDSIGNAL */
  // The flop level fetches its children through the RAM reads above, not by node.
  /* verilator lint_off UNUSEDSIGNAL */
  node_t level6_child_node;
  /* verilator lint_on UNUSEDSIGNAL */
  // The flop level writes in its own step: at a spacing of four, the level above reads it in the
  // next cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic level6_write_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  shr_topk_level #(
      .LEVEL       (FLOP_LEVEL),
      .DEFER_WRITE (1'b0),
      .EARLY_CHILD0(1'b1)
  ) u_level (
      .clk          (clk),
      .rst_n        (rst_n),
      .op_valid     (step_valid),
      .op           (step_op),
      .child_node   (level6_child_node),
      .child_entries({ram_read_entry, child0}),
      .child0_below (child0_below),
      .read_node    (read_node),
      .read_entries (read_entries),
      .next_valid   (level7_valid),
      .next_op      (level7_op),
      .write_busy   (level6_write_busy)
  );

  // RAM LEVEL STEP
  // Only the first node of the level has a child, the leaf at position HEAP_SIZE.
  entry_t level7_own;
  entry_t leaf;
  logic   has_leaf;
  logic   level7_at_target;
  logic   level7_swap;
  logic   level7_move;
  logic   level7_walk;
  entry_t level7_carry;

  assign level7_own = level7_op.node[0] ? child1 : child0;
  assign has_leaf = {level7_op.node[NODE_W-2:0], 1'b0} <= level7_op.size;
  assign level7_at_target = level7_op.target_level == LEVEL_W'(RAM_LEVEL);
  assign level7_swap = entry_below(level7_op.item, level7_own);
  assign level7_move = has_leaf && entry_below(leaf, level7_op.item);

  always_comb begin
    ram_write = 1'b0;
    ram_write_entry = level7_op.item;
    level7_walk = 1'b0;
    level7_carry = level7_op.item;
    if (!level7_op.replace) begin
      if (level7_at_target) begin
        ram_write = level7_valid;
      end else begin
        ram_write   = level7_valid && level7_swap;
        level7_walk = 1'b1;
        if (level7_swap) level7_carry = level7_own;
      end
    end else begin
      ram_write = level7_valid;
      if (level7_move) begin
        ram_write_entry = leaf;
        level7_walk = 1'b1;
      end
    end
  end

  // RAM LEVEL PORT
  always_comb begin
    ram_address = pair_base;
    if (ram_write) ram_address = level7_op.node[RAM_ADDR_W-1:0];
    else if (ram_read1) ram_address = {fetch_op.node[RAM_ADDR_W-2:0], 1'b1};
  end

  assign ram_conflict = (ram_write && (ram_read0 || ram_read1)) || (ram_read0 && ram_read1);

  shr_ram_1p #(
      .WORDS(RAM_WORDS),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_write || ram_read0 || ram_read1),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_write_entry),
      .rdata(ram_read_entry)
  );

  // LEAF
  // The leaf has no children, so the RAM level's step writes it directly.
  always_ff @(posedge clk) begin
    if (level7_valid && level7_walk) leaf <= level7_carry;
  end

  assign busy = fetch_valid || step_valid || level7_valid;

endmodule
