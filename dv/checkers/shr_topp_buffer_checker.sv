// Assertions on the sampler's stream buffer: routing, landing, order, holds, cuts, credits and idle.
module shr_topp_buffer_checker
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input id_t   m_axi_rid,
    input data_t m_axi_rdata,
    input resp_t m_axi_rresp,
    input logic  m_axi_rlast,
    input logic  m_axi_rvalid,
    input logic  m_axi_rready,

    input logic        reader_buffer_entry_valid,
    input side_entry_t reader_buffer_entry,
    input logic        buffer_reader_read_done,
    input logic        buffer_reader_beat_free,
    input logic        buffer_reader_entry_free,
    input logic        buffer_fe_desc_valid,
    input desc_beat_t  buffer_fe_desc,
    input logic        fe_units_job_valid,
    input topp_job_t   fe_units_job,

    input logic lanes_buffer_max_ready_valid,
    input job_t lanes_buffer_max_ready_job,
    input logic hist_buffer_bin_ready_valid,
    input job_t hist_buffer_bin_ready_job,
    input logic select_buffer_sample_ready_valid,
    input job_t select_buffer_sample_ready_job,
    input logic lanes_stream_cut_valid,
    input job_t lanes_stream_cut_job,
    input logic hist_stream_cut_valid,
    input job_t hist_stream_cut_job,
    input logic select_stream_cut_valid,
    input job_t select_stream_cut_job,
    input logic hist_stream_skip_valid,
    input job_t hist_stream_skip_job,

    input logic         buffer_lanes_beat_valid,
    input stream_beat_t buffer_lanes_beat,
    input logic         buffer_fe_err_valid,
    input err_event_t   buffer_fe_err,
    input logic         buffer_fe_read_beat,
    input logic         buffer_fe_idle,

    // Drain decisions and macro accesses inside the unit
    input logic                    take_beat,
    input logic                    read_beat,
    input logic                    take_marker,
    input logic [FIFO_COUNT_W-1:0] landed_count,
    input logic [             1:0] bank_write,
    input logic [             1:0] bank_read,
    input logic [             1:0] bank_enable
);

  localparam int unsigned BURST_MODEL = 128;  // bursts remembered, more than the queue holds
  localparam int unsigned MARKER_MODEL = 2 * JOBS;  // room to see an overflow

  // Properties start two edges after reset, so that every helper flop holds a real cycle.
  // Each is one expression on the clock edge, the form the proof tool reads.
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

  logic r_accept;
  logic logits_beat;
  logic push_burst;
  logic push_marker;

  assign r_accept = m_axi_rvalid && m_axi_rready;
  assign logits_beat = r_accept && m_axi_rid == ID_LOGITS;
  assign push_burst = reader_buffer_entry_valid && !reader_buffer_entry.end_marker;
  assign push_marker = reader_buffer_entry_valid && reader_buffer_entry.end_marker;

  // JOB STATE
  // Kept here from the events alone. A bit set by a pulse is seen from the next cycle.
  logic [JOBS-1:0] model_cut;
  logic [JOBS-1:0] model_skip;
  logic [JOBS-1:0] model_coarse;
  logic [JOBS-1:0] model_fine;
  logic [JOBS-1:0] model_sample;
  logic [JOBS-1:0] cut_pulse;
  logic [JOBS-1:0] skip_pulse;
  logic [JOBS-1:0] dispatch;

  always_comb begin
    cut_pulse  = '0;
    skip_pulse = '0;
    dispatch   = '0;
    if (lanes_stream_cut_valid) cut_pulse[lanes_stream_cut_job] = 1'b1;
    if (hist_stream_cut_valid) cut_pulse[hist_stream_cut_job] = 1'b1;
    if (select_stream_cut_valid) cut_pulse[select_stream_cut_job] = 1'b1;
    if (hist_stream_skip_valid) skip_pulse[hist_stream_skip_job] = 1'b1;
    if (fe_units_job_valid) dispatch[fe_units_job.job] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_cut <= '0;
      model_skip <= '0;
      model_coarse <= '0;
      model_fine <= '0;
      model_sample <= '0;
    end else begin
      model_cut  <= (model_cut | cut_pulse) & ~dispatch;
      model_skip <= (model_skip | skip_pulse) & ~dispatch;
      if (lanes_buffer_max_ready_valid) model_coarse[lanes_buffer_max_ready_job] <= 1'b1;
      if (hist_buffer_bin_ready_valid) model_fine[hist_buffer_bin_ready_job] <= 1'b1;
      if (select_buffer_sample_ready_valid) model_sample[select_buffer_sample_ready_job] <= 1'b1;
      if (fe_units_job_valid) begin
        model_coarse[fe_units_job.job] <= 1'b0;
        model_fine[fe_units_job.job]   <= 1'b0;
        model_sample[fe_units_job.job] <= 1'b0;
      end
    end
  end

  function automatic logic released(input job_t job, input pass_e pass);
    unique case (pass)
      PASS_COARSE: return model_coarse[job];
      PASS_FINE: return model_fine[job];
      PASS_SAMPLE: return model_sample[job];
      default: return 1'b1;
    endcase
  endfunction

  // SIDE QUEUE MODEL
  side_entry_t burst_model[BURST_MODEL];
  int unsigned bursts_pushed;
  int unsigned beats_pushed;
  job_t marker_job[MARKER_MODEL];
  status_t marker_status[MARKER_MODEL];
  int unsigned marker_seq[MARKER_MODEL];
  int unsigned markers_pushed;
  int unsigned markers_taken;
  int unsigned entries_freed;
  int unsigned beats_freed;
  int unsigned tag_pushed[JOBS];
  int unsigned tag_taken[JOBS];

  always_ff @(posedge clk) begin
    if (push_burst) burst_model[bursts_pushed%BURST_MODEL] <= reader_buffer_entry;
    if (push_marker) begin
      marker_job[markers_pushed%MARKER_MODEL] <= reader_buffer_entry.job;
      marker_status[markers_pushed%MARKER_MODEL] <= reader_buffer_entry.status;
      marker_seq[markers_pushed%MARKER_MODEL] <= bursts_pushed;
    end
  end

  // LANDING WALK
  // Each logits beat belongs to the oldest burst not yet fully landed, by the bursts' own beat
  // counts.
  data_t beat_data[FIFO_BEATS];
  resp_t beat_resp[FIFO_BEATS];
  int unsigned land_burst;
  int unsigned land_offset;
  int unsigned landed_total;
  side_entry_t land_entry;
  logic land_last;

  assign land_entry = burst_model[land_burst%BURST_MODEL];
  assign land_last  = land_offset + 1 == land_entry.beats;

  always_ff @(posedge clk) begin
    if (logits_beat) begin
      beat_data[landed_total%FIFO_BEATS] <= m_axi_rdata;
      beat_resp[landed_total%FIFO_BEATS] <= m_axi_rresp;
    end
  end

  // TAKE WALK
  // The drain takes beats in landing order, and a marker goes once every burst pushed ahead of it
  // has been taken whole.
  int unsigned take_burst;
  int unsigned take_offset;
  int unsigned taken_total;
  side_entry_t take_entry;
  logic take_last;
  logic take_droppable;
  pass_e take_pass;
  logic take_released;
  logic marker_ready;
  logic beat_waiting;
  logic bank_conflict;
  logic land_now;  // the beat accepted in the last cycle is written in this one
  int unsigned written_total;  // beats written before this cycle

  assign take_entry = burst_model[take_burst%BURST_MODEL];
  assign take_last = take_offset + 1 == take_entry.beats;
  assign take_droppable = model_cut[take_entry.job] ||
      (model_skip[take_entry.job] && take_entry.sweep == PASS_SAMPLE);
  assign take_pass = model_skip[take_entry.job] && take_entry.sweep == PASS_FINE ? PASS_SAMPLE :
      take_entry.sweep;
  assign take_released = released(take_entry.job, take_pass);
  assign marker_ready = markers_pushed > markers_taken &&
      marker_seq[markers_taken%MARKER_MODEL] == take_burst;
  assign written_total = landed_total - int'(land_now);
  assign beat_waiting = taken_total < written_total;
  assign bank_conflict = land_now && written_total % 2 == taken_total % 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_pushed <= 0;
      beats_pushed <= 0;
      markers_pushed <= 0;
      markers_taken <= 0;
      entries_freed <= 0;
      beats_freed <= 0;
      land_burst <= 0;
      land_offset <= 0;
      landed_total <= 0;
      take_burst <= 0;
      take_offset <= 0;
      taken_total <= 0;
      land_now <= 1'b0;
      for (int tag = 0; tag < JOBS; tag++) begin
        tag_pushed[tag] <= 0;
        tag_taken[tag]  <= 0;
      end
    end else begin
      land_now <= logits_beat;
      if (push_burst) begin
        bursts_pushed <= bursts_pushed + 1;
        beats_pushed  <= beats_pushed + reader_buffer_entry.beats;
      end
      if (push_marker) markers_pushed <= markers_pushed + 1;
      if (reader_buffer_entry_valid) begin
        tag_pushed[reader_buffer_entry.job] <= tag_pushed[reader_buffer_entry.job] + 1;
      end
      if (buffer_reader_entry_free) entries_freed <= entries_freed + 1;
      if (buffer_reader_beat_free) beats_freed <= beats_freed + 1;
      if (logits_beat) begin
        landed_total <= landed_total + 1;
        if (land_last) begin
          land_burst  <= land_burst + 1;
          land_offset <= 0;
        end else begin
          land_offset <= land_offset + 1;
        end
      end
      if (take_marker) begin
        markers_taken <= markers_taken + 1;
        tag_taken[marker_job[markers_taken%MARKER_MODEL]] <=
            tag_taken[marker_job[markers_taken%MARKER_MODEL]] + 1;
      end
      if (take_beat) begin
        taken_total <= taken_total + 1;
        if (take_last) begin
          take_burst <= take_burst + 1;
          take_offset <= 0;
          tag_taken[take_entry.job] <= tag_taken[take_entry.job] + 1;
        end else begin
          take_offset <= take_offset + 1;
        end
      end
    end
  end

  // R CHANNEL AND ROUTING
  logic accept_history;
  logic desc_history;
  logic done_history;
  logic [1:0] error_history;
  resp_t [1:0] error_resp_history;
  job_t [1:0] error_job_history;
  beat_t [1:0] error_beat_history;
  desc_beat_t desc_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_history <= 1'b0;
      desc_history   <= 1'b0;
      done_history   <= 1'b0;
      error_history  <= '0;
    end else begin
      accept_history <= r_accept;
      desc_history   <= r_accept && m_axi_rid == ID_DESCRIPTOR;
      done_history   <= logits_beat && m_axi_rlast;
      error_history  <= {error_history[0], logits_beat && m_axi_rresp[1]};
    end
  end

  always_ff @(posedge clk) begin
    desc_expected <= '{resp: m_axi_rresp, data: m_axi_rdata};
    error_resp_history <= {error_resp_history[0], m_axi_rresp};
    error_job_history <= {error_job_history[0], land_entry.job};
    error_beat_history <= {error_beat_history[0], land_entry.first_beat};
  end

  a_rready_in_reset :
  assert property (@(posedge clk) rst_n || !m_axi_rready)
  else $error("rready high in reset");

  a_rready_out_of_reset :
  assert property (@(posedge clk) !rst_n || !armed || m_axi_rready)
  else $error("rready low out of reset: the landing waited");

  // rready must also hold while the unit clock is stopped, where no edge samples it, so a fall
  // is caught as an event.
  always @(negedge m_axi_rready) begin
    a_rready_stays :
    assert (!rst_n || !armed)
    else $error("rready fell out of reset");
  end

  a_read_beat_pulse :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_fe_read_beat == accept_history))
  else $error("read-beat pulse does not follow the R handshake");

  a_desc_route :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_fe_desc_valid == desc_history &&
      (!buffer_fe_desc_valid || buffer_fe_desc == desc_expected)))
  else $error("descriptor beat not routed to the front end as it came");

  a_read_done :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_reader_read_done == done_history))
  else $error("read-done pulse does not follow a logits beat with rlast");

  a_logits_beat_expected :
  assert property (@(posedge clk) !rst_n || !armed || (!logits_beat || landed_total < beats_pushed))
  else $error("logits beat with no burst outstanding");

  a_rlast_at_burst_end :
  assert property (@(posedge clk) !rst_n || !armed || (!logits_beat || m_axi_rlast == land_last))
  else $error("rlast disagrees with the burst's beat count");

  a_read_error_event :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_fe_err_valid == error_history[1] &&
      (!buffer_fe_err_valid || (buffer_fe_err.resp == error_resp_history[1] &&
      buffer_fe_err.job == error_job_history[1] && buffer_fe_err.beat == error_beat_history[1]))))
  else $error("read error event missing or not naming the failing burst");

  // LANDING
  a_landing_write :
  assert property (@(posedge clk) !rst_n || !armed || ((|bank_write) == land_now &&
      (!land_now || bank_write[written_total%2])))
  else $error("logits beat not written to its bank in the cycle after it came");

  a_landing_room :
  assert property (@(posedge clk) !rst_n || !armed || (landed_total - taken_total <= FIFO_BEATS &&
      int'(landed_count) == written_total - taken_total))
  else $error("landing FIFO holds %0d beats, model %0d", landed_count, written_total - taken_total);

  // Macros are enabled only for an access, and the two accesses never meet on one bank.
  a_bank_access :
  assert property (@(posedge clk) !rst_n || !armed || (bank_enable == (bank_write | bank_read) &&
      (bank_write & bank_read) == '0))
  else $error("bank enabled without an access, or read and written in one cycle");

  a_bank_read :
  assert property (@(posedge clk) !rst_n || !armed || ((|bank_read) == read_beat &&
      (!read_beat || bank_read[taken_total%2])))
  else $error("drain read not on the bank of its beat");

  // SIDE QUEUE AND FIFO ROOM
  a_side_room :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_buffer_entry_valid ||
      bursts_pushed + markers_pushed - entries_freed < SIDE_ENTRIES))
  else
    $error(
        "side entry pushed with %0d entries held", bursts_pushed + markers_pushed - entries_freed
    );

  a_marker_room :
  assert property (@(posedge clk) !rst_n || !armed || (!push_marker || markers_pushed - markers_taken < JOBS))
  else $error("end marker pushed with %0d markers waiting", markers_pushed - markers_taken);

  a_fifo_room :
  assert property (@(posedge clk) !rst_n || !armed || (!push_burst ||
      beats_pushed + reader_buffer_entry.beats - beats_freed <= FIFO_BEATS))
  else $error("burst pushed past the FIFO's %0d beats", FIFO_BEATS);

  a_burst_length :
  assert property (@(posedge clk) !rst_n || !armed || (!push_burst ||
      (reader_buffer_entry.beats != '0 && reader_buffer_entry.beats <= BURST_BEATS)))
  else $error("burst of %0d beats pushed", reader_buffer_entry.beats);

  a_dispatch_tag_free :
  assert property (@(posedge clk) !rst_n || !armed || (!fe_units_job_valid ||
      tag_pushed[fe_units_job.job] == tag_taken[fe_units_job.job]))
  else $error("tag %0d dispatched with entries of its last job in the buffer", fe_units_job.job);

  // DRAIN ORDER, HOLDS AND DROPS
  a_take_landed :
  assert property (@(posedge clk) !rst_n || !armed || (!take_beat || (beat_waiting &&
      take_burst < bursts_pushed)))
  else $error("beat taken before it landed");

  a_marker_in_order :
  assert property (@(posedge clk) !rst_n || !armed || ((take_marker == marker_ready) &&
      !(take_beat && take_marker)))
  else $error("end marker not taken exactly when every burst ahead of it has left");

  a_drop_only_cut :
  assert property (@(posedge clk) !rst_n || !armed || (!(take_beat && !read_beat) || take_droppable))
  else
    $error(
        "beat of job %0d sweep %0d dropped, but the job is not cut or skipped",
        take_entry.job,
        take_entry.sweep
    );

  a_read_not_cut :
  assert property (@(posedge clk) !rst_n || !armed || (!read_beat || !take_droppable))
  else $error("beat of cut job %0d read for delivery", take_entry.job);

  a_read_released :
  assert property (@(posedge clk) !rst_n || !armed || (!read_beat || take_released))
  else
    $error("beat of job %0d pass %0d read before its hold was released", take_entry.job, take_pass);

  // Drops go one a cycle and a released beat waits only for the landing write on its bank.
  a_drop_no_wait :
  assert property (@(posedge clk) !rst_n || !armed || (!(beat_waiting && !marker_ready &&
      take_droppable) || take_beat))
  else $error("beat of cut job %0d waits", take_entry.job);

  a_release_no_wait :
  assert property (@(posedge clk) !rst_n || !armed || (!(beat_waiting && !marker_ready &&
      !take_droppable && take_released && !bank_conflict) || read_beat))
  else $error("released beat of job %0d waits", take_entry.job);

  // CREDITS
  logic beat_free_expected;
  logic entry_free_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_free_expected  <= 1'b0;
      entry_free_expected <= 1'b0;
    end else begin
      beat_free_expected  <= take_beat;
      entry_free_expected <= take_marker || (take_beat && take_last);
    end
  end

  a_beat_free :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_reader_beat_free == beat_free_expected))
  else $error("beat-free pulse does not match a beat leaving the FIFO");

  a_entry_free :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_reader_entry_free == entry_free_expected))
  else $error("entry-free pulse does not match a marker or a burst's last beat leaving");

  // DELIVERY
  // Each taken item reaches the output two cycles later, unless a cut of its job came by the
  // cycle after the take.
  typedef struct packed {
    logic valid;
    logic sample_sweep;
    stream_beat_t beat;
  } expected_t;

  expected_t expected_s1;
  expected_t expected_s2;
  expected_t taken;

  always_comb begin
    taken = '0;
    if (take_marker) begin
      taken.valid = 1'b1;
      taken.beat.end_marker = 1'b1;
      taken.beat.job = marker_job[markers_taken%MARKER_MODEL];
      taken.beat.status = marker_status[markers_taken%MARKER_MODEL];
    end else if (read_beat) begin
      taken.valid = 1'b1;
      taken.sample_sweep = take_entry.sweep == PASS_SAMPLE;
      taken.beat.job = take_entry.job;
      taken.beat.pass = take_pass;
      taken.beat.beat = take_entry.first_beat + BEAT_W'(take_offset);
      taken.beat.first = taken.beat.beat == '0;
      taken.beat.last = take_entry.last && take_last;
      taken.beat.mask = taken.beat.last ? take_entry.last_mask : '1;
      taken.beat.resp = beat_resp[taken_total%FIFO_BEATS];
      taken.beat.error = taken.beat.resp[1];
      taken.beat.data = beat_data[taken_total%FIFO_BEATS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_s1.valid <= 1'b0;
      expected_s2.valid <= 1'b0;
    end else begin
      expected_s1.valid <= taken.valid;
      expected_s2.valid <= expected_s1.valid && (expected_s1.beat.end_marker ||
          !(model_cut[expected_s1.beat.job] || cut_pulse[expected_s1.beat.job]));
    end
  end

  always_ff @(posedge clk) begin
    expected_s1.sample_sweep <= taken.sample_sweep;
    expected_s1.beat <= taken.beat;
    expected_s2.sample_sweep <= expected_s1.sample_sweep;
    expected_s2.beat <= expected_s1.beat;
  end

  // The sample-ready that a sample-sweep beat waits for comes well after the job's skip, so no
  // such beat of a skipped job is ever in the read stage, where only a cut stops a beat.
  a_no_sample_sweep_after_skip :
  assert property (@(posedge clk) !rst_n || !armed || !(expected_s1.valid &&
      !expected_s1.beat.end_marker && expected_s1.sample_sweep &&
      (model_skip[expected_s1.beat.job] || skip_pulse[expected_s1.beat.job])))
  else $error("sample-sweep beat of skipped job %0d in the read stage", expected_s1.beat.job);

  a_delivery :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_lanes_beat_valid == expected_s2.valid))
  else $error("delivery valid %0d, expected %0d", buffer_lanes_beat_valid, expected_s2.valid);

  a_delivered_marker :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_lanes_beat_valid || !expected_s2.beat.end_marker ||
      (buffer_lanes_beat.end_marker && buffer_lanes_beat.job == expected_s2.beat.job &&
       buffer_lanes_beat.status == expected_s2.beat.status)))
  else $error("end marker delivered with the wrong job or status");

  a_delivered_beat :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_lanes_beat_valid || expected_s2.beat.end_marker ||
      buffer_lanes_beat == expected_s2.beat))
  else
    $error(
        "beat delivered as job %0d pass %0d beat %0d, expected job %0d pass %0d beat %0d",
        buffer_lanes_beat.job,
        buffer_lanes_beat.pass,
        buffer_lanes_beat.beat,
        expected_s2.beat.job,
        expected_s2.beat.pass,
        expected_s2.beat.beat
    );

  // From the ports alone, no beat of a job cut in an earlier cycle and none of a pass still held.
  a_no_beat_after_cut :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_lanes_beat_valid || buffer_lanes_beat.end_marker ||
      !model_cut[buffer_lanes_beat.job]))
  else $error("beat of job %0d delivered after its cut", buffer_lanes_beat.job);

  logic delivered_released;
  assign delivered_released = released(buffer_lanes_beat.job, buffer_lanes_beat.pass);

  a_no_held_beat :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_lanes_beat_valid ||
      buffer_lanes_beat.end_marker || delivered_released))
  else
    $error(
        "beat of job %0d pass %0d delivered while held",
        buffer_lanes_beat.job,
        buffer_lanes_beat.pass
    );

  // IDLE
  a_idle_empty :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_fe_idle || (bursts_pushed + markers_pushed ==
      take_burst + markers_taken && landed_total == taken_total && !buffer_lanes_beat_valid)))
  else $error("idle with an entry, a landed beat or a delivery");

endmodule

bind shr_topp_buffer shr_topp_buffer_checker u_buffer_checker (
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
    .buffer_fe_idle                  (buffer_fe_idle),
    .take_beat                       (take_beat),
    .read_beat                       (read_beat),
    .take_marker                     (take_marker),
    .landed_count                    (u_store.landed_count),
    .bank_write                      (u_store.bank_write),
    .bank_read                       (u_store.bank_read),
    .bank_enable                     (u_store.bank_enable)
);
