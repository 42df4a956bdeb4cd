// Types shared by the submodules of the page reader.
package shr_kvq_reader_pkg;

  import shr_kvq_pkg::*;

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
