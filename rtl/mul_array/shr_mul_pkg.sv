// Types that stay inside the multiply array.
package shr_mul_pkg;
  import shr_pkg::*;
  import shr_fp_pkg::*;

  // PIPELINE DEPTHS
  localparam int unsigned LANE_STAGES = LANE_MUL_LATENCY;
  localparam int unsigned ADD_STAGES = FP32_ADD_ROUND_LATENCY;  // adders with the round stage
  localparam int unsigned TREE_LEVELS = 5;  // 32 products to one sum
  localparam int unsigned BOUNDS = 16;  // pass-1 values per head and beat

  // OUTPUT QUEUE DEPTHS
  // Cycles from the reserving beat to the queue's head flop, divided by the beats between
  // results and rounded up, so a queue never stalls a stream that the consumer keeps up with.
  localparam int unsigned PRODUCT_LATENCY = LANE_STAGES + 1;
  localparam int unsigned LOGIT_LATENCY = LANE_STAGES + ADD_STAGES * (TREE_LEVELS + 2) + 1;
  localparam int unsigned SCORE_LATENCY = LANE_STAGES + ADD_STAGES * (TREE_LEVELS + 2) + 4;
  localparam int unsigned PRODUCT_DEPTH = PRODUCT_LATENCY;  // one V beat a result
  localparam int unsigned LOGIT_DEPTH = (LOGIT_LATENCY + 3) / 4;  // four K beats a token
  localparam int unsigned SCORE_DEPTH = (SCORE_LATENCY + 7) / 8;  // eight summary beats a page

  // SUMMARY AND KEY ITEMS ON THEIR WAY THROUGH THE TREE
  typedef struct packed {
    job_t job;
    page_t page;
    logic [3:0] token;
    logic masked;
    logic last_token;
    logic last_page;
    logic last;  // last scored page of the job
  } item_meta_t;

  typedef struct packed {
    logic summary;  // 0: key
    logic [2:0] index;  // summary beat, or key group
    item_meta_t item;
  } tree_meta_t;

  // PRODUCT HEADER OF A VALUE BEAT
  typedef struct packed {
    job_t job;
    logic [1:0] group;
    logic skip;
    logic rescale;
    logic [HEADS-1:0][7:0] shift;
  } product_head_t;

  // LANE PIPELINE SIDEBAND
  typedef struct packed {
    logic summary;
    logic key;
    logic value;
    tree_meta_t tree;
    product_head_t header;
  } lane_meta_t;

endpackage
