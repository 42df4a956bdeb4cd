// Heap entry, heap operation and ranking helpers of the top-k selector.
package shr_topk_pkg;
  import shr_pkg::*;
  import shr_fp_pkg::*;

  // HEAP SHAPE
  // The heap size is a parameter of the selector, a power of two from 8 to HEAP_SIZE_MAX.
  // Positions are numbered for the largest heap, so node_t serves every size.
  localparam int unsigned HEAP_SIZE_MAX = 256;
  localparam int unsigned HEAP_SIZE_MIN = 8;
  localparam int unsigned NODE_W = 9;  // heap positions 1 to 256
  localparam int unsigned LEVEL_W = 4;
  // Proofs narrow the rank with SHR_TOPK_RANK_W to keep the solver's work small.
`ifdef SHR_TOPK_RANK_W
  localparam int unsigned RANK_W = `SHR_TOPK_RANK_W;
`else
  localparam int unsigned RANK_W = 32;
`endif
  localparam int unsigned ENTRY_W = RANK_W + PAGE_W;

  // Gap between operations: the RAM level takes two reads and one write through one port.
  localparam int unsigned OP_SPACING = 4;

  // BITMAP
  localparam int unsigned BITMAP_WORDS = MAX_PAGES / 64;
  localparam int unsigned BITMAP_WIDTH = 64;
  localparam int unsigned WORD_W = 7;
  localparam int unsigned BIT_W = 6;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [RANK_W-1:0] rank_t;

  // rank orders like the score, so no float compare sits in the heap
  typedef struct packed {
    rank_t rank;
    page_t page;
  } entry_t;

  // One operation walking down the heap.
  // node is the position this level works on. For an insert, size is the target position,
  // target_level its level and path the target left-aligned to bit NODE_W - 1, so that bit
  // NODE_W - 2 - L steers level L whatever the heap size.
  typedef struct packed {
    logic replace;
    node_t node;
    node_t size;
    logic [LEVEL_W-1:0] target_level;
    node_t path;
    entry_t item;
  } heap_op_t;

  // RANKING
  // NaN maps to zero, below -Inf; subnormals and -0 map to the key of +0.
  function automatic rank_t score_rank(input fp32_t score);
    if (fp32_is_nan(score)) return '0;
    if (fp32_is_zero(score)) return fp32_order_key('0);
    return fp32_order_key(score);
  endfunction

  // Lower page index wins among equal ranks, so two distinct pages never tie.
  // The key is compared in three parts at once, because synthesis built the whole compare as
  // one carry chain, two of which sit in series in every heap step.
  localparam int unsigned PART_W = ENTRY_W / 3;  // the top part takes any remainder

  function automatic logic entry_below(input entry_t a, input entry_t b);
    logic [ENTRY_W-1:0] key_a;
    logic [ENTRY_W-1:0] key_b;
    logic high_below;
    logic high_equal;
    logic middle_below;
    logic middle_equal;
    logic low_below;
    key_a = {a.rank, ~a.page};
    key_b = {b.rank, ~b.page};
    high_below = key_a[ENTRY_W-1:2*PART_W] < key_b[ENTRY_W-1:2*PART_W];
    high_equal = key_a[ENTRY_W-1:2*PART_W] == key_b[ENTRY_W-1:2*PART_W];
    middle_below = key_a[2*PART_W-1:PART_W] < key_b[2*PART_W-1:PART_W];
    middle_equal = key_a[2*PART_W-1:PART_W] == key_b[2*PART_W-1:PART_W];
    low_below = key_a[PART_W-1:0] < key_b[PART_W-1:0];
    return high_below || (high_equal && (middle_below || (middle_equal && low_below)));
  endfunction

endpackage
