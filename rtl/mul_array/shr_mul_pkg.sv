// Types that stay inside the multiply array.
package shr_mul_pkg;
  import shr_pkg::*;

  // OUTPUT QUEUE DEPTHS
  // Each covers the items that can be in flight between a reservation and the queue.
  localparam int unsigned SCORE_DEPTH = 4;
  localparam int unsigned LOGIT_DEPTH = 6;
  localparam int unsigned PRODUCT_DEPTH = 3;

  // PIPELINE DEPTHS
  localparam int unsigned LANE_STAGES = 2;  // shr_lane_mul
  localparam int unsigned ADD_STAGES = 3;  // shr_fp32_add
  localparam int unsigned TREE_LEVELS = 5;  // 32 products to one sum
  localparam int unsigned BOUNDS = 16;  // pass-1 values per head and beat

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
