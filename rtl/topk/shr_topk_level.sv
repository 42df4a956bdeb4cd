// One flop level of the top-k heap and the stage that writes it.
module shr_topk_level
  import shr_pkg::*;
  import shr_topk_pkg::*;
#(
    parameter  int unsigned LEVEL        = 0,
    parameter  bit          DEFER_WRITE  = 1'b1,
    parameter  bit          EARLY_CHILD0 = 1'b0,
    localparam int unsigned NODES        = 2 ** LEVEL
) (
    input logic clk,
    input logic rst_n,

    input logic     op_valid,
    input heap_op_t op,

    output node_t        child_node,
    input  entry_t [1:0] child_entries,
    // Child 0 ranks below the item, read only with EARLY_CHILD0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         child0_below,
    /* verilator lint_on UNUSEDSIGNAL */

    // A level reads only the index bits of the node below it, and the root reads none.
    /* verilator lint_off UNUSEDSIGNAL */
    input  node_t        read_node,
    /* verilator lint_on UNUSEDSIGNAL */
    output entry_t [1:0] read_entries,

    output logic     next_valid,
    output heap_op_t next_op,
    output logic     write_busy
);

  entry_t entries[NODES];
  entry_t own_entry;

  logic at_target;
  logic toward_right;
  logic has_child0;
  logic has_child1;
  logic pick_child1;
  entry_t weaker_child;
  logic insert_swap;
  logic replace_move;

  logic write_node;
  // A deferred level picks its entry in the write cycle and does not read this one.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t write_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_on;
  entry_t carry_entry;
  node_t walk_node;
  heap_op_t walk_op;

  // STORAGE READS
  if (LEVEL == 0) begin : g_root
    assign own_entry = entries[0];
    assign read_entries = {entries[0], entries[0]};
  end else begin : g_level
    logic [LEVEL-1:0] own_index;
    logic [LEVEL-1:0] read_index;
    assign own_index = op.node[LEVEL-1:0];
    assign read_index = read_node[LEVEL-1:0];
    assign own_entry = entries[own_index];
    assign read_entries = {entries[read_index|LEVEL'(1)], entries[read_index]};
  end

  // CHILDREN
  assign child_node = {op.node[NODE_W-2:0], 1'b0};
  assign has_child0 = child_node <= op.size;
  assign has_child1 = (child_node | node_t'(1)) <= op.size;
  assign pick_child1 = has_child1 && entry_below(child_entries[1], child_entries[0]);
  assign weaker_child = pick_child1 ? child_entries[1] : child_entries[0];

  // INSERT AND REPLACE STEPS
  // An insert parks the weaker of item and node here and carries the other on toward its target.
  // A replace pulls the weaker child up while it ranks below the item.
  assign at_target = op.target_level == LEVEL_W'(LEVEL);
  assign toward_right = op.path[NODE_W-2-LEVEL];
  assign insert_swap = entry_below(op.item, own_entry);
  if (EARLY_CHILD0) begin : g_early_child0
    // Child 0 was compared with the item a cycle before, so the late child 1 meets two compares
    // side by side instead of two in a row.
    logic child1_below;
    assign child1_below = entry_below(child_entries[1], op.item);
    assign replace_move = has_child0 && (pick_child1 ? child1_below : child0_below);
  end else begin : g_child_compare
    assign replace_move = has_child0 && entry_below(weaker_child, op.item);
  end

  always_comb begin
    write_node = 1'b0;
    write_entry = op.item;
    walk_on = 1'b0;
    carry_entry = op.item;
    walk_node = child_node;
    if (!op.replace) begin
      walk_node = child_node | node_t'(toward_right);
      if (at_target) begin
        write_node = 1'b1;
      end else begin
        walk_on = 1'b1;
        write_node = insert_swap;
        if (insert_swap) carry_entry = own_entry;
      end
    end else begin
      walk_node  = child_node | node_t'(pick_child1);
      write_node = 1'b1;
      if (replace_move) begin
        write_entry = weaker_child;
        walk_on = 1'b1;
      end
    end
  end

  // LEVEL STORAGE
  // A deferred level writes in the cycle after its step, so the compares end at one register
  // instead of the enables of every entry. No step reads the level in that cycle: the operation
  // has moved one level down, and the next one enters at least four cycles later.
  logic   write_valid;
  logic   store_valid;
  // A level reads only the index bits of the node, and the root reads none.
  /* verilator lint_off UNUSEDSIGNAL */
  node_t  store_node;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t store_entry;

  assign write_valid = op_valid && write_node;

  if (DEFER_WRITE) begin : g_deferred
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_valid <= 1'b0;
      end else begin
        store_valid <= write_valid;
      end
    end

    // The candidates load on the operation's valid and the choice between them is made in the
    // write cycle, so neither compare reaches these flops' enables or a wide select before them.
    logic   store_use_child;
    entry_t store_item;
    entry_t store_child;

    always_ff @(posedge clk) begin
      if (op_valid) begin
        store_node <= op.node;
        store_item <= op.item;
        store_child <= weaker_child;
        store_use_child <= op.replace && replace_move;
      end
    end

    assign store_entry = store_use_child ? store_child : store_item;
  end else begin : g_direct
    assign store_valid = write_valid;
    assign store_node  = op.node;
    assign store_entry = write_entry;
  end

  if (LEVEL == 0) begin : g_root_write
    always_ff @(posedge clk) begin
      if (store_valid) entries[0] <= store_entry;
    end
  end else begin : g_level_write
    always_ff @(posedge clk) begin
      if (store_valid) entries[store_node[LEVEL-1:0]] <= store_entry;
    end
  end

  assign write_busy = DEFER_WRITE && store_valid;

  // NEXT STAGE
  always_comb begin
    walk_op = op;
    walk_op.node = walk_node;
    walk_op.item = carry_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else begin
      next_valid <= op_valid && walk_on;
    end
  end

  // The operation loads on its valid alone, which keeps the compares off the enables of these
  // flops. One that ends here leaves a copy that the next stage ignores without next_valid.
  always_ff @(posedge clk) begin
    if (op_valid) next_op <= walk_op;
  end

endmodule
