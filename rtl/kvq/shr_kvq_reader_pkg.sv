// Types shared by the submodules of the page reader.
package shr_kvq_reader_pkg;

  import shr_kvq_pkg::*;

  // DESCRIPTOR READS
  localparam int unsigned DESC_READS = 8;  // reads outstanding on ID 64 at most

  // BLOCK-TABLE QUEUE
  localparam int unsigned TABLE_PAIRS = 4;  // beat pairs outstanding on ID 65
  localparam int unsigned PAIR_ENTRIES = TABLE_PAIRS + 1;  // pair store, one kept for the head job
  localparam int unsigned PAIR_INDEX_W = $clog2(PAIR_ENTRIES);
  localparam int unsigned TABLE_BEAT_W = PAGES_W - 4;  // beat of a table, 16 entries each
  typedef logic [PAIR_INDEX_W-1:0] pair_index_t;
  typedef logic [TABLE_BEAT_W-1:0] table_beat_t;

  typedef enum logic [1:0] {
    PAIR_FREE    = 2'd0,
    PAIR_PENDING = 2'd1,  // chosen, first read not yet issued
    PAIR_FLIGHT  = 2'd2,  // both reads issued or about to be
    PAIR_FULL    = 2'd3
  } pair_state_e;

  // PAGE RECORD
  // One page ready to issue, or the end of a job with its status and page.
  typedef struct packed {
    logic is_end;
    job_t job;
    format_e format;
    page_t page;  // page index, or the failing page of an end
    logic last_page;
    tokens_t tokens;
    addr_t src_base;  // source frame
    addr_t dst_base;  // destination frame
    status_t status;  // end only
  } page_record_t;

endpackage
