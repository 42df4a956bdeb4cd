// Testbench of the histogram unit: the lanes' beats and markers in, the selector's target back, every event checked.
module tb_topp_hist;

  import shr_topp_pkg::*;
  import shr_dv_pkg::*;
  import tb_topp_hist_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int EVENT_TIMEOUT = 2000;  // cycles for one event, a scan of 128 bins included
  localparam int IDLE_CYCLES = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic lanes_hist_beat_valid;
  lane_beat_t lanes_hist_beat;
  logic hist_select_total_valid;
  total_t hist_select_total;
  logic select_hist_target_valid;
  target_t select_hist_target;
  logic hist_select_nucleus_valid;
  nucleus_t hist_select_nucleus;
  logic hist_buffer_bin_ready_valid;
  job_t hist_buffer_bin_ready_job;
  logic hist_stream_cut_valid;
  job_t hist_stream_cut_job;
  logic hist_stream_skip_valid;
  job_t hist_stream_skip_job;
  logic hist_select_end_valid;
  job_end_t hist_select_end;
  logic hist_fe_idle;

  shr_topp_hist u_hist (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .lanes_hist_beat_valid      (lanes_hist_beat_valid),
      .lanes_hist_beat            (lanes_hist_beat),
      .hist_select_total_valid    (hist_select_total_valid),
      .hist_select_total          (hist_select_total),
      .select_hist_target_valid   (select_hist_target_valid),
      .select_hist_target         (select_hist_target),
      .hist_select_nucleus_valid  (hist_select_nucleus_valid),
      .hist_select_nucleus        (hist_select_nucleus),
      .hist_buffer_bin_ready_valid(hist_buffer_bin_ready_valid),
      .hist_buffer_bin_ready_job  (hist_buffer_bin_ready_job),
      .hist_stream_cut_valid      (hist_stream_cut_valid),
      .hist_stream_cut_job        (hist_stream_cut_job),
      .hist_stream_skip_valid     (hist_stream_skip_valid),
      .hist_stream_skip_job       (hist_stream_skip_job),
      .hist_select_end_valid      (hist_select_end_valid),
      .hist_select_end            (hist_select_end),
      .hist_fe_idle               (hist_fe_idle)
  );

  // COUNTS
  shr_random rng;
  hist_scenario scenario;
  string test_name;
  int seed;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int cycles = 0;
  int beats_sent = 0;
  int gap_percent = 0;  // chance of an idle cycle before a beat
  bit abort = 1'b0;  // a reset is due: the running job stops where it stands
  int reset_after = 0;  // beats before each reset, 0 for none
  int resets = 0;
  int mix = 200;  // random jobs after the directed ones, and in each scenario after a reset
  bit scenario_running = 1'b0;

  function automatic void fail(string message);
    failed++;
    if (reported < 30) $error("%s: %s", test_name, message);
    reported++;
  endfunction

  always @(posedge clk) cycles++;

  // Flops with an asynchronous reset take it on the first edge when the
  // reset is low from time zero, so outputs are checked from the second.
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  // +TRACE_FROM=N +TRACE_TO=M prints the unit's ports edge by edge
  int trace_from = -1;
  int trace_to = -1;
  always @(posedge clk) begin
    if (cycles >= trace_from && cycles <= trace_to)
      $display(
          "%0d: beat %0d marker %0d job %0d pass %0d first %0d last %0d keyed %04h | total %0d | target %0d | bin-ready %0d skip %0d cut %0d nucleus %0d end %0d | idle %0d",
          cycles,
          lanes_hist_beat_valid,
          lanes_hist_beat.end_marker,
          lanes_hist_beat.job,
          lanes_hist_beat.pass,
          lanes_hist_beat.first,
          lanes_hist_beat.last,
          lanes_hist_beat.keyed,
          hist_select_total_valid,
          select_hist_target_valid,
          hist_buffer_bin_ready_valid,
          hist_stream_skip_valid,
          hist_stream_cut_valid,
          hist_select_nucleus_valid,
          hist_select_end_valid,
          hist_fe_idle
      );
  end

  // STREAM CONTENT
  // What the run covered, which the closing checks require.
  bit [BINS-1:0] coarse_stops;
  bit [BINS-1:0] fine_stops;
  int profile_jobs[string];
  int skips = 0;
  int fine_misses = 0;
  int cuts_coarse = 0;
  int cuts_fine = 0;

  // EVENT MONITOR
  hist_event events[$];
  job_end_t ends_expected[$];
  string ends_notes[$];

  function automatic hist_event make_event(event_kind_e kind, job_t job);
    hist_event item;
    item = new();
    item.kind = kind;
    item.job = job;
    item.cycle = cycles;
    return item;
  endfunction

  function automatic string end_text(job_end_t value);
    return $sformatf(
        "job %0d status %02h pass %0d ran %0d skipped %0d argmax %0d max %08h",
        value.job,
        value.status,
        value.pass,
        value.ran,
        value.skipped,
        value.argmax,
        value.max
    );
  endfunction

  always @(posedge clk) begin
    hist_event item;
    if (rst_n) begin
      if ($isunknown(
              {
                hist_select_total_valid,
                hist_select_nucleus_valid,
                hist_buffer_bin_ready_valid,
                hist_stream_cut_valid,
                hist_stream_skip_valid,
                hist_select_end_valid,
                hist_fe_idle
              }
          ))
        fail("unknown valid or idle output");
      if (hist_select_total_valid === 1'b1) begin
        item = make_event(EVENT_TOTAL, hist_select_total.job);
        item.total = hist_select_total.total;
        events.push_back(item);
      end
      if (hist_stream_skip_valid === 1'b1)
        events.push_back(make_event(EVENT_SKIP, hist_stream_skip_job));
      if (hist_buffer_bin_ready_valid === 1'b1)
        events.push_back(make_event(EVENT_BIN_READY, hist_buffer_bin_ready_job));
      if (hist_select_nucleus_valid === 1'b1) begin
        item = make_event(EVENT_NUCLEUS, hist_select_nucleus.job);
        item.nucleus = hist_select_nucleus;
        events.push_back(item);
      end
      if (hist_stream_cut_valid === 1'b1)
        events.push_back(make_event(EVENT_CUT, hist_stream_cut_job));
      if (hist_select_end_valid === 1'b1) begin
        if (ends_expected.size() == 0)
          fail({"end past the expected stream: ", end_text(hist_select_end)});
        else begin
          if (hist_select_end === ends_expected[0]) passed++;
          else
            fail($sformatf(
                 "end (%s): got %s, expected %s",
                 ends_notes[0],
                 end_text(
                     hist_select_end
                 ),
                 end_text(
                     ends_expected[0]
                 )
                 ));
          void'(ends_expected.pop_front());
          void'(ends_notes.pop_front());
        end
      end
    end else if (reset_edges > 0) begin
      if ({hist_select_total_valid, hist_select_nucleus_valid, hist_buffer_bin_ready_valid,
           hist_stream_cut_valid, hist_stream_skip_valid, hist_select_end_valid} !== '0)
        fail("an output valid is not low in reset");
    end
  end

  // DRIVERS
  // Between transfers the payloads carry garbage, which the unit must ignore.
  function automatic lane_beat_t garbage_beat();
    lane_beat_t value;
    value = '0;
    for (int word = 0; word < $bits(lane_beat_t) / 64 + 1; word++)
    value = (value << 64) | lane_beat_t'(rng.next());
    return value;
  endfunction

  // One clocked process drives both inputs, each from its own queue, so that
  // every input changes once an edge. The job tasks stay at most two items
  // ahead of the lanes port, and an idle cycle is an item of its own.
  typedef struct {
    bit idle;
    lane_beat_t beat;
  } drive_slot_t;

  drive_slot_t beat_slots[$];
  target_t target_slots[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      lanes_hist_beat_valid <= 1'b0;
      select_hist_target_valid <= 1'b0;
    end else begin
      if (beat_slots.size() > 0 && !beat_slots[0].idle) begin
        lanes_hist_beat <= beat_slots[0].beat;
        lanes_hist_beat_valid <= 1'b1;
      end else begin
        lanes_hist_beat <= garbage_beat();
        lanes_hist_beat_valid <= 1'b0;
      end
      if (beat_slots.size() > 0) void'(beat_slots.pop_front());
      if (target_slots.size() > 0) begin
        select_hist_target <= target_slots.pop_front();
        select_hist_target_valid <= 1'b1;
      end else begin
        select_hist_target <= target_t'(rng.next());
        select_hist_target_valid <= 1'b0;
      end
    end
  end

  task automatic push_slot(bit idle, lane_beat_t item);
    while (beat_slots.size() >= 2 && !abort) @(posedge clk);
    if (!abort) beat_slots.push_back('{idle: idle, beat: item});
  endtask

  task automatic drive_item(lane_beat_t item);
    if (gap_percent > 0) while (rng.chance(gap_percent)) push_slot(1'b1, '0);
    push_slot(1'b0, item);
  endtask

  task automatic drive_target(job_t job, longint unsigned target);
    target_slots.push_back('{job: job, target: sum_t'(target)});
  endtask

  task automatic send_level(hist_job job, pass_e pass);
    hist_beat beats[$];
    lane_beat_t item;
    int failing;
    int count;
    if (pass == PASS_COARSE) beats = job.coarse;
    else beats = job.fine;
    failing = hist_job::first_fail(beats);
    count   = failing < 0 ? beats.size() : failing + 1 + job.trailing;
    if (count > beats.size()) count = beats.size();
    for (int index = 0; index < count && !abort; index++) begin
      item = garbage_beat();
      item.end_marker = 1'b0;
      item.job = job.tag;
      item.pass = pass;
      item.beat = beat_t'(index);
      item.first = index == 0;
      item.last = index == beats.size() - 1;
      item.error = beats[index].error;
      item.resp = beats[index].resp;
      item.changed = beats[index].changed;
      item.keyed = beats[index].keyed;
      for (int lane = 0; lane < LANES; lane++) begin
        item.key[lane] = beats[index].key[lane];
        item.weight[lane] = weight_t'(beats[index].weight[lane]);
      end
      drive_item(item);
      beats_sent++;
    end
  endtask

  task automatic send_marker(hist_job job);
    lane_beat_t item;
    item = garbage_beat();
    item.end_marker = 1'b1;
    item.job = job.tag;
    item.job_end = job.marker;
    ends_expected.push_back(job.end_expected);
    ends_notes.push_back($sformatf("%s job %0d", job.profile, job.tag));
    drive_item(item);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) begin
      if (abort) return;
      @(posedge clk);
    end
  endtask

  task automatic wait_event(output hist_event got);
    int start;
    start = cycles;
    while (events.size() == 0 && cycles - start < EVENT_TIMEOUT && !abort) @(posedge clk);
    got = events.size() > 0 ? events.pop_front() : null;
  endtask

  // ONE JOB
  // The testbench stands in for the buffer, the lanes and the selector: pass 3
  // follows the bin-ready event, the target follows Z, and the end marker
  // follows the job's last event. After a failing beat up to six more beats
  // that were already past the buffer arrive.
  task automatic run_job(hist_job job);
    hist_event expected[$];
    hist_event got;
    string model_error;
    if (profile_jobs.exists(job.profile)) profile_jobs[job.profile]++;
    else profile_jobs[job.profile] = 1;

    if (job.kind == JOB_MARKER) begin
      send_marker(job);
      return;
    end

    job.model_total();
    job.model_result(model_error);
    if (model_error != "")
      fail($sformatf("model of %s job %0d: %s", job.profile, job.tag, model_error));
    job.expected_events(expected);
    if (job.skip) skips++;
    if (job.nucleus_sent && !job.skip) fine_stops[job.nucleus.key_limit[BIN_W-1:0]] = 1'b1;
    if (job.bin_ready || job.skip) coarse_stops[job.b1] = 1'b1;
    if (job.cut && job.bin_ready) cuts_fine++;
    else if (job.cut) cuts_coarse++;
    if (job.cut && job.bin_ready && job.fine_fail < 0) fine_misses++;

    send_level(job, PASS_COARSE);
    foreach (expected[index]) begin
      if (abort) return;
      wait_event(got);
      if (abort) return;
      if (got == null) begin
        fail($sformatf(
             "%s job %0d: no event within %0d cycles, expected %s",
             job.profile,
             job.tag,
             EVENT_TIMEOUT,
             expected[index].text()
             ));
        break;
      end
      if (!got.same(expected[index])) begin
        fail($sformatf(
             "%s job %0d: got %s at cycle %0d, expected %s",
             job.profile,
             job.tag,
             got.text(),
             got.cycle,
             expected[index].text()
             ));
        break;
      end
      passed++;
      if (expected[index].kind == EVENT_TOTAL) begin
        if (job.early_marker == 1) send_marker(job);
        wait_cycles(rng.chance(30) ? 0 : rng.range(1, 30));
        if (abort) return;
        drive_target(job.tag, job.target);
        if (job.early_marker == 2) begin
          wait_cycles(rng.range(1, 40));
          if (abort) return;
          send_marker(job);
        end
      end
      if (expected[index].kind == EVENT_BIN_READY) begin
        wait_cycles(rng.chance(30) ? 0 : rng.range(1, 20));
        send_level(job, PASS_FINE);
        if (job.early_marker == 3 && !abort) send_marker(job);
      end
    end
    if (abort || job.early_marker != 0) return;
    wait_cycles(rng.chance(30) ? 0 : rng.range(1, 20));
    if (!abort) send_marker(job);
  endtask

  task automatic run_scenario();
    foreach (scenario.jobs[index]) begin
      if (abort || cycles >= WATCHDOG_CYCLES) return;
      gap_percent = index % 5 == 4 ? 40 : index % 5 == 2 ? 10 : 0;
      if (index > 0) wait_cycles(rng.chance(40) ? 0 : rng.range(1, 10));
      run_job(scenario.jobs[index]);
    end
  endtask

  task automatic wait_drained();
    int start;
    start = cycles;
    while ((ends_expected.size() > 0 || events.size() > 0) && cycles - start < EVENT_TIMEOUT)
      @(posedge clk);
    repeat (IDLE_CYCLES) @(posedge clk);
  endtask

  // SCENARIOS
  // The directed part: scans stopping at every coarse and fine bin, skips in
  // the first and last bins, same-bin updates, misses, failures first, in the
  // middle and last of each pass, lone and early end markers, then a random
  // mix, with the widest sums last.
  task automatic build_main();
    scenario.add_random();
    scenario.add_same_bin();
    scenario.add_same_bin();
    for (int bin = 0; bin < BINS; bin++) begin
      scenario.add_stop(bin, (bin * 37 + 5) % FINE_BINS);
      if (bin % 8 == 0) scenario.add_marker_only();
    end
    scenario.add_stop(0, 0);
    scenario.add_stop(BINS - 1, FINE_BINS - 1);
    scenario.add_skip(0);
    scenario.add_skip(BINS - 1);
    for (int count = 0; count < 8; count++) begin
      scenario.add_skip(scenario.rng.below(BINS));
      scenario.add_moved(scenario.rng.below(BINS), 1'b1);
      scenario.add_moved(scenario.rng.below(BINS), 1'b0);
      scenario.add_fail(1'b0, count % 3);
      scenario.add_random();
      scenario.add_fail(1'b1, count % 3);
      scenario.add_zero();
      scenario.add_foreign();
    end
    repeat (4) scenario.add_marker_only();
    repeat (12) scenario.add_early_marker();
    scenario.add_mix(mix);
    scenario.add_widest();
    scenario.add_random(1);
  endtask

  // The scenario starts while reset is still low, and its first beat is
  // placed on the port as reset ends, so the unit sees it on its first edge.
  task automatic release_with_traffic();
    @(negedge clk);
    run_scenario_thread();
    #1;
    rst_n = 1'b1;
    if (beat_slots.size() > 0 && !beat_slots[0].idle) begin
      lanes_hist_beat = beat_slots[0].beat;
      lanes_hist_beat_valid = 1'b1;
      void'(beat_slots.pop_front());
    end
  endtask

  // RESETS IN TRAFFIC
  // Each reset comes in a different state of the unit: beats of a level
  // arriving, a scan reading its bins, Z sent and the target awaited, an end
  // marker or nucleus on its way out. The unit is then reset with every input
  // low, and the next scenario's first beat waits for the first edge out of
  // reset.
  localparam int RESET_STATES = 4;
  localparam int RESET_WAIT_MAX = 20000;
  localparam string RESET_STATE_NAMES[RESET_STATES] = '{
      "beats arriving",
      "scan reading",
      "target awaited",
      "end marker or nucleus out"
  };

  function automatic bit reset_state_seen(int state);
    case (state)
      0: return lanes_hist_beat_valid === 1'b1;
      1: return u_hist.scan_read_valid === 1'b1;
      2: return hist_select_total_valid === 1'b1;
      default: return hist_select_end_valid === 1'b1 || hist_select_nucleus_valid === 1'b1;
    endcase
  endfunction

  task automatic reset_in_traffic(int round);
    int start;
    int state;
    state = round % RESET_STATES;
    start = cycles;
    while (scenario_running && !reset_state_seen(
        state
    ) && cycles - start < RESET_WAIT_MAX)
      @(posedge clk);
    if (!scenario_running) begin
      fail($sformatf("the scenario ended before reset %0d", round));
      return;
    end
    if (!reset_state_seen(state))
      fail($sformatf(
           "reset %0d: the unit never reached the state %s", round, RESET_STATE_NAMES[state]));
    abort = 1'b1;
    @(negedge clk);
    $display("reset %0d with %s, after %0d beats, at cycle %0d", round, RESET_STATE_NAMES[state],
             beats_sent, cycles);
    rst_n = 1'b0;
    lanes_hist_beat_valid = 1'b0;
    select_hist_target_valid = 1'b0;
    while (scenario_running) @(posedge clk);
    repeat (4) @(posedge clk);
    beat_slots.delete();
    target_slots.delete();
    events.delete();
    ends_expected.delete();
    ends_notes.delete();
    abort = 1'b0;
    scenario = new(longint'(seed) + 64'd1000 * longint'(round + 1));
    scenario.add_random(rng.range(1, 6));
    scenario.add_mix(mix);
  endtask

  task automatic run_scenario_thread();
    scenario_running = 1'b1;
    fork
      begin
        run_scenario();
        scenario_running = 1'b0;
      end
    join_none
  endtask

  // A register file word that is not zero after reset shows that the bins
  // start from garbage in a random-start run.
  function automatic int garbage_words();
    int words = 0;
    for (int word = 0; word < BINS; word++)
    if (u_hist.g_lane[0].u_lane.u_bins.g_file_macros.g_column[0].u_macro.memory[word] !== '0)
      words++;
    return words;
  endfunction

  initial begin
    bit require_bins;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("NAME=%s", test_name)) test_name = "test-topp-hist";
    if (!$value$plusargs("MIX=%d", mix)) mix = 200;
    if (!$value$plusargs("RESET_AFTER=%d", reset_after)) reset_after = 0;
    if (reset_after > 0) resets = RESET_STATES;
    require_bins = $test$plusargs("ALL_BINS");
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    rng = new(longint'(seed) + 64'd7);
    scenario = new(longint'(seed));
    if (require_bins) build_main();
    else begin
      scenario.add_random();
      scenario.add_mix(mix);
    end

    lanes_hist_beat_valid = 1'b0;
    lanes_hist_beat = garbage_beat();
    select_hist_target_valid = 1'b0;
    select_hist_target = '0;
    repeat (5) @(posedge clk);
    $display("lane 0 register file: %0d of %0d words not zero after reset", garbage_words(), BINS);
    for (int round = 0; round < resets; round++) begin
      int start_beats;
      release_with_traffic();
      start_beats = beats_sent;
      while (scenario_running && beats_sent - start_beats < reset_after) @(posedge clk);
      reset_in_traffic(round);
    end
    release_with_traffic();
    while (scenario_running) @(posedge clk);
    wait_drained();

    if (ends_expected.size() != 0)
      fail($sformatf(
           "%0d end markers not forwarded, the first %s", ends_expected.size(), ends_notes[0]));
    while (events.size() > 0) fail({"event past the expected stream: ", events.pop_front().text()});
    if (hist_fe_idle !== 1'b1) fail("not idle at the end");
    else passed++;
    if (cycles >= WATCHDOG_CYCLES) fail("watchdog: the run did not finish");
    if (require_bins) begin
      if (coarse_stops != '1)
        fail($sformatf("coarse scans stopped at %0d of %0d bins", $countones(coarse_stops), BINS));
      if (fine_stops != '1)
        fail($sformatf("fine scans stopped at %0d of %0d bins", $countones(fine_stops), BINS));
      if (skips == 0 || fine_misses == 0 || cuts_coarse == 0 || cuts_fine == 0)
        fail("the stream lacks a skip, a fine miss or a cut in pass 2 or 3");
    end
    foreach (profile_jobs[profile]) $display("%s: %0d jobs", profile, profile_jobs[profile]);
    $display(
        "%0d beats in %0d cycles: %0d skips, %0d fine misses, %0d cuts in pass 2, %0d in pass 3",
        beats_sent, cycles, skips, fine_misses, cuts_coarse, cuts_fine);
    $display("scans stopped at %0d coarse and %0d fine bins", $countones(coarse_stops),
             $countones(fine_stops));
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
