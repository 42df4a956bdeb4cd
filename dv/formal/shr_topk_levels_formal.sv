// Formal harness of heap levels 0 to 2, chained as in the heap, behind the selector's rule.
module shr_topk_levels_formal
  import shr_pkg::*;
  import shr_topk_pkg::*;
#(
    parameter int unsigned RANK_BITS = 2,  // ranks tried, from the low end
    parameter int unsigned PAGE_BITS = 4,  // pages tried, one per score in arrival order
    localparam int unsigned STAGES = 3,
    localparam int unsigned POSITIONS = 2 ** STAGES - 1,
    localparam int unsigned COUNT_BITS = $clog2(POSITIONS + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  score_valid,
    input logic [ RANK_BITS-1:0] score_rank,
    input logic [COUNT_BITS-1:0] topk,
    input logic [ RANK_BITS-1:0] track_rank,
    input logic [ PAGE_BITS-1:0] track_page
);

  // LEVEL 0 INPUT
  logic     enter_valid;
  heap_op_t enter_op;
  logic     level0_valid;
  heap_op_t level0_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level0_valid <= 1'b0;
    else level0_valid <= enter_valid;
  end

  always_ff @(posedge clk) begin
    if (enter_valid) level0_op <= enter_op;
  end

  // LEVELS 0 TO 2
  logic     [STAGES-1:0]      next_valid;
  heap_op_t [STAGES-1:0]      next_op;
  node_t    [STAGES-1:0]      child_node;
  entry_t   [STAGES-1:0][1:0] child_entries;
  logic     [STAGES-1:0]      write_busy;
  entry_t   [       1:0]      root_entries;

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

  // No position below level 2 is used, so nothing sits below it.
  assign child_entries[STAGES-1] = '0;

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // k and the tracked entry are chosen once and held.
  logic [COUNT_BITS-1:0] topk_q;
  logic [ RANK_BITS-1:0] track_rank_q;
  logic [ PAGE_BITS-1:0] track_page_q;

  always_ff @(posedge clk) begin
    if (!started) begin
      topk_q <= topk;
      track_rank_q <= track_rank;
      track_page_q <= track_page;
    end
  end

  always_comb begin
    assume (topk != '0);
    if (started)
      assume (topk == topk_q && track_rank == track_rank_q && track_page == track_page_q);
  end

  // SELECTOR
  // A score fills an open position, or replaces the root only when it ranks above it.
  // Scores come at most one per OP_SPACING cycles, each with the next page.
  logic [COUNT_BITS-1:0] count;
  logic [PAGE_BITS:0] scores_in;
  logic [2:0] spacing;
  entry_t item;
  entry_t root;
  logic do_insert;
  logic do_replace;
  node_t size;
  logic [LEVEL_W-1:0] target_level;

  assign root = root_entries[0];
  assign item = '{rank: rank_t'(score_rank), page: page_t'(scores_in)};
  assign do_insert = count < topk;
  assign do_replace = !do_insert && entry_below(root, item);
  assign enter_valid = score_valid && (do_insert || do_replace);
  assign size = do_insert ? node_t'(count) + node_t'(1) : node_t'(count);

  always_comb begin
    target_level = '0;
    for (int level = 0; level < STAGES; level++) begin
      if (size[level]) target_level = LEVEL_W'(level);
    end
    enter_op.replace = do_replace;
    enter_op.node = node_t'(1);
    enter_op.size = size;
    enter_op.target_level = target_level;
    enter_op.path = size << (LEAF_LEVEL - 32'(target_level));
    enter_op.item = item;
  end

  always_comb begin
    if (score_valid) begin
      assume (spacing == '0);
      assume (scores_in < (PAGE_BITS + 1)'(2 ** PAGE_BITS));
    end
  end

  // MODEL
  // The tracked entry must be kept exactly when it has arrived and fewer than k entries that
  // arrived rank above it.
  logic track_seen;
  logic [PAGE_BITS:0] track_above;
  entry_t track;

  assign track = '{rank: rank_t'(track_rank), page: page_t'(track_page)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      scores_in <= '0;
      spacing <= '0;
      track_seen <= 1'b0;
      track_above <= '0;
    end else begin
      if (spacing != '0) spacing <= spacing - 1'b1;
      if (score_valid) begin
        scores_in <= scores_in + 1'b1;
        spacing   <= 3'(OP_SPACING - 1);
        if (do_insert) count <= count + 1'b1;
        if (item == track) track_seen <= 1'b1;
        if (entry_below(track, item)) track_above <= track_above + 1'b1;
      end
    end
  end

  // The strongest score dropped or evicted so far
  logic   dropped_valid;
  entry_t dropped_best;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_valid <= 1'b0;
    end else if (score_valid && !enter_valid) begin
      dropped_valid <= 1'b1;
      if (!dropped_valid || entry_below(dropped_best, item)) dropped_best <= item;
    end else if (enter_valid && do_replace) begin
      dropped_valid <= 1'b1;
      if (!dropped_valid || entry_below(dropped_best, root)) dropped_best <= root;
    end
  end

  // HEAP CONTENTS
  entry_t [POSITIONS:1] heap;
  logic idle;
  logic track_kept;

  always_comb begin
    heap[1] = g_level[0].u_level.entries[0];
    for (int node = 0; node < 2; node++) heap[2+node] = g_level[1].u_level.entries[node];
    for (int node = 0; node < 4; node++) heap[4+node] = g_level[2].u_level.entries[node];
    idle = !enter_valid && !level0_valid && next_valid == '0 && write_busy == '0;
    track_kept = 1'b0;
    for (int position = 1; position <= POSITIONS; position++) begin
      if (COUNT_BITS'(position) <= count && heap[position] == track) track_kept = 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // every operation ends within the three levels
      assert (!next_valid[STAGES-1]);
      assert (count <= topk);

      // a full heap that has dropped or evicted a score, reached within the bound of the check
      cover (idle && dropped_valid && count == topk && topk > COUNT_BITS'(2));

      if (idle) begin
        // the root is the weakest entry kept, and every parent ranks no higher than its children
        for (int position = 2; position <= POSITIONS; position++) begin
          if (COUNT_BITS'(position) <= count) begin
            assert (!entry_below(heap[position], root));
            assert (!entry_below(heap[position], heap[position/2]));
          end
        end

        // the kept set is exactly the k highest, the lower page winning ties
        assert (track_kept == (track_seen && track_above < (PAGE_BITS + 1)'(topk)));
        if (dropped_valid && count != '0) assert (entry_below(dropped_best, root));
      end
    end
  end
`endif

endmodule
