// Cover points of the quantizer's test plan: covergroups, each with a hit count per bin.

class shr_kvq_coverage;

  localparam int EVENT_COUNT = 28;
  localparam int INPUT_GOAL = 2;

  // COVERGROUPS
  covergroup job_cg with function sample (kvq_format_class_e format, kvq_input_e input_class);
    format_cp: coverpoint format;
    input_cp: coverpoint input_class;
    format_input_cx: cross format_cp, input_cp;
  endgroup

  covergroup tokens_cg with function sample (int tokens);
    tokens_cp: coverpoint tokens {bins tokens[] = {[1 : 16]};}
  endgroup

  covergroup error_cg with function sample (
      kvq_error_e kind, kvq_response_e response, kvq_position_e position
  );
    kind_cp: coverpoint kind;
    response_cp: coverpoint response;
    position_cp: coverpoint position;
    kind_response_cx: cross kind_cp, response_cp;
    kind_position_cx: cross kind_cp, position_cp;
  endgroup

  covergroup slot_cg with function sample (int slot);
    slot_cp: coverpoint slot {bins slots[] = {[0 : 7]};}
  endgroup

  // Reads outstanding on IDs 64 and 65 at the port, and jobs seen in flight,
  // each sampled as it rises.
  covergroup outstanding_cg with function sample (int kind, int level);
    kind_cp: coverpoint kind {bins kinds[] = {[0 : 2]};}
    level_cp: coverpoint level {bins levels[] = {[1 : 8]};}
    kind_level_cx: cross kind_cp, level_cp;
  endgroup

  covergroup event_cg with function sample (int index);
    event_cp: coverpoint index {bins events[] = {[0 : EVENT_COUNT - 1]};}
  endgroup

  // HIT COUNTS
  string event_names[$];
  int event_index[string];
  shr_cover_bins event_bins;
  shr_cover_bins input_bins;
  shr_cover_bins tokens_bins;
  shr_cover_bins error_bins;
  shr_cover_bins position_bins;
  shr_cover_bins slot_bins;
  shr_cover_bins outstanding_bins;
  string outstanding_kinds[3] = '{"descriptor", "table", "jobs"};

  function new();
    kvq_format_class_e format;
    kvq_input_e input_class;
    kvq_error_e kind;
    kvq_response_e response;
    kvq_position_e position;

    job_cg = new();
    tokens_cg = new();
    error_cg = new();
    slot_cg = new();
    event_cg = new();
    outstanding_cg = new();

    event_names = '{
        "bad_opcode",
        "bad_format",
        "bad_pages",
        "bad_tokens",
        "bad_align",
        "bad_address",
        "src_address_fault",
        "dst_address_fault",
        "address_fault_wrap",
        "descriptor_read",
        "descriptor_read_error",
        "completion_slverr",
        "completion_decerr",
        "read_slverr",
        "read_decerr",
        "nonfinite_record",
        "nonfinite_failed_job",
        "irq_flag",
        "job_boundary_reads",
        "half_slot_wrap",
        "r_beats_interleaved",
        "r_bursts_reordered",
        "w_ahead_of_aw",
        "four_jobs_in_flight",
        "doorbell_during_completion",
        "reset_mid_traffic",
        "shared_destination_frame",
        "tag_reused_at_once"
    };
    if (event_names.size() != EVENT_COUNT)
      $error("%0d event points, meant %0d", event_names.size(), EVENT_COUNT);
    event_bins = new("kvq_event");
    foreach (event_names[i]) begin
      event_bins.add(event_names[i], 1);
      event_index[event_names[i]] = i;
    end

    input_bins = new("kvq_input");
    format = format.first();
    repeat (format.num()) begin
      input_class = input_class.first();
      repeat (input_class.num()) begin
        input_bins.add(input_name(format, input_class), INPUT_GOAL);
        input_class = input_class.next();
      end
      format = format.next();
    end

    tokens_bins = new("kvq_tokens");
    for (int tokens = 1; tokens <= 16; tokens++)
      tokens_bins.add($sformatf("tokens_%0d", tokens), 1);

    error_bins = new("kvq_error");
    position_bins = new("kvq_error_position");
    kind = kind.first();
    repeat (kind.num()) begin
      response = response.first();
      repeat (response.num()) begin
        error_bins.add(error_name(kind, response), 1);
        response = response.next();
      end
      position = position.first();
      repeat (position.num()) begin
        position_bins.add(position_name(kind, position), 1);
        position = position.next();
      end
      kind = kind.next();
    end

    slot_bins = new("kvq_slot");
    for (int slot = 0; slot < 8; slot++) slot_bins.add($sformatf("slot_%0d", slot), 4);

    outstanding_bins = new("kvq_outstanding");
    foreach (outstanding_kinds[kind]) begin
      for (int level = 1; level <= 8; level++)
      outstanding_bins.add($sformatf("%s_%0d", outstanding_kinds[kind], level), 1);
    end
  endfunction

  // BIN NAMES
  static function string input_name(kvq_format_class_e format, kvq_input_e input_class);
    return $sformatf("%s.%s", format.name(), input_class.name());
  endfunction

  static function string error_name(kvq_error_e kind, kvq_response_e response);
    return $sformatf("%s.%s", kind.name(), response.name());
  endfunction

  static function string position_name(kvq_error_e kind, kvq_position_e position);
    return $sformatf("%s.%s", kind.name(), position.name());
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

  function void sample_slot(int slot);
    slot_cg.sample(slot);
    slot_bins.hit($sformatf("slot_%0d", slot));
  endfunction

  // Descriptor reads, table reads or jobs in flight reaching a level.
  function void sample_outstanding(string kind, int level);
    foreach (outstanding_kinds[index]) begin
      if (outstanding_kinds[index] != kind) continue;
      if (level > 8) return;
      outstanding_cg.sample(index, level);
      outstanding_bins.hit($sformatf("%s_%0d", kind, level));
    end
  endfunction

  function void sample_input(bit e5m2, kvq_input_e input_class);
    kvq_format_class_e format;
    format = e5m2 ? FORMAT_E5M2 : FORMAT_E4M3;
    job_cg.sample(format, input_class);
    input_bins.hit(input_name(format, input_class));
  endfunction

  function void sample_tokens(int tokens);
    tokens_cg.sample(tokens);
    tokens_bins.hit($sformatf("tokens_%0d", tokens));
  endfunction

  function void sample_error(kvq_error_e kind, bit decerr, kvq_position_e position);
    kvq_response_e response;
    response = decerr ? RESPONSE_DECERR : RESPONSE_SLVERR;
    error_cg.sample(kind, response, position);
    error_bins.hit(error_name(kind, response));
    position_bins.hit(position_name(kind, position));
  endfunction

  // Points a job covers once its record is answered OKAY.
  function void sample_job(shr_kvq_job job);
    logic [7:0] status;
    kvq_error_e kind;
    kvq_position_e position;
    status = job.expect_.status;
    if (job.desc.irq) hit("irq_flag");
    if (job.expect_.nonfinite) hit(status == 8'h00 ? "nonfinite_record" : "nonfinite_failed_job");
    if (status inside {[8'h01 : 8'h06]}) hit(event_names[status-1]);
    if (status == 8'h08) begin
      hit(job.item.fault == FAULT_DST_ADDRESS ? "dst_address_fault" : "src_address_fault");
    end
    if (status inside {[8'h11 : 8'h14], [8'h21 : 8'h24], [8'h31 : 8'h33], [8'h41 : 8'h43]}) begin
      case (status)
        8'h11, 8'h21: kind = ERROR_SRC_TABLE;
        8'h12, 8'h22: kind = ERROR_DST_TABLE;
        8'h13, 8'h23: kind = ERROR_READ_KEY;
        8'h14, 8'h24: kind = ERROR_READ_VALUE;
        8'h31, 8'h41: kind = ERROR_WRITE_KEY;
        8'h32, 8'h42: kind = ERROR_WRITE_VALUE;
        default: kind = ERROR_WRITE_TRAILER;
      endcase
      // a table fault's position is that of its beat in the table
      if (kind inside {ERROR_SRC_TABLE, ERROR_DST_TABLE}) begin
        if (job.expect_.pages == 0) position = POSITION_FIRST;
        else if (job.expect_.pages / 16 == (job.expect_.page_count - 1) / 16)
          position = POSITION_LAST;
        else position = POSITION_MIDDLE;
      end else if (job.expect_.pages == 0) position = POSITION_FIRST;
      else if (job.expect_.pages + 1 == job.expect_.page_count) position = POSITION_LAST;
      else position = POSITION_MIDDLE;
      sample_error(kind, status[7:4] inside {4'h2, 4'h4}, position);
    end
    if (status == 8'h00) begin
      sample_tokens(int'(job.desc.last_tokens));
      foreach (job.input_classes[input_class]) sample_input(job.desc.format[0], input_class);
    end
  endfunction

  function void report(string test_name);
    $display("%s: cover points", test_name);
    event_bins.report();
    input_bins.report();
    tokens_bins.report();
    error_bins.report();
    position_bins.report();
    slot_bins.report();
    outstanding_bins.report();
  endfunction

endclass
