// Top-k selector: pipelined min-heap, page bitmap and the scan in page order.
module shr_topk
  import shr_pkg::*;
  import shr_topk_pkg::*;
#(
    parameter int unsigned HEAP_SIZE = HEAP_SIZE_MAX  // k must not exceed it
) (
    input logic                   clk,
    input logic                   rst_n,
    input job_params_t [JOBS-1:0] fe_all_job_params,

    input  logic   mul_topk_score_valid,
    output logic   topk_mul_score_ready,
    // The end marker's status changes nothing here: every job closes the same way.
    /* verilator lint_off UNUSEDSIGNAL */
    input  score_t mul_topk_score,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic  topk_walker_scan_valid,
    input  logic  walker_topk_scan_ready,
    output scan_t topk_walker_scan
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PASS1,  // scores enter the heap
    ST_FLUSH,  // last bitmap record in progress
    ST_SCAN,
    ST_CLOSE,  // scan done, end marker still to come
    ST_ABORT   // end marker before the last score
  } state_e;

  localparam int unsigned SPACING_W = $clog2(OP_SPACING);
  localparam int unsigned LEAF_LEVEL = $clog2(HEAP_SIZE);

  if (HEAP_SIZE < HEAP_SIZE_MIN || HEAP_SIZE > HEAP_SIZE_MAX || 2 ** LEAF_LEVEL != HEAP_SIZE)
  begin : g_bad_size
    $error(
        "shr_topk takes a heap size that is a power of two from %0d to %0d, not %0d",
        HEAP_SIZE_MIN,
        HEAP_SIZE_MAX,
        HEAP_SIZE
    );
  end

  state_e state;
  state_e state_next;
  job_t job;
  logic [TOPK_W-1:0] topk;
  node_t count;
  node_t count_next;
  node_t remaining;
  logic end_seen;
  logic end_seen_next;
  logic [SPACING_W-1:0] spacing;
  logic [SPACING_W-1:0] spacing_next;
  logic ready_next;

  // INPUT DECODE
  logic accept;
  logic score_in;
  logic marker_in;
  logic [TOPK_W-1:0] params_topk;
  logic [TOPK_W-1:0] opening_topk;
  logic opening;
  node_t count_now;
  entry_t item;
  entry_t root;
  logic do_insert;
  logic do_replace;
  logic op_enter;
  heap_op_t enter_op;
  logic [LEVEL_W-1:0] target_level;
  node_t size;

  assign accept = mul_topk_score_valid && topk_mul_score_ready;
  assign score_in = accept && !mul_topk_score.end_marker;
  assign marker_in = accept && mul_topk_score.end_marker;
  assign params_topk = fe_all_job_params[mul_topk_score.job].topk;
  assign opening = state == ST_IDLE;
  assign count_now = opening ? '0 : count;

  // k is read from the job table at the job's first score or marker. The tag of a job that has
  // already failed may belong to a new job by then, so k is held to 1 to HEAP_SIZE: that job's
  // items are dropped, and its scan still sends exactly one item with last set.
  assign opening_topk = params_topk == '0 ? TOPK_W'(1) :
      (params_topk > TOPK_W'(HEAP_SIZE) ? TOPK_W'(HEAP_SIZE) : params_topk);
  assign item = '{rank: score_rank(mul_topk_score.score), page: mul_topk_score.page};

  // A page fills an open slot, or replaces the root only when it ranks above it.
  assign do_insert = opening || count < node_t'(topk);
  assign do_replace = !do_insert && entry_below(root, item);
  assign op_enter = score_in && (do_insert || do_replace);
  assign size = do_insert ? count_now + node_t'(1) : count_now;

  always_comb begin
    target_level = '0;
    for (int level = 0; level <= LEAF_LEVEL; level++) begin
      if (size[level]) target_level = LEVEL_W'(level);
    end
  end

  always_comb begin
    enter_op.replace = do_replace;
    enter_op.node = node_t'(1);
    enter_op.size = size;
    enter_op.target_level = target_level;
    enter_op.path = size << (NODE_W - 1 - 32'(target_level));
    enter_op.item = item;
  end

  // HEAP
  logic heap_busy;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic heap_ram_conflict;
  logic record_done;
  /* verilator lint_on UNUSEDSIGNAL */

  shr_topk_heap #(
      .HEAP_SIZE(HEAP_SIZE)
  ) u_heap (
      .clk         (clk),
      .rst_n       (rst_n),
      .enter_valid (op_enter),
      .enter_op    (enter_op),
      .root        (root),
      .busy        (heap_busy),
      .ram_conflict(heap_ram_conflict)
  );

  // BITMAP
  logic  record_busy;
  logic  emit_valid;
  page_t emit_page;
  logic  emit_ready;
  logic  emit;
  logic  scan_free;
  logic  abort_send;
  logic  scan_valid_next;

  shr_topk_bitmap u_bitmap (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (score_in && opening),
      .record_valid     (op_enter),
      .record_set_page  (item.page),
      .record_evict     (do_replace),
      .record_evict_page(root.page),
      .record_busy      (record_busy),
      .record_done      (record_done),
      .scan_enable      (state == ST_SCAN),
      .emit_valid       (emit_valid),
      .emit_page        (emit_page),
      .emit_ready       (emit_ready)
  );

  assign scan_free = !topk_walker_scan_valid || walker_topk_scan_ready;
  assign emit_ready = state == ST_SCAN && scan_free && remaining != '0;
  assign emit = emit_valid && emit_ready;
  assign abort_send = state == ST_ABORT && scan_free;
  assign scan_valid_next = emit || abort_send || (topk_walker_scan_valid && !walker_topk_scan_ready);

  // JOB STATE
  always_comb begin
    state_next = state;
    count_next = count;
    end_seen_next = end_seen;
    if (op_enter) count_next = size;
    case (state)
      ST_IDLE: begin
        end_seen_next = 1'b0;
        if (!op_enter) count_next = '0;
        if (score_in) state_next = mul_topk_score.last ? ST_FLUSH : ST_PASS1;
        else if (marker_in) state_next = ST_ABORT;
      end
      ST_PASS1: begin
        if (score_in && mul_topk_score.last) state_next = ST_FLUSH;
        else if (marker_in) state_next = ST_ABORT;
      end
      ST_FLUSH: begin
        if (marker_in) end_seen_next = 1'b1;
        if (!record_busy) state_next = ST_SCAN;
      end
      ST_SCAN: begin
        if (marker_in) end_seen_next = 1'b1;
        if (emit && remaining == node_t'(1)) state_next = end_seen_next ? ST_IDLE : ST_CLOSE;
      end
      ST_CLOSE: begin
        if (marker_in) state_next = ST_IDLE;
      end
      ST_ABORT: begin
        if (scan_free) state_next = ST_IDLE;
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // Ready leaves a flop, so it is worked out a cycle ahead from the next state.
  assign spacing_next = op_enter ? SPACING_W'(OP_SPACING - 1) :
      (spacing != '0 ? spacing - SPACING_W'(1) : '0);

  always_comb begin
    case (state_next)
      ST_IDLE: ready_next = !heap_busy && !record_busy && !scan_valid_next;
      ST_PASS1: ready_next = spacing_next == '0;
      ST_FLUSH, ST_SCAN: ready_next = !end_seen_next;
      ST_CLOSE: ready_next = 1'b1;
      default: ready_next = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      count <= '0;
      end_seen <= 1'b0;
      spacing <= '0;
      job <= '0;
      topk <= '0;
      topk_mul_score_ready <= 1'b0;
    end else begin
      if (accept && opening) begin
        job  <= mul_topk_score.job;
        topk <= opening_topk;
      end
      state <= state_next;
      count <= count_next;
      end_seen <= end_seen_next;
      spacing <= spacing_next;
      topk_mul_score_ready <= ready_next;
    end
  end

  // SCAN COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
    end else if (state == ST_FLUSH) begin
      remaining <= count;
    end else if (emit) begin
      remaining <= remaining - node_t'(1);
    end
  end

  // SCAN OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topk_walker_scan_valid <= 1'b0;
    end else begin
      topk_walker_scan_valid <= scan_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      topk_walker_scan <= '{
          job: job,
          page: emit_page,
          last: remaining == node_t'(1),
          none: 1'b0
      };
    end else if (abort_send) begin
      topk_walker_scan <= '{job: job, page: '0, last: 1'b1, none: 1'b1};
    end
  end

endmodule
