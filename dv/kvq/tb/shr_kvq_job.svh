// Job items of the constrained-random stimulus and the jobs built from them.

// SOURCE DATA OF A JOB
typedef enum int {
  DATA_HASHED,  // the memory's hashed fill, values near 1.0
  DATA_WIDE,  // exponents over a wide span, so codes reach subnormals and zero
  DATA_EXTREME,  // largest or smallest exponents, so the scale clamps or tops out
  DATA_PLACED,  // ordinary halves with infinities, NaNs and subnormals placed in them
  DATA_SPECIALS,  // zeros, subnormals, infinities and NaNs everywhere
  DATA_ZERO_HALF,  // one half of each page all zeros
  DATA_NAN_HALF,  // one half of each page all NaNs
  DATA_SUBNORMAL_HALF  // one half of each page subnormals only, scale 0
} kvq_data_e;

// INJECTED FAULT
typedef enum int {
  FAULT_NONE,
  FAULT_VALIDATION,
  FAULT_SRC_TABLE,
  FAULT_DST_TABLE,
  FAULT_SRC_ADDRESS,
  FAULT_DST_ADDRESS,
  FAULT_READ_KEY,
  FAULT_READ_VALUE,
  FAULT_WRITE_KEY,
  FAULT_WRITE_VALUE,
  FAULT_WRITE_TRAILER
} kvq_fault_e;

typedef enum int {
  POSITION_FIRST,
  POSITION_MIDDLE,
  POSITION_LAST
} kvq_position_e;

// COVERAGE CLASSES
typedef enum int {
  FORMAT_E4M3,
  FORMAT_E5M2
} kvq_format_class_e;

// What the values of one half held.
typedef enum int {
  INPUT_ORDINARY,  // finite normal values only
  INPUT_ZERO,  // zeros only
  INPUT_NAN,  // NaNs only
  INPUT_SUBNORMAL,  // subnormals only, or with zeros
  INPUT_WITH_INFINITY,  // ordinary values and an infinity
  INPUT_WITH_NAN,  // ordinary values and a NaN
  INPUT_WITH_SUBNORMAL,  // ordinary values and a subnormal
  INPUT_MASKED_SPECIAL  // an infinity or NaN in a masked token only
} kvq_input_e;

typedef enum int {
  ERROR_SRC_TABLE,
  ERROR_DST_TABLE,
  ERROR_READ_KEY,
  ERROR_READ_VALUE,
  ERROR_WRITE_KEY,
  ERROR_WRITE_VALUE,
  ERROR_WRITE_TRAILER
} kvq_error_e;

typedef enum int {
  RESPONSE_SLVERR,
  RESPONSE_DECERR
} kvq_response_e;

class shr_kvq_job_item;

  rand bit [1:0] format;
  rand int unsigned pages;
  rand int unsigned last_tokens;
  rand bit irq;
  rand kvq_data_e data;
  rand kvq_fault_e fault;
  rand kvq_position_e position;
  rand bit decerr;
  rand int unsigned bad_rule;  // validation rule 1 to 6
  rand int unsigned error_beat;  // beat of a half or burst that fails
  rand bit whole_burst;  // the error covers the whole burst, not one beat

  int unsigned fault_page;  // page the fault is placed on
  int unsigned fault_beat;  // block-table beat of a table fault

  constraint c_format {format inside {[0 : 1]};}

  constraint c_pages_range {pages inside {[1 : 65535]};}

  // Tests that set the page count themselves turn this one off.
  constraint c_pages {pages inside {[1 : 40]};}

  // The weights are turned off wherever a test constrains their field too,
  // because the other simulator takes a dist as a hard choice of one range.
  constraint c_pages_dist {
    pages dist {
      1 := 2,
      [2 : 16] := 4,
      [17 : 40] := 3
    };
  }

  constraint c_tokens {last_tokens inside {[1 : 16]};}

  constraint c_tokens_dist {
    last_tokens dist {
      1 := 2,
      16 := 2,
      [2 : 15] := 6
    };
  }

  constraint c_data_dist {
    data dist {
      DATA_HASHED := 3,
      DATA_WIDE := 3,
      DATA_EXTREME := 1,
      DATA_PLACED := 2,
      DATA_SPECIALS := 1,
      DATA_ZERO_HALF := 1,
      DATA_NAN_HALF := 1,
      DATA_SUBNORMAL_HALF := 1
    };
  }

  constraint c_fault {fault == FAULT_NONE;}

  constraint c_rule {bad_rule inside {[1 : 6]};}

  constraint c_error_beat {error_beat inside {[0 : 63]};}

  // Table faults need a table beat past the first for a middle position.
  constraint c_table_pages {
    fault inside {FAULT_SRC_TABLE, FAULT_DST_TABLE} && position != POSITION_FIRST ->
    pages >= 33;
  }

  function void free_distributions();
    c_pages_dist.constraint_mode(0);
    c_tokens_dist.constraint_mode(0);
    c_data_dist.constraint_mode(0);
  endfunction

  function void post_randomize();
    int unsigned last_beat;
    last_beat = (pages - 1) / 16;
    case (position)
      POSITION_FIRST: begin
        fault_page = 0;
        fault_beat = 0;
      end
      POSITION_MIDDLE: begin
        fault_page = pages / 2;
        fault_beat = last_beat / 2 == 0 && last_beat > 0 ? 1 : last_beat / 2;
      end
      default: begin
        fault_page = pages - 1;
        fault_beat = last_beat;
      end
    endcase
  endfunction

  function string describe();
    return $sformatf(
        "%s, %0d pages, last %0d tokens, %s, fault %s at %s (page %0d, beat %0d), %s",
        format == 0 ? "E4M3" : "E5M2",
        pages,
        last_tokens,
        data.name(),
        fault.name(),
        position.name(),
        fault_page,
        error_beat,
        decerr ? "DECERR" : "SLVERR"
    );
  endfunction

