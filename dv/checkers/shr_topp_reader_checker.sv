// Assertions on the sampler's stream reader: AR channel, bursts, credits, sweeps and end markers.
module shr_topp_reader_checker
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input id_t         m_axi_arid,
    input addr_t       m_axi_araddr,
    input logic  [7:0] m_axi_arlen,
    input logic  [2:0] m_axi_arsize,
    input logic  [1:0] m_axi_arburst,
    input logic  [3:0] m_axi_arcache,
    input logic  [2:0] m_axi_arprot,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,

    input logic      fe_reader_desc_valid,
    input logic      reader_fe_desc_ready,
    input addr_t     fe_reader_desc_addr,
    input logic      fe_reader_job_valid,
    input logic      reader_fe_job_ready,
    input topp_job_t fe_reader_job,

    input logic        reader_buffer_entry_valid,
    input side_entry_t reader_buffer_entry,
    input logic        buffer_reader_read_done,
    input logic        buffer_reader_beat_free,
    input logic        buffer_reader_entry_free,

    input logic lanes_stream_cut_valid,
    input job_t lanes_stream_cut_job,
    input logic hist_stream_cut_valid,
    input job_t hist_stream_cut_job,
    input logic select_stream_cut_valid,
    input job_t select_stream_cut_job,
    input logic hist_stream_skip_valid,
    input job_t hist_stream_skip_job,

    input logic reader_fe_idle
);

  localparam int unsigned COUNT_W = BEAT_W + 1;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned LINE_SHIFT = $clog2(BURST_BEATS * BEAT_BYTES);
  localparam int unsigned LINE_BEAT_W = LINE_SHIFT - BEAT_SHIFT;
  localparam int unsigned USED_W = 12;  // wide enough to show an overrun
  localparam int unsigned OPEN_W = $clog2(JOBS);
  localparam int unsigned DESC_HELD = 2;  // one request waiting and one in the AR register

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [USED_W-1:0] used_t;

  function automatic pass_e next_pass(input pass_e pass);
    case (pass)
      PASS_MAX: return PASS_COARSE;
      PASS_COARSE: return PASS_FINE;
      default: return PASS_SAMPLE;
    endcase
  endfunction

  function automatic count_t row_beats(input length_t length);
    return count_t'((COUNT_W + 5)'(length) + (COUNT_W + 5)'(LANES - 1) >> LANE_W);
  endfunction

  function automatic lane_mask_t row_mask(input logic [LANE_W-1:0] tail);
    lane_mask_t mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = tail == '0 || LANE_W'(lane) < tail;
    end
    return mask;
  endfunction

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

  logic ar_accept;
  logic logits_ar;
  logic desc_ar;
  logic job_accept;
  logic desc_accept;
  logic burst_push;
  logic marker_push;

  assign ar_accept = m_axi_arvalid && m_axi_arready;
  assign logits_ar = ar_accept && m_axi_arid == ID_LOGITS;
  assign desc_ar = ar_accept && m_axi_arid == ID_DESCRIPTOR;
  assign job_accept = fe_reader_job_valid && reader_fe_job_ready;
  assign desc_accept = fe_reader_desc_valid && reader_fe_desc_ready;
  assign burst_push = reader_buffer_entry_valid && !reader_buffer_entry.end_marker;
  assign marker_push = reader_buffer_entry_valid && reader_buffer_entry.end_marker;

  // RESET
  // Checked from the second edge of a reset, since a reset that starts with the simulation
  // reaches the flops only on the first edge. The count is a plain variable with an initial
  // value, so that a random start state leaves it alone.
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst_n || reset_edges == 0 || (!m_axi_arvalid &&
      !reader_buffer_entry_valid && !reader_fe_job_ready && !reader_fe_desc_ready))
  else $error("reader handshake active in reset");

  // AR HANDSHAKE
  logic ar_waiting;
  logic [ID_W+ADDR_W+8-1:0] ar_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_waiting <= 1'b0;
    else ar_waiting <= m_axi_arvalid && !m_axi_arready;
  end

  always_ff @(posedge clk) ar_held <= {m_axi_arid, m_axi_araddr, m_axi_arlen};

  a_ar_stable :
  assert property (@(posedge clk) !rst_n || !armed || (!ar_waiting ||
      (m_axi_arvalid && {m_axi_arid, m_axi_araddr, m_axi_arlen} == ar_held)))
  else $error("AR changed before arready");

  a_ar_fields :
  assert property (@(posedge clk) !rst_n || !armed || (!m_axi_arvalid ||
      (m_axi_arsize == 3'(BEAT_SHIFT) && m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 &&
       m_axi_arprot == 3'd0 && m_axi_araddr[BEAT_SHIFT-1:0] == '0 &&
       m_axi_arid inside {ID_LOGITS, ID_DESCRIPTOR} && m_axi_arlen < 8'(BURST_BEATS))))
  else $error("AR fields out of the AXI rules");

  a_ar_line :
  assert property (@(posedge clk) !rst_n || !armed || (!m_axi_arvalid ||
      {1'b0, m_axi_araddr[LINE_SHIFT-1:BEAT_SHIFT]} + {1'b0, m_axi_arlen[LINE_BEAT_W-1:0]} <
      (LINE_BEAT_W + 1)'(BURST_BEATS)))
  else $error("burst at %h of %0d beats crosses 512 bytes", m_axi_araddr, m_axi_arlen + 1);

  a_desc_single :
  assert property (@(posedge clk) !rst_n || !armed || (!(m_axi_arvalid &&
      m_axi_arid == ID_DESCRIPTOR) || m_axi_arlen == 8'd0))
  else $error("descriptor read of more than one beat");

  // SIDE ENTRIES
  // A burst entry is pushed in the first cycle of its AR and describes it.
  a_entry_on_ar :
  assert property (@(posedge clk) disable iff (!rst_n) armed && burst_push |->
      m_axi_arvalid && m_axi_arid == ID_LOGITS && !$past(
      m_axi_arvalid && !m_axi_arready
  ))
  else $error("burst entry pushed without a new logits AR");

  a_ar_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) armed && m_axi_arvalid &&
      m_axi_arid == ID_LOGITS && !$past(
      m_axi_arvalid && !m_axi_arready
  ) |-> burst_push)
  else $error("logits AR without its burst entry");

  a_entry_beats :
  assert property (@(posedge clk) !rst_n || !armed || (!burst_push ||
      8'(reader_buffer_entry.beats) == m_axi_arlen + 8'd1))
  else
    $error("burst entry of %0d beats on an AR of %0d", reader_buffer_entry.beats, m_axi_arlen + 1);

  a_marker_alone :
  assert property (@(posedge clk) !rst_n || !armed || (!marker_push ||
      (!logits_ar && reader_buffer_entry.beats == '0)))
  else $error("end marker pushed with a logits AR or with beats");

  // CREDITS
  // Counted from the handshakes, so the reservation at issue must keep these within bounds.
  used_t beats_used;
  used_t entries_used;
  used_t reads_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_used <= '0;
      entries_used <= '0;
      reads_out <= '0;
    end else begin
      beats_used <= beats_used + (logits_ar ? used_t'(m_axi_arlen) + used_t'(1) : '0) -
          used_t'(buffer_reader_beat_free);
      entries_used <= entries_used + used_t'(reader_buffer_entry_valid) -
          used_t'(buffer_reader_entry_free);
      reads_out <= reads_out + used_t'(logits_ar) - used_t'(buffer_reader_read_done);
    end
  end

  a_beats_within_fifo :
  assert property (@(posedge clk) !rst_n || !armed || (beats_used <= used_t'(FIFO_BEATS)))
  else $error("%0d beats reserved in a FIFO of %0d", beats_used, FIFO_BEATS);

  a_entries_within_queue :
  assert property (@(posedge clk) !rst_n || !armed || (entries_used <= used_t'(SIDE_ENTRIES)))
  else $error("%0d side entries in a queue of %0d", entries_used, SIDE_ENTRIES);

  a_reads_within_limit :
  assert property (@(posedge clk) !rst_n || !armed || (reads_out <= used_t'(READS_MAX)))
  else $error("%0d logits reads outstanding", reads_out);

  // Returns from the buffer never exceed what was taken.
  a_returns_expected :
  assert property (@(posedge clk) !rst_n || !armed || ((!buffer_reader_beat_free ||
      beats_used != '0) && (!buffer_reader_entry_free || entries_used != '0) &&
      (!buffer_reader_read_done || reads_out != '0)))
  else $error("credit returned with none taken");

  // CUTS AND SKIPS
  // A tag's events count from the cycle after the pulse, when the reader's flag is set.
  logic [JOBS-1:0] cut_seen;
  logic [JOBS-1:0] skip_seen;
  logic [JOBS-1:0] bursts_after_cut;
  logic [JOBS-1:0] samples_after_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_seen <= '0;
      skip_seen <= '0;
      bursts_after_cut <= '0;
      samples_after_skip <= '0;
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (job_accept && fe_reader_job.job == job_t'(job)) begin
          cut_seen[job] <= 1'b0;
          skip_seen[job] <= 1'b0;
          bursts_after_cut[job] <= 1'b0;
          samples_after_skip[job] <= 1'b0;
        end else begin
          if ((lanes_stream_cut_valid && lanes_stream_cut_job == job_t'(job)) ||
              (hist_stream_cut_valid && hist_stream_cut_job == job_t'(job)) ||
              (select_stream_cut_valid && select_stream_cut_job == job_t'(job)))
            cut_seen[job] <= 1'b1;
          if (hist_stream_skip_valid && hist_stream_skip_job == job_t'(job)) skip_seen[job] <= 1'b1;
          if (burst_push && reader_buffer_entry.job == job_t'(job) && cut_seen[job])
            bursts_after_cut[job] <= 1'b1;
          if (burst_push && reader_buffer_entry.job == job_t'(job) && skip_seen[job] &&
              reader_buffer_entry.sweep == PASS_SAMPLE)
            samples_after_skip[job] <= 1'b1;
        end
      end
    end
  end

  // Only the burst already in the AR register when the flag is set may still go out.
  a_cut_stops_issue :
  assert property (@(posedge clk) !rst_n || !armed || (!(burst_push &&
      cut_seen[reader_buffer_entry.job] && bursts_after_cut[reader_buffer_entry.job])))
  else $error("job %0d issued bursts after its cut", reader_buffer_entry.job);

  a_skip_stops_sample :
  assert property (@(posedge clk) !rst_n || !armed || (!(burst_push &&
      reader_buffer_entry.sweep == PASS_SAMPLE && skip_seen[reader_buffer_entry.job] &&
      samples_after_skip[reader_buffer_entry.job])))
  else $error("job %0d issued sample bursts after its skip", reader_buffer_entry.job);

  // JOB ORDER
  // Jobs taken and not yet closed by their end marker, oldest first. The oldest owns every
  // entry until its marker.
  topp_job_t [JOBS-1:0] open_jobs;
  logic [OPEN_W-1:0] open_head;
  logic [OPEN_W-1:0] open_tail;
  logic [OPEN_W:0] open_count;
  topp_job_t oldest;
  logic started;  // a burst of the oldest job was pushed
  logic row_done;  // the last burst pushed ended the row
  pass_e sweep;  // sweep of the last burst pushed
  beat_t next_beat;  // first beat of the next burst of the sweep

  assign oldest = open_jobs[open_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head <= '0;
      open_tail <= '0;
      open_count <= '0;
      started <= 1'b0;
      row_done <= 1'b0;
      sweep <= PASS_MAX;
      next_beat <= '0;
    end else begin
      open_count <= open_count + (OPEN_W + 1)'(job_accept) - (OPEN_W + 1)'(marker_push);
      if (job_accept) open_tail <= open_tail + 1'b1;
      if (marker_push) begin
        open_head <= open_head + 1'b1;
        started <= 1'b0;
        row_done <= 1'b0;
        sweep <= PASS_MAX;
        next_beat <= '0;
      end else if (burst_push) begin
        started <= 1'b1;
        row_done <= reader_buffer_entry.last;
        sweep <= reader_buffer_entry.sweep;
        next_beat <= reader_buffer_entry.first_beat + beat_t'(reader_buffer_entry.beats);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) open_jobs[open_tail] <= fe_reader_job;
  end

  a_job_room :
  assert property (@(posedge clk) !rst_n || !armed || (!job_accept ||
      open_count < (OPEN_W + 1)'(JOBS) || marker_push))
  else $error("job accepted with %0d jobs open", JOBS);

  a_entry_oldest_job :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_buffer_entry_valid ||
      (open_count != '0 && reader_buffer_entry.job == oldest.job)))
  else $error("entry for job %0d out of job order", reader_buffer_entry.job);

  a_failed_job_no_reads :
  assert property (@(posedge clk) !rst_n || !armed || (!burst_push || oldest.status == STATUS_OK))
  else $error("burst issued for job %0d, which failed validation", oldest.job);

  // SWEEPS
  // A job's first burst starts pass 1 at beat 0; each burst continues its sweep, or starts the
  // next pass at beat 0 once the sweep has reached the row's end.
  pass_e last_pass;
  logic  sweep_order_ok;

  assign last_pass = oldest.greedy ? PASS_MAX : PASS_SAMPLE;

  always_comb begin
    if (!started) begin
      sweep_order_ok = reader_buffer_entry.sweep == PASS_MAX && reader_buffer_entry.first_beat == '0;
    end else if (row_done) begin
      sweep_order_ok = sweep != last_pass && reader_buffer_entry.sweep == next_pass(sweep) &&
          reader_buffer_entry.first_beat == '0;
    end else begin
      sweep_order_ok = reader_buffer_entry.sweep == sweep &&
          reader_buffer_entry.first_beat == next_beat;
    end
  end

  a_sweep_order :
  assert property (@(posedge clk) !rst_n || !armed || (!burst_push || sweep_order_ok))
  else
    $error(
        "job %0d burst of pass %0d at beat %0d out of sweep order",
        reader_buffer_entry.job,
        reader_buffer_entry.sweep,
        reader_buffer_entry.first_beat
    );

  // Burst geometry from the row: up to the next 512-byte line and the row's end.
  count_t oldest_beats;
  count_t beats_left;
  logic [LINE_BEAT_W-1:0] line_beat;  // place of the burst's first beat in its 512-byte line
  logic [LINE_BEAT_W:0] line_room;
  count_t expected_beats;
  addr_t expected_addr;
  logic expected_last;
  lane_mask_t expected_mask;

  assign oldest_beats = row_beats(oldest.length);
  assign beats_left = oldest_beats - count_t'(reader_buffer_entry.first_beat);
  assign line_beat = oldest.row[LINE_SHIFT-1:BEAT_SHIFT] +
      reader_buffer_entry.first_beat[LINE_BEAT_W-1:0];
  assign line_room = (LINE_BEAT_W + 1)'(BURST_BEATS) - (LINE_BEAT_W + 1)'(line_beat);
  assign expected_beats = beats_left < count_t'(line_room) ? beats_left : count_t'(line_room);
  assign expected_addr = oldest.row + (addr_t'(reader_buffer_entry.first_beat) << BEAT_SHIFT);
  assign expected_last = expected_beats == beats_left;
  assign expected_mask = expected_last ? row_mask(oldest.length[LANE_W-1:0]) : '1;

  a_burst_geometry :
  assert property (@(posedge clk) !rst_n || !armed || (!burst_push ||
      (m_axi_araddr == expected_addr && count_t'(reader_buffer_entry.beats) == expected_beats &&
       reader_buffer_entry.last == expected_last && reader_buffer_entry.status == STATUS_OK)))
  else
    $error(
        "burst at beat %0d of job %0d: address %h beats %0d last %0b, expected %h %0d %0b",
        reader_buffer_entry.first_beat,
        reader_buffer_entry.job,
        m_axi_araddr,
        reader_buffer_entry.beats,
        reader_buffer_entry.last,
        expected_addr,
        expected_beats,
        expected_last
    );

  a_burst_mask :
  assert property (@(posedge clk) !rst_n || !armed || (!burst_push ||
      reader_buffer_entry.last_mask == expected_mask))
  else
    $error(
        "burst of job %0d with last_mask %h", reader_buffer_entry.job, reader_buffer_entry.last_mask
    );

  // END MARKERS
  // One per job, after its bursts, with the job's validation status. A job that ran ends after
  // its last sweep, or early only after a cut, or after a skip once the fine sweep is whole.
  logic complete;
  logic cut_end;
  logic skip_end;

  assign complete = started && row_done && sweep == last_pass;
  assign cut_end = cut_seen[oldest.job];
  assign skip_end = skip_seen[oldest.job] && !oldest.greedy &&
      (sweep == PASS_SAMPLE || (sweep == PASS_FINE && row_done));

  a_marker_status :
  assert property (@(posedge clk) !rst_n || !armed || (!marker_push ||
      reader_buffer_entry.status == oldest.status))
  else $error("end marker of job %0d with status %h", oldest.job, reader_buffer_entry.status);

  a_marker_fields :
  assert property (@(posedge clk) !rst_n || !armed || (!marker_push ||
      (reader_buffer_entry.beats == '0 && reader_buffer_entry.first_beat == '0 &&
       !reader_buffer_entry.last && reader_buffer_entry.last_mask == '0)))
  else $error("end marker of job %0d with burst fields set", reader_buffer_entry.job);

  a_marker_after_sweeps :
  assert property (@(posedge clk) !rst_n || !armed || (!marker_push ||
      (oldest.status != STATUS_OK ? !started : complete || cut_end || skip_end)))
  else
    $error(
        "end marker of job %0d after pass %0d, row done %0b, cut %0b, skip %0b",
        oldest.job,
        sweep,
        row_done,
        cut_end,
        skip_seen[oldest.job]
    );

  // DESCRIPTOR READS
  // They go out in request order with the front end's addresses.
  addr_t [DESC_HELD-1:0] desc_address;
  logic desc_write;
  logic desc_read;
  logic [1:0] desc_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_write <= 1'b0;
      desc_read  <= 1'b0;
      desc_due   <= '0;
    end else begin
      desc_due <= desc_due + 2'(desc_accept) - 2'(desc_ar);
      if (desc_accept) desc_write <= !desc_write;
      if (desc_ar) desc_read <= !desc_read;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_accept) desc_address[desc_write] <= fe_reader_desc_addr;
  end

  a_desc_address :
  assert property (@(posedge clk) !rst_n || !armed || (!desc_ar ||
      (desc_due != '0 && m_axi_araddr == desc_address[desc_read])))
  else $error("descriptor read without a request or at another address");

  a_desc_one_held :
  assert property (@(posedge clk) !rst_n || !armed || (desc_due <= 2'(DESC_HELD)))
  else $error("descriptor request taken while two were held");

  // IDLE
  a_idle_nothing_outstanding :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_fe_idle || (open_count == '0 &&
      desc_due == '0 && !m_axi_arvalid && reads_out == '0 && beats_used == '0 &&
      entries_used == '0)))
  else $error("reader idle with a job, a request or credits outstanding");

  // Scale, p and draw are for the datapath units.
  logic unused_job_fields;
  assign unused_job_fields = ^{oldest.scale, oldest.top_p, oldest.draw};

  // COVER
  c_fifo_full :
  cover property (@(posedge clk) rst_n && armed && beats_used == used_t'(FIFO_BEATS));

  c_reads_at_limit :
  cover property (@(posedge clk) rst_n && armed && reads_out == used_t'(READS_MAX));

  c_cut_mid_sweep :
  cover property (@(posedge clk) rst_n && armed && marker_push && cut_end && started && !row_done);

  c_skip_in_fine :
  cover property (@(posedge clk) rst_n && armed && marker_push && skip_end && sweep == PASS_FINE);

  c_skip_in_sample :
  cover property (@(posedge clk) rst_n && armed && marker_push && skip_end &&
      sweep == PASS_SAMPLE && !row_done);

  c_failed_job_marker :
  cover property (@(posedge clk) rst_n && armed && marker_push && oldest.status != STATUS_OK);

endmodule

bind shr_topp_reader shr_topp_reader_checker u_reader_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .m_axi_arid               (m_axi_arid),
    .m_axi_araddr             (m_axi_araddr),
    .m_axi_arlen              (m_axi_arlen),
    .m_axi_arsize             (m_axi_arsize),
    .m_axi_arburst            (m_axi_arburst),
    .m_axi_arcache            (m_axi_arcache),
    .m_axi_arprot             (m_axi_arprot),
    .m_axi_arvalid            (m_axi_arvalid),
    .m_axi_arready            (m_axi_arready),
    .fe_reader_desc_valid     (fe_reader_desc_valid),
    .reader_fe_desc_ready     (reader_fe_desc_ready),
    .fe_reader_desc_addr      (fe_reader_desc_addr),
    .fe_reader_job_valid      (fe_reader_job_valid),
    .reader_fe_job_ready      (reader_fe_job_ready),
    .fe_reader_job            (fe_reader_job),
    .reader_buffer_entry_valid(reader_buffer_entry_valid),
    .reader_buffer_entry      (reader_buffer_entry),
    .buffer_reader_read_done  (buffer_reader_read_done),
    .buffer_reader_beat_free  (buffer_reader_beat_free),
    .buffer_reader_entry_free (buffer_reader_entry_free),
    .lanes_stream_cut_valid   (lanes_stream_cut_valid),
    .lanes_stream_cut_job     (lanes_stream_cut_job),
    .hist_stream_cut_valid    (hist_stream_cut_valid),
    .hist_stream_cut_job      (hist_stream_cut_job),
    .select_stream_cut_valid  (select_stream_cut_valid),
    .select_stream_cut_job    (select_stream_cut_job),
    .hist_stream_skip_valid   (hist_stream_skip_valid),
    .hist_stream_skip_job     (hist_stream_skip_job),
    .reader_fe_idle           (reader_fe_idle)
);
