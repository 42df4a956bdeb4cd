// Formal harness of the whole top-k heap at a small size, behind the selector's rule.
module shr_topk_heap_formal
  import shr_pkg::*;
  import shr_topk_pkg::*;
#(
    parameter int unsigned HEAP_SIZE = 8,
    parameter int unsigned RANK_BITS = 2,  // ranks tried, from the low end
    parameter int unsigned PAGE_BITS = 4,  // pages of the starting heap, and of new scores
    parameter bit START_ANY = 1'b1,  // from any heap an earlier run could leave, else empty
    parameter int unsigned COVER_OPERATIONS = 1,  // operations settled, for the cover
    localparam int unsigned LEAF_LEVEL = $clog2(HEAP_SIZE),
    localparam int unsigned COUNT_BITS = $clog2(HEAP_SIZE + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  score_valid,
    input logic [ RANK_BITS-1:0] score_rank,
    input logic [COUNT_BITS-1:0] topk,
    input logic [ RANK_BITS-1:0] track_rank,
    input logic [   PAGE_BITS:0] track_page
);

  logic     enter_valid;
  heap_op_t enter_op;
  entry_t   root;
  logic     busy;
  logic     ram_conflict;

  shr_topk_heap #(
      .HEAP_SIZE(HEAP_SIZE)
  ) u_heap (
      .clk         (clk),
      .rst_n       (rst_n),
      .enter_valid (enter_valid),
      .enter_op    (enter_op),
      .root        (root),
      .busy        (busy),
      .ram_conflict(ram_conflict)
  );

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  // Reset clears the pipeline but not the storage. With START_ANY set, the check starts from any
  // heap that an earlier run could have left: count entries in heap order with distinct pages,
  // any values below them, and a model that agrees. Scores of that earlier run have pages below
  // 2 ** PAGE_BITS, new scores pages above. Without it, the heap starts empty.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // k and the tracked entry are chosen once and held.
  logic [COUNT_BITS-1:0] topk_q;
  logic [ RANK_BITS-1:0] track_rank_q;
  logic [   PAGE_BITS:0] track_page_q;

  always_ff @(posedge clk) begin
    if (!started) begin
      topk_q <= topk;
      track_rank_q <= track_rank;
      track_page_q <= track_page;
    end
  end

  always_comb begin
    assume (topk != '0 && topk <= COUNT_BITS'(HEAP_SIZE));
    if (started)
      assume (topk == topk_q && track_rank == track_rank_q && track_page == track_page_q);
  end

  // SELECTOR
  // A score fills an open position, or replaces the root only when it ranks above it. Each score
  // brings the next page. Operations enter at least OP_SPACING cycles apart, as in the selector.
  // A dropped score never reaches the heap, so every score is spaced the same way.
  logic   [COUNT_BITS-1:0] count;
  logic   [ PAGE_BITS-1:0] scores_in;
  logic   [           2:0] spacing;
  entry_t                  item;
  logic                    do_insert;
  logic                    do_replace;
  node_t                   size;
  logic   [   LEVEL_W-1:0] target_level;

  assign item = '{rank: rank_t'(score_rank), page: page_t'({1'b1, scores_in})};
  assign do_insert = count < topk;
  assign do_replace = !do_insert && entry_below(root, item);
  assign enter_valid = score_valid && (do_insert || do_replace);
  assign size = do_insert ? node_t'(count) + node_t'(1) : node_t'(count);

  always_comb begin
    target_level = '0;
    for (int level = 0; level <= LEAF_LEVEL; level++) begin
      if (size[level]) target_level = LEVEL_W'(level);
    end
    enter_op.replace = do_replace;
    enter_op.node = node_t'(1);
    enter_op.size = size;
    enter_op.target_level = target_level;
    enter_op.path = size << (NODE_W - 1 - 32'(target_level));
    enter_op.item = item;
  end

  always_comb begin
    if (score_valid) assume (started && spacing == '0 && scores_in != '1);
  end

  // HEAP CONTENTS
  // Every level as stored: the levels in front of the tail, the tail's flop level, the RAM
  // wrapper's flop array and the leaf.
  entry_t [HEAP_SIZE:1] heap;

  for (genvar level = 0; level < LEAF_LEVEL - 2; level++) begin : g_front_level
    for (genvar node = 0; node < 2 ** level; node++) begin : g_node
      assign heap[2**level+node] = u_heap.g_level[level].u_level.entries[node];
    end
  end

  for (genvar node = 0; node < HEAP_SIZE / 4; node++) begin : g_flop_level
    assign heap[HEAP_SIZE/4+node] = u_heap.u_tail.u_level.entries[node];
  end

  for (genvar node = 0; node < HEAP_SIZE / 2; node++) begin : g_ram_level
    assign heap[HEAP_SIZE/2+node] = u_heap.u_tail.u_ram.g_flops.words[node];
  end

  assign heap[HEAP_SIZE] = u_heap.u_tail.leaf;

  // MODEL
  // The tracked entry is any entry. It must be kept exactly once from its arrival until it is
  // dropped or evicted, and not at all otherwise. Together with heap order and the root ranking
  // above every score dropped or evicted, this makes the kept set the k highest.
  entry_t track;
  logic   track_seen;
  logic   track_gone;  // dropped or evicted
  logic   track_kept;  // in a kept position
  logic   track_twice;  // in two kept positions
  logic   dropped_valid;
  entry_t dropped_best;  // the strongest score dropped or evicted so far

  assign track = '{rank: rank_t'(track_rank), page: page_t'(track_page)};

  always_comb begin
    track_kept  = 1'b0;
    track_twice = 1'b0;
    for (int position = 1; position <= HEAP_SIZE; position++) begin
      if (COUNT_BITS'(position) <= count && heap[position] == track) begin
        if (track_kept) track_twice = 1'b1;
        track_kept = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      scores_in <= '0;
      spacing <= '0;
      track_seen <= START_ANY && track.page < page_t'(2 ** PAGE_BITS);
      track_gone <= START_ANY && track.page < page_t'(2 ** PAGE_BITS) && !track_kept;
      if (!START_ANY) begin
        count <= '0;
        dropped_valid <= 1'b0;
      end
    end else begin
      if (spacing != '0) spacing <= spacing - 1'b1;
      if (score_valid) begin
        scores_in <= scores_in + 1'b1;
        spacing   <= 3'(OP_SPACING - 1);
        if (do_insert) count <= count + 1'b1;
        if (item == track) track_seen <= 1'b1;
        if (item == track && !enter_valid) track_gone <= 1'b1;
        if (enter_valid && do_replace && root == track) track_gone <= 1'b1;
      end
      if (score_valid && !enter_valid) begin
        dropped_valid <= 1'b1;
        if (!dropped_valid || entry_below(dropped_best, item)) dropped_best <= item;
      end else if (enter_valid && do_replace) begin
        dropped_valid <= 1'b1;
        if (!dropped_valid || entry_below(dropped_best, root)) dropped_best <= root;
      end
    end
  end

  // STARTING HEAP
  always_comb begin
    if (!started && START_ANY) begin
      assume (count <= topk);
      for (int position = 1; position <= HEAP_SIZE; position++) begin
        if (COUNT_BITS'(position) <= count) begin
          assume (32'(heap[position].rank) < 2 ** RANK_BITS);
          assume (32'(heap[position].page) < 2 ** PAGE_BITS);
          if (position > 1) assume (!entry_below(heap[position], heap[position/2]));
          for (int other = 1; other < position; other++) begin
            assume (heap[other].page != heap[position].page);
          end
        end
      end

      // An earlier score that is not kept was dropped or evicted once the heap was full.
      if (track.page < page_t'(2 ** PAGE_BITS) && !track_kept) begin
        assume (count == topk && entry_below(track, heap[1]));
      end
      if (dropped_valid) begin
        assume (count == topk && entry_below(dropped_best, heap[1]));
        assume (32'(dropped_best.rank) < 2 ** RANK_BITS);
        assume (32'(dropped_best.page) < 2 ** PAGE_BITS);
      end
    end
  end

  // PROPERTIES
  logic idle;
  logic [2:0] entered;  // operations since the start, for the cover

  assign idle = !enter_valid && !busy;

  always_ff @(posedge clk) begin
    if (!started) entered <= '0;
    else if (enter_valid && entered != '1) entered <= entered + 1'b1;
  end

  always_comb begin
    if (started) begin
      // one access a cycle at the RAM level's single port
      assert (!ram_conflict);

      // an insert into the leaf, a replace that moves the leaf up, a full heap settled
      cover (u_heap.u_tail.level7_valid && !u_heap.u_tail.level7_op.replace &&
             u_heap.u_tail.level7_walk);
      cover (u_heap.u_tail.level7_valid && u_heap.u_tail.level7_op.replace &&
             u_heap.u_tail.level7_move);
      cover (idle && entered == 3'(COVER_OPERATIONS) && count == COUNT_BITS'(HEAP_SIZE) &&
             dropped_valid);

      if (idle) begin
        // no kept entry ranks below its parent, so the root is the weakest entry kept
        for (int position = 2; position <= HEAP_SIZE; position++) begin
          if (COUNT_BITS'(position) <= count) begin
            assert (!entry_below(heap[position], heap[position/2]));
          end
        end

        // the tracked entry is kept once from its arrival until it leaves, else not at all
        assert (track_kept == (track_seen && !track_gone));
        assert (!track_twice);
        if (dropped_valid && count != '0) assert (entry_below(dropped_best, root));
      end
    end
  end
`endif

endmodule
