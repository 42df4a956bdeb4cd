// Assertions on the quantizer front end's APB port, handshakes, job table, records and unit clocks.
module shr_kvq_frontend_checker
  import shr_kvq_pkg::*;
  import shr_kvq_frontend_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                apb_psel,
    input logic                                apb_penable,
    input logic                                apb_pwrite,
    input logic          [     APB_ADDR_W-1:0] apb_paddr,
    input logic          [     APB_DATA_W-1:0] apb_pwdata,
    input logic                                apb_pready,
    input logic                                apb_pslverr,
    input logic                                irq,
    input logic                                fe_reader_desc_valid,
    input logic                                reader_fe_desc_ready,
    input addr_t                               fe_reader_desc_addr,
    input logic                                buffer_fe_desc_valid,
    input logic                                fe_reader_job_valid,
    input logic                                reader_fe_job_ready,
    input kvq_job_t                            fe_reader_job,
    input logic                                writer_fe_done_valid,
    input job_done_t                           writer_fe_done,
    input logic                                fe_writer_comp_valid,
    input logic                                writer_fe_comp_ready,
    input completion_t                         fe_writer_comp,
    input logic                                writer_fe_comp_b_valid,
    input comp_tag_t                           writer_fe_comp_b_tag,
    input logic                                reader_fe_err_valid,
    input logic                                buffer_fe_err_valid,
    input logic                                writer_fe_err_valid,
    input err_event_t                          writer_fe_err,
    input logic                                buffer_fe_read_beat,
    input logic                                writer_fe_write_beat,
    input logic                                reader_fe_idle,
    input logic                                buffer_fe_idle,
    input logic                                quant_fe_idle,
    input logic                                writer_fe_idle,
    input logic          [KVQ_GATED_UNITS-1:0] fe_top_clock_enable,
    // internal state
    input logic                                take,
    input desc_checked_t                       take_desc,
    input logic                                record_issue,
    input logic                                record_b,
    input logic                                beat_error,
    input logic                                beat_check,
    input logic                                halt_done,
    input logic                                prefetch_discarded,
    input logic                                fatal_completion,
    input ring_index_t                         fatal_index,
    input ring_index_t                         desc_head,
    input job_t                                job_alloc,
    input job_t                                job_write,
    input job_t                                job_retire,
    input logic          [ RECORD_COUNT_W-1:0] records_unanswered,
    input logic          [    JOB_COUNT_W-1:0] jobs_count,
    input logic          [    JOB_COUNT_W-1:0] jobs_undispatched,
    input logic          [    JOB_COUNT_W-1:0] jobs_unwritten,
    input logic          [   DESC_COUNT_W-1:0] held_count,
    input logic          [   DESC_COUNT_W-1:0] desc_inflight,
    input logic          [                1:0] check_count,
    input logic          [   DESC_COUNT_W-1:0] desc_used,
    input logic          [           JOBS-1:0] job_done,
    input halt_state_e                         halt_state,
    input logic                                ctrl_enable,
    input logic          [     IRQ_CAUSES-1:0] irq_status,
    input logic          [     IRQ_CAUSES-1:0] irq_enable,
    input ring_index_t                         comp_size,
    input ring_index_t                         comp_head,
    input ring_index_t                         comp_tail,
    input logic                                write_err_info,
    input logic                                err_event_valid,
    input err_event_t                          err_event,
    input logic                                err_valid,
    input err_event_t                          err_capture
);

  // Properties start one edge after reset, so that $past and |=> never reach
  // back into reset.
  logic warm;
  logic armed;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      warm  <= 1'b0;
      armed <= 1'b0;
    end else begin
      warm  <= 1'b1;
      armed <= warm;
    end

  // RESET
  // Checked from the second edge in reset, as a random start state may hold rst_n low with no edge.
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;
  always @(posedge clk) begin
    if (!rst_n && reset_edges != 0) begin
      assert (!apb_pready && !apb_pslverr && !irq)
      else $error("APB response or irq during reset");
      assert (!fe_reader_desc_valid && !fe_reader_job_valid && !fe_writer_comp_valid)
      else $error("handshake output during reset");
      assert (fe_top_clock_enable == '1)
      else $error("unit clock enables low during reset");
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // APB
  apb_access_stable :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));
  apb_setup_first :
  assert property ($rose(apb_psel) |-> !apb_penable);
  apb_slverr_with_ready :
  assert property (apb_pslverr |-> apb_pready);
  apb_zero_wait :
  assert property (apb_psel && !apb_penable |=> apb_pready);
  apb_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);

  // HANDSHAKE STABILITY
  desc_request_stable :
  assert property (fe_reader_desc_valid && !reader_fe_desc_ready |=> fe_reader_desc_valid &&
      $stable(
      fe_reader_desc_addr
  ));
  job_stable :
  assert property (fe_reader_job_valid && !reader_fe_job_ready |=> fe_reader_job_valid && $stable(
      fe_reader_job
  ));
  comp_stable :
  assert property (fe_writer_comp_valid && !writer_fe_comp_ready |=> fe_writer_comp_valid &&
      $stable(
      fe_writer_comp
  ));
  desc_request_aligned :
  assert property (fe_reader_desc_valid |-> fe_reader_desc_addr[RING_BASE_LSB-1:0] == '0);
  comp_record_aligned :
  assert property (fe_writer_comp_valid |-> fe_writer_comp.addr[RING_BASE_LSB-1:0] == '0);
  desc_request_running :
  assert property ($rose(fe_reader_desc_valid) |-> $past(halt_state == HALT_RUN && ctrl_enable));

  // DESCRIPTOR CREDIT AND JOB TABLE
  desc_room :
  assert property (5'(held_count) + 5'(desc_inflight) + 5'(check_count) <= 5'(DESC_BUFFER));
  desc_used_sum :
  assert property (5'(held_count) + 5'(desc_inflight) + 5'(check_count) == 5'(desc_used));
  desc_beat_expected :
  assert property (buffer_fe_desc_valid |-> desc_inflight != '0);

  // Descriptor reads issued and not yet returned, counted at the request port
  int desc_reads_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_reads_open <= 0;
    else
      desc_reads_open <= desc_reads_open + int'(fe_reader_desc_valid && reader_fe_desc_ready) -
        int'(buffer_fe_desc_valid);
  end
  desc_reads_bound :
  assert property (desc_reads_open <= int'(DESC_BUFFER));
  desc_reads_counted :
  assert property (desc_reads_open + int'(fe_reader_desc_valid) == int'(desc_inflight));

  // After a failed descriptor beat no later beat reaches the check stages
  // until the halt has ended.
  logic desc_failed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_failed <= 1'b0;
    else if (beat_error) desc_failed <= 1'b1;
    else if (halt_state == HALT_STOPPED) desc_failed <= 1'b0;
  end
  desc_beats_discarded :
  assert property (desc_failed |-> !beat_check);
  desc_failed_halts :
  assert property (beat_error && halt_state == HALT_RUN |=> halt_state == HALT_DRAIN);

  // HALT
  halt_waits :
  assert property (halt_done |-> jobs_count == '0 && records_unanswered == '0 &&
      desc_used == '0 && desc_inflight == '0 && !fe_writer_comp_valid);
  // Descriptors ahead of a failed one are all taken, so the head ends on it.
  halt_head_at_failed :
  assert property (halt_done && !fatal_completion && !prefetch_discarded |->
      desc_head == fatal_index);
  fatal_after_drain :
  assert property ($rose(irq_status[IRQ_FATAL]) |-> $past(halt_done));
  job_table_bound :
  assert property (jobs_count <= JOB_COUNT_W'(JOBS));
  job_counts_ordered :
  assert property (jobs_undispatched <= jobs_count && jobs_unwritten <= jobs_count);
  take_with_room :
  assert property (take |-> jobs_count < JOB_COUNT_W'(JOBS) && held_count != '0 &&
      (halt_state == HALT_RUN || (halt_state == HALT_DRAIN && !prefetch_discarded)));
  record_after_done :
  assert property (record_issue |-> job_done[job_write]);
  // A completion B answers a record already sent to the writer.
  int records_sent;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) records_sent <= 0;
    else
      records_sent <= records_sent + int'(fe_writer_comp_valid && writer_fe_comp_ready) -
        int'(record_b);
  end
  record_b_expected :
  assert property (record_b |-> records_sent > 0);
  records_counted :
  assert property (records_sent + int'(fe_writer_comp_valid) == int'(records_unanswered));

  // TAGS
  // A tag is held from its take until its record is issued, and is not given
  // again before.
  logic [JOBS-1:0] tag_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_held <= '0;
    else begin
      if (record_issue) tag_held[job_write] <= 1'b0;
      if (take) tag_held[job_alloc] <= 1'b1;
    end
  end
  tag_free_at_take :
  assert property (take |-> !tag_held[job_alloc]);
  tag_held_at_issue :
  assert property (record_issue |-> tag_held[job_write]);
  tags_counted :
  assert property ($countones(tag_held) == int'(jobs_count));

  // Unread records and reserved slots leave one entry of the ring free.
  logic [16:0] comp_used;
  assign comp_used = comp_tail >= comp_head ? 17'(comp_tail - comp_head) :
      17'(comp_size) - 17'(comp_head) + 17'(comp_tail);
  comp_ring_room :
  assert property (jobs_count != '0 |-> comp_used + 17'(jobs_count) < 17'(comp_size));

  // JOB ORDER
  // Tags are given in turn and dispatched, retired and written in take order,
  // and every record names the descriptor its job was taken from.
  typedef struct {
    job_t tag;
    logic [31:0] cookie;
    ring_index_t index;
    status_t status;
    logic [3:0] opcode;
  } taken_t;

  taken_t to_dispatch[$];
  taken_t to_retire[$];
  taken_t to_write[$];
  comp_tag_t to_answer[$];
  job_t next_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_dispatch.delete();
      to_retire.delete();
      to_write.delete();
      to_answer.delete();
      next_tag <= '0;
    end else begin
      // Record tags come back with the B responses in the order sent.
      if (record_b) begin
        assert (to_answer.size() != 0 && to_answer[0] == writer_fe_comp_b_tag &&
                job_retire == writer_fe_comp_b_tag.job)
        else $error("record tag %0d answered out of order", writer_fe_comp_b_tag.job);
        if (to_answer.size() != 0) void'(to_answer.pop_front());
      end
      if (fe_writer_comp_valid && writer_fe_comp_ready) to_answer.push_back(fe_writer_comp.tag);

      if (fe_writer_comp_valid && writer_fe_comp_ready) begin
        if (to_write.size() == 0) begin
          assert (0)
          else $error("completion record with no job in the table");
        end else begin
          taken_t expected;
          expected = to_write.pop_front();
          assert (fe_writer_comp.tag.job == expected.tag &&
                  fe_writer_comp.tag.failed == (fe_writer_comp.data[39:32] != STATUS_OK))
          else $error("record tag %0d does not name its job", fe_writer_comp.tag.job);
          assert (fe_writer_comp.data[31:0] == expected.cookie &&
                  fe_writer_comp.data[47:40] == 8'(expected.opcode) &&
                  fe_writer_comp.data[63:48] == expected.index)
          else
            $error(
                "completion record out of job order: index %0d, expected %0d",
                fe_writer_comp.data[63:48],
                expected.index
            );
          if (expected.status != STATUS_OK) begin
            assert (fe_writer_comp.data[39:32] == expected.status &&
                    fe_writer_comp.data[95:64] == '0)
            else $error("record of an invalid job lost its status or has pages");
          end
          assert (fe_writer_comp.data[511:96] == '0)
          else $error("record words 3 to 15 not zero");
        end
      end
      if (writer_fe_done_valid) begin
        assert (to_retire.size() != 0 && to_retire[0].tag == writer_fe_done.job)
        else $error("job %0d retired out of job order", writer_fe_done.job);
        if (to_retire.size() != 0) void'(to_retire.pop_front());
      end
      if (fe_reader_job_valid && reader_fe_job_ready) begin
        assert (to_dispatch.size() != 0 && to_dispatch[0].tag == fe_reader_job.job &&
                to_dispatch[0].status == fe_reader_job.status)
        else $error("job %0d dispatched out of order", fe_reader_job.job);
        if (to_dispatch.size() != 0) void'(to_dispatch.pop_front());
      end
      if (take) begin
        taken_t entry;
        assert (job_alloc == next_tag)
        else $error("tag %0d given out of turn", job_alloc);
        entry = '{
            tag: job_alloc,
            cookie: take_desc.fields.cookie,
            index: take_desc.index,
            status: take_desc.status,
            opcode: take_desc.fields.opcode
        };
        to_dispatch.push_back(entry);
        to_retire.push_back(entry);
        to_write.push_back(entry);
        next_tag <= next_tag + 1'b1;
      end
    end
  end

  // INTERRUPT
  irq_level :
  assert property (irq == |(irq_status & irq_enable));
  irq_done_after_b :
  assert property ($rose(irq_status[IRQ_DONE]) || $rose(irq_status[IRQ_ERROR]) |-> $past(record_b));
  halted_disabled :
  assert property (halt_state == HALT_STOPPED |-> !ctrl_enable);

  // UNIT CLOCKS
  // While the units are stopped nothing is outstanding on any interface to them.
  logic units_stopped;
  logic events_quiet;
  assign units_stopped = fe_top_clock_enable == '0;
  assign events_quiet = !buffer_fe_desc_valid && !writer_fe_done_valid &&
      !writer_fe_comp_b_valid && !reader_fe_err_valid && !buffer_fe_err_valid &&
      !writer_fe_err_valid && !buffer_fe_read_beat && !writer_fe_write_beat;

  enables_together :
  assert property (fe_top_clock_enable == '0 || fe_top_clock_enable == '1);
  stopped_quiet :
  assert property (units_stopped |-> !fe_reader_desc_valid && !fe_reader_job_valid &&
      !fe_writer_comp_valid && jobs_count == '0 && records_unanswered == '0 && desc_used == '0 &&
      events_quiet);
  stopped_idle :
  assert property (units_stopped |-> reader_fe_idle && buffer_fe_idle && quant_fe_idle &&
      writer_fe_idle);
  desc_request_awake :
  assert property (fe_reader_desc_valid |-> fe_top_clock_enable[0] && $past(
      fe_top_clock_enable[0], 1
  ) && $past(
      fe_top_clock_enable[0], 2
  ));
  awake_with_work :
  assert property (jobs_count != '0 || records_unanswered != '0 || desc_used != '0 |=>
      fe_top_clock_enable == '1);
  sleep_when_done :
  assert property (jobs_count == '0 && records_unanswered == '0 && desc_used == '0 &&
      !fe_reader_desc_valid &&
      reader_fe_idle && buffer_fe_idle && quant_fe_idle && writer_fe_idle && !ctrl_enable |=>
      fe_top_clock_enable == '0);

  // ERROR CAPTURE
  err_first_kept :
  assert property (err_valid && !write_err_info |=> err_valid && $stable(err_capture));
  err_event_taken :
  assert property (err_event_valid && (!err_valid || write_err_info) |=> err_valid &&
      err_capture == $past(
      err_event
  ));
  err_cleared :
  assert property (write_err_info && !err_event_valid |=> !err_valid);
  // A record's write error comes with its B and names the record's tag.
  err_completion_with_b :
  assert property (writer_fe_err_valid && writer_fe_err.write &&
      writer_fe_err.source == 4'(WPOINT_COMPLETION) |-> record_b &&
      writer_fe_err.job == writer_fe_comp_b_tag.job);
  err_any_source :
  assert property (reader_fe_err_valid || buffer_fe_err_valid || writer_fe_err_valid |->
      err_event_valid);

endmodule

bind shr_kvq_frontend shr_kvq_frontend_checker u_frontend_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
    .apb_paddr             (apb_paddr),
    .apb_pwdata            (apb_pwdata),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .irq                   (irq),
    .fe_reader_desc_valid  (fe_reader_desc_valid),
    .reader_fe_desc_ready  (reader_fe_desc_ready),
    .fe_reader_desc_addr   (fe_reader_desc_addr),
    .buffer_fe_desc_valid  (buffer_fe_desc_valid),
    .fe_reader_job_valid   (fe_reader_job_valid),
    .reader_fe_job_ready   (reader_fe_job_ready),
    .fe_reader_job         (fe_reader_job),
    .writer_fe_done_valid  (writer_fe_done_valid),
    .writer_fe_done        (writer_fe_done),
    .fe_writer_comp_valid  (fe_writer_comp_valid),
    .writer_fe_comp_ready  (writer_fe_comp_ready),
    .fe_writer_comp        (fe_writer_comp),
    .writer_fe_comp_b_valid(writer_fe_comp_b_valid),
    .writer_fe_comp_b_tag  (writer_fe_comp_b_tag),
    .reader_fe_err_valid   (reader_fe_err_valid),
    .buffer_fe_err_valid   (buffer_fe_err_valid),
    .writer_fe_err_valid   (writer_fe_err_valid),
    .writer_fe_err         (writer_fe_err),
    .buffer_fe_read_beat   (buffer_fe_read_beat),
    .writer_fe_write_beat  (writer_fe_write_beat),
    .reader_fe_idle        (reader_fe_idle),
    .buffer_fe_idle        (buffer_fe_idle),
    .quant_fe_idle         (quant_fe_idle),
    .writer_fe_idle        (writer_fe_idle),
    .fe_top_clock_enable   (fe_top_clock_enable),
    .take                  (take),
    .take_desc             (take_desc),
    .record_issue          (record_issue),
    .record_b              (record_b),
    .beat_error            (beat_error),
    .beat_check            (beat_check),
    .halt_done             (halt_done),
    .prefetch_discarded    (prefetch_discarded),
    .fatal_completion      (fatal_completion),
    .fatal_index           (fatal_index),
    .desc_head             (desc_head),
    .job_retire            (job_retire),
    .records_unanswered    (records_unanswered),
    .job_alloc             (job_alloc),
    .job_write             (job_write),
    .jobs_count            (jobs_count),
    .jobs_undispatched     (jobs_undispatched),
    .jobs_unwritten        (jobs_unwritten),
    .held_count            (held_count),
    .desc_inflight         (desc_inflight),
    .check_count           (check_count),
    .desc_used             (desc_used),
    .job_done              (job_done),
    .halt_state            (halt_state),
    .ctrl_enable           (ctrl_enable),
    .irq_status            (irq_status),
    .irq_enable            (irq_enable),
    .comp_size             (comp_size),
    .comp_head             (comp_head),
    .comp_tail             (comp_tail),
    .write_err_info        (write_err_info),
    .err_event_valid       (err_event_valid),
    .err_event             (err_event),
    .err_valid             (err_valid),
    .err_capture           (err_capture)
);
