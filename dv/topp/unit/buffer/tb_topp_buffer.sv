// Testbench of the stream buffer: modelled reader, memory, front end and consumers around the unit.
module tb_topp_buffer;

  import shr_topp_pkg::*;
  import shr_dv_pkg::*;
  import tb_topp_buffer_pkg::*;

  localparam int STALL_LIMIT = 20000;  // cycles with work outstanding and nothing moving
  localparam int IDLE_CYCLES = 20;
  localparam int DESC_OUTSTANDING = 4;
  localparam int RECORD_MIN = 2;  // cycles from an end marker to its tag's return
  localparam int RECORD_MAX = 24;
  localparam int DESC_LATENCY = 2;  // most cycles from a descriptor beat to the front end
  localparam int ERROR_LATENCY = 3;  // most cycles from a failing beat to its error event
  localparam int RELEASE_LATENCY = 4;  // most cycles from a release to the pass's first beat
  localparam int REPORT_LIMIT = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset falls just after time 0, so that the asynchronous reset acts before the first edge.
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  id_t m_axi_rid;
  data_t m_axi_rdata;
  resp_t m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic reader_buffer_entry_valid;
  side_entry_t reader_buffer_entry;
  logic buffer_reader_read_done;
  logic buffer_reader_beat_free;
  logic buffer_reader_entry_free;
  logic buffer_fe_desc_valid;
  desc_beat_t buffer_fe_desc;
  logic fe_units_job_valid;
  topp_job_t fe_units_job;
  logic lanes_buffer_max_ready_valid;
  job_t lanes_buffer_max_ready_job;
  logic hist_buffer_bin_ready_valid;
  job_t hist_buffer_bin_ready_job;
  logic select_buffer_sample_ready_valid;
  job_t select_buffer_sample_ready_job;
  logic lanes_stream_cut_valid;
  job_t lanes_stream_cut_job;
  logic hist_stream_cut_valid;
  job_t hist_stream_cut_job;
  logic select_stream_cut_valid;
  job_t select_stream_cut_job;
  logic hist_stream_skip_valid;
  job_t hist_stream_skip_job;
  logic buffer_lanes_beat_valid;
  stream_beat_t buffer_lanes_beat;
  logic buffer_fe_err_valid;
  err_event_t buffer_fe_err;
  logic buffer_fe_read_beat;
  logic buffer_fe_idle;

  shr_topp_buffer u_buffer (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .m_axi_rid                       (m_axi_rid),
      .m_axi_rdata                     (m_axi_rdata),
      .m_axi_rresp                     (m_axi_rresp),
      .m_axi_rlast                     (m_axi_rlast),
      .m_axi_rvalid                    (m_axi_rvalid),
      .m_axi_rready                    (m_axi_rready),
      .reader_buffer_entry_valid       (reader_buffer_entry_valid),
      .reader_buffer_entry             (reader_buffer_entry),
      .buffer_reader_read_done         (buffer_reader_read_done),
      .buffer_reader_beat_free         (buffer_reader_beat_free),
      .buffer_reader_entry_free        (buffer_reader_entry_free),
      .buffer_fe_desc_valid            (buffer_fe_desc_valid),
      .buffer_fe_desc                  (buffer_fe_desc),
      .fe_units_job_valid              (fe_units_job_valid),
      .fe_units_job                    (fe_units_job),
      .lanes_buffer_max_ready_valid    (lanes_buffer_max_ready_valid),
      .lanes_buffer_max_ready_job      (lanes_buffer_max_ready_job),
      .hist_buffer_bin_ready_valid     (hist_buffer_bin_ready_valid),
      .hist_buffer_bin_ready_job       (hist_buffer_bin_ready_job),
      .select_buffer_sample_ready_valid(select_buffer_sample_ready_valid),
      .select_buffer_sample_ready_job  (select_buffer_sample_ready_job),
      .lanes_stream_cut_valid          (lanes_stream_cut_valid),
      .lanes_stream_cut_job            (lanes_stream_cut_job),
      .hist_stream_cut_valid           (hist_stream_cut_valid),
      .hist_stream_cut_job             (hist_stream_cut_job),
      .select_stream_cut_valid         (select_stream_cut_valid),
      .select_stream_cut_job           (select_stream_cut_job),
      .hist_stream_skip_valid          (hist_stream_skip_valid),
      .hist_stream_skip_job            (hist_stream_skip_job),
      .buffer_lanes_beat_valid         (buffer_lanes_beat_valid),
      .buffer_lanes_beat               (buffer_lanes_beat),
      .buffer_fe_err_valid             (buffer_fe_err_valid),
      .buffer_fe_err                   (buffer_fe_err),
      .buffer_fe_read_beat             (buffer_fe_read_beat),
      .buffer_fe_idle                  (buffer_fe_idle)
  );

  // RESULTS
  int now = 0;  // the cycle that the next edge ends
  int out_of_reset = 0;  // edges since reset ended
  bit running = 1'b0;
  shr_random rng;
  string test_name;
  int seed;
  int passed = 0;
  int failed = 0;
  int reported = 0;

  function automatic void fail(string message);
    failed++;
    if (reported < REPORT_LIMIT) $error("%s: cycle %0d: %s", test_name, now, message);
    reported++;
  endfunction

  function automatic void fail_always(string message);
    failed++;
    $error("%s: %s", test_name, message);
  endfunction

  // SCENARIO STATE
  phase_settings phases[$];
  phase_settings phase;
  int phase_index;
  int phase_jobs;  // jobs planned in the current phase
  int jobs_planned;
  int jobs_finished;
  job_plan plan_queue[$];  // planned, not yet dispatched
  job_plan tag_job[JOBS];
  int tag_free_cycle[JOBS];
  int last_progress;

  // reader
  job_plan reader_job;
  pass_e reader_sweeps[$];
  int reader_position;
  int beats_reserved;
  int entries_held;
  int reads_out;

  // expected stream, in push order
  stream_item items[$];  // not yet delivered or dropped
  stream_item beat_items[$];  // logits beats not yet freed
  stream_item entry_items[$];  // last beat of each burst, or the marker, not yet freed

  // R channel
  stream_item r_logits[$];
  int r_logits_ready[$];
  desc_beat_t r_desc[$];
  int r_desc_ready[$];
  int desc_outstanding;
  stream_item r_item;  // logits beat on the channel, null for a descriptor beat
  desc_beat_t r_desc_beat;
  int last_ready;
  int land_offset;  // beats of the current burst accepted

  // expected side outputs
  desc_beat_t desc_expected[$];
  int desc_accept[$];
  err_event_t err_expected[$];
  int err_accept[$];
  int accepted_total;
  int logits_accepted;
  int read_beat_pulses;
  int done_expected;
  int done_pulses;
  int pushes_total;
  int entry_frees;
  int beat_frees;
  int previous_accept;  // last cycle with a logits beat accepted

  // scheduled pulses
  pulse_event port_queue[PORTS][$];

  // stream content that the test requires
  int bank_meetings;
  int fifo_full_cycles;
  int held_drops;
  int free_drops;
  int skips_before_sample;
  int skips_after_sample;
  int desc_inside_burst;
  int errors_delivered;
  int double_cuts;
  int late_releases;
  int rate_checks;
  int markers_delivered;
  int beats_delivered;

  // NEW JOBS
  function automatic void start_phase(int index);
    phase_index = index;
    phase = phases[index];
    phase_jobs = 0;
  endfunction

  function automatic job_plan new_plan();
    job_plan job;
    int choice;
    job = new();
    job.index = jobs_planned;
    job.tag = job_t'(jobs_planned % JOBS);
    jobs_planned++;
    choice = rng.below(100);
    if (choice < phase.failed_percent) begin
      job.kind   = KIND_FAILED;
      job.status = status_t'(rng.range(1, 6));
    end else if (choice < phase.failed_percent + phase.greedy_percent) begin
      job.kind   = KIND_GREEDY;
      job.status = STATUS_OK;
    end else begin
      job.kind   = KIND_SAMPLE;
      job.status = STATUS_OK;
    end
    if (rng.chance(phase.short_percent)) job.row_beats = rng.range(1, 4);
    else job.row_beats = rng.range(phase.row_min, phase.row_max);
    job.start_offset = rng.below(BURST_BEATS);
    job.last_mask = lane_mask_t'((17'(1) << rng.range(1, LANES)) - 1);
    job.skip = job.kind == KIND_SAMPLE && rng.chance(phase.skip_percent);
    foreach (job.hold_delay[pass]) job.hold_delay[pass] = rng.range(phase.hold_min, phase.hold_max);
    job.reader_latency = rng.range(0, 2);
    job.check_rate = phase.check_rate;
    job.cut_mode = CUT_NONE;
    job.cut_on_error = rng.chance(50);
    job.cut_units = rng.range(1, 7);
    job.cut_delay = rng.range(1, 6);
    if (job.kind != KIND_FAILED && rng.chance(phase.cut_percent)) begin
      job.cut_mode = cut_mode_e'(rng.range(1, 4));
      if (job.kind == KIND_GREEDY && job.cut_mode == CUT_HELD) job.cut_mode = CUT_AT_BEAT;
      case (job.cut_mode)
        CUT_AT_BEAT: begin
          job.cut_pass = pass_e'(rng.below(job.sweeps()));
          job.cut_beat = rng.below(job.row_beats);
        end
        CUT_HELD: begin
          job.cut_pass  = pass_e'(rng.range(1, 3));
          job.cut_delay = rng.range(1, 300);
        end
        CUT_TIMED: job.cut_delay = rng.range(0, 60 + 8 * job.row_beats);
        default:   job.cut_delay = rng.range(1, RECORD_MIN - 1);
      endcase
    end
    return job;
  endfunction

  // Plans run a little ahead of dispatch, and a phase ends once its jobs are planned.
  function automatic void plan_ahead();
    while (plan_queue.size() < 2 && phase_index < phases.size()) begin
      if (phase_jobs >= phase.jobs) begin
        if (phase_index + 1 >= phases.size()) begin
          phase_index++;
          break;
        end
        start_phase(phase_index + 1);
        continue;
      end
      plan_queue.push_back(new_plan());
      phase_jobs++;
    end
  endfunction

  // EVENTS
  function automatic void schedule(port_e port, job_plan job, int due);
    pulse_event event_item;
    event_item = new();
    event_item.due = due;
    event_item.job = job;
    port_queue[port].push_back(event_item);
    job.pending++;
  endfunction

  function automatic void cancel_events(job_plan job);
    for (int port = 0; port < PORTS; port++) begin
      for (int index = port_queue[port].size() - 1; index >= 0; index--) begin
        if (port_queue[port][index].job == job) begin
          port_queue[port].delete(index);
          job.pending--;
        end
      end
    end
  endfunction

  function automatic void schedule_cut(job_plan job, int cut_by, int due);
    if (cut_by & UNIT_LANES) schedule(PORT_LANES_CUT, job, due);
    if (cut_by & UNIT_HIST) schedule(PORT_HIST_CUT, job, due);
    if (cut_by & UNIT_SELECT) schedule(PORT_SELECT_CUT, job, due);
  endfunction

  // The release of a pass, or the cut that the plan puts in its place.
  function automatic void schedule_release(job_plan job, pass_e pass, int from);
    if (job.cut_mode == CUT_HELD && job.cut_pass == pass) begin
      schedule_cut(job, job.cut_units, from + job.cut_delay);
      return;
    end
    case (pass)
      PASS_COARSE: schedule(PORT_MAX_READY, job, from + job.hold_delay[pass]);
      PASS_FINE: begin
        if (job.skip) schedule(PORT_SKIP, job, from + job.hold_delay[pass]);
        else schedule(PORT_BIN_READY, job, from + job.hold_delay[pass]);
      end
      default: schedule(PORT_SAMPLE_READY, job, from + job.hold_delay[pass]);
    endcase
  endfunction

  // DELIVERY CHECK
  function automatic pass_e delivered_pass(stream_item item);
    if (item.sweep == PASS_FINE && item.job.skip_cycle < now) return PASS_SAMPLE;
    return item.sweep;
  endfunction

  function automatic bit same_item(stream_item item, stream_beat_t got);
    pass_e pass;
    if (item.marker)
      return got.end_marker && got.job == item.job.tag && got.status == item.job.status;
    pass = delivered_pass(item);
    return !got.end_marker && got.job == item.job.tag && got.pass == pass &&
        int'(got.beat) == item.beat && got.first == item.first && got.last == item.last &&
        got.mask == item.mask && got.resp == item.resp && got.error == item.resp[1] &&
        got.status == STATUS_OK && got.data == item.data;
  endfunction

  // A beat left out of the stream must have left the FIFO no earlier than the cut of its job, or
  // than the skip for a beat of the sample sweep.
  function automatic bit droppable(stream_item item);
    if (item.marker || item.free_cycle == NEVER) return 1'b0;
    return item.job.cut_cycle <= item.free_cycle ||
        (item.sweep == PASS_SAMPLE && item.job.skip_cycle <= item.free_cycle);
  endfunction

  function automatic void count_drop(stream_item item);
    pass_e pass;
    item.job.dropped_any = 1'b1;
    pass = item.sweep == PASS_FINE && item.job.skip_cycle <= item.free_cycle ? PASS_SAMPLE :
        item.sweep;
    if (pass != PASS_MAX && item.job.release_cycle[pass] > item.free_cycle) held_drops++;
    else free_drops++;
  endfunction

  function automatic string beat_text(stream_beat_t got);
    if (got.end_marker) return $sformatf("end marker of tag %0d status %02h", got.job, got.status);
    return $sformatf(
        "tag %0d pass %0d beat %0d first %0d last %0d mask %04h resp %0d data %016h",
        got.job,
        got.pass,
        got.beat,
        got.first,
        got.last,
        got.mask,
        got.resp,
        got.data[63:0]
    );
  endfunction

  function automatic void check_timing(stream_item item);
    pass_e pass;
    if (item.marker) return;
    pass = delivered_pass(item);
    if (item.accept_cycle >= now) fail({"delivered before it landed: ", item.describe()});
    if (item.job.cut_cycle < now) fail({"delivered after the cut of its job: ", item.describe()});
    if (item.sweep == PASS_SAMPLE && item.job.skip_cycle < now)
      fail({"sample sweep delivered after the skip: ", item.describe()});
    if (pass != PASS_MAX && item.job.release_cycle[pass] >= now)
      fail({"delivered while its pass was held: ", item.describe()});
    if (item.job.dropped_any)
      fail({"delivered after a dropped beat of its job: ", item.describe()});
  endfunction

  function automatic void check_delivery();
    stream_beat_t got;
    stream_item   item;
    got = buffer_lanes_beat;
    forever begin
      if (items.size() == 0) begin
        fail({"delivery past the expected stream: ", beat_text(got)});
        return;
      end
      item = items[0];
      if (same_item(item, got)) begin
        check_timing(item);
        passed++;
        void'(items.pop_front());
        delivered(item, got);
        return;
      end
      if (droppable(item)) begin
        count_drop(item);
        void'(items.pop_front());
        continue;
      end
      fail($sformatf("got %s, expected %s", beat_text(got), item.describe()));
      void'(items.pop_front());
      return;
    end
  endfunction

  // CONSUMERS
  // What the lanes, histogram and selector would do on each delivered item.
  function automatic void delivered(stream_item item, stream_beat_t got);
    job_plan job;
    pass_e   pass;
    job = item.job;
    if (item.marker) begin
      markers_delivered++;
      job.done = 1'b1;
      cancel_events(job);
      if (job.cut_mode == CUT_LATE) schedule_cut(job, job.cut_units, now + job.cut_delay);
      tag_free_cycle[job.tag] = now + rng.range(RECORD_MIN, RECORD_MAX);
      check_rate(job);
      jobs_finished++;
      return;
    end
    beats_delivered++;
    pass = got.pass;
    if (job.first_delivery[pass] == NEVER) job.first_delivery[pass] = now;
    job.last_delivery[pass] = now;
    job.delivered[pass]++;
    if (got.error) begin
      errors_delivered++;
      if (job.cut_on_error) begin
        case (pass)
          PASS_MAX: schedule_cut(job, UNIT_LANES, now + rng.range(1, 3));
          PASS_SAMPLE: schedule_cut(job, UNIT_SELECT, now + rng.range(1, 3));
          default: schedule_cut(job, UNIT_HIST, now + rng.range(1, 3));
        endcase
      end
    end
    if (job.cut_mode == CUT_AT_BEAT && item.sweep == job.cut_pass && item.beat == job.cut_beat)
      schedule_cut(job, job.cut_units, now + job.cut_delay);
    if (got.last && job.kind == KIND_SAMPLE && pass != PASS_SAMPLE)
      schedule_release(job, pass_e'(pass + 1), now);
  endfunction

  // A pass that had landed whole before its release leaves at one beat a cycle, except for one
  // cycle in each run of landing writes, where its read meets the write on one bank.
  int landing_starts[$];  // cycles that begin a run of logits beats

  function automatic void check_rate(job_plan job);
    int gaps;
    int starts;
    if (!job.check_rate || job.cut_cycle != NEVER || job.skip) return;
    for (int pass = PASS_COARSE; pass <= PASS_SAMPLE; pass++) begin
      if (job.release_cycle[pass] == NEVER || job.delivered[pass] != job.sweep_beats[pass] ||
          job.last_accept[pass] >= job.release_cycle[pass])
        continue;
      gaps   = job.last_delivery[pass] - job.first_delivery[pass] + 1 - job.delivered[pass];
      starts = 0;
      foreach (landing_starts[index]) begin
        if (landing_starts[index] >= job.first_delivery[pass] - 3 &&
            landing_starts[index] <= job.last_delivery[pass])
          starts++;
      end
      rate_checks++;
      if (gaps > starts + 1)
        fail($sformatf(
             "%s pass %0d: %0d beats over %0d cycles with %0d landing runs",
             job.describe(),
             pass,
             job.delivered[pass],
             job.last_delivery[pass] - job.first_delivery[pass] + 1,
             starts
             ));
      else passed++;
      if (job.first_delivery[pass] - job.release_cycle[pass] > RELEASE_LATENCY)
        fail($sformatf(
             "%s pass %0d: first beat %0d cycles after the release",
             job.describe(),
             pass,
             job.first_delivery[pass] - job.release_cycle[pass]
             ));
    end
  endfunction

  // SAMPLING ONE EDGE
  // Idle is judged on the counts up to the cycle before. Pushes are counted when they are
  // driven, so the one of this cycle is left out.
  task automatic sample_idle();
    int pushed;
    pushed = pushes_total - (reader_buffer_entry_valid === 1'b1 ? 1 : 0);
    if (out_of_reset > 1 && buffer_fe_idle === 1'b1 &&
        (pushed != entry_frees || logits_accepted != beat_frees ||
         buffer_lanes_beat_valid !== 1'b0))
      fail($sformatf(
           "idle with %0d entries and %0d beats held",
           pushed - entry_frees,
           logits_accepted - beat_frees
           ));
  endtask

  task automatic sample_r_channel();
    err_event_t error;
    if (out_of_reset == 0 && m_axi_rready !== 1'b0) fail("rready high before the first edge");
    if (out_of_reset > 0 && m_axi_rready !== 1'b1) fail("rready low: the landing waited");
    if (m_axi_rvalid !== 1'b1 || m_axi_rready !== 1'b1) return;
    accepted_total++;
    if (r_item == null) begin
      desc_expected.push_back(r_desc_beat);
      desc_accept.push_back(now);
      desc_outstanding--;
      if (land_offset != 0) desc_inside_burst++;
    end else begin
      r_item.accept_cycle = now;
      r_item.job.last_accept[r_item.sweep] = now;
      r_item.job.sweep_landed[r_item.sweep]++;
      if (previous_accept != now - 1) landing_starts.push_back(now);
      previous_accept = now;
      logits_accepted++;
      land_offset = r_item.burst_last ? 0 : land_offset + 1;
      if (r_item.resp[1]) begin
        error.job  = r_item.job.tag;
        error.resp = r_item.resp;
        error.beat = beat_t'(r_item.burst_first);
        err_expected.push_back(error);
        err_accept.push_back(now);
      end
      if (r_item.burst_last) done_expected++;
    end
  endtask

  task automatic sample_side_outputs();
    desc_beat_t desc;
    err_event_t error;
    if (buffer_fe_read_beat === 1'b1) read_beat_pulses++;
    if (accepted_total - read_beat_pulses > 1 || read_beat_pulses > accepted_total)
      fail($sformatf("%0d read-beat pulses for %0d beats", read_beat_pulses, accepted_total));
    if (buffer_reader_read_done === 1'b1) begin
      done_pulses++;
      reads_out--;
    end
    if (done_expected - done_pulses > 1 || done_pulses > done_expected)
      fail($sformatf("%0d read-done pulses for %0d bursts", done_pulses, done_expected));
    if (buffer_fe_desc_valid === 1'b1) begin
      if (desc_expected.size() == 0) fail("descriptor beat to the front end with none accepted");
      else begin
        desc = desc_expected.pop_front();
        void'(desc_accept.pop_front());
        if (buffer_fe_desc !== desc) fail("descriptor beat changed on its way to the front end");
        else passed++;
      end
    end
    if (desc_expected.size() > 0 && now - desc_accept[0] > DESC_LATENCY) begin
      fail("descriptor beat not passed to the front end");
      void'(desc_expected.pop_front());
      void'(desc_accept.pop_front());
    end
    if (buffer_fe_err_valid === 1'b1) begin
      if (err_expected.size() == 0) fail("error event with no failing beat");
      else begin
        error = err_expected.pop_front();
        void'(err_accept.pop_front());
        if (buffer_fe_err !== error)
          fail($sformatf(
               "error event tag %0d resp %0d beat %0d, expected tag %0d resp %0d beat %0d",
               buffer_fe_err.job,
               buffer_fe_err.resp,
               buffer_fe_err.beat,
               error.job,
               error.resp,
               error.beat
               ));
        else passed++;
      end
    end
    if (err_expected.size() > 0 && now - err_accept[0] > ERROR_LATENCY) begin
      fail("failing logits beat gave no error event");
      void'(err_expected.pop_front());
      void'(err_accept.pop_front());
    end
  endtask

  task automatic sample_credits();
    stream_item item;
    if (buffer_reader_beat_free === 1'b1) begin
      beat_frees++;
      beats_reserved--;
      last_progress = now;
      if (beat_items.size() == 0) fail("beat freed with none landed");
      else begin
        item = beat_items.pop_front();
        if (item.accept_cycle >= now) fail({"beat freed before it landed: ", item.describe()});
        item.free_cycle = now;
      end
    end
    if (buffer_reader_entry_free === 1'b1) begin
      entry_frees++;
      entries_held--;
      if (entry_items.size() == 0) fail("side entry freed with none pushed");
      else begin
        item = entry_items.pop_front();
        if (!item.marker && item.free_cycle > now)
          fail({"burst freed before its last beat left: ", item.describe()});
      end
    end
  endtask

  // A landing write in this cycle meets the drain on one bank when the next beat to leave has
  // landed, waits for nothing and has the write's parity. Judged before the counts of this cycle.
  task automatic sample_bank_meeting();
    stream_item next;
    pass_e pass;
    int written;
    int next_index;
    int next_position;
    if (previous_accept != now - 1) return;
    written = logits_accepted - 1;
    next_index = beat_frees + (buffer_reader_beat_free === 1'b1 ? 1 : 0);
    next_position = buffer_reader_beat_free === 1'b1 ? 1 : 0;
    if (next_index >= written || next_index % 2 != written % 2 ||
        beat_items.size() <= next_position)
      return;
    next = beat_items[next_position];
    pass = delivered_pass(next);
    if (next.job.cut_cycle < now || (pass != PASS_MAX && next.job.release_cycle[pass] >= now) ||
        (next.sweep == PASS_SAMPLE && next.job.skip_cycle < now))
      return;
    bank_meetings++;
  endtask

  task automatic sample_edge();
    sample_idle();
    sample_bank_meeting();
    sample_r_channel();
    sample_side_outputs();
    sample_credits();
    if (logits_accepted - beat_frees == FIFO_BEATS) fifo_full_cycles++;
    if (buffer_lanes_beat_valid === 1'b1) begin
      last_progress = now;
      check_delivery();
    end else if (buffer_lanes_beat_valid !== 1'b0) fail("delivery valid unknown");
  endtask

  // DRIVING THE NEXT CYCLE
  // A release is late when the whole sweep that it frees landed at least 50 cycles before it.
  function automatic void note_release(job_plan job, pass_e pass, pass_e sweep);
    if (job.release_cycle[pass] != NEVER) return;
    job.release_cycle[pass] = now + 1;
    if (job.sweep_landed[sweep] == job.row_beats && now + 1 - job.last_accept[sweep] >= 50)
      late_releases++;
  endfunction

  task automatic drive_events();
    int fired;
    int pick;
    pulse_event event_item;
    job_plan job;
    lanes_buffer_max_ready_valid <= 1'b0;
    hist_buffer_bin_ready_valid <= 1'b0;
    select_buffer_sample_ready_valid <= 1'b0;
    lanes_stream_cut_valid <= 1'b0;
    hist_stream_cut_valid <= 1'b0;
    select_stream_cut_valid <= 1'b0;
    hist_stream_skip_valid <= 1'b0;
    lanes_buffer_max_ready_job <= job_t'(rng.below(JOBS));
    hist_buffer_bin_ready_job <= job_t'(rng.below(JOBS));
    select_buffer_sample_ready_job <= job_t'(rng.below(JOBS));
    lanes_stream_cut_job <= job_t'(rng.below(JOBS));
    hist_stream_cut_job <= job_t'(rng.below(JOBS));
    select_stream_cut_job <= job_t'(rng.below(JOBS));
    hist_stream_skip_job <= job_t'(rng.below(JOBS));
    fired = 0;
    for (int port = 0; port < PORTS; port++) begin
      pick = -1;
      for (int index = 0; index < port_queue[port].size(); index++) begin
        if (port_queue[port][index].due <= now + 1 &&
            (pick < 0 || port_queue[port][index].due < port_queue[port][pick].due))
          pick = index;
      end
      if (pick < 0) continue;
      event_item = port_queue[port][pick];
      port_queue[port].delete(pick);
      job = event_item.job;
      job.pending--;
      case (port_e'(port))
        PORT_MAX_READY: begin
          lanes_buffer_max_ready_valid <= 1'b1;
          lanes_buffer_max_ready_job   <= job.tag;
          note_release(job, PASS_COARSE, PASS_COARSE);
        end
        PORT_BIN_READY: begin
          hist_buffer_bin_ready_valid <= 1'b1;
          hist_buffer_bin_ready_job   <= job.tag;
          note_release(job, PASS_FINE, PASS_FINE);
        end
        PORT_SAMPLE_READY: begin
          select_buffer_sample_ready_valid <= 1'b1;
          select_buffer_sample_ready_job   <= job.tag;
          note_release(job, PASS_SAMPLE, job.skip_cycle != NEVER ? PASS_FINE : PASS_SAMPLE);
        end
        PORT_SKIP: begin
          hist_stream_skip_valid <= 1'b1;
          hist_stream_skip_job   <= job.tag;
          if (job.skip_cycle == NEVER) begin
            job.skip_cycle = now + 1;
            if (job.last_accept[PASS_SAMPLE] != 0) skips_after_sample++;
            else if (job.sweep_beats[PASS_SAMPLE] == 0) skips_before_sample++;
            schedule_release(job, PASS_SAMPLE, now + 1);
          end
        end
        default: begin
          fired++;
          if (port == PORT_LANES_CUT) begin
            lanes_stream_cut_valid <= 1'b1;
            lanes_stream_cut_job   <= job.tag;
          end else if (port == PORT_HIST_CUT) begin
            hist_stream_cut_valid <= 1'b1;
            hist_stream_cut_job   <= job.tag;
          end else begin
            select_stream_cut_valid <= 1'b1;
            select_stream_cut_job   <= job.tag;
          end
          if (job.cut_cycle == NEVER) job.cut_cycle = now + 1;
        end
      endcase
    end
    if (fired > 1) double_cuts++;
  endtask

  function automatic topp_job_t job_word(job_plan job);
    topp_job_t word;
    word = topp_job_t'({8{rng.next()}});
    word.job = job.tag;
    word.status = job.status;
    word.greedy = job.kind == KIND_GREEDY;
    return word;
  endfunction

  // A job is dispatched once the reader has closed the last one and its tag has come back.
  task automatic drive_dispatch();
    job_plan job;
    job_plan previous;
    fe_units_job_valid <= 1'b0;
    fe_units_job <= topp_job_t'({8{rng.next()}});
    plan_ahead();
    if (reader_job != null || plan_queue.size() == 0) return;
    job = plan_queue[0];
    previous = tag_job[job.tag];
    if (previous != null && !(previous.done && previous.pending == 0 &&
                              tag_free_cycle[job.tag] <= now + 1))
      return;
    void'(plan_queue.pop_front());
    fe_units_job_valid <= 1'b1;
    fe_units_job <= job_word(job);
    job.dispatch_cycle = now + 1;
    tag_job[job.tag] = job;
    reader_job = job;
    reader_sweeps.delete();
    for (int pass = 0; pass < job.sweeps(); pass++) reader_sweeps.push_back(pass_e'(pass));
    reader_position = 0;
    if (job.cut_mode == CUT_TIMED) schedule_cut(job, job.cut_units, now + 1 + job.cut_delay);
  endtask

  function automatic resp_t random_resp();
    if (!rng.chance(phase.error_percent)) return RESP_OKAY;
    return rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
  endfunction

  task automatic push_burst(job_plan job, int length);
    side_entry_t entry;
    stream_item item;
    int latency;
    entry = side_entry_t'({rng.next()});
    entry.end_marker = 1'b0;
    entry.job = job.tag;
    entry.sweep = reader_sweeps[0];
    entry.beats = BURST_LEN_W'(length);
    entry.first_beat = beat_t'(reader_position);
    entry.last = reader_position + length == job.row_beats;
    entry.last_mask = entry.last ? job.last_mask : '1;
    reader_buffer_entry_valid <= 1'b1;
    reader_buffer_entry <= entry;
    latency = rng.range(phase.latency_min, phase.latency_max);
    if (now + 2 + latency > last_ready) last_ready = now + 2 + latency;
    for (int beat = 0; beat < length; beat++) begin
      item = new();
      item.job = job;
      item.marker = 1'b0;
      item.sweep = reader_sweeps[0];
      item.beat = reader_position + beat;
      item.burst_first = reader_position;
      item.first = item.beat == 0;
      item.last = item.beat == job.row_beats - 1;
      item.burst_last = beat == length - 1;
      item.mask = item.last ? job.last_mask : '1;
      item.data = {8{rng.next()}};
      item.resp = random_resp();
      items.push_back(item);
      beat_items.push_back(item);
      r_logits.push_back(item);
      r_logits_ready.push_back(last_ready);
      if (beat == length - 1) entry_items.push_back(item);
    end
    job.sweep_beats[reader_sweeps[0]] += length;
    beats_reserved += length;
    entries_held++;
    reads_out++;
    pushes_total++;
    reader_position += length;
    if (reader_position == job.row_beats) begin
      void'(reader_sweeps.pop_front());
      reader_position = 0;
    end
  endtask

  task automatic push_marker(job_plan job);
    side_entry_t entry;
    stream_item  item;
    entry = side_entry_t'({rng.next()});
    entry.end_marker = 1'b1;
    entry.job = job.tag;
    entry.beats = '0;
    entry.status = job.status;
    reader_buffer_entry_valid <= 1'b1;
    reader_buffer_entry <= entry;
    item = new();
    item.job = job;
    item.marker = 1'b1;
    items.push_back(item);
    entry_items.push_back(item);
    entries_held++;
    pushes_total++;
  endtask

  // The reader stops a cut job a few cycles after the pulse. After a skip it drops the sample
  // sweep and lets the fine sweep run to the row's end.
  task automatic drive_reader();
    job_plan job;
    int length;
    reader_buffer_entry_valid <= 1'b0;
    reader_buffer_entry <= side_entry_t'({rng.next()});
    if (reader_job == null) return;
    job = reader_job;
    if (job.skip_cycle != NEVER && now + 1 > job.skip_cycle + job.reader_latency) begin
      if (reader_sweeps.size() > 0 && reader_sweeps[0] == PASS_SAMPLE) reader_sweeps.delete();
      else if (reader_sweeps.size() > 0 && reader_sweeps[$] == PASS_SAMPLE)
        void'(reader_sweeps.pop_back());
    end
    if (reader_sweeps.size() == 0 || (job.cut_cycle != NEVER &&
                                      now + 1 > job.cut_cycle + job.reader_latency)) begin
      if (entries_held < SIDE_ENTRIES) begin
        push_marker(job);
        reader_job = null;
      end
      return;
    end
    if (!rng.chance(phase.issue_percent)) return;
    length = BURST_BEATS - (reader_position + job.start_offset) % BURST_BEATS;
    if (length > job.row_beats - reader_position) length = job.row_beats - reader_position;
    if (beats_reserved + length <= FIFO_BEATS && entries_held < SIDE_ENTRIES &&
        reads_out < READS_MAX)
      push_burst(job, length);
  endtask

  // Beats of the two IDs are interleaved at random, and a beat stays on the channel until taken.
  task automatic drive_r_channel();
    desc_beat_t desc;
    bit logits_ready;
    bit desc_ready;
    bit take_logits;
    if (desc_outstanding < DESC_OUTSTANDING && rng.chance(phase.desc_percent)) begin
      desc.resp = random_resp();
      desc.data = {8{rng.next()}};
      r_desc.push_back(desc);
      r_desc_ready.push_back(now + 2 + rng.range(0, 20));
      desc_outstanding++;
    end
    if (m_axi_rvalid === 1'b1 && m_axi_rready !== 1'b1) return;
    m_axi_rvalid <= 1'b0;
    m_axi_rid <= id_t'(rng.below(2));
    m_axi_rdata <= {8{rng.next()}};
    m_axi_rresp <= resp_t'(rng.below(4));
    m_axi_rlast <= rng.chance(50);
    logits_ready = r_logits.size() > 0 && r_logits_ready[0] <= now + 1;
    desc_ready   = r_desc.size() > 0 && r_desc_ready[0] <= now + 1;
    if (!(logits_ready || desc_ready) || rng.chance(phase.gap_percent)) return;
    take_logits = logits_ready && !(desc_ready && rng.chance(50));
    m_axi_rvalid <= 1'b1;
    if (take_logits) begin
      r_item = r_logits.pop_front();
      void'(r_logits_ready.pop_front());
      m_axi_rid   <= ID_LOGITS;
      m_axi_rdata <= r_item.data;
      m_axi_rresp <= r_item.resp;
      m_axi_rlast <= r_item.burst_last;
    end else begin
      r_item = null;
      r_desc_beat = r_desc.pop_front();
      void'(r_desc_ready.pop_front());
      m_axi_rid   <= ID_DESCRIPTOR;
      m_axi_rdata <= r_desc_beat.data;
      m_axi_rresp <= r_desc_beat.resp;
      m_axi_rlast <= 1'b1;
    end
  endtask

  // One edge of the unit's surroundings, in a fixed order: what the unit did in the cycle that
  // ends, then the inputs of the next one.
  always @(posedge clk) begin
    if (!rst_n) begin
      if ({m_axi_rready, buffer_lanes_beat_valid, buffer_fe_desc_valid, buffer_fe_err_valid,
          buffer_fe_read_beat, buffer_reader_read_done, buffer_reader_beat_free,
          buffer_reader_entry_free} !== '0)
        fail("an output valid, ready or pulse is not low in reset");
    end else if (running) begin
      sample_edge();
      drive_events();
      drive_dispatch();
      drive_reader();
      drive_r_channel();
      out_of_reset++;
    end
    now++;
  end

  // +TRACE_FROM=N +TRACE_TO=M prints the unit's ports edge by edge
  int trace_from = -1;
  int trace_to = -1;
  always @(posedge clk) begin
    if (now >= trace_from && now <= trace_to)
      $display(
          "%0d: r %0d/%0d id %0d last %0d | push %0d marker %0d tag %0d sweep %0d beats %0d | free %0d %0d | out %0d %s | idle %0d",
          now,
          m_axi_rvalid,
          m_axi_rready,
          m_axi_rid,
          m_axi_rlast,
          reader_buffer_entry_valid,
          reader_buffer_entry.end_marker,
          reader_buffer_entry.job,
          reader_buffer_entry.sweep,
          reader_buffer_entry.beats,
          buffer_reader_beat_free,
          buffer_reader_entry_free,
          buffer_lanes_beat_valid,
          beat_text(
              buffer_lanes_beat
          ),
          buffer_fe_idle
      );
  end

  // PHASES
  // smoke: short rows, prompt holds. bank: back-to-back landing against the drain. full: long
  // holds on long rows, so that the FIFO fills and each pass then leaves at the full rate.
  // late: slow memory and late holds. cuts, skips and errors: each of those, with descriptor
  // beats mixed in. random: everything at once.
  function automatic void build_phases();
    phase_settings settings;
    phases.delete();
    settings = new("smoke", 12);
    phases.push_back(settings);
    settings = new("bank", 12);
    settings.latency_max = 0;
    settings.hold_max = 3;
    settings.row_min = 16;
    settings.row_max = 64;
    settings.short_percent = 0;
    settings.desc_percent = 0;
    phases.push_back(settings);
    settings = new("full", 4);
    settings.latency_min = 20;
    settings.latency_max = 40;
    settings.hold_min = 1500;
    settings.hold_max = 2000;
    settings.row_min = 300;
    settings.row_max = 500;
    settings.short_percent = 0;
    settings.greedy_percent = 0;
    settings.failed_percent = 0;
    settings.desc_percent = 0;
    settings.check_rate = 1'b1;
    phases.push_back(settings);
    settings = new("late", 16);
    settings.latency_max = 300;
    settings.gap_percent = 10;
    settings.hold_max = 700;
    settings.row_max = 120;
    phases.push_back(settings);
    settings = new("cuts", 48);
    settings.cut_percent = 80;
    settings.hold_max = 300;
    settings.latency_max = 60;
    settings.gap_percent = 5;
    settings.error_percent = 2;
    settings.row_max = 80;
    phases.push_back(settings);
    settings = new("skips", 32);
    settings.skip_percent = 80;
    settings.greedy_percent = 0;
    settings.short_percent = 60;
    settings.row_min = 600;
    settings.row_max = 900;
    settings.hold_max = 200;
    settings.latency_max = 30;
    phases.push_back(settings);
    settings = new("errors", 24);
    settings.error_percent = 10;
    settings.desc_percent = 20;
    settings.gap_percent = 20;
    settings.cut_percent = 20;
    settings.latency_max = 40;
    phases.push_back(settings);
    settings = new("random", 64);
    settings.latency_max = 200;
    settings.gap_percent = 15;
    settings.desc_percent = 5;
    settings.error_percent = 3;
    settings.hold_max = 400;
    settings.cut_percent = 40;
    settings.skip_percent = 40;
    settings.row_max = 200;
    settings.issue_percent = 70;
    phases.push_back(settings);
  endfunction

  // TEST STEPS
  task automatic clear_state();
    items.delete();
    beat_items.delete();
    entry_items.delete();
    r_logits.delete();
    r_logits_ready.delete();
    r_desc.delete();
    r_desc_ready.delete();
    desc_expected.delete();
    desc_accept.delete();
    err_expected.delete();
    err_accept.delete();
    plan_queue.delete();
    reader_sweeps.delete();
    landing_starts.delete();
    for (int port = 0; port < PORTS; port++) port_queue[port].delete();
    foreach (tag_job[tag]) begin
      tag_job[tag] = null;
      tag_free_cycle[tag] = 0;
    end
    reader_job = null;
    r_item = null;
    reader_position = 0;
    beats_reserved = 0;
    entries_held = 0;
    reads_out = 0;
    desc_outstanding = 0;
    last_ready = 0;
    land_offset = 0;
    accepted_total = 0;
    logits_accepted = 0;
    read_beat_pulses = 0;
    done_expected = 0;
    done_pulses = 0;
    pushes_total = 0;
    entry_frees = 0;
    beat_frees = 0;
    previous_accept = -2;
    jobs_planned = 0;
    jobs_finished = 0;
    out_of_reset = 0;
    last_progress = now;
    build_phases();
    start_phase(0);
  endtask

  task automatic drive_idle_inputs();
    m_axi_rvalid <= 1'b0;
    m_axi_rid <= '0;
    m_axi_rdata <= '0;
    m_axi_rresp <= '0;
    m_axi_rlast <= 1'b0;
    reader_buffer_entry_valid <= 1'b0;
    reader_buffer_entry <= '0;
    fe_units_job_valid <= 1'b0;
    fe_units_job <= '0;
    lanes_buffer_max_ready_valid <= 1'b0;
    hist_buffer_bin_ready_valid <= 1'b0;
    select_buffer_sample_ready_valid <= 1'b0;
    lanes_stream_cut_valid <= 1'b0;
    hist_stream_cut_valid <= 1'b0;
    select_stream_cut_valid <= 1'b0;
    hist_stream_skip_valid <= 1'b0;
    lanes_buffer_max_ready_job <= '0;
    hist_buffer_bin_ready_job <= '0;
    select_buffer_sample_ready_job <= '0;
    lanes_stream_cut_job <= '0;
    hist_stream_cut_job <= '0;
    select_stream_cut_job <= '0;
    hist_stream_skip_job <= '0;
  endtask

  // Reset ends between edges with the first job dispatched, its first burst pushed and a
  // descriptor beat on the R channel, so that the unit sees traffic on its first edge.
  task automatic release_reset();
    desc_beat_t first_desc;
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    plan_ahead();
    drive_dispatch();
    drive_reader();
    first_desc.resp = RESP_OKAY;
    first_desc.data = {8{rng.next()}};
    r_desc.push_back(first_desc);
    r_desc_ready.push_back(now);
    desc_outstanding++;
    drive_r_channel();
  endtask

  function automatic bit work_left();
    return phase_index < phases.size() || plan_queue.size() > 0 || reader_job != null ||
        items.size() > 0 || desc_outstanding > 0 || desc_expected.size() > 0;
  endfunction

  task automatic run_until(int deliveries);
    while (work_left() && beats_delivered + markers_delivered < deliveries) begin
      @(posedge clk);
      if (now - last_progress > STALL_LIMIT) begin
        fail_always($sformatf(
                    "no beat moved for %0d cycles: %0d items and %0d beats held, phase %s",
                    STALL_LIMIT,
                    items.size(),
                    logits_accepted - beat_frees,
                    phase.name
                    ));
        break;
      end
    end
  endtask

  task automatic reset_in_traffic();
    repeat (rng.below(8)) @(posedge clk);
    @(negedge clk);
    $display("reset at cycle %0d with %0d items and %0d landed beats in the unit", now,
             items.size(), logits_accepted - beat_frees);
    rst_n   = 1'b0;
    running = 1'b0;
    drive_idle_inputs();
    repeat (4) @(posedge clk);
    clear_state();
    release_reset();
  endtask

  function automatic string missing();
    string text;
    text = "";
    if (bank_meetings == 0) text = {text, " bank meetings,"};
    if (fifo_full_cycles == 0) text = {text, " a full FIFO,"};
    if (held_drops == 0) text = {text, " drops of held beats,"};
    if (free_drops == 0) text = {text, " drops of released beats,"};
    if (skips_before_sample == 0) text = {text, " skips before the sample sweep,"};
    if (skips_after_sample == 0) text = {text, " skips after sample beats landed,"};
    if (desc_inside_burst == 0) text = {text, " descriptor beats inside a burst,"};
    if (errors_delivered == 0) text = {text, " delivered error beats,"};
    if (double_cuts == 0) text = {text, " cuts from two units at once,"};
    if (late_releases == 0) text = {text, " late releases,"};
    if (rate_checks == 0) text = {text, " full-rate passes,"};
    return text;
  endfunction

  initial begin
    int reset_after;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("NAME=%s", test_name)) test_name = "test-topp-buffer";
    if (!$value$plusargs("RESET_AFTER=%d", reset_after)) reset_after = 0;
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    rng = new(longint'(seed) * 64'd1000003 + 64'd11);
    bank_meetings = 0;
    fifo_full_cycles = 0;
    held_drops = 0;
    free_drops = 0;
    skips_before_sample = 0;
    skips_after_sample = 0;
    desc_inside_burst = 0;
    errors_delivered = 0;
    double_cuts = 0;
    late_releases = 0;
    rate_checks = 0;
    markers_delivered = 0;
    beats_delivered = 0;
    drive_idle_inputs();
    clear_state();

    repeat (5) @(posedge clk);
    release_reset();
    if (reset_after > 0) begin
      run_until(reset_after);
      reset_in_traffic();
    end
    run_until(1 << 30);
    repeat (IDLE_CYCLES) @(posedge clk);

    if (items.size() != 0 || beat_items.size() != 0 || entry_items.size() != 0)
      fail_always($sformatf(
                  "stopped at cycle %0d with %0d items undelivered, %0d beats and %0d entries not freed",
                  now,
                  items.size(),
                  beat_items.size(),
                  entry_items.size()
                  ));
    if (pushes_total != entry_frees || logits_accepted != beat_frees ||
        done_pulses != done_expected || read_beat_pulses != accepted_total)
      fail_always($sformatf(
                  "credits: %0d entries freed of %0d, %0d beats of %0d, %0d read-done of %0d, %0d read beats of %0d",
                  entry_frees,
                  pushes_total,
                  beat_frees,
                  logits_accepted,
                  done_pulses,
                  done_expected,
                  read_beat_pulses,
                  accepted_total
                  ));
    else passed++;
    if (buffer_fe_idle !== 1'b1) fail_always("not idle at the end");
    else passed++;
    if (missing() != "") fail_always({"the stream lacks", missing()});
    $display(
        "%0d jobs in %0d cycles: %0d beats and %0d markers delivered, %0d beats dropped (%0d held)",
        jobs_finished, now, beats_delivered, markers_delivered, held_drops + free_drops,
        held_drops);
    $display(
        "bank meetings %0d, full-FIFO cycles %0d, skips %0d before and %0d after the sample sweep, %0d full-rate passes",
        bank_meetings, fifo_full_cycles, skips_before_sample, skips_after_sample, rate_checks);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
