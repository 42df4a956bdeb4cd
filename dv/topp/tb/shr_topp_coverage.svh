// Cover points of the sampler's test plan: covergroups, each with a hit count per bin.

class shr_topp_coverage;

  localparam int EVENT_COUNT = 16;

  // COVERGROUPS
  covergroup status_cg with function sample (int status_index, int pass);
    status_cp: coverpoint status_index {bins statuses[] = {[0 : 11]};}
    pass_cp: coverpoint pass {bins passes[] = {[0 : 4]};}
    status_pass_cx: cross status_cp, pass_cp;
  endgroup

  covergroup job_cg with function sample (topp_profile_e profile, int length_class);
    profile_cp: coverpoint profile;
    length_cp: coverpoint length_class {bins lengths[] = {[0 : 6]};}
  endgroup

  covergroup event_cg with function sample (int index);
    event_cp: coverpoint index {bins events[] = {[0 : EVENT_COUNT - 1]};}
  endgroup

  covergroup kind_cg with function sample (int kind_index);
    kind_cp: coverpoint kind_index {bins kinds[] = {[0 : 1]};}
  endgroup

  // HIT COUNTS
  string event_names[$];
  int event_index[string];
  string status_names[12] = '{
      "ok",
      "bad_opcode",
      "bad_length",
      "bad_scale",
      "bad_top_p",
      "bad_align",
      "bad_address",
      "nonfinite",
      "no_finite",
      "changed",
      "read_slverr",
      "read_decerr"
  };
  string kind_names[2] = '{"top_p", "greedy"};
  string length_names[7] = '{
      "one",
      "below_16",
      "sixteen",
      "partial_beat",
      "whole_beats",
      "above_4096",
      "largest"
  };
  shr_cover_bins event_bins;
  shr_cover_bins status_bins;
  shr_cover_bins failure_bins;
  shr_cover_bins profile_bins;
  shr_cover_bins length_bins;
  shr_cover_bins kind_bins;

  function new();
    topp_profile_e profile;
    status_cg = new();
    job_cg = new();
    event_cg = new();
    kind_cg = new();

    event_names = '{
        "descriptor_read",
        "descriptor_read_error",
        "completion_slverr",
        "completion_decerr",
        "read_slverr",
        "read_decerr",
        "irq_flag",
        "skip",
        "skip_sweep_cut",
        "sample_sweep_cut",
        "job_boundary_reads",
        "r_beats_interleaved",
        "four_jobs_in_flight",
        "reset_mid_traffic",
        "greedy_fields_out_of_range",
        "row_at_address_limit"
    };
    if (event_names.size() != EVENT_COUNT)
      $error("%0d event points, meant %0d", event_names.size(), EVENT_COUNT);
    event_bins = new("topp_event");
    foreach (event_names[i]) begin
      event_bins.add(event_names[i], 1);
      event_index[event_names[i]] = i;
    end

    status_bins = new("topp_status");
    foreach (status_names[i]) status_bins.add(status_names[i], 1);

    // failures that end a job in a pass, by the pass
    failure_bins = new("topp_failure_pass");
    for (int pass = 1; pass <= 4; pass++) begin
      failure_bins.add($sformatf("read_error_%0d", pass), 1);
      if (pass >= 2) failure_bins.add($sformatf("changed_%0d", pass), 1);
    end

    profile_bins = new("topp_profile");
    profile = profile.first();
    repeat (profile.num()) begin
      profile_bins.add(profile.name(), 1);
      profile = profile.next();
    end

    length_bins = new("topp_length");
    foreach (length_names[i]) length_bins.add(length_names[i], 1);

    kind_bins = new("topp_kind");
    foreach (kind_names[i]) kind_bins.add(kind_names[i], 1);
  endfunction

  // SAMPLES
  function void hit(string name);
    if (!event_index.exists(name)) begin
      $error("no cover point named %s", name);
      return;
    end
    event_bins.hit(name);
    event_cg.sample(event_index[name]);
  endfunction

  static function int status_index(logic [7:0] status);
    case (status)
      TOPP_OK: return 0;
      TOPP_BAD_OPCODE: return 1;
      TOPP_BAD_LENGTH: return 2;
      TOPP_BAD_SCALE: return 3;
      TOPP_BAD_TOP_P: return 4;
      TOPP_BAD_ALIGN: return 5;
      TOPP_BAD_ADDRESS: return 6;
      TOPP_NONFINITE: return 7;
      TOPP_NO_FINITE: return 8;
      TOPP_CHANGED: return 9;
      TOPP_READ_SLVERR: return 10;
      TOPP_READ_DECERR: return 11;
      default: return -1;
    endcase
  endfunction

  static function int length_class(int length);
    if (length == 1) return 0;
    if (length < 16) return 1;
    if (length == 16) return 2;
    if (length == TOPP_V_MAX) return 6;
    if (length > 4096) return 5;
    if (length % 16 != 0) return 3;
    return 4;
  endfunction

  // Points a job covers once its record is answered OKAY.
  function void sample_job(shr_topp_job job);
    int index;
    topp_record_t expect_;
    expect_ = job.expect_;
    index   = status_index(expect_.status);
    if (job.desc.irq) hit("irq_flag");
    if (job.greedy() && expect_.status == TOPP_OK &&
        (job.desc.top_p == 0 || job.desc.top_p > 17'd65536 || job.desc.scale[31] ||
         job.desc.scale[30:23] == 8'd0 || job.desc.scale[30:23] == 8'hff))
      hit("greedy_fields_out_of_range");
    if (job.has_row && job.desc.row == job.row_addr &&
        64'(job.desc.row) + 4 * 64'(job.desc.length) == TOPP_ADDR_LIMIT && expect_.status == TOPP_OK)
      hit("row_at_address_limit");
    if (index >= 0) begin
      status_cg.sample(index, int'(expect_.pass));
      status_bins.hit(status_names[index]);
    end
    if (expect_.status inside {TOPP_READ_SLVERR, TOPP_READ_DECERR} && expect_.pass != 0)
      failure_bins.hit($sformatf("read_error_%0d", expect_.pass));
    if (expect_.status == TOPP_CHANGED && expect_.pass >= 2)
      failure_bins.hit($sformatf("changed_%0d", expect_.pass));
    if (expect_.status == TOPP_OK && expect_.skipped) hit("skip");
    if (expect_.status == TOPP_OK && job.item != null) begin
      job_cg.sample(job.item.profile, length_class(job.length()));
      profile_bins.hit(job.item.profile.name());
    end
    if (expect_.status == TOPP_OK) begin
      length_bins.hit(length_names[length_class(job.length())]);
      kind_cg.sample(int'(job.greedy()));
      kind_bins.hit(kind_names[int'(job.greedy())]);
    end
  endfunction

  function void report(string test_name);
    $display("%s: cover points", test_name);
    event_bins.report();
    status_bins.report();
    failure_bins.report();
    profile_bins.report();
    length_bins.report();
    kind_bins.report();
  endfunction

endclass
