// Sampler front end: registers, descriptor ring, job table, completion records, interrupt and unit clocks.
module shr_topp_frontend
  import shr_topp_pkg::*;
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

    // AXI WRITE CHANNELS
    output id_t                m_axi_awid,
    output addr_t              m_axi_awaddr,
    output logic  [       7:0] m_axi_awlen,
    output logic  [       2:0] m_axi_awsize,
    output logic  [       1:0] m_axi_awburst,
    output logic  [       3:0] m_axi_awcache,
    output logic  [       2:0] m_axi_awprot,
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output data_t              m_axi_wdata,
    output logic  [STRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    input  id_t                m_axi_bid,
    input  resp_t              m_axi_bresp,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,

    // DESCRIPTOR READS
    output logic       fe_reader_desc_valid,
    input  logic       reader_fe_desc_ready,
    output addr_t      fe_reader_desc_addr,
    input  logic       buffer_fe_desc_valid,
    input  desc_beat_t buffer_fe_desc,

    // JOBS
    output logic        fe_reader_job_valid,
    input  logic        reader_fe_job_ready,
    output topp_job_t   fe_reader_job,
    output logic        fe_units_job_valid,
    output topp_job_t   fe_units_job,
    input  logic        select_fe_result_valid,
    input  job_result_t select_fe_result,

    // ERROR EVENTS AND COUNTERS
    input logic       buffer_fe_err_valid,
    input err_event_t buffer_fe_err,
    input logic       buffer_fe_read_beat,

    // UNIT CLOCKS
    input  logic                        reader_fe_idle,
    input  logic                        buffer_fe_idle,
    input  logic                        lanes_fe_idle,
    input  logic                        hist_fe_idle,
    input  logic                        select_fe_idle,
    output logic [TOPP_GATED_UNITS-1:0] fe_top_clock_enable
);

  import shr_topp_frontend_pkg::*;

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
  perf_t perf_passes;
  perf_t perf_read_beats;
  perf_t perf_write_beats;
  perf_t perf_jobs;
  logic err_valid;
  err_info_t err_capture;

  // FETCH STATE
  ring_index_t desc_arrive;  // descriptor of the next beat
  logic desc_fetch_pending;
  addr_t desc_fetch_addr;
  logic [DESC_COUNT_W-1:0] desc_inflight;  // requested, beat not yet back
  logic [DESC_COUNT_W-1:0] desc_used;  // requested and not yet taken or dropped
  logic [DESC_COUNT_W-1:0] held_count;
  logic [HELD_W-1:0] held_read;
  logic [HELD_W-1:0] held_write;
  logic prefetch_discarded;  // a completion error dropped the prefetched descriptors
  desc_checked_t [DESC_BUFFER-1:0] held_desc;
  logic checked_valid;
  desc_checked_t checked;
  logic awake;
  logic awake_settled;

  // JOB TABLE STATE
  logic [JOB_COUNT_W-1:0] jobs_count;  // taken, record not yet issued
  logic [RECORD_COUNT_W-1:0] records_unanswered;
  logic [JOB_COUNT_W-1:0] jobs_undispatched;
  logic [JOB_COUNT_W-1:0] jobs_unwritten;
  job_t job_alloc;
  job_t job_dispatch;
  job_t job_write;
  logic [JOBS-1:0] job_valid;  // passed validation
  logic [JOBS-1:0] job_done;
  topp_job_t [JOBS-1:0] job_params;
  job_record_t [JOBS-1:0] job_record;
  job_result_t [JOBS-1:0] job_result;
  addr_t comp_write_addr;
  job_record_t write_record;
  job_result_t write_result;

  // EVENTS
  logic busy;
  logic units_idle;
  logic fetch_allowed;
  logic fetch_issue;
  logic desc_beat_valid;
  logic beat_error;
  logic beat_check;
  logic beat_drop;
  logic desc_fatal;
  logic comp_fatal;
  logic halt_done;
  logic halt_drained;
  logic take;
  logic comp_slot_free;
  logic dispatch_free;
  logic dispatch_consider;
  logic record_ready;
  logic record_issue;
  logic record_b;
  resp_t record_b_resp;
  record_tag_t record_b_tag;
  logic write_beat;
  logic wake;

  // PPROT and the tag echoed in a result are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] unused_pprot;
  job_t unused_result_job;
  assign unused_pprot = apb_pprot;
  assign unused_result_job = write_result.job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = jobs_count != '0 || records_unanswered != '0 || desc_used != '0;
  assign units_idle = reader_fe_idle && buffer_fe_idle && lanes_fe_idle && hist_fe_idle &&
      select_fe_idle;

  // REGISTER VIEW
  shr_ring_regs_pkg::reg_view_t register_view;
  shr_ring_regs_pkg::reg_write_t register_written;
  logic [APB_DATA_W-1:0] register_data;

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
        valid: err_valid,
        write: err_capture.write,
        resp: err_capture.resp,
        job: shr_ring_regs_pkg::JOB_W'(err_capture.job),
        source: err_capture.source,
        addr: err_capture.addr
    };
    register_view.fatal_completion = fatal_completion;
    register_view.fatal_index = fatal_index;
    register_view.counter[0] = perf_passes;
    register_view.counter[1] = perf_read_beats;
    register_view.counter[2] = perf_write_beats;
    register_view.counter[3] = perf_jobs;
  end

  shr_ring_regs #(
      .ID_VALUE(ID_VALUE),
      .VERSION (VERSION_VALUE)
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
  logic write_err_info;
  logic clear_counters;

  assign write_ctrl = register_written.ctrl;
  assign write_err_info = register_written.err_info;
  assign clear_counters = write_ctrl && register_data[CTRL_CLEAR_COUNTERS];

  // CONTROL AND HALT
  // A descriptor error keeps the descriptors ahead of the failed one, which
  // are taken during the drain, and a completion error discards them.
  assign desc_fatal = beat_error;
  assign comp_fatal = record_b && record_b_resp != RESP_OKAY;
  assign halt_drained = jobs_count == '0 && records_unanswered == '0 && desc_used == '0;

  // The halt control's fatal pulse is not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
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
      .fatal_event     (),
      .halt_done       (halt_done),
      .fatal_completion(fatal_completion),
      .fatal_index     (fatal_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prefetch_discarded <= 1'b0;
    else if (comp_fatal) prefetch_discarded <= 1'b1;
    else if (halt_done) prefetch_discarded <= 1'b0;
  end

  // RINGS
  shr_desc_ring #(
      .ADDR_W   (ADDR_W),
      .INDEX_W  (RING_W),
      .ENTRY_LSB(RING_BASE_LSB)
  ) u_desc_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_base_lo(register_written.desc_base_lo),
      .write_base_hi(register_written.desc_base_hi),
      .write_size   (register_written.desc_size),
      .write_tail   (register_written.desc_tail),
      .write_data   (register_data),
      .take         (take),
      .fetch_issue  (fetch_issue),
      .beat_take    (desc_beat_valid),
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
      .write_base_lo(register_written.comp_base_lo),
      .write_base_hi(register_written.comp_base_hi),
      .write_size   (register_written.comp_size),
      .write_head   (register_written.comp_head),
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

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE] = record_b && !comp_fatal && record_b_tag.irq;
    irq_set[IRQ_ERROR] = record_b && !comp_fatal && record_b_tag.failed;
    irq_set[IRQ_FATAL] = halt_done;
  end

  shr_irq_regs #(
      .CAUSES(IRQ_CAUSES)
  ) u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .cause_set   (irq_set),
      .write_status(register_written.irq_status),
      .write_enable(register_written.irq_enable),
      .write_data  (register_data[IRQ_CAUSES-1:0]),
      .irq_status  (irq_status),
      .irq_enable  (irq_enable),
      .irq         (irq)
  );

  // ERROR EVENTS
  shr_topp_frontend_errors u_errors (
      .clk               (clk),
      .rst_n             (rst_n),
      .desc_error        (beat_error),
      .desc_resp         (buffer_fe_desc.resp),
      .desc_index        (desc_arrive),
      .desc_base         (desc_base),
      .logits_error_valid(buffer_fe_err_valid),
      .logits_error      (buffer_fe_err),
      .logits_row        (job_params[buffer_fe_err.job].row),
      .comp_error        (comp_fatal),
      .comp_resp         (record_b_resp),
      .comp_job          (record_b_tag.job),
      .comp_addr         (record_b_tag.addr),
      .clear             (write_err_info),
      .capture_valid     (err_valid),
      .capture_info      (err_capture)
  );

  // PERFORMANCE COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_passes <= '0;
      perf_read_beats <= '0;
      perf_write_beats <= '0;
      perf_jobs <= '0;
    end else if (clear_counters) begin
      perf_passes <= '0;
      perf_read_beats <= '0;
      perf_write_beats <= '0;
      perf_jobs <= '0;
    end else begin
      if (record_issue) perf_passes <= perf_passes + PERF_W'(write_result.passes);
      if (buffer_fe_read_beat) perf_read_beats <= perf_read_beats + 1'b1;
      if (write_beat) perf_write_beats <= perf_write_beats + 1'b1;
      if (record_b && !comp_fatal) perf_jobs <= perf_jobs + 1'b1;
    end
  end

  // DESCRIPTOR FETCH
  // A read goes out only when the buffer has room for its beat. desc_used
  // counts every descriptor from its read until it is taken or dropped, so it
  // equals the reads under way plus the check stages plus the buffer, kept in
  // one flop to keep the sum off the issue path.
  logic [DESC_COUNT_W-1:0] desc_inflight_next;

  assign fetch_allowed = ctrl_enable && halt_state == HALT_RUN && desc_fetch_pending &&
      desc_used < DESC_COUNT_W'(DESC_BUFFER) && awake && awake_settled;
  assign fetch_issue = fetch_allowed && (!fe_reader_desc_valid || reader_fe_desc_ready);
  assign desc_beat_valid = buffer_fe_desc_valid;
  assign beat_error = desc_beat_valid && buffer_fe_desc.resp != RESP_OKAY;
  assign beat_check = desc_beat_valid && !beat_error && halt_state == HALT_RUN;
  assign beat_drop = desc_beat_valid && !beat_check;
  assign desc_inflight_next = desc_inflight + DESC_COUNT_W'(fetch_issue) -
      DESC_COUNT_W'(desc_beat_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_reader_desc_valid <= 1'b0;
      desc_inflight <= '0;
      desc_used <= '0;
    end else begin
      if (!fe_reader_desc_valid || reader_fe_desc_ready) fe_reader_desc_valid <= fetch_allowed;
      desc_inflight <= desc_inflight_next;

      // a completion error discards the check stages and the buffer
      if (comp_fatal) desc_used <= desc_inflight_next;
      else
        desc_used <= desc_used + DESC_COUNT_W'(fetch_issue) - DESC_COUNT_W'(take) -
            DESC_COUNT_W'(beat_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) fe_reader_desc_addr <= desc_fetch_addr;
  end

  // VALIDATION
  shr_topp_frontend_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (comp_fatal),
      .beat_valid   (beat_check),
      .beat_data    (buffer_fe_desc.data),
      .beat_index   (desc_arrive),
      .checked_valid(checked_valid),
      .checked      (checked)
  );

  // DESCRIPTOR BUFFER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count <= '0;
      held_read  <= '0;
      held_write <= '0;
    end else if (comp_fatal) begin
      held_count <= '0;
      held_read  <= '0;
      held_write <= '0;
    end else begin
      if (checked_valid) held_write <= held_write + 1'b1;
      if (take) held_read <= held_read + 1'b1;
      held_count <= held_count + DESC_COUNT_W'(checked_valid) - DESC_COUNT_W'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (checked_valid) held_desc[held_write] <= checked;
  end

  // JOB ENTRY
  desc_checked_t take_desc;
  logic take_valid;

  assign take_desc = held_desc[held_read];
  assign take_valid = take_desc.status == STATUS_OK;
  assign take = held_count != '0 && jobs_count < JOB_COUNT_W'(JOBS) && comp_slot_free &&
      (halt_state == HALT_RUN || (halt_state == HALT_DRAIN && !prefetch_discarded));

  always_ff @(posedge clk) begin
    if (take) begin
      job_params[job_alloc] <= '{
          job: job_alloc,
          status: take_desc.status,
          greedy: take_desc.fields.opcode == OP_GREEDY,
          row: take_desc.fields.row,
          length: take_desc.fields.length,
          scale: take_desc.fields.scale,
          top_p: take_desc.fields.top_p,
          draw: take_desc.fields.draw
      };
      job_record[job_alloc] <= '{
          opcode: take_desc.fields.opcode,
          irq: take_desc.fields.irq,
          cookie: take_desc.fields.cookie,
          index: take_desc.index
      };
    end
  end

  // JOB TABLE
  // A job that failed validation keeps its own status, pass 0 and zero
  // results, whatever the selector reports for its end marker.
  assign dispatch_free = !fe_reader_job_valid || reader_fe_job_ready;
  assign dispatch_consider = dispatch_free && jobs_undispatched != '0;
  assign record_issue = jobs_unwritten != '0 && job_done[job_write] && record_ready;

  // Only the bound checker reads the retire pointer.
  /* verilator lint_off PINCONNECTEMPTY */
  shr_job_pointers #(
      .JOBS          (JOBS),
      .TAG_W         (JOB_W),
      .COUNT_W       (JOB_COUNT_W),
      .RECORD_COUNT_W(RECORD_COUNT_W),
      .FREE_AT_ISSUE (1'b1)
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
      .job_retire        (),
      .jobs_count        (jobs_count),
      .jobs_undispatched (jobs_undispatched),
      .jobs_unwritten    (jobs_unwritten),
      .records_unanswered(records_unanswered)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= '0;
      job_done  <= '0;
    end else begin
      if (take) begin
        job_valid[job_alloc] <= take_valid;
        job_done[job_alloc]  <= 1'b0;
      end
      if (select_fe_result_valid) job_done[select_fe_result.job] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      job_result[job_alloc] <= '{job: job_alloc, status: take_desc.status, default: '0};
    end
    if (select_fe_result_valid && job_valid[select_fe_result.job]) begin
      job_result[select_fe_result.job] <= select_fe_result;
    end
  end

  // DISPATCH
  // The units other than the reader see each job one cycle after the reader
  // takes it.
  logic dispatch_take;

  assign dispatch_take = fe_reader_job_valid && reader_fe_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_reader_job_valid <= 1'b0;
      fe_units_job_valid  <= 1'b0;
    end else begin
      if (dispatch_free) fe_reader_job_valid <= dispatch_consider;
      fe_units_job_valid <= dispatch_take;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_consider) fe_reader_job <= job_params[job_dispatch];
    if (dispatch_take) fe_units_job <= fe_reader_job;
  end

  // COMPLETION RECORD
  // Words 2 to 5 are the result; the pass and skip flags share word 1 with the
  // status, opcode and descriptor index.
  localparam int unsigned RECORD_WORD_W = 32;
  localparam int unsigned RECORD_RESULT_W = 4 * RECORD_WORD_W;
  localparam int unsigned RECORD_PASS_LSB = 44;
  localparam int unsigned RECORD_SKIPPED_BIT = 47;

  logic [RECORD_RESULT_W-1:0] record_result;
  data_t record_common;
  data_t record_data;
  record_tag_t record_tag;

  assign write_record = job_record[job_write];
  assign write_result = job_result[job_write];
  assign record_result = {
    RECORD_WORD_W'(write_result.count),
    write_result.max,
    RECORD_WORD_W'(write_result.argmax),
    RECORD_WORD_W'(write_result.token)
  };

  shr_comp_record #(
      .DATA_W  (DATA_W),
      .INDEX_W (RING_W),
      .RESULT_W(RECORD_RESULT_W)
  ) u_record (
      .cookie    (write_record.cookie),
      .status    (write_result.status),
      .opcode    (write_record.opcode),
      .desc_index(write_record.index),
      .result    (record_result),
      .record    (record_common)
  );

  always_comb begin
    record_data = record_common;
    record_data[RECORD_PASS_LSB+:PASS_COUNT_W] = write_result.passes;
    record_data[RECORD_SKIPPED_BIT] = write_result.skipped;
  end

  assign record_tag = '{
          job: job_write,
          irq: write_record.irq,
          failed: write_result.status != STATUS_OK,
          addr: comp_write_addr
      };

  shr_topp_frontend_write u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .units_awake  (awake),
      .record_issue (record_issue),
      .record_ready (record_ready),
      .record_tag   (record_tag),
      .record_data  (record_data),
      .answer_valid (record_b),
      .answer_resp  (record_b_resp),
      .answer_tag   (record_b_tag),
      .write_beat   (write_beat)
  );

  // CLOCK ENABLES
  // The five idle flags cover every logits read outstanding, and the job
  // count, the record count and the descriptor credit cover the rest. Posted
  // descriptors keep the units awake only while they can be fetched, so that a
  // halt lets the clocks stop once its last descriptor beat is in.
  logic desc_posted;

  assign desc_posted = ctrl_enable && halt_state == HALT_RUN && desc_head != desc_tail;
  assign wake = desc_posted || fe_reader_desc_valid || busy || !units_idle;

  shr_clock_enable #(
      .UNITS(TOPP_GATED_UNITS)
  ) u_clock_enable (
      .clk          (clk),
      .rst_n        (rst_n),
      .wake         (wake),
      .clock_enable (fe_top_clock_enable),
      .awake        (awake),
      .awake_settled(awake_settled)
  );

endmodule
