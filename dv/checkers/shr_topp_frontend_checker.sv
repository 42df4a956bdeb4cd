// Assertions on the sampler front end's APB port, handshakes, job table, records and unit clocks.
module shr_topp_frontend_checker
  import shr_topp_pkg::*;
  import shr_topp_frontend_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 apb_psel,
    input logic                                 apb_penable,
    input logic                                 apb_pwrite,
    input logic          [      APB_ADDR_W-1:0] apb_paddr,
    input logic          [      APB_DATA_W-1:0] apb_pwdata,
    input logic                                 apb_pready,
    input logic                                 apb_pslverr,
    input logic                                 irq,
    input id_t                                  m_axi_awid,
    input addr_t                                m_axi_awaddr,
    input logic          [                 7:0] m_axi_awlen,
    input logic          [                 2:0] m_axi_awsize,
    input logic          [                 1:0] m_axi_awburst,
    input logic          [                 3:0] m_axi_awcache,
    input logic          [                 2:0] m_axi_awprot,
    input logic                                 m_axi_awvalid,
    input logic                                 m_axi_awready,
    input data_t                                m_axi_wdata,
    input logic          [          STRB_W-1:0] m_axi_wstrb,
    input logic                                 m_axi_wlast,
    input logic                                 m_axi_wvalid,
    input logic                                 m_axi_wready,
    input logic                                 m_axi_bvalid,
    input logic                                 m_axi_bready,
    input logic                                 fe_reader_desc_valid,
    input logic                                 reader_fe_desc_ready,
    input addr_t                                fe_reader_desc_addr,
    input logic                                 buffer_fe_desc_valid,
    input logic                                 fe_reader_job_valid,
    input logic                                 reader_fe_job_ready,
    input topp_job_t                            fe_reader_job,
    input logic                                 fe_units_job_valid,
    input topp_job_t                            fe_units_job,
    input logic                                 select_fe_result_valid,
    input job_result_t                          select_fe_result,
    input logic                                 buffer_fe_err_valid,
    input err_event_t                           buffer_fe_err,
    input logic                                 buffer_fe_read_beat,
    input logic                                 reader_fe_idle,
    input logic                                 buffer_fe_idle,
    input logic                                 lanes_fe_idle,
    input logic                                 hist_fe_idle,
    input logic                                 select_fe_idle,
    input logic          [TOPP_GATED_UNITS-1:0] fe_top_clock_enable,
    // internal state
    input logic                                 take,
    input desc_checked_t                        take_desc,
    input logic                                 record_issue,
    input logic                                 record_b,
    input logic                                 comp_fatal,
    input record_tag_t                          record_b_tag,
    input logic                                 beat_error,
    input logic                                 beat_check,
    input logic                                 halt_done,
    input logic                                 prefetch_discarded,
    input logic                                 fatal_completion,
    input ring_index_t                          fatal_index,
    input ring_index_t                          desc_head,
    input job_t                                 job_alloc,
    input job_t                                 job_write,
    input job_t                                 job_retire,
    input logic          [  RECORD_COUNT_W-1:0] records_unanswered,
    input logic          [  RECORD_COUNT_W-1:0] tracked_count,
    input logic          [     JOB_COUNT_W-1:0] jobs_count,
    input logic          [     JOB_COUNT_W-1:0] jobs_undispatched,
    input logic          [     JOB_COUNT_W-1:0] jobs_unwritten,
    input logic          [    DESC_COUNT_W-1:0] held_count,
    input logic          [    DESC_COUNT_W-1:0] desc_inflight,
    input logic          [                 1:0] check_count,
    input logic          [    DESC_COUNT_W-1:0] desc_used,
    input logic          [            JOBS-1:0] job_done,
    input topp_job_t     [            JOBS-1:0] job_params,
    input halt_state_e                          halt_state,
    input logic                                 ctrl_enable,
    input logic                                 clear_counters,
    input perf_t                                perf_passes,
    input perf_t                                perf_read_beats,
    input perf_t                                perf_write_beats,
    input perf_t                                perf_jobs,
    input logic          [      IRQ_CAUSES-1:0] irq_status,
    input logic          [      IRQ_CAUSES-1:0] irq_enable,
    input ring_base_t                           comp_base,
    input ring_index_t                          comp_size,
    input ring_index_t                          comp_head,
    input ring_index_t                          comp_tail,
    input logic                                 write_err_info,
    input logic                                 err_event_valid,
    input err_info_t                            err_event,
    input logic                                 err_valid,
    input err_info_t                            err_capture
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
      assert (!fe_reader_desc_valid && !fe_reader_job_valid && !fe_units_job_valid)
      else $error("handshake output during reset");
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
      else $error("AXI write channel active during reset");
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
  aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr));
  w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata));
  desc_request_aligned :
  assert property (fe_reader_desc_valid |-> fe_reader_desc_addr[RING_BASE_LSB-1:0] == '0);
  desc_request_running :
  assert property ($rose(fe_reader_desc_valid) |-> $past(halt_state == HALT_RUN && ctrl_enable));

  // The units see each dispatched job on the next cycle, and only then.
  units_job_follows :
  assert property (fe_reader_job_valid && reader_fe_job_ready |=> fe_units_job_valid &&
      fe_units_job == $past(
      fe_reader_job
  ));
  units_job_only_after_dispatch :
  assert property (fe_units_job_valid |-> $past(fe_reader_job_valid && reader_fe_job_ready));

  // WRITE CHANNELS
  // One-beat INCR bursts of 64 bytes on ID 0 with every strobe, each W after its AW.
  int aw_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_open <= 0;
    else
      aw_open <= aw_open + int'(m_axi_awvalid && m_axi_awready) -
        int'(m_axi_wvalid && m_axi_wready);
  end
  aw_fields :
  assert property (m_axi_awvalid |-> m_axi_awid == ID_WRITE && m_axi_awlen == 8'd0 &&
      m_axi_awsize == 3'd6 && m_axi_awburst == 2'd1 && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == 3'd0 && m_axi_awaddr[RING_BASE_LSB-1:0] == '0);
  w_fields :
  assert property (m_axi_wvalid |-> m_axi_wstrb == '1 && m_axi_wlast);
  w_after_aw :
  assert property (m_axi_wvalid |-> aw_open == 1);
  aw_open_bound :
  assert property (aw_open >= 0 && aw_open <= 1);

  // Records issued and not answered: the AW and W stage, then the B tracker.
  int records_sent;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) records_sent <= 0;
    else records_sent <= records_sent + int'(m_axi_wvalid && m_axi_wready) - int'(record_b);
  end
  record_b_expected :
  assert property (m_axi_bvalid && m_axi_bready |-> records_sent > 0);
  records_counted :
  assert property (records_sent + int'(m_axi_awvalid || m_axi_wvalid) == int'(records_unanswered));
  records_tracked :
  assert property (tracked_count == records_unanswered &&
      records_unanswered <= RECORD_COUNT_W'(RECORDS_OPEN));
  bready_stays :
  assert property (m_axi_bready |=> m_axi_bready);
  bready_after_clocks :
  assert property ($rose(m_axi_bready) |-> $past(fe_top_clock_enable[0]));

  // DESCRIPTOR CREDIT AND JOB TABLE
  desc_room :
  assert property (4'(held_count) + 4'(desc_inflight) + 4'(check_count) <= 4'(DESC_BUFFER));
  desc_used_sum :
  assert property (4'(held_count) + 4'(desc_inflight) + 4'(check_count) == 4'(desc_used));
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
  comp_failed_halts :
  assert property (comp_fatal && halt_state == HALT_RUN |=> halt_state == HALT_DRAIN);

  // HALT
  halt_waits :
  assert property (halt_done |-> jobs_count == '0 && records_unanswered == '0 &&
      desc_used == '0 && desc_inflight == '0 && !m_axi_awvalid && !m_axi_wvalid);
  // Descriptors ahead of a failed one are all taken, so the head ends on it.
  halt_head_at_failed :
  assert property (halt_done && !fatal_completion && !prefetch_discarded |->
      desc_head == fatal_index);
  halt_clears_enable :
  assert property (halt_done |=> !ctrl_enable && halt_state == HALT_STOPPED &&
      irq_status[IRQ_FATAL]);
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
  err_event_tag_held :
  assert property (buffer_fe_err_valid |-> tag_held[buffer_fe_err.job]);

  // Unread records and reserved slots leave one entry of the ring free.
  logic [16:0] comp_used;
  assign comp_used = comp_tail >= comp_head ? 17'(comp_tail - comp_head) :
      17'(comp_size) - 17'(comp_head) + 17'(comp_tail);
  comp_ring_room :
  assert property (jobs_count != '0 |-> comp_used + 17'(jobs_count) < 17'(comp_size));

  // JOB ORDER
  // Tags are given in turn, dispatched and answered by the selector in take
  // order, and every record names the descriptor its job was taken from,
  // carries the selector's result for it and goes to the next ring slot.
  typedef struct {
    job_t tag;
    logic [31:0] cookie;
    ring_index_t index;
    status_t status;
    logic [3:0] opcode;
    logic irq;
  } taken_t;

  typedef struct {
    taken_t taken;
    job_result_t result;
  } finished_t;

  taken_t to_dispatch[$];
  taken_t to_finish[$];
  finished_t to_write[$];
  finished_t to_send[$];
  addr_t to_address[$];
  record_tag_t to_answer[$];
  job_t next_tag;
  perf_t passes_expected;
  logic record_sent;
  assign record_sent = m_axi_wvalid && m_axi_wready;

  function automatic status_t record_status(input finished_t job);
    return job.taken.status != STATUS_OK ? job.taken.status : job.result.status;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_dispatch.delete();
      to_finish.delete();
      to_write.delete();
      to_send.delete();
      to_address.delete();
      to_answer.delete();
      next_tag <= '0;
      passes_expected <= '0;
    end else begin
      // Records come back with the B responses in the order sent.
      if (record_b) begin
        assert (to_answer.size() != 0 && to_answer[0].job == record_b_tag.job &&
                to_answer[0].irq == record_b_tag.irq &&
                to_answer[0].failed == record_b_tag.failed && job_retire == record_b_tag.job)
        else $error("record of tag %0d answered out of order", record_b_tag.job);
        if (to_answer.size() != 0) void'(to_answer.pop_front());
      end

      if (m_axi_awvalid && m_axi_awready) begin
        assert (to_address.size() != 0 && m_axi_awaddr == to_address[0])
        else $error("record written to %h, not to the next ring slot", m_axi_awaddr);
        if (to_address.size() != 0) void'(to_address.pop_front());
      end

      if (record_sent) begin
        assert (m_axi_wdata[511:192] == '0 && m_axi_wdata[95:82] == '0 &&
                m_axi_wdata[127:114] == '0 && m_axi_wdata[191:179] == '0)
        else $error("record reserved bits not zero");
        if (to_send.size() == 0) begin
          assert (0)
          else $error("record beat with no record issued");
        end else begin
          finished_t expected;
          expected = to_send.pop_front();
          assert (m_axi_wdata[31:0] == expected.taken.cookie && m_axi_wdata[39:32] == record_status(
              expected
          ) && m_axi_wdata[43:40] == expected.taken.opcode &&
              m_axi_wdata[63:48] == expected.taken.index)
          else
            $error(
                "record out of job order: index %0d, expected %0d",
                m_axi_wdata[63:48],
                expected.taken.index
            );
          if (expected.taken.status != STATUS_OK) begin
            assert (m_axi_wdata[47:44] == '0 && m_axi_wdata[191:64] == '0)
            else $error("record of an invalid job has results");
          end else begin
            assert (m_axi_wdata[46:44] == expected.result.passes &&
                    m_axi_wdata[47] == expected.result.skipped &&
                    m_axi_wdata[81:64] == expected.result.token &&
                    m_axi_wdata[113:96] == expected.result.argmax &&
                    m_axi_wdata[159:128] == expected.result.max &&
                    m_axi_wdata[178:160] == expected.result.count)
            else $error("record of index %0d does not carry its result", expected.taken.index);
          end
        end
      end

      if (record_issue) begin
        if (to_write.size() == 0) begin
          assert (0)
          else $error("completion record with no finished job");
        end else begin
          finished_t expected;
          logic [16:0] slot;
          expected = to_write.pop_front();
          assert (job_write == expected.taken.tag)
          else $error("record of tag %0d issued out of job order", job_write);
          slot = 17'(comp_tail) + 17'(records_unanswered);
          if (slot >= 17'(comp_size)) slot = slot - 17'(comp_size);
          to_address.push_back({comp_base, 6'd0} + addr_t'({slot[15:0], 6'd0}));
          to_send.push_back(expected);
          to_answer.push_back('{job: expected.taken.tag, irq: expected.taken.irq,
                              failed: record_status(expected) != STATUS_OK, addr: '0});
          if (expected.taken.status == STATUS_OK)
            passes_expected <= passes_expected + PERF_W'(expected.result.passes);
        end
      end
      if (clear_counters) passes_expected <= '0;

      if (select_fe_result_valid) begin
        if (to_finish.size() == 0) begin
          assert (0)
          else $error("result of tag %0d for no dispatched job", select_fe_result.job);
        end else begin
          taken_t expected;
          expected = to_finish.pop_front();
          assert (select_fe_result.job == expected.tag)
          else $error("result of tag %0d out of job order", select_fe_result.job);
          if (expected.status != STATUS_OK) begin
            assert (select_fe_result.status == expected.status && select_fe_result.passes == '0)
            else $error("result of an invalid job lost its status or has passes");
          end
          if (select_fe_result.status != STATUS_OK) begin
            assert (select_fe_result.token == '0 && select_fe_result.argmax == '0 &&
                    select_fe_result.max == '0 && select_fe_result.count == '0)
            else $error("failed job's result not zero");
          end
          to_write.push_back('{taken: expected, result: select_fe_result});
        end
      end

      if (fe_reader_job_valid && reader_fe_job_ready) begin
        assert (to_dispatch.size() != 0 && to_dispatch[0].tag == fe_reader_job.job &&
                to_dispatch[0].status == fe_reader_job.status)
        else $error("job %0d dispatched out of order", fe_reader_job.job);
        if (to_dispatch.size() != 0) to_finish.push_back(to_dispatch.pop_front());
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
            opcode: take_desc.fields.opcode,
            irq: take_desc.fields.irq
        };
        to_dispatch.push_back(entry);
        next_tag <= next_tag + 1'b1;
      end
    end
  end

  // INTERRUPT
  irq_level :
  assert property (irq == |(irq_status & irq_enable));
  irq_done_after_b :
  assert property ($rose(
      irq_status[IRQ_DONE]
  ) || $rose(
      irq_status[IRQ_ERROR]
  ) |-> $past(
      record_b && !comp_fatal
  ));
  halted_disabled :
  assert property (halt_state == HALT_STOPPED |-> !ctrl_enable);

  // COUNTERS
  // PERF_PASSES follows the passes of the results recorded, and a clear wins
  // over a count in the same cycle.
  perf_passes_sum :
  assert property (perf_passes == passes_expected);
  perf_read_count :
  assert property (!clear_counters |=> perf_read_beats == $past(
      perf_read_beats + PERF_W'(buffer_fe_read_beat)
  ));
  perf_write_count :
  assert property (!clear_counters |=> perf_write_beats == $past(
      perf_write_beats + PERF_W'(m_axi_wvalid && m_axi_wready)
  ));
  perf_jobs_count :
  assert property (!clear_counters |=> perf_jobs == $past(
      perf_jobs + PERF_W'(record_b && !comp_fatal)
  ));
  perf_cleared :
  assert property (clear_counters |=> perf_passes == '0 && perf_read_beats == '0 &&
      perf_write_beats == '0 && perf_jobs == '0);

  // UNIT CLOCKS
  // While the units are stopped nothing is outstanding on any interface to them.
  logic units_stopped;
  logic events_quiet;
  logic units_idle;
  assign units_stopped = fe_top_clock_enable == '0;
  assign events_quiet = !buffer_fe_desc_valid && !select_fe_result_valid &&
      !buffer_fe_err_valid && !buffer_fe_read_beat && !m_axi_bvalid;
  assign units_idle = reader_fe_idle && buffer_fe_idle && lanes_fe_idle && hist_fe_idle &&
      select_fe_idle;

  enables_together :
  assert property (fe_top_clock_enable == '0 || fe_top_clock_enable == '1);
  stopped_quiet :
  assert property (units_stopped |-> !fe_reader_desc_valid && !fe_reader_job_valid &&
      !fe_units_job_valid && !m_axi_awvalid && !m_axi_wvalid && jobs_count == '0 &&
      records_unanswered == '0 && desc_used == '0 && events_quiet);
  stopped_idle :
  assert property (units_stopped |-> units_idle);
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
      !fe_reader_desc_valid && units_idle && !ctrl_enable |=> fe_top_clock_enable == '0);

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
  // A logits error names its job and the address of its burst, the job's row
  // plus 64 bytes a beat, unless a descriptor error wins the same cycle.
  addr_t err_logits_expected;
  assign err_logits_expected = job_params[buffer_fe_err.job].row +
      addr_t'({buffer_fe_err.beat, 6'd0});
  err_logits_address :
  assert property (buffer_fe_err_valid |=> $past(
      beat_error
  ) || (err_event_valid && err_event.source == SOURCE_LOGITS && !err_event.write &&
        err_event.job == $past(
      buffer_fe_err.job
  ) && err_event.resp == $past(
      buffer_fe_err.resp
  ) && err_event.addr == $past(
      err_logits_expected
  )));
  err_completion_with_b :
  assert property (comp_fatal |-> record_b);
  err_any_source :
  assert property ($past(
      beat_error
  ) || $past(
      buffer_fe_err_valid
  ) || comp_fatal |-> err_event_valid);

endmodule

bind shr_topp_frontend shr_topp_frontend_checker u_frontend_checker (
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
    .m_axi_awid            (m_axi_awid),
    .m_axi_awaddr          (m_axi_awaddr),
    .m_axi_awlen           (m_axi_awlen),
    .m_axi_awsize          (m_axi_awsize),
    .m_axi_awburst         (m_axi_awburst),
    .m_axi_awcache         (m_axi_awcache),
    .m_axi_awprot          (m_axi_awprot),
    .m_axi_awvalid         (m_axi_awvalid),
    .m_axi_awready         (m_axi_awready),
    .m_axi_wdata           (m_axi_wdata),
    .m_axi_wstrb           (m_axi_wstrb),
    .m_axi_wlast           (m_axi_wlast),
    .m_axi_wvalid          (m_axi_wvalid),
    .m_axi_wready          (m_axi_wready),
    .m_axi_bvalid          (m_axi_bvalid),
    .m_axi_bready          (m_axi_bready),
    .fe_reader_desc_valid  (fe_reader_desc_valid),
    .reader_fe_desc_ready  (reader_fe_desc_ready),
    .fe_reader_desc_addr   (fe_reader_desc_addr),
    .buffer_fe_desc_valid  (buffer_fe_desc_valid),
    .fe_reader_job_valid   (fe_reader_job_valid),
    .reader_fe_job_ready   (reader_fe_job_ready),
    .fe_reader_job         (fe_reader_job),
    .fe_units_job_valid    (fe_units_job_valid),
    .fe_units_job          (fe_units_job),
    .select_fe_result_valid(select_fe_result_valid),
    .select_fe_result      (select_fe_result),
    .buffer_fe_err_valid   (buffer_fe_err_valid),
    .buffer_fe_err         (buffer_fe_err),
    .buffer_fe_read_beat   (buffer_fe_read_beat),
    .reader_fe_idle        (reader_fe_idle),
    .buffer_fe_idle        (buffer_fe_idle),
    .lanes_fe_idle         (lanes_fe_idle),
    .hist_fe_idle          (hist_fe_idle),
    .select_fe_idle        (select_fe_idle),
    .fe_top_clock_enable   (fe_top_clock_enable),
    .take                  (take),
    .take_desc             (take_desc),
    .record_issue          (record_issue),
    .record_b              (record_b),
    .comp_fatal            (comp_fatal),
    .record_b_tag          (record_b_tag),
    .beat_error            (beat_error),
    .beat_check            (beat_check),
    .halt_done             (halt_done),
    .prefetch_discarded    (prefetch_discarded),
    .fatal_completion      (fatal_completion),
    .fatal_index           (fatal_index),
    .desc_head             (desc_head),
    .job_alloc             (job_alloc),
    .job_write             (job_write),
    .job_retire            (u_pointers.job_retire),
    .records_unanswered    (records_unanswered),
    .tracked_count         (u_write.u_tracker.count),
    .jobs_count            (jobs_count),
    .jobs_undispatched     (jobs_undispatched),
    .jobs_unwritten        (jobs_unwritten),
    .held_count            (held_count),
    .desc_inflight         (desc_inflight),
    .check_count           (2'(u_check.valid_s1) + 2'(checked_valid)),
    .desc_used             (desc_used),
    .job_done              (job_done),
    .job_params            (job_params),
    .halt_state            (halt_state),
    .ctrl_enable           (ctrl_enable),
    .clear_counters        (clear_counters),
    .perf_passes           (perf_passes),
    .perf_read_beats       (perf_read_beats),
    .perf_write_beats      (perf_write_beats),
    .perf_jobs             (perf_jobs),
    .irq_status            (irq_status),
    .irq_enable            (irq_enable),
    .comp_base             (comp_base),
    .comp_size             (comp_size),
    .comp_head             (comp_head),
    .comp_tail             (comp_tail),
    .write_err_info        (write_err_info),
    .err_event_valid       (u_errors.event_valid),
    .err_event             (u_errors.event_info),
    .err_valid             (err_valid),
    .err_capture           (err_capture)
);
