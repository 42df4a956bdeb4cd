// Cover points of the test plan: covergroups, each with a hit count per bin.

// An append followed from its block-table line to its summary write.
class shr_append_watch;
  shr_ref_job job;
  longint unsigned table_cycle;  // last block-table beat
  longint unsigned summary_done_cycle;  // summary write answered
  bit held;
endclass

class shr_coverage;

  // EVENT POINTS
  // Counted by name from the monitors, the scoreboard and the environment.
  localparam int EVENT_COUNT = 38;
  string event_names[$];

  // CLASSES OF THE CROSSED POINTS
  typedef enum int {
    TOPK_ONE,
    TOPK_MID,
    TOPK_MAX
  } topk_class_e;

  typedef enum int {
    LENGTH_FULL,
    LENGTH_SCORED,
    LENGTH_LONG
  } length_class_e;

  typedef enum int {
    RESP_SLVERR,
    RESP_DECERR
  } error_kind_e;

  typedef enum int {
    PHASE_PASS1,
    PHASE_PASS2,
    PHASE_APPEND,
    PHASE_WRITE
  } error_phase_e;

  typedef enum int {
    PROFILE_NONE,
    PROFILE_STALLS,
    PROFILE_INTERLEAVED,
    PROFILE_AW_HOLD
  } profile_e;

  typedef enum int {
    STREAM_DESCRIPTOR,
    STREAM_PASS1,
    STREAM_PASS2,
    STREAM_APPEND,
    STREAM_DATA_WRITE,
    STREAM_COMPLETION
  } stream_e;

  localparam int LONG_PAGES = 1024;  // contexts of 16,384 tokens and more
  localparam int TRAFFIC_GOAL = 8;
  localparam int APPEND_GOAL = 2;

  // COVERGROUPS
  covergroup attend_cg with function sample (int heads, topk_class_e topk, length_class_e length);
    heads_cp: coverpoint heads {bins heads[] = {[1 : 4]};}
    topk_cp: coverpoint topk;
    length_cp: coverpoint length;
    shape_cx: cross heads_cp, topk_cp, length_cp;
  endgroup

  covergroup last_page_cg with function sample (int tokens);
    tokens_cp: coverpoint tokens {bins tokens[] = {[1 : 16]};}
  endgroup

  covergroup error_cg with function sample (error_kind_e kind, error_phase_e phase);
    kind_cp: coverpoint kind;
    phase_cp: coverpoint phase;
    kind_phase_cx: cross kind_cp, phase_cp;
  endgroup

  covergroup append_cg with function sample (bit slot_zero, bit held);
    slot_zero_cp: coverpoint slot_zero;
    held_cp: coverpoint held;
    slot_held_cx: cross slot_zero_cp, held_cp;
  endgroup

  covergroup traffic_cg with function sample (profile_e profile, stream_e stream);
    profile_cp: coverpoint profile;
    stream_cp: coverpoint stream;
    profile_stream_cx: cross profile_cp, stream_cp;
  endgroup

  covergroup event_cg with function sample (int index);
    event_cp: coverpoint index {bins events[] = {[0 : EVENT_COUNT - 1]};}
  endgroup

  // HIT COUNTS
  int hits[string];
  int event_index[string];
  shr_cover_bins event_bins;
  shr_cover_bins attend_bins;
  shr_cover_bins last_page_bins;
  shr_cover_bins error_bins;
  shr_cover_bins append_bins;
  shr_cover_bins traffic_bins;

  shr_axi_memory memory;  // for the backpressure profile
  shr_append_watch appends[$];

  function new();
    topk_class_e topk;
    length_class_e length;
    error_kind_e kind;
    error_phase_e phase;
    profile_e profile;
    stream_e stream;

    attend_cg = new();
    last_page_cg = new();
    error_cg = new();
    append_cg = new();
    traffic_cg = new();
    event_cg = new();

    event_names = '{
        "attend_pass1",
        "attend_full_select",
        "heads_1",
        "heads_2",
        "heads_3",
        "heads_4",
        "topk_1",
        "topk_256",
        "last_page_one_token",
        "last_page_full",
        "page_list",
        "irq_flag",
        "nan_score",
        "tie_at_selection_edge",
        "negative_query",
        "selected_pages_on_new_lines",
        "append_slot_0",
        "append_slot_nonzero",
        "append_then_read_same_frame",
        "validation_error",
        "read_error_pass1",
        "read_error_pass2",
        "read_error_append",
        "address_fault",
        "write_error_output",
        "write_error_page_list",
        "read_slverr",
        "read_decerr",
        "r_beats_interleaved",
        "r_bursts_reordered",
        "rready_low",
        "ar_stalled",
        "w_stalled",
        "aw_stalled",
        "w_ahead_of_aw",
        "jobs_overlapping",
        "doorbell_during_completion",
        "reset_mid_traffic"
    };
    if (event_names.size() != EVENT_COUNT)
      $error("%0d event points, meant %0d", event_names.size(), EVENT_COUNT);
    event_bins = new("event");
    foreach (event_names[i]) begin
      event_bins.add(event_names[i], 1);
      event_index[event_names[i]] = i;
      hits[event_names[i]] = 0;
    end

    attend_bins = new("attend");
    for (int heads = 1; heads <= 4; heads++) begin
      topk = topk.first();
      repeat (topk.num()) begin
        length = length.first();
        repeat (length.num()) begin
          attend_bins.add(attend_name(heads, topk, length), 1);
          length = length.next();
        end
        topk = topk.next();
      end
    end

    last_page_bins = new("last_page");
    for (int tokens = 1; tokens <= 16; tokens++)
      last_page_bins.add($sformatf("tokens_%0d", tokens), 1);

    error_bins = new("error");
    kind = kind.first();
    repeat (kind.num()) begin
      phase = phase.first();
      repeat (phase.num()) begin
        error_bins.add(error_name(kind, phase), 1);
        phase = phase.next();
      end
      kind = kind.next();
    end

    append_bins = new("append");
    for (int slot_zero = 1; slot_zero >= 0; slot_zero--) begin
      for (int held = 1; held >= 0; held--) begin
        append_bins.add(append_name(slot_zero, held), APPEND_GOAL);
      end
    end

    traffic_bins = new("traffic");
    profile = profile.first();
    repeat (profile.num()) begin
      stream = stream.first();
      repeat (stream.num()) begin
        traffic_bins.add(traffic_name(profile, stream), TRAFFIC_GOAL);
        stream = stream.next();
      end
      profile = profile.next();
    end
  endfunction

  // BIN NAMES
  static function string attend_name(int heads, topk_class_e topk, length_class_e length);
    return $sformatf("heads_%0d.%s.%s", heads, topk.name(), length.name());
  endfunction

  static function string error_name(error_kind_e kind, error_phase_e phase);
    return $sformatf("%s.%s", kind.name(), phase.name());
  endfunction

  // The other simulator pads a choice between two string literals to the
  // longer one, so each name is set in a string first.
  static function string append_name(bit slot_zero, bit held);
    string slot;
    string hold;
    slot = "SLOT_NONZERO";
    hold = "NOT_HELD";
    if (slot_zero) slot = "SLOT_ZERO";
    if (held) hold = "HELD";
    return {slot, ".", hold};
  endfunction

  static function string traffic_name(profile_e profile, stream_e stream);
    return $sformatf("%s.%s", profile.name(), stream.name());
  endfunction

  // EVENTS
  function void hit(string name);
    if (!event_index.exists(name)) begin
      $error("no cover point named %s", name);
      return;
    end
    hits[name]++;
    event_bins.hit(name);
    event_cg.sample(event_index[name]);
  endfunction

  // JOBS
  // Points a job covers, from the model's view of it.
  function void sample_job(shr_ref_job job);
    shr_descriptor d;
    d = job.descriptor;
    sample_status(job.status);
    if (job.status inside {[8'h01 : 8'h06]}) hit("validation_error");
    if (job.status == 8'h08) hit("address_fault");
    if (read_phase(job.status) == PHASE_PASS1) hit("read_error_pass1");
    if (read_phase(job.status) == PHASE_PASS2) hit("read_error_pass2");
    if (read_phase(job.status) == PHASE_APPEND) hit("read_error_append");
    if (job.status inside {[8'h10 : 8'h1f]}) hit("read_slverr");
    if (job.status inside {[8'h20 : 8'h2f]}) hit("read_decerr");
    if (job.status inside {8'h31, 8'h41}) hit("write_error_output");
    if (job.status inside {8'h33, 8'h43}) hit("write_error_page_list");
    if (d.irq) hit("irq_flag");
    if (d.opcode == 4'd2 && job.status == 8'h00) begin
      hit(d.append_slot == 0 ? "append_slot_0" : "append_slot_nonzero");
      watch_append(job);
    end
    if (!job.is_attend() || job.status inside {[8'h01 : 8'h06]}) return;
    hit(job.full_select ? "attend_full_select" : "attend_pass1");
    hit($sformatf("heads_%0d", d.heads));
    if (d.topk == 1) hit("topk_1");
    if (d.topk == 256) hit("topk_256");
    if (d.page_list) hit("page_list");
    if (job.negative_query_channels == 128 * int'(d.heads)) hit("negative_query");
    if (job.last_tokens == 1) hit("last_page_one_token");
    if (job.last_tokens == 16) hit("last_page_full");
    foreach (job.scores[page]) begin
      if (shr_ref_fp::kind_of(job.scores[page]) == shr_ref_fp::KIND_NAN) begin
        hit("nan_score");
        break;
      end
    end
    sample_shape(job);
    sample_selection(job);
  endfunction

  // Heads, k and length of an attend that passes validation.
  function void sample_shape(shr_ref_job job);
    topk_class_e topk;
    length_class_e length;
    int heads;
    heads = int'(job.descriptor.heads);
    if (job.descriptor.topk == 1) topk = TOPK_ONE;
    else if (job.descriptor.topk == 256) topk = TOPK_MAX;
    else topk = TOPK_MID;
    if (job.full_select) length = LENGTH_FULL;
    else if (job.pages >= LONG_PAGES) length = LENGTH_LONG;
    else length = LENGTH_SCORED;
    attend_cg.sample(heads, topk, length);
    attend_bins.hit(attend_name(heads, topk, length));
    last_page_cg.sample(job.last_tokens);
    last_page_bins.hit($sformatf("tokens_%0d", job.last_tokens));
  endfunction

  // Phase of a read error by its class, per the status codes.
  static function error_phase_e read_phase(logic [7:0] status);
    if (!(status inside {[8'h10 : 8'h2f]})) return PHASE_WRITE;
    case (status[3:0])
      4'd1, 4'd4, 4'd5: return PHASE_PASS1;
      4'd2, 4'd6, 4'd7: return PHASE_PASS2;
      4'd3, 4'd8, 4'd9: return PHASE_APPEND;
      default: return PHASE_WRITE;
    endcase
  endfunction

  function void sample_status(logic [7:0] status);
    error_kind_e  kind;
    error_phase_e phase;
    if (!(status inside {[8'h10 : 8'h4f]})) return;
    kind  = status[7:4] inside {4'h1, 4'h3} ? RESP_SLVERR : RESP_DECERR;
    phase = read_phase(status);
    if (status inside {[8'h10 : 8'h2f]} && phase == PHASE_WRITE) return;
    error_cg.sample(kind, phase);
    error_bins.hit(error_name(kind, phase));
  endfunction

  function void sample_selection(shr_ref_job job);
    logic [31:0] weakest;
    int weakest_page;
    int lines;
    int previous_line;
    if (job.full_select || job.selected.size() < 6) return;

    // a page left out with the same score as the weakest selected one
    weakest_page = job.selected[1];
    foreach (job.selected[i]) begin
      int page;
      page = job.selected[i];
      if (page == 0 || page >= job.pages - 4) continue;
      if (shr_ref_fp::ranks_above(job.scores[weakest_page], weakest_page, job.scores[page], page))
        weakest_page = page;
    end
    weakest = job.scores[weakest_page];
    foreach (job.scores[page]) begin
      if (job.scores[page] == weakest && page > weakest_page) begin
        hit("tie_at_selection_edge");
        break;
      end
    end

    // every scanned page on a block-table line of its own
    lines = 0;
    previous_line = -1;
    foreach (job.selected[i]) begin
      if (job.selected[i] / 16 != previous_line) lines++;
      previous_line = job.selected[i] / 16;
    end
    if (lines >= job.selected.size() - 4) hit("selected_pages_on_new_lines");
  endfunction

  // APPENDS
  // One sample per append that succeeds: its slot, and whether its summary
  // write held back the summary read of a later append to the same frame. The
  // later append was held when it had its block-table line before that write
  // was answered, since its summary read came after the answer.
  function void watch_append(shr_ref_job job);
    shr_append_watch watch;
    watch = new();
    watch.job = job;
    appends.push_back(watch);
  endfunction

  function shr_append_watch find_append(shr_ref_job job);
    foreach (appends[i]) if (appends[i].job == job) return appends[i];
    return null;
  endfunction

  function void observe_beat(shr_ref_job job, int cls, longint unsigned cycle);
    shr_append_watch watch;
    if (cls != SHR_CLASS_BT_APPEND) return;
    watch = find_append(job);
    if (watch != null) watch.table_cycle = cycle;
  endfunction

  function void observe_write_done(shr_ref_job job, int point, longint unsigned cycle);
    shr_append_watch watch;
    if (point != SHR_WRITE_SUMMARY) return;
    watch = find_append(job);
    if (watch != null) watch.summary_done_cycle = cycle;
  endfunction

  function void observe_append_summary(shr_ref_job job);
    shr_append_watch reader;
    shr_append_watch writer;
    reader = find_append(job);
    if (reader == null) return;
    foreach (appends[i]) begin
      if (appends[i] == reader) break;
      if (appends[i].job.summary_addr == job.summary_addr) writer = appends[i];
    end
    if (writer == null || reader.table_cycle == 0) return;
    if (writer.summary_done_cycle > reader.table_cycle) writer.held = 1;
  endfunction

  // Samples every append watched so far; called at a reset and at the end.
  function void close_appends();
    foreach (appends[i]) sample_append(appends[i].job.descriptor.append_slot == 0, appends[i].held);
    appends.delete();
  endfunction

  function void sample_append(bit slot_zero, bit held);
    append_cg.sample(slot_zero, held);
    append_bins.hit(append_name(slot_zero, held));
  endfunction

  // TRAFFIC
  // One sample per burst, under the memory's backpressure at that time.
  function profile_e profile();
    if (memory == null) return PROFILE_NONE;
    if (memory.aw_hold_percent > 0) return PROFILE_AW_HOLD;
    if (memory.interleave) return PROFILE_INTERLEAVED;
    if (memory.backpressure) return PROFILE_STALLS;
    return PROFILE_NONE;
  endfunction

  function void sample_read(shr_ref_job job, int cls);
    stream_e stream;
    if (cls == SHR_CLASS_APPEND_SUMMARY) observe_append_summary(job);
    case (cls)
      SHR_CLASS_DESC: stream = STREAM_DESCRIPTOR;
      SHR_CLASS_BT_PASS1, SHR_CLASS_QUERY, SHR_CLASS_SUMMARY: stream = STREAM_PASS1;
      SHR_CLASS_BT_PASS2, SHR_CLASS_KEY, SHR_CLASS_VALUE: stream = STREAM_PASS2;
      SHR_CLASS_BT_APPEND, SHR_CLASS_APPEND_KEY, SHR_CLASS_APPEND_SUMMARY: stream = STREAM_APPEND;
      default: return;
    endcase
    sample_traffic(stream);
  endfunction

  function void sample_write(int point);
    sample_traffic(point == SHR_WRITE_COMPLETION ? STREAM_COMPLETION : STREAM_DATA_WRITE);
  endfunction

  function void sample_traffic(stream_e stream);
    profile_e current;
    current = profile();
    traffic_cg.sample(current, stream);
    traffic_bins.hit(traffic_name(current, stream));
  endfunction

  // Every bin's hits and goal, one line each, for the check over the suite.
  function void report(string test_name);
    close_appends();
    $display("%s: cover points", test_name);
    event_bins.report();
    attend_bins.report();
    last_page_bins.report();
    error_bins.report();
    append_bins.report();
    traffic_bins.report();
  endfunction

endclass
