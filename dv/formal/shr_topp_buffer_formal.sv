// Formal harness of the sampler's stream buffer: delivery order, drops after cuts and skips, holds.
module shr_topp_buffer_formal
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rvalid,
    input logic r_logits,  // the beat is on the logits ID, else on the descriptor ID
    input resp_t rresp,
    input logic rlast,
    input logic push_valid,
    input side_entry_t push_entry,
    input logic dispatch_valid,
    input logic max_ready_valid,
    input job_t max_ready_job,
    input logic bin_ready_valid,
    input job_t bin_ready_job,
    input logic sample_ready_valid,
    input job_t sample_ready_job,
    input logic lanes_cut_valid,
    input job_t lanes_cut_job,
    input logic hist_cut_valid,
    input job_t hist_cut_job,
    input logic select_cut_valid,
    input job_t select_cut_job,
    input logic skip_valid,
    input job_t skip_job
);

  localparam int unsigned ITEMS = 8;  // entries followed from push to delivery
  localparam int unsigned ITEM_W = $clog2(ITEMS);
  localparam int unsigned COUNT_W = ITEM_W + 1;
  localparam int unsigned JOB_INDEX_W = JOB_W + 3;
  localparam int unsigned ROW_BEATS = 32;  // rows of up to 512 logits

  typedef logic [ITEM_W-1:0] item_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [JOB_INDEX_W-1:0] job_index_t;

  function automatic pass_e next_pass(input pass_e pass);
    case (pass)
      PASS_MAX: return PASS_COARSE;
      PASS_COARSE: return PASS_FINE;
      default: return PASS_SAMPLE;
    endcase
  endfunction

  // DESIGN
  // Only the tags of delivered beats are watched, so the landing banks, the responses and
  // the descriptor and error outputs fall out of the proof.
  id_t rid;
  logic rready;
  logic beat_valid;
  stream_beat_t beat;
  job_t dispatch_tag;
  topp_job_t dispatch_job;

  assign rid = r_logits ? ID_LOGITS : ID_DESCRIPTOR;

  always_comb begin
    dispatch_job = '0;
    dispatch_job.job = dispatch_tag;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  shr_topp_buffer u_buffer (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .m_axi_rid                       (rid),
      .m_axi_rdata                     ('0),
      .m_axi_rresp                     (rresp),
      .m_axi_rlast                     (rlast),
      .m_axi_rvalid                    (rvalid),
      .m_axi_rready                    (rready),
      .reader_buffer_entry_valid       (push_valid),
      .reader_buffer_entry             (push_entry),
      .buffer_reader_read_done         (),
      .buffer_reader_beat_free         (),
      .buffer_reader_entry_free        (),
      .buffer_fe_desc_valid            (),
      .buffer_fe_desc                  (),
      .fe_units_job_valid              (dispatch_valid),
      .fe_units_job                    (dispatch_job),
      .lanes_buffer_max_ready_valid    (max_ready_valid),
      .lanes_buffer_max_ready_job      (max_ready_job),
      .hist_buffer_bin_ready_valid     (bin_ready_valid),
      .hist_buffer_bin_ready_job       (bin_ready_job),
      .select_buffer_sample_ready_valid(sample_ready_valid),
      .select_buffer_sample_ready_job  (sample_ready_job),
      .lanes_stream_cut_valid          (lanes_cut_valid),
      .lanes_stream_cut_job            (lanes_cut_job),
      .hist_stream_cut_valid           (hist_cut_valid),
      .hist_stream_cut_job             (hist_cut_job),
      .select_stream_cut_valid         (select_cut_valid),
      .select_stream_cut_job           (select_cut_job),
      .hist_stream_skip_valid          (skip_valid),
      .hist_stream_skip_job            (skip_job),
      .buffer_lanes_beat_valid         (beat_valid),
      .buffer_lanes_beat               (beat),
      .buffer_fe_err_valid             (),
      .buffer_fe_err                   (),
      .buffer_fe_read_beat             (),
      .buffer_fe_idle                  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // JOBS
  // Tags are dispatched in turn. A tag comes back only after the end marker of its previous
  // job has been delivered.
  job_index_t dispatch_count;
  job_index_t push_jobs;  // jobs whose end marker has been pushed
  job_index_t delivered_jobs;  // jobs whose end marker has been delivered

  assign dispatch_tag = dispatch_count[JOB_W-1:0];

  logic push_burst;
  logic push_marker;
  logic logits_beat;
  logic [JOBS-1:0] cut_pulse;
  logic [JOBS-1:0] dispatch_pulse;

  assign push_burst  = push_valid && !push_entry.end_marker;
  assign push_marker = push_valid && push_entry.end_marker;
  assign logits_beat = rvalid && rready && r_logits;

  always_comb begin
    for (int tag = 0; tag < JOBS; tag++) begin
      cut_pulse[tag] = (lanes_cut_valid && lanes_cut_job == job_t'(tag)) ||
          (hist_cut_valid && hist_cut_job == job_t'(tag)) ||
          (select_cut_valid && select_cut_job == job_t'(tag));
      dispatch_pulse[tag] = dispatch_valid && dispatch_tag == job_t'(tag);
    end
  end

  // Events per tag, seen from the cycle after the pulse and cleared by the next dispatch
  logic [JOBS-1:0] used;
  logic [JOBS-1:0] cut_seen;
  logic [JOBS-1:0] skip_seen;
  logic [JOBS-1:0] coarse_seen;
  logic [JOBS-1:0] fine_seen;
  logic [JOBS-1:0] sample_seen;

  // Sweep of the job whose entries are being pushed
  logic push_started;
  logic push_row_done;
  pass_e push_sweep;
  beat_t push_next;

  // SHADOW QUEUE
  // Every entry pushed and not yet delivered or passed over, in push order, with the offset
  // of the next beat of the oldest.
  side_entry_t [ITEMS-1:0] items;
  item_t item_head;
  item_t item_tail;
  count_t item_count;
  logic [BURST_LEN_W-1:0] item_offset;

  // R CHANNEL
  // Bursts pushed and not yet wholly returned, with the beat due next.
  logic [ITEMS-1:0][BURST_LEN_W-1:0] return_beats;
  item_t return_head;
  item_t return_tail;
  count_t return_count;
  logic [BURST_LEN_W-1:0] return_offset;

  // ENVIRONMENT
  // The reader pushes the entries of one job at a time, after its dispatch: bursts of 1 to 8
  // beats that sweep the passes in order from beat 0, then one end marker. The memory returns
  // logits beats in push order, each burst's beats after its push with rlast on its last, and
  // descriptor beats one at a time. Holds are released per job in pass order, with either the
  // bin-ready event or a skip between the coarse and sample releases. Events name a
  // dispatched tag and never meet its dispatch.
  always_comb begin
    if (!rst_n) begin
      assume (!push_valid);
      assume (!dispatch_valid);
    end
    if (dispatch_valid) assume (job_index_t'(dispatch_count - delivered_jobs) < job_index_t'(JOBS));
    if (push_valid) begin
      assume (push_jobs != dispatch_count);
      assume (push_entry.job == push_jobs[JOB_W-1:0]);
      assume (item_count < count_t'(ITEMS));
      assume (return_count < count_t'(ITEMS));
    end
    if (push_burst) begin
      assume (push_entry.beats != '0 && push_entry.beats <= BURST_LEN_W'(BURST_BEATS));
      if (!push_started) begin
        assume (push_entry.sweep == PASS_MAX && push_entry.first_beat == '0);
      end else if (push_row_done) begin
        assume (push_sweep != PASS_SAMPLE && push_entry.sweep == next_pass(push_sweep) &&
                push_entry.first_beat == '0);
      end else begin
        assume (push_entry.sweep == push_sweep && push_entry.first_beat == push_next);
      end
      assume ({1'b0, push_entry.first_beat} + (BEAT_W + 1)'(push_entry.beats) <=
          (BEAT_W + 1)'(ROW_BEATS));
      if (!push_entry.last) assume (push_entry.last_mask == '1);
    end
    if (rvalid && r_logits) begin
      assume (return_count != '0);
      assume (rlast == (return_offset == return_beats[return_head] - 1'b1));
    end
    if (rvalid && !r_logits) assume (rlast);
    for (int tag = 0; tag < JOBS; tag++) begin
      if (cut_pulse[tag] || (skip_valid && skip_job == job_t'(tag)) ||
          (max_ready_valid && max_ready_job == job_t'(tag)) ||
          (bin_ready_valid && bin_ready_job == job_t'(tag)) ||
          (sample_ready_valid && sample_ready_job == job_t'(tag))) begin
        assume (used[tag] && !dispatch_pulse[tag]);
      end
    end
    if (bin_ready_valid) assume (coarse_seen[bin_ready_job] && !skip_seen[bin_ready_job]);
    if (skip_valid) begin
      assume (coarse_seen[skip_job] && !fine_seen[skip_job] && !sample_seen[skip_job]);
      assume (!(bin_ready_valid && bin_ready_job == skip_job));
    end
    if (sample_ready_valid) assume (fine_seen[sample_ready_job] || skip_seen[sample_ready_job]);
  end

  // EXPECTED DELIVERY
  // The next item is the oldest one that is not a burst of a cut job or the sample sweep of a
  // skipped job. Those may be dropped, in whole or after some of their beats.
  logic expected_found;
  item_t expected_skip;  // items passed over ahead of it
  side_entry_t expected;
  logic [BURST_LEN_W-1:0] expected_offset;
  pass_e expected_pass;
  beat_t expected_beat;
  logic expected_last;

  always_comb begin
    expected_found = 1'b0;
    expected_skip = '0;
    expected = items[item_head];
    for (int index = ITEMS - 1; index >= 0; index--) begin
      side_entry_t item;
      item = items[item_t'(item_head+item_t'(index))];
      if (count_t'(index) < item_count && (item.end_marker || !(cut_seen[item.job] ||
          (item.sweep == PASS_SAMPLE && skip_seen[item.job])))) begin
        expected_found = 1'b1;
        expected_skip = item_t'(index);
        expected = item;
      end
    end
    expected_offset = expected_skip == '0 ? item_offset : '0;
    expected_pass = skip_seen[expected.job] && expected.sweep == PASS_FINE ? PASS_SAMPLE :
        expected.sweep;
    expected_beat = expected.first_beat + beat_t'(expected_offset);
    expected_last = expected_offset == expected.beats - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_count <= '0;
      push_jobs <= '0;
      delivered_jobs <= '0;
      used <= '0;
      cut_seen <= '0;
      skip_seen <= '0;
      coarse_seen <= '0;
      fine_seen <= '0;
      sample_seen <= '0;
      push_started <= 1'b0;
      push_row_done <= 1'b0;
      push_sweep <= PASS_MAX;
      push_next <= '0;
      item_head <= '0;
      item_tail <= '0;
      item_count <= '0;
      item_offset <= '0;
      return_head <= '0;
      return_tail <= '0;
      return_count <= '0;
      return_offset <= '0;
    end else begin
      // jobs and their events
      if (dispatch_valid) dispatch_count <= dispatch_count + 1'b1;
      if (push_marker) push_jobs <= push_jobs + 1'b1;
      if (beat_valid && beat.end_marker) delivered_jobs <= delivered_jobs + 1'b1;
      for (int tag = 0; tag < JOBS; tag++) begin
        if (dispatch_pulse[tag]) begin
          used[tag] <= 1'b1;
          cut_seen[tag] <= 1'b0;
          skip_seen[tag] <= 1'b0;
          coarse_seen[tag] <= 1'b0;
          fine_seen[tag] <= 1'b0;
          sample_seen[tag] <= 1'b0;
        end else begin
          if (cut_pulse[tag]) cut_seen[tag] <= 1'b1;
          if (skip_valid && skip_job == job_t'(tag)) skip_seen[tag] <= 1'b1;
          if (max_ready_valid && max_ready_job == job_t'(tag)) coarse_seen[tag] <= 1'b1;
          if (bin_ready_valid && bin_ready_job == job_t'(tag)) fine_seen[tag] <= 1'b1;
          if (sample_ready_valid && sample_ready_job == job_t'(tag)) sample_seen[tag] <= 1'b1;
        end
      end

      // sweep of the pushing job
      if (push_marker) begin
        push_started <= 1'b0;
        push_row_done <= 1'b0;
        push_sweep <= PASS_MAX;
        push_next <= '0;
      end else if (push_burst) begin
        push_started <= 1'b1;
        push_row_done <= push_entry.last;
        push_sweep <= push_entry.sweep;
        push_next <= push_entry.first_beat + beat_t'(push_entry.beats);
      end

      // shadow queue: pushes at the tail, deliveries and the items passed over at the head
      if (push_valid) item_tail <= item_tail + 1'b1;
      if (beat_valid && (beat.end_marker || expected_last)) begin
        item_head   <= item_head + expected_skip + 1'b1;
        item_offset <= '0;
      end else if (beat_valid) begin
        item_head   <= item_head + expected_skip;
        item_offset <= expected_offset + 1'b1;
      end
      item_count <= item_count + count_t'(push_valid) - (beat_valid ?
          count_t'(expected_skip) + count_t'(beat.end_marker || expected_last) : '0);

      // returns
      if (push_burst) return_tail <= return_tail + 1'b1;
      if (logits_beat && rlast) return_head <= return_head + 1'b1;
      if (logits_beat) return_offset <= rlast ? '0 : return_offset + 1'b1;
      return_count <= return_count + count_t'(push_burst) - count_t'(logits_beat && rlast);
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) items[item_tail] <= push_entry;
    if (push_burst) return_beats[return_tail] <= push_entry.beats;
  end

  // PROPERTIES
  // Each is a clocked assertion of one expression, so the proof and a simulator read the same
  // text.
  logic delivery_in_order;
  logic no_beat_after_cut;
  logic hold_released;

  always_comb begin
    // every item is delivered exactly once in push order, beats in order with their entry's
    // tags, and only the bursts of cut jobs and skipped sample sweeps are passed over
    delivery_in_order = !beat_valid || (expected_found && beat.end_marker == expected.end_marker &&
        beat.job == expected.job && (beat.end_marker ? beat.status == expected.status :
        beat.pass == expected_pass && beat.beat == expected_beat &&
        beat.first == (expected_beat == '0) && beat.last == (expected.last && expected_last) &&
        beat.mask == (expected.last && expected_last ? expected.last_mask : '1)));

    // no beat of a job leaves after the cycle in which its cut reached the buffer
    no_beat_after_cut = !beat_valid || beat.end_marker || !cut_seen[beat.job];

    // a beat of pass 2, 3 or 4 leaves only after its job's release for that pass
    hold_released = !beat_valid || beat.end_marker || beat.pass == PASS_MAX ||
        (beat.pass == PASS_COARSE && coarse_seen[beat.job]) ||
        (beat.pass == PASS_FINE && fine_seen[beat.job]) ||
        (beat.pass == PASS_SAMPLE && sample_seen[beat.job]);
  end

  a_delivery_in_order :
  assert property (@(posedge clk) !started || delivery_in_order);
  a_no_beat_after_cut :
  assert property (@(posedge clk) !started || no_beat_after_cut);
  a_hold_released :
  assert property (@(posedge clk) !started || hold_released);

  // COVER
  // What the bound reaches: beats of two jobs, a burst passed over after some of its beats, a
  // marker after a cut, a skipped job's fine sweep delivered as the sample pass, and a sample
  // sweep delivered after the three before it.
  logic first_job_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_job_beat <= 1'b0;
    else if (beat_valid && !beat.end_marker && delivered_jobs == '0) first_job_beat <= 1'b1;
  end

  c_two_jobs :
  cover property (@(posedge clk) started && beat_valid && !beat.end_marker && first_job_beat &&
      delivered_jobs != '0);
  c_passed_over_mid_burst :
  cover property (@(posedge clk) started && beat_valid && expected_skip != '0 && item_offset != '0);
  c_marker_after_cut :
  cover property (@(posedge clk) started && beat_valid && beat.end_marker && cut_seen[beat.job]);
  c_fine_as_sample :
  cover property (@(posedge clk) started && beat_valid && !beat.end_marker &&
      expected.sweep == PASS_FINE && beat.pass == PASS_SAMPLE);
  c_sample_delivered :
  cover property (@(posedge clk) started && beat_valid && !beat.end_marker &&
      expected.sweep == PASS_SAMPLE);
`else
  assign dispatch_tag = '0;
`endif

endmodule
