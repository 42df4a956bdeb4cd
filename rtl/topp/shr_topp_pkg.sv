// Types and constants that cross a unit boundary of the top-p sampler.
package shr_topp_pkg;

  // BUS SIZES
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 7;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // BASIC TYPES
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [1:0] resp_t;
  typedef logic [7:0] status_t;
  typedef logic [31:0] fp32_t;

  localparam resp_t RESP_OKAY = 2'b00;
  localparam resp_t RESP_SLVERR = 2'b10;
  localparam resp_t RESP_DECERR = 2'b11;
  typedef logic [$bits(fp32_t)-1:0] order_t;  // flushed FP32 that compares as an unsigned word

  // JOBS
  localparam int unsigned JOBS = 4;  // jobs in flight
  localparam int unsigned JOB_W = 2;
  typedef logic [JOB_W-1:0] job_t;

  // ROWS
  // A row holds 1 to 262,144 FP32 logits, 16 to a beat.
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned V_MAX = 262144;
  localparam int unsigned LENGTH_W = 19;  // V, 1 to 262,144
  localparam int unsigned TOKEN_W = 18;  // token index, 0 to 262,143
  localparam int unsigned BEAT_W = 14;  // beat index in a row, 0 to 16,383
  localparam int unsigned BURST_BEATS = 8;
  localparam int unsigned BURST_LEN_W = 4;  // beats of a burst, 1 to 8
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [LANES-1:0] lane_mask_t;

  // READ STREAM
  localparam int unsigned FIFO_BEATS = 512;  // landing FIFO, 32 KB
  localparam int unsigned FIFO_COUNT_W = 10;  // 0 to 512
  localparam int unsigned READS_MAX = 64;  // logits reads outstanding
  localparam int unsigned SIDE_ENTRIES = 80;  // bursts and end markers past issue
  localparam int unsigned SIDE_COUNT_W = 7;  // 0 to 80

  // READ IDS
  localparam id_t ID_LOGITS = 7'd0;  // every logits burst
  localparam id_t ID_DESCRIPTOR = 7'd1;  // descriptors, one beat each
  localparam id_t ID_WRITE = 7'd0;  // completion records

  // KEYS, WEIGHTS AND SUMS
  // A key is floor(-x * 512); its top seven bits are the coarse bin, the
  // bottom seven the fine bin. w(512n + f) = floor(R[f] / 2^n).
  localparam int unsigned KEY_W = 14;
  localparam int unsigned BIN_W = 7;
  localparam int unsigned BINS = 128;
  localparam int unsigned WEIGHT_W = 32;
  localparam int unsigned TABLE_SIZE = 512;
  localparam int unsigned BIN_SUM_W = 46;  // one lane's sum, at most 16,384 x 2^31
  localparam int unsigned BIN_COUNT_W = 15;  // one lane's count, at most 16,384
  localparam int unsigned SUM_W = 50;  // Z, S, targets and remainders, at most 2^49
  localparam int unsigned P_W = 17;  // p in Q1.16, 1 to 65,536
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [P_W-1:0] top_p_t;
  localparam int unsigned DRAW_W = 32;  // u
  typedef logic [DRAW_W-1:0] draw_t;

  // PASSES
  // The record numbers them 1 to 4.
  typedef enum logic [1:0] {
    PASS_MAX    = 2'd0,
    PASS_COARSE = 2'd1,
    PASS_FINE   = 2'd2,
    PASS_SAMPLE = 2'd3
  } pass_e;
  localparam int unsigned PASS_COUNT_W = 3;  // pass number in the record, 0 to 4
  typedef logic [PASS_COUNT_W-1:0] pass_count_t;

  // OPCODES
  localparam logic [3:0] OP_SAMPLE = 4'd1;
  localparam logic [3:0] OP_GREEDY = 4'd2;

  // STATUS CODES
  localparam status_t STATUS_OK = 8'h00;
  localparam status_t STATUS_BAD_OPCODE = 8'h01;
  localparam status_t STATUS_BAD_LENGTH = 8'h02;
  localparam status_t STATUS_BAD_SCALE = 8'h03;
  localparam status_t STATUS_BAD_TOP_P = 8'h04;
  localparam status_t STATUS_BAD_ALIGN = 8'h05;
  localparam status_t STATUS_BAD_ADDRESS = 8'h06;
  localparam status_t STATUS_NONFINITE = 8'h09;
  localparam status_t STATUS_NO_FINITE = 8'h0A;
  localparam status_t STATUS_CHANGED = 8'h0B;
  localparam status_t STATUS_READ_SLVERR = 8'h11;
  localparam status_t STATUS_READ_DECERR = 8'h21;

  function automatic status_t read_status(input resp_t resp);
    return resp == RESP_DECERR ? STATUS_READ_DECERR : STATUS_READ_SLVERR;
  endfunction

  // DISPATCHED JOB
  // A job that failed validation is dispatched too, with its status, so that
  // its end marker keeps its place in job order; it issues no reads. The
  // reader takes it with a handshake, and the front end repeats it to the
  // buffer, lanes and selector on the next cycle, which clears the tag's cut,
  // skip and hold state there.
  typedef struct packed {
    job_t job;
    status_t status;  // validation result
    logic greedy;
    addr_t row;
    length_t length;  // V
    fp32_t scale;  // c = log2(e) / T, top-p jobs only
    top_p_t top_p;  // p in Q1.16, top-p jobs only
    draw_t draw;  // u, top-p jobs only
  } topp_job_t;

  // SIDE-QUEUE ENTRY
  // One per issued burst, pushed from a flop no later than its AR handshake,
  // in issue order, and one end marker per job after its last burst. sweep is
  // the pass the burst was issued for, or on an end marker the pass in which
  // issue ended; after a skip the buffer delivers the job's PASS_FINE sweep as
  // PASS_SAMPLE and drops its PASS_SAMPLE sweep.
  typedef struct packed {
    logic end_marker;
    job_t job;
    pass_e sweep;
    logic [BURST_LEN_W-1:0] beats;  // 1 to 8, 0 on an end marker
    beat_t first_beat;  // beat index in the row of the burst's first beat
    logic last;  // the burst ends the row
    lane_mask_t last_mask;  // valid lanes of the row's last beat, on the row's last burst
    status_t status;  // end marker: validation status of the job
  } side_entry_t;

  // DELIVERED BEAT
  // Beats of one job arrive in row order, pass after pass, then its end
  // marker. Token 16 * beat + i is in lane i, bits [32i +: 32] of data.
  typedef struct packed {
    logic end_marker;
    job_t job;
    pass_e pass;
    beat_t beat;
    logic first;  // beat 0 of the pass
    logic last;  // last beat of the row
    lane_mask_t mask;  // valid lanes
    logic error;  // the beat was answered SLVERR or DECERR
    resp_t resp;
    status_t status;  // end marker: validation status of the job
    data_t data;
  } stream_beat_t;

  // JOB END
  // Stamped by each unit on the end marker as it passes. pass is the pass in
  // which the job failed, or the last pass it ran.
  typedef struct packed {
    job_t job;
    status_t status;
    pass_e pass;
    logic ran;  // the job issued reads: clear only for a failed validation
    logic skipped;  // pass 3 was skipped
    token_t argmax;
    fp32_t max;  // m after the flush
  } job_end_t;

  // LANE BEAT
  // Keys and weights of one delivered beat of pass 2, 3 or 4. keyed marks a
  // valid lane whose logit has a key; changed marks a beat with a valid lane
  // holding a finite logit above m or a NaN or +inf.
  typedef struct packed {
    logic end_marker;
    job_t job;
    pass_e pass;
    beat_t beat;
    logic first;
    logic last;
    logic error;
    resp_t resp;
    logic changed;
    lane_mask_t keyed;
    key_t [LANES-1:0] key;
    weight_t [LANES-1:0] weight;
    job_end_t job_end;  // end marker only
  } lane_beat_t;

  // HISTOGRAM AND SELECTOR RESULTS
  // total: Z at the end of pass 2, nonzero. target: ceil(p * Z / 2^16).
  typedef struct packed {
    job_t job;
    sum_t total;
  } total_t;

  typedef struct packed {
    job_t job;
    sum_t target;
  } target_t;

  // NUCLEUS
  // k*, S and the nucleus count after the fine scan, or after a skip.
  typedef struct packed {
    job_t job;
    key_t key_limit;  // k*
    sum_t weight;  // S
    length_t count;
    logic skipped;
  } nucleus_t;

  // JOB RESULT FOR THE RECORD
  // Token, argmax, m and count are zero on a nonzero status.
  typedef struct packed {
    job_t job;
    status_t status;
    pass_count_t passes;  // pass number 1 to 4, 0 for a failed validation
    logic skipped;
    token_t token;
    token_t argmax;
    fp32_t max;
    length_t count;
  } job_result_t;

  // ERROR EVENT FOR THE CAPTURE REGISTERS
  // The front end forms the address as row + 64 * beat.
  typedef struct packed {
    job_t  job;
    resp_t resp;
    beat_t beat;  // first beat of the failing burst
  } err_event_t;

  // DESCRIPTOR BEAT
  typedef struct packed {
    resp_t resp;
    data_t data;
  } desc_beat_t;

  // UNIT CLOCK ENABLES
  typedef enum logic [2:0] {
    TOPP_UNIT_READER = 3'd0,
    TOPP_UNIT_BUFFER = 3'd1,
    TOPP_UNIT_LANES  = 3'd2,
    TOPP_UNIT_HIST   = 3'd3,
    TOPP_UNIT_SELECT = 3'd4
  } topp_unit_e;
  localparam int unsigned TOPP_GATED_UNITS = 5;

endpackage