endclass

// A job as posted: its descriptor, layout and the model's outcome, and what the
// ports showed of it.
class shr_kvq_job;

  int number;  // order of posting in the test
  int take_index;  // order of posting since reset, in which jobs take tags
  int tag;
  shr_kvq_job_item item;
  shr_kvq_desc desc;
  shr_kvq_expect expect_;
  int desc_index;
  longint unsigned desc_addr;

  // LAYOUT
  longint unsigned src_frames[$];  // frame addresses by page
  longint unsigned dst_frames[$];
  int table_beats;  // beats of each table
  bit input_classes[kvq_input_e];  // classes of the halves written procedurally

  // READS SEEN
  int next_read;  // page * 16 + half * 8 + burst of the next page read
  int next_write;  // page * 9 + burst of the next frame write
  int src_beats_read;
  int dst_beats_read;
  longint unsigned bytes_read;
  longint unsigned bytes_written;
  longint unsigned first_page_beat;
  longint unsigned last_page_beat;
  longint unsigned page_beats;
  longint unsigned first_beat_count;  // R beats of the run at the first page beat
  longint unsigned last_beat_count;

  // WRITES SEEN
  int lines_written;
  int lines_open;  // expected lines not yet written
  int bursts_open;  // frame bursts whose B is not taken
  int reads_open;  // table and page reads with beats to come
  int errors_at_start;
  bit order_reported;  // a read of this job came after a later job's
  bit write_failed;
  longint unsigned bytes_read_at_write_error;

  // COMPLETION
  longint unsigned doorbell_cycle;
  longint unsigned first_read_cycle;
  longint unsigned record_issue_cycle;  // first cycle its record's AW is presented
  longint unsigned record_cycle;  // its record's B
  bit rung;
  bit completed;
  int comp_index;

  function new();
    next_read = 0;
    next_write = 0;
    src_beats_read = 0;
    dst_beats_read = 0;
    bytes_read = 0;
    bytes_written = 0;
    first_page_beat = 0;
    last_page_beat = 0;
    page_beats = 0;
    lines_written = 0;
    lines_open = 0;
    bursts_open = 0;
    reads_open = 0;
    errors_at_start = 0;
    order_reported = 0;
    write_failed = 0;
    bytes_read_at_write_error = 0;
    rung = 0;
    completed = 0;
    comp_index = -1;
    first_read_cycle = 0;
    record_issue_cycle = 0;
  endfunction

  function int tokens_of(int page);
    return page == int'(desc.pages) - 1 ? int'(desc.last_tokens) : 16;
  endfunction

  function bit valid_job();
    return expect_.page_count != 0;
  endfunction

  // A job that reads every page and table beat: no fault of any kind placed.
  function bit clean();
    return valid_job() && expect_.status == 8'h00 && item.fault == FAULT_NONE;
  endfunction

endclass
