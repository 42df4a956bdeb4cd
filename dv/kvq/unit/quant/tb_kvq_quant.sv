// Testbench of the quantizer unit: complete halves and drain data in, headers and beats out.
module tb_kvq_quant;

  import shr_kvq_pkg::*;
  import shr_kvq_model_pkg::*;
  import shr_kvq_stim_pkg::*;
  import tb_kvq_quant_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int IDLE_CYCLES = 20;  // after the last beat, for the idle flag

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic buffer_quant_half_valid;
  logic quant_buffer_half_ready;
  half_ready_t buffer_quant_half;
  logic quant_buffer_read_valid;
  slot_t quant_buffer_read_slot;
  word_t quant_buffer_read_word;
  logic buffer_quant_read_valid;
  data_t buffer_quant_read_data;
  logic quant_reader_free;
  logic quant_writer_header_valid;
  logic writer_quant_header_ready;
  write_header_t quant_writer_header;
  logic quant_writer_beat_valid;
  logic writer_quant_beat_ready;
  data_t quant_writer_beat;
  logic quant_fe_idle;

  shr_kvq_quant u_quant (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .buffer_quant_half_valid  (buffer_quant_half_valid),
      .quant_buffer_half_ready  (quant_buffer_half_ready),
      .buffer_quant_half        (buffer_quant_half),
      .quant_buffer_read_valid  (quant_buffer_read_valid),
      .quant_buffer_read_slot   (quant_buffer_read_slot),
      .quant_buffer_read_word   (quant_buffer_read_word),
      .buffer_quant_read_valid  (buffer_quant_read_valid),
      .buffer_quant_read_data   (buffer_quant_read_data),
      .quant_reader_free        (quant_reader_free),
      .quant_writer_header_valid(quant_writer_header_valid),
      .writer_quant_header_ready(writer_quant_header_ready),
      .quant_writer_header      (quant_writer_header),
      .quant_writer_beat_valid  (quant_writer_beat_valid),
      .writer_quant_beat_ready  (writer_quant_beat_ready),
      .quant_writer_beat        (quant_writer_beat),
      .quant_fe_idle            (quant_fe_idle)
  );

  // SCENARIO AND COUNTS
  quant_scenario scenario;
  shr_kvq_random rng;
  string test_name;
  int seed;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int offered = 0;  // items taken by the unit
  int halves_offered = 0;  // halves among them; end markers hold no slot
  int halves_total = 0;
  int freed = 0;
  int headers_seen = 0;
  int beats_seen = 0;
  int cycles = 0;
  int header_stall = 0;  // percent of cycles with ready low
  int beat_stall = 0;
  int stall_scale = 100;  // percent of each phase's stall rates, +STALL_SCALE
  int gap = 0;
  bit running = 1'b0;
  int slot_item[HALF_SLOTS];
  bit slot_held[HALF_SLOTS];

  function automatic void fail(string message);
    failed++;
    if (reported < 30) $error("%s: %s", test_name, message);
    reported++;
  endfunction

  function automatic void fail_always(string message);
    failed++;
    $error("%s: %s", test_name, message);
  endfunction

  // BUFFER SIDE
  // The item at the head is offered once its own delay has passed, in the cycle
  // of the previous transfer at the earliest. A half also waits for its slot to
  // be free again; an end marker holds no slot and carries the next half's slot.
  function automatic bit is_marker(int index);
    return scenario.items[index].half.entry.kind == HALF_END;
  endfunction

  function automatic int count_halves();
    int halves = 0;
    foreach (scenario.items[index]) if (!is_marker(index)) halves++;
    return halves;
  endfunction

  function automatic bit can_offer(int index);
    return running && index < scenario.items.size() &&
        (is_marker(index) ||
         (halves_offered < freed + HALF_SLOTS && !slot_held[halves_offered%HALF_SLOTS]));
  endfunction

  task automatic offer(int index);
    half_ready_t half;
    half = scenario.items[index].half;
    half.slot = slot_t'(halves_offered % HALF_SLOTS);
    if (!is_marker(index)) slot_item[halves_offered%HALF_SLOTS] = index;
    buffer_quant_half <= half;
    buffer_quant_half_valid <= 1'b1;
  endtask

  // Drain reads return BUFFER_READ_LATENCY edges after the request, with the
  // word the slot held at the request.
  logic  read_pipe_valid[BUFFER_READ_LATENCY];
  data_t read_pipe_data [BUFFER_READ_LATENCY];

  assign buffer_quant_read_valid = read_pipe_valid[BUFFER_READ_LATENCY-1];
  assign buffer_quant_read_data  = read_pipe_data[BUFFER_READ_LATENCY-1];

  task automatic buffer_edge();
    if (quant_buffer_read_valid === 1'b1 && !slot_held[quant_buffer_read_slot])
      fail($sformatf("drain read of slot %0d, which the unit does not hold", quant_buffer_read_slot
           ));
    for (int stage = BUFFER_READ_LATENCY - 1; stage > 0; stage--) begin
      read_pipe_valid[stage] <= read_pipe_valid[stage-1];
      read_pipe_data[stage]  <= read_pipe_data[stage-1];
    end
    read_pipe_valid[0] <= quant_buffer_read_valid === 1'b1;
    read_pipe_data[0]  <= 'x;
    if (quant_buffer_read_valid === 1'b1)
      read_pipe_data[0] <= scenario.items[slot_item[quant_buffer_read_slot]].words[quant_buffer_read_word];

    // Frees come in ring order, one for each half and none for an end marker
    if (running && quant_reader_free === 1'b1) begin
      if (freed >= halves_offered) fail("slot freed with no slot held");
      else begin
        slot_held[freed%HALF_SLOTS] = 1'b0;
        freed++;
      end
    end

    if (buffer_quant_half_valid && quant_buffer_half_ready) begin
      if (!is_marker(offered)) begin
        slot_held[buffer_quant_half.slot] = 1'b1;
        halves_offered++;
      end
      offered++;
      buffer_quant_half_valid <= 1'b0;
      gap = offered < scenario.items.size() ? scenario.items[offered].delay : 0;
    end
    if (!buffer_quant_half_valid || quant_buffer_half_ready) begin
      if (gap > 0) gap--;
      else if (can_offer(offered)) offer(offered);
    end
  endtask

  // WRITER SIDE
  function automatic string header_text(write_header_t header);
    return $sformatf(
        "kind %0d job %0d page %0d last %0d frame %010h nonfinite %0d status %02h",
        header.kind,
        header.job,
        header.page,
        header.last_page,
        header.dst_frame,
        header.nonfinite,
        header.status
    );
  endfunction

  task automatic check_header(write_header_t got);
    write_header_t expected;
    bit same;
    if (headers_seen >= scenario.headers.size()) begin
      fail($sformatf("header past the expected stream: %s", header_text(got)));
      return;
    end
    expected = scenario.headers[headers_seen];
    same = got.kind == expected.kind && got.job == expected.job;
    case (expected.kind)
      WHDR_END: same &= got.page == expected.page && got.status == expected.status;
      WHDR_TRAILER:
      same &= got.page == expected.page && got.last_page == expected.last_page &&
          got.dst_frame == expected.dst_frame && got.nonfinite == expected.nonfinite;
      default:
      same &= got.page == expected.page && got.last_page == expected.last_page &&
          got.dst_frame == expected.dst_frame;
    endcase
    if (same) passed++;
    else
      fail($sformatf(
           "header %0d (%s): got %s, expected %s",
           headers_seen,
           scenario.header_notes[headers_seen],
           header_text(
               got
           ),
           header_text(
               expected
           )
           ));
    headers_seen++;
  endtask

  task automatic check_beat(data_t got);
    quant_beat expected;
    int token;
    int channel;
    string detail;
    if (beats_seen >= scenario.beats.size()) begin
      fail("beat past the expected stream");
      return;
    end
    expected = scenario.beats[beats_seen];
    if (got === expected.data) passed++;
    else begin
      detail = "";
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        if (got[8*byte_index+:8] !== expected.data[8*byte_index+:8]) begin
          if (expected.item != null) begin
            token = expected.index / 2;
            channel = 64 * (expected.index % 2) + byte_index;
            detail = $sformatf(
                "token %0d channel %0d: input %04h, max magnitude %04h, format %0d, tokens %0d, profile %s: code %02h, expected %02h",
                token,
                channel,
                expected.item.words[4*token+channel/32][16*(channel%32)+:16],
                expected.item.half.max_magnitude,
                expected.item.half.entry.format,
                expected.item.half.entry.tokens,
                expected.item.profile,
                got[8*byte_index+:8],
                expected.data[8*byte_index+:8]
            );
          end else
            detail = $sformatf(
                "byte %0d: %02h, expected %02h",
                byte_index,
                got[8*byte_index+:8],
                expected.data[8*byte_index+:8]
            );
          break;
        end
      end
      if (beats_seen > 0 && got === scenario.beats[beats_seen-1].data)
        detail = {detail, "; the beat repeats the previous one"};
      if (beats_seen + 1 < scenario.beats.size() && got === scenario.beats[beats_seen+1].data)
        detail = {detail, "; the beat is the next one"};
      fail($sformatf("beat %0d (%s) first wrong at %s", beats_seen, expected.what, detail));
    end
    beats_seen++;
  endtask

  // Valid stays high with a steady payload until the transfer
  logic header_waiting;
  write_header_t header_held;
  logic beat_waiting;
  data_t beat_held;

  task automatic writer_edge();
    begin
      if ($isunknown(
              {
                quant_writer_header_valid,
                quant_writer_beat_valid,
                quant_buffer_read_valid,
                quant_reader_free,
                quant_buffer_half_ready
              }
          ))
        fail("unknown valid, ready or free");
      if (header_waiting && (quant_writer_header_valid !== 1'b1 ||
                             quant_writer_header !== header_held))
        fail("header valid dropped or payload changed before the transfer");
      if (beat_waiting && (quant_writer_beat_valid !== 1'b1 || quant_writer_beat !== beat_held))
        fail("beat valid dropped or payload changed before the transfer");
      if (quant_writer_header_valid === 1'b1 && writer_quant_header_ready)
        check_header(quant_writer_header);
      if (quant_writer_beat_valid === 1'b1 && writer_quant_beat_ready)
        check_beat(quant_writer_beat);
      header_waiting <= quant_writer_header_valid === 1'b1 && !writer_quant_header_ready;
      header_held <= quant_writer_header;
      beat_waiting <= quant_writer_beat_valid === 1'b1 && !writer_quant_beat_ready;
      beat_held <= quant_writer_beat;
      writer_quant_header_ready <= rng.below(100) >= header_stall * stall_scale / 100;
      writer_quant_beat_ready <= rng.below(100) >= beat_stall * stall_scale / 100;
    end
  endtask

  // IDLE FLAG
  // High only with no slot held and every header and beat of the items taken
  // sent.
  task automatic idle_edge();
    if (running && quant_fe_idle === 1'b1 && offered > 0) begin
      if (freed != halves_offered || headers_seen < scenario.items[offered-1].headers_after ||
          beats_seen < scenario.items[offered-1].beats_after)
        fail($sformatf(
             "idle with work: %0d items taken, %0d freed, %0d of %0d headers, %0d of %0d beats",
             offered,
             freed,
             headers_seen,
             scenario.items[offered-1].headers_after,
             beats_seen,
             scenario.items[offered-1].beats_after
             ));
    end
  endtask

  // One edge of the unit's surroundings, in a fixed order: the idle flag
  // against the counts before the edge, then the buffer and the writer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_quant_half_valid <= 1'b0;
      buffer_quant_half <= '0;
      foreach (read_pipe_valid[stage]) read_pipe_valid[stage] <= 1'b0;
      writer_quant_header_ready <= 1'b0;
      writer_quant_beat_ready <= 1'b0;
      header_waiting <= 1'b0;
      beat_waiting <= 1'b0;
    end else begin
      idle_edge();
      buffer_edge();
      writer_edge();
    end
  end

  // TEST
  task automatic wait_drained(int limit);
    int start;
    start = cycles;
    while ((freed < halves_total || headers_seen < scenario.headers.size() ||
            beats_seen < scenario.beats.size()) && cycles - start < limit)
      @(posedge clk);
  endtask

  always @(posedge clk) cycles++;

  // +TRACE_FROM=N +TRACE_TO=M prints the unit's handshakes edge by edge
  int trace_from = -1;
  int trace_to = -1;
  always @(posedge clk) begin
    if (cycles >= trace_from && cycles <= trace_to)
      $display(
          "%0d: half %0d/%0d slot %0d | read %0d slot %0d word %0d | back %0d %08h | free %0d | header %0d/%0d kind %0d | beat %0d/%0d %08h | idle %0d",
          cycles,
          buffer_quant_half_valid,
          quant_buffer_half_ready,
          buffer_quant_half.slot,
          quant_buffer_read_valid,
          quant_buffer_read_slot,
          quant_buffer_read_word,
          buffer_quant_read_valid,
          buffer_quant_read_data[31:0],
          quant_reader_free,
          quant_writer_header_valid,
          writer_quant_header_ready,
          quant_writer_header.kind,
          quant_writer_beat_valid,
          writer_quant_beat_ready,
          quant_writer_beat[31:0],
          quant_fe_idle
      );
  end

  // TEST STEPS
  task automatic build_scenario(longint unsigned scenario_seed, int jobs);
    int mode;
    scenario = new(scenario_seed);
    for (int job = 0; job < jobs; job++) begin
      scenario.stall_percent = (job / 20) % 4 == 3 ? 50 : 0;
      mode = scenario.rng.below(10);
      scenario.add_job(mode < 6 ? 0 : mode - 5);
    end
    halves_total = count_halves();
  endtask

  // Reset ends between edges, with the first half already offered, so that the
  // unit sees an access on its first edge out of reset.
  task automatic release_reset();
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    if (can_offer(0)) offer(0);
  endtask

  // Phases of backpressure: none, light, heavy, beats only, light. Halves
  // arrive late in every fourth group of jobs.
  task automatic run_phases(int stop_beats);
    for (int phase = 0; phase < scenario.items.size() / 100 + 1; phase++) begin
      case (phase % 5)
        0: begin
          header_stall = 0;
          beat_stall   = 0;
        end
        1: begin
          header_stall = 20;
          beat_stall   = 30;
        end
        2: begin
          header_stall = 70;
          beat_stall   = 80;
        end
        // headers taken at once while beats wait
        3: begin
          header_stall = 0;
          beat_stall   = 90;
        end
        default: begin
          header_stall = 10;
          beat_stall   = 10;
        end
      endcase
      while (offered < scenario.items.size() && offered < 100 * (phase + 1) &&
             beats_seen < stop_beats && cycles < WATCHDOG_CYCLES)
      @(posedge clk);
      if (beats_seen >= stop_beats) break;
    end
  endtask

  // Reset in mid-traffic: every output low while it is held, then a new
  // scenario from an empty ring.
  bit checking_reset = 1'b0;

  always @(posedge clk) begin
    if (checking_reset && !rst_n &&
        ({quant_writer_header_valid, quant_writer_beat_valid, quant_buffer_read_valid,
          quant_reader_free, quant_buffer_half_ready} !== '0))
      fail("an output valid, ready or free is not low in reset");
  end

  task automatic reset_in_traffic(int jobs);
    repeat (rng.below(8)) @(posedge clk);
    @(negedge clk);
    $display("reset after %0d of %0d items with %0d slots held, %0d beats, at cycle %0d", offered,
             scenario.items.size(), halves_offered - freed, beats_seen, cycles);
    rst_n = 1'b0;
    running = 1'b0;
    checking_reset = 1'b1;
    repeat (4) @(posedge clk);
    offered = 0;
    halves_offered = 0;
    freed = 0;
    headers_seen = 0;
    beats_seen = 0;
    gap = 0;
    foreach (slot_held[slot]) slot_held[slot] = 1'b0;
    build_scenario(longint'(seed) + 64'd1000, jobs);
    release_reset();
  endtask

  initial begin
    int jobs;
    int reset_after;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("NAME=%s", test_name)) test_name = "test-kvq-quant";
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 160;
    if (!$value$plusargs("RESET_AFTER=%d", reset_after)) reset_after = 0;
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("STALL_SCALE=%d", stall_scale));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    rng = new(longint'(seed) + 64'd7);
    foreach (slot_held[slot]) slot_held[slot] = 1'b0;
    build_scenario(longint'(seed), jobs);

    repeat (5) @(posedge clk);
    release_reset();
    if (reset_after > 0) begin
      run_phases(reset_after);
      reset_in_traffic(jobs / 2);
    end
    run_phases(1 << 30);
    stall_scale  = 0;
    header_stall = 0;
    beat_stall   = 0;
    wait_drained(WATCHDOG_CYCLES);
    repeat (IDLE_CYCLES) @(posedge clk);

    if (freed != halves_total || headers_seen != scenario.headers.size() ||
        beats_seen != scenario.beats.size())
      fail_always($sformatf(
                  "stopped after %0d cycles: %0d of %0d items taken, %0d freed, %0d of %0d headers, %0d of %0d beats",
                  cycles,
                  offered,
                  scenario.items.size(),
                  freed,
                  headers_seen,
                  scenario.headers.size(),
                  beats_seen,
                  scenario.beats.size()
                  ));
    if (quant_fe_idle !== 1'b1) fail_always("not idle at the end");
    else passed++;
    if (scenario.missing() != "") fail_always({"the stream lacks", scenario.missing()});
    $display("%0d jobs, %0d items, %0d headers, %0d beats in %0d cycles", scenario.jobs,
             scenario.items.size(), scenario.headers.size(), scenario.beats.size(), cycles);
    $display("written halves: %0d E4M3, %0d E5M2, %0d masked; %0d failed halves",
             scenario.format_written[0], scenario.format_written[1], scenario.masked_written,
             scenario.failed_halves);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
