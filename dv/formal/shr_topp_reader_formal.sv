// Formal harness of the sampler's stream reader: bursts, credits, job order, end markers, cuts.
module shr_topp_reader_formal
  import shr_topp_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      arready,
    input logic      desc_valid,
    input addr_t     desc_addr,
    input logic      job_valid,
    input topp_job_t job,
    input logic      read_done,
    input logic      beat_free,
    input logic      entry_free,
    input logic      lanes_cut_valid,
    input job_t      lanes_cut_job,
    input logic      hist_cut_valid,
    input job_t      hist_cut_job,
    input logic      select_cut_valid,
    input job_t      select_cut_job,
    input logic      skip_valid,
    input job_t      skip_job
);

  localparam int unsigned COUNT_W = BEAT_W + 1;  // beats of a row, 1 to 16,384
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned LINE_SHIFT = $clog2(BURST_BEATS * BEAT_BYTES);
  localparam int unsigned LINE_BEAT_W = LINE_SHIFT - BEAT_SHIFT;
  localparam int unsigned INDEX_W = JOB_W + 2;
  localparam int unsigned USED_W = 12;  // wide enough to show an overrun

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

  function automatic lane_mask_t row_mask(input length_t length);
    lane_mask_t mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = length[LANE_W-1:0] == '0 || LANE_W'(lane) < length[LANE_W-1:0];
    end
    return mask;
  endfunction

  // Beats of the burst that starts at a beat of the row: up to the next 512-byte line or the
  // row's end.
  function automatic count_t burst_beats(input addr_t row, input count_t beats, input count_t beat);
    logic [LINE_BEAT_W-1:0] line_beat;
    count_t room;
    count_t left;
    line_beat = row[LINE_SHIFT-1:BEAT_SHIFT] + beat[LINE_BEAT_W-1:0];
    room = count_t'(BURST_BEATS) - count_t'(line_beat);
    left = beats - beat;
    return left < room ? left : room;
  endfunction

  function automatic addr_t beat_addr(input addr_t row, input count_t beat);
    return row + (addr_t'(beat) << BEAT_SHIFT);
  endfunction

  // DESIGN
  id_t               arid;
  addr_t             araddr;
  logic        [7:0] arlen;
  logic              arvalid;
  logic              desc_ready;
  logic              job_ready;
  logic              entry_valid;
  side_entry_t       entry;

  /* verilator lint_off PINCONNECTEMPTY */
  shr_topp_reader u_reader (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .m_axi_arid               (arid),
      .m_axi_araddr             (araddr),
      .m_axi_arlen              (arlen),
      .m_axi_arsize             (),
      .m_axi_arburst            (),
      .m_axi_arcache            (),
      .m_axi_arprot             (),
      .m_axi_arvalid            (arvalid),
      .m_axi_arready            (arready),
      .fe_reader_desc_valid     (desc_valid),
      .reader_fe_desc_ready     (desc_ready),
      .fe_reader_desc_addr      (desc_addr),
      .fe_reader_job_valid      (job_valid),
      .reader_fe_job_ready      (job_ready),
      .fe_reader_job            (job),
      .reader_buffer_entry_valid(entry_valid),
      .reader_buffer_entry      (entry),
      .buffer_reader_read_done  (read_done),
      .buffer_reader_beat_free  (beat_free),
      .buffer_reader_entry_free (entry_free),
      .lanes_stream_cut_valid   (lanes_cut_valid),
      .lanes_stream_cut_job     (lanes_cut_job),
      .hist_stream_cut_valid    (hist_cut_valid),
      .hist_stream_cut_job      (hist_cut_job),
      .select_stream_cut_valid  (select_cut_valid),
      .select_stream_cut_job    (select_cut_job),
      .hist_stream_skip_valid   (skip_valid),
      .hist_stream_skip_job     (skip_job),
      .reader_fe_idle           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  logic job_accept;
  logic logits_ar;
  logic burst_push;
  logic marker_push;
  logic [JOBS-1:0] cut_pulse;
  logic [JOBS-1:0] skip_pulse;

  assign job_accept  = job_valid && job_ready;
  assign logits_ar   = arvalid && arid == ID_LOGITS;
  assign burst_push  = entry_valid && !entry.end_marker;
  assign marker_push = entry_valid && entry.end_marker;

  always_comb begin
    for (int tag = 0; tag < JOBS; tag++) begin
      cut_pulse[tag] = (lanes_cut_valid && lanes_cut_job == job_t'(tag)) ||
          (hist_cut_valid && hist_cut_job == job_t'(tag)) ||
          (select_cut_valid && select_cut_job == job_t'(tag));
      skip_pulse[tag] = skip_valid && skip_job == job_t'(tag);
    end
  end

  // JOB MODEL
  // Tags are given in turn, so a job is kept under its tag from its handshake until its end
  // marker is pushed. The oldest open job owns every entry until its marker.
  logic [INDEX_W-1:0] accept_count;
  logic [INDEX_W-1:0] close_count;
  logic [JOBS-1:0] used;  // the tag was dispatched at least once
  status_t [JOBS-1:0] job_status;
  logic [JOBS-1:0] job_greedy;
  addr_t [JOBS-1:0] job_row;
  count_t [JOBS-1:0] job_beats;
  lane_mask_t [JOBS-1:0] job_mask;

  // Progress of the oldest open job, from the entries pushed so far
  logic oldest_started;
  logic oldest_row_done;  // the last burst pushed ended the row
  pass_e oldest_sweep;
  count_t oldest_next;  // first beat of the next burst of the sweep

  // Cuts and skips seen from the cycle after the pulse, and from the cycle after that
  logic [JOBS-1:0] cut_seen;
  logic [JOBS-1:0] cut_old;
  logic [JOBS-1:0] skip_seen;
  logic [JOBS-1:0] skip_old;

  // Credits taken by the entries pushed, less those returned
  used_t beats_used;
  used_t entries_used;
  used_t reads_used;

  logic ar_waiting;
  logic job_waiting;
  topp_job_t job_before;
  logic desc_waiting;
  addr_t desc_before;

  job_t oldest;
  logic [INDEX_W-1:0] open_count;
  count_t oldest_beats;
  pass_e last_pass;

  assign oldest = close_count[JOB_W-1:0];
  assign open_count = accept_count - close_count;
  assign oldest_beats = job_beats[oldest];
  assign last_pass = job_greedy[oldest] ? PASS_MAX : PASS_SAMPLE;

  // ENVIRONMENT
  // The front end holds a request until it is taken, gives tags in turn and gives a tag again
  // only after the end marker of its previous job. A job that passed validation has a
  // 64-byte-aligned row of 1 to 262,144 logits that ends at or below 2^40. The buffer returns
  // only credits taken, and a cut or skip names a dispatched tag, never in its handshake.
  always_comb begin
    if (!rst_n) begin
      assume (!job_valid);
      assume (!desc_valid);
    end
    if (job_waiting) assume (job_valid && job == job_before);
    if (desc_waiting) assume (desc_valid && desc_addr == desc_before);
    if (job_valid) begin
      assume (job.job == accept_count[JOB_W-1:0]);
      assume (open_count < INDEX_W'(JOBS));
    end
    if (job_valid && job.status == STATUS_OK) begin
      assume (job.length != '0 && job.length <= length_t'(V_MAX));
      assume (job.row[BEAT_SHIFT-1:0] == '0);
      assume ({1'b0, job.row} + (ADDR_W + 1)'({job.length, 2'b00}) <= {1'b1, {ADDR_W{1'b0}}});
    end
    if (beat_free) assume (beats_used != '0);
    if (entry_free) assume (entries_used != '0);
    if (read_done) assume (reads_used != '0);
    for (int tag = 0; tag < JOBS; tag++) begin
      if (cut_pulse[tag] || skip_pulse[tag]) begin
        assume (used[tag]);
        assume (!(job_accept && job.job == job_t'(tag)));
      end
    end
  end

  // Model after this cycle's push, which the reader has already passed
  logic [INDEX_W-1:0] close_after;
  logic started_after;
  logic row_done_after;
  pass_e sweep_after;
  count_t next_after;
  used_t beats_after;
  used_t entries_after;
  used_t reads_after;

  always_comb begin
    close_after = close_count;
    started_after = oldest_started;
    row_done_after = oldest_row_done;
    sweep_after = oldest_sweep;
    next_after = oldest_next;
    if (marker_push) begin
      close_after = close_count + 1'b1;
      started_after = 1'b0;
      row_done_after = 1'b0;
      sweep_after = PASS_MAX;
      next_after = '0;
    end else if (burst_push) begin
      started_after = 1'b1;
      row_done_after = entry.last;
      sweep_after = entry.sweep;
      next_after = count_t'(entry.first_beat) + count_t'(entry.beats);
    end
    beats_after   = beats_used + (burst_push ? used_t'(entry.beats) : '0);
    entries_after = entries_used + used_t'(entry_valid);
    reads_after   = reads_used + used_t'(burst_push);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_count <= '0;
      close_count <= '0;
      used <= '0;
      oldest_started <= 1'b0;
      oldest_row_done <= 1'b0;
      oldest_sweep <= PASS_MAX;
      oldest_next <= '0;
      cut_seen <= '0;
      cut_old <= '0;
      skip_seen <= '0;
      skip_old <= '0;
      beats_used <= '0;
      entries_used <= '0;
      reads_used <= '0;
      ar_waiting <= 1'b0;
      job_waiting <= 1'b0;
      desc_waiting <= 1'b0;
    end else begin
      if (job_accept) begin
        accept_count  <= accept_count + 1'b1;
        used[job.job] <= 1'b1;
      end
      close_count <= close_after;
      oldest_started <= started_after;
      oldest_row_done <= row_done_after;
      oldest_sweep <= sweep_after;
      oldest_next <= next_after;
      for (int tag = 0; tag < JOBS; tag++) begin
        if (job_accept && job.job == job_t'(tag)) begin
          cut_seen[tag]  <= 1'b0;
          cut_old[tag]   <= 1'b0;
          skip_seen[tag] <= 1'b0;
          skip_old[tag]  <= 1'b0;
        end else begin
          cut_seen[tag]  <= cut_seen[tag] || cut_pulse[tag];
          cut_old[tag]   <= cut_seen[tag];
          skip_seen[tag] <= skip_seen[tag] || skip_pulse[tag];
          skip_old[tag]  <= skip_seen[tag];
        end
      end
      beats_used   <= beats_after - used_t'(beat_free);
      entries_used <= entries_after - used_t'(entry_free);
      reads_used   <= reads_after - used_t'(read_done);
      ar_waiting   <= arvalid && !arready;
      job_waiting  <= job_valid && !job_ready;
      desc_waiting <= desc_valid && !desc_ready;
    end
  end

  always_ff @(posedge clk) begin
    job_before  <= job;
    desc_before <= desc_addr;
    if (job_accept) begin
      job_status[job.job] <= job.status;
      job_greedy[job.job] <= job.greedy;
      job_row[job.job]    <= job.row;
      job_beats[job.job]  <= row_beats(job.length);
      job_mask[job.job]   <= row_mask(job.length);
    end
  end

  // PROPERTIES
  // Each is a clocked assertion of one expression, so the proof and a simulator read the same
  // text. The induction aids below them are immediate assertions.
  logic line_kept;
  logic credits_kept;
  logic entry_on_ar;
  logic entry_of_oldest;
  logic burst_in_sweep;
  logic burst_shape;
  logic marker_after_bursts;
  logic cut_stops_bursts;
  logic skip_stops_sample;

  count_t entry_beat;
  logic [LINE_BEAT_W-1:0] line_beat;
  logic sweep_order;
  logic sweep_complete;
  logic skip_end;

  assign entry_beat = count_t'(entry.first_beat);
  assign line_beat  = araddr[LINE_SHIFT-1:BEAT_SHIFT];

  always_comb begin
    if (!oldest_started) begin
      sweep_order = entry.sweep == PASS_MAX && entry_beat == '0;
    end else if (oldest_row_done) begin
      sweep_order = oldest_sweep != last_pass && entry.sweep == next_pass(oldest_sweep) &&
          entry_beat == '0;
    end else begin
      sweep_order = entry.sweep == oldest_sweep && entry_beat == oldest_next;
    end
    sweep_complete = oldest_started && oldest_row_done && oldest_sweep == last_pass;
    skip_end = skip_seen[oldest] && !job_greedy[oldest] &&
        (oldest_sweep == PASS_SAMPLE || (oldest_sweep == PASS_FINE && oldest_row_done));

    // a logits burst stays within one 512-byte line
    line_kept = !logits_ar || (arlen < 8'(BURST_BEATS) &&
        {1'b0, line_beat} + {1'b0, arlen[LINE_BEAT_W-1:0]} < (LINE_BEAT_W + 1)'(BURST_BEATS));

    // landing beats, side entries and logits reads never pass their limits
    credits_kept = beats_used <= used_t'(FIFO_BEATS) && entries_used <= used_t'(SIDE_ENTRIES) &&
        reads_used <= used_t'(READS_MAX);

    // a burst entry is pushed exactly in the first cycle of its logits AR and matches it
    entry_on_ar = (burst_push == (logits_ar && !ar_waiting)) && (!burst_push ||
        (8'(entry.beats) == arlen + 8'd1 && !entry.end_marker)) && (!marker_push || !arvalid);

    // every entry belongs to the oldest open job, and a failed job issues no burst
    entry_of_oldest = !entry_valid || (open_count != '0 && entry.job == oldest &&
        (entry.end_marker || job_status[oldest] == STATUS_OK));

    // bursts follow the sweeps in pass order, each sweep from beat 0 with no gap
    burst_in_sweep = !burst_push || sweep_order;

    // each burst reads its own beats of the row, up to the line or the row's end
    burst_shape = !burst_push ||
        (araddr == beat_addr(job_row[oldest], entry_beat) &&
         count_t'(entry.beats) == burst_beats(job_row[oldest], oldest_beats, entry_beat) &&
         entry.last == (entry_beat + count_t'(entry.beats) == oldest_beats) &&
         entry.last_mask == (entry.last ? job_mask[oldest] : '1) && entry.status == STATUS_OK);

    // one end marker per job, with its status, after every sweep unless cut or skipped
    marker_after_bursts = !marker_push || (entry.status == job_status[oldest] &&
        entry.beats == '0 && (job_status[oldest] != STATUS_OK ? !oldest_started :
        sweep_complete || cut_seen[oldest] || skip_end));

    // after a cut only the burst chosen in the cycle of the pulse can follow
    cut_stops_bursts = !burst_push || !cut_old[entry.job];

    // after a skip only a sample burst chosen in the cycle of the pulse can follow
    skip_stops_sample = !burst_push || entry.sweep != PASS_SAMPLE || !skip_old[entry.job];
  end

  a_line_kept :
  assert property (@(posedge clk) !started || line_kept);
  a_credits_kept :
  assert property (@(posedge clk) !started || credits_kept);
  a_entry_on_ar :
  assert property (@(posedge clk) !started || entry_on_ar);
  a_entry_of_oldest :
  assert property (@(posedge clk) !started || entry_of_oldest);
  a_burst_in_sweep :
  assert property (@(posedge clk) !started || burst_in_sweep);
  a_burst_shape :
  assert property (@(posedge clk) !started || burst_shape);
  a_marker_after_bursts :
  assert property (@(posedge clk) !started || marker_after_bursts);
  a_cut_stops_bursts :
  assert property (@(posedge clk) !started || cut_stops_bursts);
  a_skip_stops_sample :
  assert property (@(posedge clk) !started || skip_stops_sample);

  // INDUCTION AIDS
  // The reader's state after this cycle's push, against the model.
  job_t active;
  job_t waiting;
  logic active_ok;

  assign active = u_reader.u_sweep.active_job;
  assign waiting = u_reader.u_sweep.waiting_job;
  assign active_ok = u_reader.u_sweep.active_status == STATUS_OK;

  always_comb begin
    if (started) begin
      // handshake registers
      assert (!(job_ready && u_reader.u_sweep.waiting_valid));
      assert (!(desc_ready && u_reader.desc_pending));
      if (ar_waiting) assert (arvalid);
      if (entry_valid) assert (!ar_waiting);
      if (arvalid) assert (arid == ID_LOGITS || (arid == ID_DESCRIPTOR && arlen == 8'd0));
      if (logits_ar) begin
        assert (u_reader.u_sweep.active_valid && active == entry.job && active_ok);
        assert (started_after && sweep_after == entry.sweep && row_done_after == entry.last);
        assert (next_after == entry_beat + count_t'(entry.beats));
        assert (!entry.end_marker);
        assert (8'(entry.beats) == arlen + 8'd1);
        assert (araddr == beat_addr(job_row[entry.job], entry_beat));
        assert (count_t'(entry.beats) == burst_beats(
            job_row[entry.job], job_beats[entry.job], entry_beat
        ));
      end

      // flags per tag
      assert (u_reader.cut == cut_seen);
      assert (u_reader.skipped == skip_seen);
      assert ((cut_old & ~cut_seen) == '0);
      assert ((skip_old & ~skip_seen) == '0);
      assert ((cut_seen & ~used) == '0);
      assert ((skip_seen & ~used) == '0);

      // credits
      assert (u_reader.u_credit.beats_free == FIFO_COUNT_W'(used_t'(FIFO_BEATS) - beats_after));
      assert (u_reader.u_credit.entries_free ==
          SIDE_COUNT_W'(used_t'(SIDE_ENTRIES) - entries_after));
      assert (used_t'(u_reader.u_credit.reads_out) == reads_after);
      assert (beats_after <= used_t'(FIFO_BEATS));
      assert (entries_after <= used_t'(SIDE_ENTRIES));
      assert (reads_after <= used_t'(READS_MAX));
      assert (u_reader.u_credit.beat_room ==
          (u_reader.u_credit.beats_free >= FIFO_COUNT_W'(BURST_BEATS)));
      assert (u_reader.u_credit.entry_room == (u_reader.u_credit.entries_free != '0));
      assert (u_reader.u_credit.read_room == (reads_after < used_t'(READS_MAX)));

      // open jobs: the active one, then the waiting one
      assert (INDEX_W'(accept_count - close_after) == INDEX_W'(u_reader.u_sweep.waiting_valid) +
          INDEX_W'(u_reader.u_sweep.active_valid));
      assert (INDEX_W'(accept_count - close_count) <= INDEX_W'(3));
      if (u_reader.u_sweep.active_valid) begin
        assert (active == close_after[JOB_W-1:0]);
        assert (u_reader.u_sweep.active_status == job_status[active]);
        assert (u_reader.u_sweep.active_greedy == job_greedy[active]);
        assert (u_reader.u_sweep.active_row == job_row[active]);
      end
      if (u_reader.u_sweep.active_valid && active_ok) begin
        assert (u_reader.u_sweep.active_beats == job_beats[active]);
        assert (u_reader.u_sweep.active_mask == job_mask[active]);
        assert (count_t'(u_reader.u_sweep.active_first_len) == burst_beats(
            job_row[active], job_beats[active], '0
        ));
        assert (u_reader.u_sweep.active_first_last ==
            (count_t'(u_reader.u_sweep.active_first_len) == job_beats[active]));
      end
      if (u_reader.u_sweep.waiting_valid) begin
        assert (waiting == JOB_W'(close_after + INDEX_W'(u_reader.u_sweep.active_valid)));
        assert (u_reader.u_sweep.waiting_status == job_status[waiting]);
        assert (u_reader.u_sweep.waiting_greedy == job_greedy[waiting]);
        assert (u_reader.u_sweep.waiting_row == job_row[waiting]);
      end
      if (u_reader.u_sweep.waiting_valid && job_status[waiting] == STATUS_OK) begin
        assert (u_reader.u_sweep.waiting_beats == job_beats[waiting]);
        assert (u_reader.u_sweep.waiting_mask == job_mask[waiting]);
        assert (job_beats[waiting] != '0 && job_beats[waiting] <= count_t'(V_MAX / LANES));
        assert (job_row[waiting][BEAT_SHIFT-1:0] == '0);
      end
      if (u_reader.u_sweep.waiting_valid || u_reader.u_sweep.active_valid) begin
        assert (INDEX_W'(accept_count - close_after) != '0);
      end

      // progress of the active job and its next burst
      if (u_reader.u_sweep.active_valid && !active_ok) begin
        assert (u_reader.u_sweep.active_ending);
        assert (!started_after);
      end
      if (u_reader.u_sweep.active_valid && active_ok) begin
        assert (job_beats[active] != '0 && job_beats[active] <= count_t'(V_MAX / LANES));
        assert (job_row[active][BEAT_SHIFT-1:0] == '0);
        if (!started_after) begin
          assert (!u_reader.u_sweep.active_ending);
          assert (u_reader.u_sweep.active_sweep == PASS_MAX);
          assert (u_reader.u_sweep.burst_beat == '0);
        end else if (!row_done_after) begin
          assert (!u_reader.u_sweep.active_ending);
          assert (u_reader.u_sweep.active_sweep == sweep_after);
          assert (count_t'(u_reader.u_sweep.burst_beat) == next_after);
          assert (next_after < job_beats[active]);
        end else if (sweep_after == (job_greedy[active] ? PASS_MAX : PASS_SAMPLE)) begin
          assert (u_reader.u_sweep.active_ending);
        end else begin
          assert (!u_reader.u_sweep.active_ending);
          assert (u_reader.u_sweep.active_sweep == next_pass(sweep_after));
          assert (u_reader.u_sweep.burst_beat == '0);
          assert (sweep_after != PASS_SAMPLE);
        end
        if (u_reader.u_sweep.active_sweep == PASS_SAMPLE) assert (!job_greedy[active]);
        assert (u_reader.u_sweep.burst_addr == beat_addr(
            job_row[active], count_t'(u_reader.u_sweep.burst_beat)
        ));
        assert (u_reader.u_sweep.burst_left ==
            job_beats[active] - count_t'(u_reader.u_sweep.burst_beat));
        assert (count_t'(u_reader.u_sweep.burst_beat) < job_beats[active]);
        assert (count_t'(u_reader.u_sweep.burst_len) == burst_beats(
            job_row[active], job_beats[active], count_t'(u_reader.u_sweep.burst_beat)
        ));
        assert (u_reader.u_sweep.burst_last ==
            (count_t'(u_reader.u_sweep.burst_len) == u_reader.u_sweep.burst_left));
      end

      // the oldest job's record of pushed bursts
      if (oldest_started) begin
        assert (open_count != '0);
        assert (job_status[oldest] == STATUS_OK);
        assert (oldest_next <= oldest_beats);
        assert (oldest_row_done == (oldest_next == oldest_beats));
        if (job_greedy[oldest]) assert (oldest_sweep == PASS_MAX);
      end
      if (!oldest_started) assert (oldest_next == '0 && !oldest_row_done);
      if (entry_valid) assert (open_count != '0);
    end
  end
`endif

endmodule
