// Registers, descriptor ring, job table, completions, interrupt and unit clock enables.
module shr_frontend
  import shr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 SUBORDINATE
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,
    output logic                    irq,

    // DESCRIPTOR READS
    output logic    fe_axi_rd_valid,
    input  logic    axi_fe_rd_ready,
    output rd_req_t fe_axi_rd_req,
    input  logic    axi_fe_beat_valid,
    output logic    fe_axi_beat_ready,
    input  stream_t axi_fe_beat,

    // COMPLETION WRITES
    output logic     fe_axi_wr_valid,
    input  logic     axi_fe_wr_ready,
    output wr_beat_t fe_axi_wr,
    input  logic     axi_fe_b_valid,
    input  resp_t    axi_fe_b_resp,

    // AXI ENGINE STATE
    input err_capture_t axi_fe_err,
    input logic         axi_fe_busy,
    input logic         axi_fe_read_beat,

    // JOBS
    output logic                   fe_walker_dispatch_valid,
    input  logic                   walker_fe_dispatch_ready,
    output job_t                   fe_walker_dispatch_job,
    output job_params_t [JOBS-1:0] fe_all_job_params,
    input  logic                   walker_fe_done_valid,
    input  done_t                  walker_fe_done,
    input  logic                   output_fe_done_valid,
    input  done_t                  output_fe_done,
    input  logic                   walker_fe_pass1,
    input  logic                   walker_fe_pass2,

    // CLOCK ENABLES
    output logic [GATED_UNITS-1:0] fe_top_clock_enable
);

  import shr_frontend_pkg::*;

  // PPROT is ignored by the register map, and a descriptor beat needs only its
  // data and error flag because descriptors are the only class delivered here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] unused_pprot;
  stream_t unused_beat;
  assign unused_pprot = apb_pprot;
  assign unused_beat  = axi_fe_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_BUFFER + 1);
  localparam int unsigned PERF_W = 32;

  // REGISTER STATE
  logic ctrl_enable;
  halt_state_e halt_state;
  ring_base_t desc_base;
  ring_index_t desc_size;
  ring_index_t desc_head;
  ring_index_t desc_tail;
  ring_base_t comp_base;
  ring_index_t comp_size;
  ring_index_t comp_head;
  ring_index_t comp_tail;
  logic [IRQ_CAUSES-1:0] irq_status;
  logic [IRQ_CAUSES-1:0] irq_enable;
  logic fatal_completion;
  ring_index_t fatal_index;
  logic [PERF_W-1:0] perf_pass1;
  logic [PERF_W-1:0] perf_pass2;
  logic [PERF_W-1:0] perf_read_beats;
  logic [PERF_W-1:0] perf_jobs;
  err_capture_t err_capture;

  // FETCH STATE
  ring_index_t desc_arrive;  // descriptor of the next beat
  logic [DESC_COUNT_W-1:0] desc_inflight;  // requested, beat not yet back
  logic [DESC_COUNT_W-1:0] held_count;
  logic held_read;
  logic held_write;
  desc_checked_t [DESC_BUFFER-1:0] held_desc;
  logic checked_valid;
  desc_checked_t checked;
  logic [1:0] check_count;
  logic awake;
  logic enable_delayed;  // the clock enables one cycle back

  // JOB TABLE STATE
  logic [JOB_COUNT_W-1:0] jobs_count;  // taken, record not yet answered
  logic [JOB_COUNT_W-1:0] jobs_undispatched;
  logic [JOB_COUNT_W-1:0] jobs_unwritten;
  job_t job_alloc;
  job_t job_dispatch;
  job_t job_write;
  job_t job_retire;
  logic [JOBS-1:0] job_runs;  // passed validation
  logic [JOBS-1:0] job_done;
  status_t [JOBS-1:0] job_status;
  job_record_t [JOBS-1:0] job_record;
  addr_t comp_write_addr;
  addr_t desc_fetch_addr;
  logic desc_fetch_pending;

  // EVENTS
  logic busy;
  logic fetch_allowed;
  logic fetch_issue;
  logic beat_take;
  logic beat_check;
  logic desc_fatal;
  logic comp_fatal;
  logic fatal_event;
  logic halt_done;
  logic held_pop;
  logic take;
  logic comp_slot_free;
  logic dispatch_free;
  logic dispatch_consider;
  logic record_issue;
  logic record_b;
  logic wake;

  // REGISTER VIEW
  shr_ring_regs_pkg::reg_view_t register_view;
  shr_ring_regs_pkg::reg_write_t register_written;
  logic [APB_DATA_W-1:0] register_data;

  assign busy = jobs_count != '0 || desc_inflight != '0 || check_count != '0 || held_count != '0;

  always_comb begin
    register_view.ctrl_enable = ctrl_enable;
    register_view.busy = busy;
    register_view.halted = halt_state == HALT_STOPPED;
    register_view.asleep = !awake;
    register_view.in_flight = shr_ring_regs_pkg::IN_FLIGHT_W'(jobs_count);
    register_view.desc_base = desc_base;
    register_view.desc_size = desc_size;
    register_view.desc_head = desc_head;
    register_view.desc_tail = desc_tail;
    register_view.comp_base = comp_base;
    register_view.comp_size = comp_size;
    register_view.comp_head = comp_head;
    register_view.comp_tail = comp_tail;
    register_view.irq_status = irq_status;
    register_view.irq_enable = irq_enable;
    register_view.err = '{
        valid: err_capture.valid,
        write: err_capture.write,
        resp: err_capture.resp,
        job: shr_ring_regs_pkg::JOB_W'(err_capture.job),
        source: err_capture.source,
        addr: err_capture.addr
    };
    register_view.fatal_completion = fatal_completion;
    register_view.fatal_index = fatal_index;
    register_view.counter[0] = perf_pass1;
    register_view.counter[1] = perf_pass2;
    register_view.counter[2] = perf_read_beats;
    register_view.counter[3] = perf_jobs;
  end

  shr_ring_regs #(
      .ID_VALUE(ID_VALUE)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .view       (register_view),
      .write      (register_written),
      .write_data (register_data)
  );

  // REGISTER WRITES
  logic write_ctrl;
  logic write_desc_base_lo;
  logic write_desc_base_hi;
  logic write_desc_size;
  logic write_desc_tail;
  logic write_comp_base_lo;
  logic write_comp_base_hi;
  logic write_comp_size;
  logic write_comp_head;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_err_info;
  logic clear_counters;

  assign write_ctrl = register_written.ctrl;
  assign write_desc_base_lo = register_written.desc_base_lo;
  assign write_desc_base_hi = register_written.desc_base_hi;
  assign write_desc_size = register_written.desc_size;
  assign write_desc_tail = register_written.desc_tail;
  assign write_comp_base_lo = register_written.comp_base_lo;
  assign write_comp_base_hi = register_written.comp_base_hi;
  assign write_comp_size = register_written.comp_size;
  assign write_comp_head = register_written.comp_head;
  assign write_irq_status = register_written.irq_status;
  assign write_irq_enable = register_written.irq_enable;
  assign write_err_info = register_written.err_info;
  assign clear_counters = write_ctrl && register_data[CTRL_CLEAR_COUNTERS];

  // CONTROL AND HALT
  logic halt_drained;

  assign desc_fatal   = beat_take && axi_fe_beat.error;
  assign comp_fatal   = record_b && axi_fe_b_resp != RESP_OKAY;
  assign halt_drained = jobs_count == '0 && desc_inflight == '0;

  shr_halt_control #(
      .INDEX_W(RING_W)
  ) u_halt (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_ctrl      (write_ctrl),
      .write_enable    (register_data[CTRL_ENABLE]),
      .desc_error      (desc_fatal),
      .comp_error      (comp_fatal),
      .drained         (halt_drained),
      .desc_index      (desc_arrive),
      .comp_index      (comp_tail),
      .ctrl_enable     (ctrl_enable),
      .halt_state      (halt_state),
      .fatal_event     (fatal_event),
      .halt_done       (halt_done),
      .fatal_completion(fatal_completion),
      .fatal_index     (fatal_index)
  );

  // RINGS
  shr_desc_ring #(
      .ADDR_W   (ADDR_W),
      .INDEX_W  (RING_W),
      .ENTRY_LSB(RING_BASE_LSB)
  ) u_desc_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_base_lo(write_desc_base_lo),
      .write_base_hi(write_desc_base_hi),
      .write_size   (write_desc_size),
      .write_tail   (write_desc_tail),
      .write_data   (register_data),
      .take         (take),
      .fetch_issue  (fetch_issue),
      .beat_take    (beat_take),
      .restart      (halt_done),
      .base         (desc_base),
      .size         (desc_size),
      .head         (desc_head),
      .tail         (desc_tail),
      .arrive_index (desc_arrive),
      .fetch_pending(desc_fetch_pending),
      .fetch_addr   (desc_fetch_addr)
  );

  shr_comp_ring #(
      .ADDR_W   (ADDR_W),
      .INDEX_W  (RING_W),
      .ENTRY_LSB(RING_BASE_LSB)
  ) u_comp_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_base_lo(write_comp_base_lo),
      .write_base_hi(write_comp_base_hi),
      .write_size   (write_comp_size),
      .write_head   (write_comp_head),
      .write_data   (register_data),
      .reserve      (take),
      .issue        (record_issue),
      .answer       (record_b),
      .base         (comp_base),
      .size         (comp_size),
      .head         (comp_head),
      .tail         (comp_tail),
      .slot_free    (comp_slot_free),
      .write_addr   (comp_write_addr)
  );

  // INTERRUPT
  logic [IRQ_CAUSES-1:0] irq_set;
  logic retire_irq;

  assign retire_irq = job_record[job_retire].irq;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE] = record_b && !comp_fatal && retire_irq;
    irq_set[IRQ_ERROR] = record_b && !comp_fatal && job_status[job_retire] != STATUS_OK;
    irq_set[IRQ_FATAL] = halt_done;
  end

  shr_irq_regs #(
      .CAUSES(IRQ_CAUSES)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .cause_set   (irq_set),
      .write_status(write_irq_status),
      .write_enable(write_irq_enable),
      .write_data  (register_data[IRQ_CAUSES-1:0]),
      .irq_status  (irq_status),
      .irq_enable  (irq_enable),
      .irq         (irq)
  );

  // ERROR CAPTURE
  // A failure that arrives with an ERR_INFO write is kept, so the write clears
  // only the failures before it.
  shr_err_capture #(
      .WIDTH($bits(err_capture_t) - 1)
  ) u_err_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_valid  (axi_fe_err.valid),
      .event_info   (axi_fe_err[$bits(err_capture_t)-2:0]),
      .clear        (write_err_info),
      .capture_valid(err_capture.valid),
      .capture_info (err_capture[$bits(err_capture_t)-2:0])
  );

  // PERFORMANCE COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_pass1 <= '0;
      perf_pass2 <= '0;
      perf_read_beats <= '0;
      perf_jobs <= '0;
    end else if (clear_counters) begin
      perf_pass1 <= '0;
      perf_pass2 <= '0;
      perf_read_beats <= '0;
      perf_jobs <= '0;
    end else begin
      if (walker_fe_pass1) perf_pass1 <= perf_pass1 + 1'b1;
      if (walker_fe_pass2) perf_pass2 <= perf_pass2 + 1'b1;
      if (axi_fe_read_beat) perf_read_beats <= perf_read_beats + 1'b1;
      if (record_b && !comp_fatal) perf_jobs <= perf_jobs + 1'b1;
    end
  end

  // DESCRIPTOR FETCH
  // A read goes out only when the buffer has room for its beat. desc_used counts
  // every descriptor from its read until it is taken or dropped, so it equals
  // the reads under way plus the check stages plus the buffer, kept in one flop
  // to keep the sum off the issue path.
  logic [DESC_COUNT_W-1:0] desc_used;
  logic [DESC_COUNT_W-1:0] desc_inflight_next;
  logic beat_drop;

  assign fetch_allowed = ctrl_enable && halt_state == HALT_RUN && desc_fetch_pending &&
      desc_used < DESC_COUNT_W'(DESC_BUFFER) && awake && enable_delayed;
  assign fetch_issue = fetch_allowed && (!fe_axi_rd_valid || axi_fe_rd_ready);
  assign beat_take = axi_fe_beat_valid && fe_axi_beat_ready;
  assign beat_check = beat_take && !axi_fe_beat.error && halt_state == HALT_RUN;
  assign beat_drop = beat_take && !beat_check;
  assign desc_inflight_next = desc_inflight + DESC_COUNT_W'(fetch_issue) - DESC_COUNT_W'(beat_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_axi_rd_valid <= 1'b0;
      fe_axi_beat_ready <= 1'b0;
      desc_inflight <= '0;
      desc_used <= '0;
    end else begin
      fe_axi_beat_ready <= 1'b1;
      if (!fe_axi_rd_valid || axi_fe_rd_ready) fe_axi_rd_valid <= fetch_allowed;

      desc_inflight <= desc_inflight_next;

      // a halt discards the check stages and the buffer
      if (fatal_event) desc_used <= desc_inflight_next;
      else
        desc_used <= desc_used + DESC_COUNT_W'(fetch_issue) - DESC_COUNT_W'(take) -
            DESC_COUNT_W'(beat_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) begin
      fe_axi_rd_req.addr <= desc_fetch_addr;
      fe_axi_rd_req.len <= '0;
      fe_axi_rd_req.tag <= '{
          job: '0,
          cls: CLASS_DESC,
          page: '0,
          part: '0,
          tokens: '0,
          last: 1'b0
      };
      fe_axi_rd_req.status <= STATUS_OK;
    end
  end

  // VALIDATION
  shr_frontend_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (fatal_event),
      .beat_valid   (beat_check),
      .beat_data    (axi_fe_beat.data),
      .beat_index   (desc_arrive),
      .checked_valid(checked_valid),
      .checked      (checked),
      .check_count  (check_count)
  );

  // DESCRIPTOR BUFFER
  assign held_pop = take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count <= '0;
      held_read  <= 1'b0;
      held_write <= 1'b0;
    end else if (fatal_event) begin
      held_count <= '0;
      held_read  <= 1'b0;
      held_write <= 1'b0;
    end else begin
      if (checked_valid) held_write <= !held_write;
      if (held_pop) held_read <= !held_read;
      held_count <= held_count + DESC_COUNT_W'(checked_valid) - DESC_COUNT_W'(held_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (checked_valid) held_desc[held_write] <= checked;
  end

  // JOB ENTRY
  desc_checked_t take_desc;

  assign take_desc = held_desc[held_read];
  assign take = held_count != '0 && jobs_count < JOB_COUNT_W'(JOBS) && comp_slot_free &&
      halt_state == HALT_RUN;

  always_ff @(posedge clk) begin
    if (take) begin
      fe_all_job_params[job_alloc] <= '{
          opcode: opcode_e'(take_desc.fields.opcode),
          page_list: take_desc.fields.page_list,
          heads: take_desc.fields.heads,
          topk: take_desc.fields.topk,
          length: take_desc.fields.length,
          pages: take_desc.pages,
          last_tokens: take_desc.last_tokens,
          full_select: take_desc.full_select,
          append_page: take_desc.fields.append_page,
          append_slot: take_desc.fields.append_slot,
          block_table: take_desc.fields.block_table,
          pool: take_desc.fields.pool,
          query: take_desc.fields.query,
          output_addr: take_desc.fields.output_addr,
          page_list_addr: take_desc.fields.page_list_addr
      };
      job_record[job_alloc] <= '{
          opcode: take_desc.fields.opcode,
          irq: take_desc.fields.irq,
          cookie: take_desc.fields.cookie,
          index: take_desc.index,
          selected: take_desc.fields.opcode == OP_ATTEND ? take_desc.selected : '0
      };
    end
  end

  // JOB TABLE
  logic done_walker;
  logic done_output;

  assign done_walker = walker_fe_done_valid;
  assign done_output = output_fe_done_valid;
  assign dispatch_free = !fe_walker_dispatch_valid || walker_fe_dispatch_ready;
  assign dispatch_consider = dispatch_free && jobs_undispatched != '0;
  assign record_issue = jobs_unwritten != '0 && job_done[job_write] &&
      (!fe_axi_wr_valid || axi_fe_wr_ready);
  assign record_b = axi_fe_b_valid;

  // The engine holds a tag until its record is answered, so no record is
  // counted apart from the tags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_COUNT_W-1:0] records_unanswered;
  /* verilator lint_on UNUSEDSIGNAL */

  shr_job_pointers #(
      .JOBS         (JOBS),
      .TAG_W        ($bits(job_t)),
      .COUNT_W      (JOB_COUNT_W),
      .FREE_AT_ISSUE(1'b0)
  ) u_pointers (
      .clk               (clk),
      .rst_n             (rst_n),
      .take              (take),
      .dispatch          (dispatch_consider),
      .issue             (record_issue),
      .answer            (record_b),
      .job_alloc         (job_alloc),
      .job_dispatch      (job_dispatch),
      .job_write         (job_write),
      .job_retire        (job_retire),
      .jobs_count        (jobs_count),
      .jobs_undispatched (jobs_undispatched),
      .jobs_unwritten    (jobs_unwritten),
      .records_unanswered(records_unanswered)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_runs <= '0;
      job_done <= '0;
    end else begin
      if (take) begin
        job_runs[job_alloc] <= take_desc.status == STATUS_OK;
        job_done[job_alloc] <= take_desc.status != STATUS_OK;
      end
      if (done_walker) job_done[walker_fe_done.job] <= 1'b1;
      if (done_output) job_done[output_fe_done.job] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) job_status[job_alloc] <= take_desc.status;
    if (done_walker) job_status[walker_fe_done.job] <= walker_fe_done.status;
    if (done_output) job_status[output_fe_done.job] <= output_fe_done.status;
  end

  // DISPATCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_walker_dispatch_valid <= 1'b0;
    else if (dispatch_free) fe_walker_dispatch_valid <= dispatch_consider && job_runs[job_dispatch];
  end

  always_ff @(posedge clk) begin
    if (dispatch_consider) fe_walker_dispatch_job <= job_dispatch;
  end

  // COMPLETION RECORD
  // The IRQ flag of the record is read at retirement instead.
  /* verilator lint_off UNUSEDSIGNAL */
  job_record_t write_record;
  /* verilator lint_on UNUSEDSIGNAL */
  status_t record_status;
  data_t record_data;

  assign write_record  = job_record[job_write];
  assign record_status = job_status[job_write];

  logic [31:0] record_result;

  assign record_result = record_status == STATUS_OK ? 32'(write_record.selected) : '0;

  shr_comp_record #(
      .DATA_W (DATA_W),
      .INDEX_W(RING_W)
  ) u_record (
      .cookie    (write_record.cookie),
      .status    (record_status),
      .opcode    (write_record.opcode),
      .desc_index(write_record.index),
      .result    (record_result),
      .record    (record_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_axi_wr_valid <= 1'b0;
    else if (!fe_axi_wr_valid || axi_fe_wr_ready) fe_axi_wr_valid <= record_issue;
  end

  always_ff @(posedge clk) begin
    if (record_issue) begin
      fe_axi_wr.addr <= comp_write_addr;
      fe_axi_wr.len  <= '0;
      fe_axi_wr.job  <= job_write;
      fe_axi_wr.last <= 1'b1;
      fe_axi_wr.data <= record_data;
    end
  end

  // CLOCK ENABLES
  // The AXI engine keeps busy high for every read, W beat and B it holds, and
  // the request flop and the job count cover the rest. Posted descriptors wake
  // the units only while they can be fetched, because ENABLE stays set until
  // the cycle after a halt drains and would hold the clocks one edge too long.
  logic desc_posted;

  assign desc_posted = ctrl_enable && halt_state == HALT_RUN && desc_head != desc_tail;
  assign wake = desc_posted || fe_axi_rd_valid || busy || axi_fe_busy;

  shr_clock_enable #(
      .UNITS(GATED_UNITS)
  ) u_clock_enable (
      .clk          (clk),
      .rst_n        (rst_n),
      .wake         (wake),
      .clock_enable (fe_top_clock_enable),
      .awake        (awake),
      .awake_settled(enable_delayed)
  );

endmodule
