// Ring items and expected write stream for the quantizer unit's testbench.
package tb_kvq_quant_pkg;

  import shr_kvq_pkg::*;
  import shr_kvq_model_pkg::*;
  import shr_kvq_stim_pkg::*;

  localparam int PROFILES = 12;
  localparam string PROFILE_NAMES[PROFILES] = '{
      "random",
      "wide",
      "special",
      "subnormal",
      "nonfinite",
      "ties",
      "underflow",
      "largest",
      "tiny",
      "edge60",
      "edge61",
      "negative"
  };

  // ONE SLOT OF THE RING
  class quant_item;
    half_ready_t half;
    data_t words[HALF_WORDS];
    string profile;
    int delay;  // idle cycles before it is offered
    int headers_after;  // expected headers up to and including this item
    int beats_after;
  endclass

  // ONE EXPECTED BEAT
  class quant_beat;
    data_t data;
    string what;
    quant_item item;  // the half of a code beat, null for a trailer beat
    int index;  // beat of the half
  endclass

  // SCENARIO
  // Items in ring order and the header and beat streams the model expects
  // from them, job by job.
  class quant_scenario;
    shr_kvq_random rng;
    quant_item items[$];
    write_header_t headers[$];
    string header_notes[$];
    quant_beat beats[$];
    int jobs;
    int next_tag;
    int stall_percent;  // of cycles an item waits before it is offered

    // content of the stream, which the test requires
    int profile_written[PROFILES];
    int format_written[2];
    int masked_written;
    int failed_halves;
    int mode_jobs[5];

    // job state
    bit failed;
    status_t fail_status;
    page_t fail_page;
    shr_kvq_codes_t key_codes;
    int key_scale;
    bit key_nonfinite;

    function new(longint unsigned seed);
      rng = new(seed);
      jobs = 0;
      next_tag = 0;
      stall_percent = 0;
    endfunction

    function addr_t random_addr(int align);
      return addr_t'(rng.next()) & ~addr_t'(align - 1);
    endfunction

    function quant_item new_item(half_kind_e kind, job_t job, shr_kvq_format_e format, int page,
                                 int pages, int tokens, addr_t dst_frame);
      quant_item item;
      item = new();
      item.half = '0;
      item.half.entry.kind = kind;
      item.half.entry.job = job;
      item.half.entry.format = format_e'(format);
      item.half.entry.page = page_t'(page);
      item.half.entry.last_page = page == pages - 1;
      item.half.entry.tokens = tokens_t'(tokens);
      item.half.entry.src_addr = random_addr(512);
      item.half.entry.dst_frame = dst_frame;
      item.delay = rng.chance(stall_percent) ? rng.range(1, 40) : 0;
      foreach (item.words[word]) item.words[word] = {8{rng.next()}};
      return item;
    endfunction

    function void push_header(write_kind_e kind, quant_item item, string note);
      write_header_t header;
      header = '0;
      header.kind = kind;
      header.job = item.half.entry.job;
      header.page = item.half.entry.page;
      header.last_page = item.half.entry.last_page;
      header.dst_frame = item.half.entry.dst_frame;
      headers.push_back(header);
      header_notes.push_back(note);
    endfunction

    function void push_beat(data_t data, string what, quant_item item, int index);
      quant_beat beat;
      beat = new();
      beat.data = data;
      beat.what = what;
      beat.item = item;
      beat.index = index;
      beats.push_back(beat);
    endfunction

    function void close_item(quant_item item);
      item.headers_after = headers.size();
      item.beats_after   = beats.size();
      items.push_back(item);
    endfunction

    // A half of page `page`. A failing half carries its status; after the first
    // failure of a job no half of it is written.
    function void add_half(half_kind_e kind, job_t job, shr_kvq_format_e format, int page,
                           int pages, int tokens, addr_t dst_frame, status_t error_status);
      quant_item item;
      shr_kvq_half_t values;
      shr_kvq_codes_t codes;
      shr_kvq_line_t code_lines[32];
      shr_kvq_line_t trailer[5];
      logic [7:0] minimum[128];
      logic [7:0] maximum[128];
      int scale;
      bit nonfinite;
      int profile;
      string what;

      item = new_item(kind, job, format, page, pages, tokens, dst_frame);
      profile = rng.below(PROFILES);
      item.profile = PROFILE_NAMES[profile];
      shr_kvq_values::fill(rng, item.profile, format, tokens, values);
      foreach (item.words[word]) begin
        for (int lane = 0; lane < LANES; lane++)
        item.words[word][16*lane+:16] = values[word/4][LANES*(word%4)+lane];
      end
      item.half.max_magnitude = shr_kvq_ref_model::max_magnitude(values, tokens);
      item.half.error = error_status != STATUS_OK;
      item.half.status = error_status;
      what =
          $sformatf("job %0d (tag %0d) page %0d %s", jobs, job, page, kind == HALF_KEY ? "K" : "V");

      if (!failed && item.half.error) begin
        failed = 1'b1;
        fail_status = error_status;
        fail_page = page_t'(page);
      end
      if (item.half.error) failed_halves++;
      if (failed) begin
        close_item(item);
        return;
      end
      profile_written[profile]++;
      format_written[format]++;
      if (tokens < TOKENS) masked_written++;

      shr_kvq_ref_model::quantize_half(values, tokens, format, codes, scale, nonfinite);
      shr_kvq_ref_model::code_beats(codes, code_lines);
      push_header(kind == HALF_KEY ? WHDR_KEY : WHDR_VALUE, item, what);
      for (int beat = 0; beat < CODE_HALF_BEATS; beat++)
      push_beat(code_lines[beat], $sformatf("%s beat %0d", what, beat), item, beat);

      if (kind == HALF_KEY) begin
        key_codes = codes;
        key_scale = scale;
        key_nonfinite = nonfinite;
      end else begin
        shr_kvq_ref_model::key_summary(key_codes, tokens, format, minimum, maximum);
        shr_kvq_ref_model::trailer_beats(minimum, maximum, key_scale, scale, tokens, format,
                                         trailer);
        push_header(WHDR_TRAILER, item, $sformatf("job %0d page %0d trailer", jobs, page));
        headers[$].nonfinite = key_nonfinite || nonfinite;
        for (int beat = 0; beat < TRAILER_BEATS; beat++)
        push_beat(trailer[beat], $sformatf("job %0d page %0d trailer beat %0d", jobs, page, beat),
                  null, beat);
      end
      close_item(item);
    endfunction

    function void add_end(job_t job, shr_kvq_format_e format, int page, status_t status);
      quant_item item;
      item = new_item(HALF_END, job, format, page, page + 1, 16, random_addr(512));
      item.half.entry.status = status;
      item.profile = "end";
      if (!failed && status != STATUS_OK) begin
        failed = 1'b1;
        fail_status = status;
        fail_page = page_t'(page);
      end
      push_header(WHDR_END, item, $sformatf("job %0d end", jobs));
      headers[$].status = failed ? fail_status : STATUS_OK;
      headers[$].page   = failed ? fail_page : page_t'(page);
      close_item(item);
    endfunction

    // One job: clean, a failing half, an end marker with a status, a
    // validation failure, or a failing half followed by a failing end marker.
    function void add_job(int mode);
      job_t job;
      shr_kvq_format_e format;
      int pages;
      int last_tokens;
      int fail;
      int extra;
      int issued;
      bit fail_value;
      status_t status;
      addr_t frames[$];
      status_t end_codes[5] = '{8'h11, 8'h12, 8'h21, 8'h22, 8'h08};

      job = job_t'(next_tag);
      next_tag = (next_tag + 1) % JOBS;
      format = shr_kvq_format_e'(rng.below(2));
      pages = rng.range(1, 4);
      last_tokens = rng.chance(50) ? rng.range(1, 16) : 16;
      fail = rng.below(pages);
      fail_value = rng.chance(50);
      failed = 1'b0;
      for (int page = 0; page < pages; page++) frames.push_back(random_addr(512));
      mode_jobs[mode]++;

      case (mode)
        1, 4: begin
          // halves issued past the failing one before the stop took effect
          extra  = rng.range(0, 4);
          issued = 2 * fail + 1 + fail_value + extra;
          if (issued > 2 * pages) issued = 2 * pages;
          for (int half = 0; half < issued; half++) begin
            int page;
            page   = half / 2;
            status = STATUS_OK;
            if (half == 2 * fail + fail_value)
              status = status_t'((rng.chance(50) ? 8'h20 : 8'h10) + (fail_value ? 4 : 3));
            else if (half > 2 * fail + fail_value && rng.chance(20))
              status = status_t'(8'h10 + (half % 2 ? 4 : 3));
            add_half(half % 2 ? HALF_VALUE : HALF_KEY, job, format, page, pages,
                     page == pages - 1 ? last_tokens : 16, frames[page], status);
          end
          if (mode == 1) add_end(job, format, rng.range(0, pages), STATUS_OK);
          else add_end(job, format, (issued + 1) / 2, end_codes[rng.below(5)]);
        end
        2: begin
          for (int page = 0; page < fail; page++) begin
            add_half(HALF_KEY, job, format, page, pages, 16, frames[page], STATUS_OK);
            add_half(HALF_VALUE, job, format, page, pages, 16, frames[page], STATUS_OK);
          end
          add_end(job, format, fail, end_codes[rng.below(5)]);
        end
        3: add_end(job, format, 0, status_t'(rng.range(1, 6)));
        default: begin
          for (int page = 0; page < pages; page++) begin
            add_half(HALF_KEY, job, format, page, pages, page == pages - 1 ? last_tokens : 16,
                     frames[page], STATUS_OK);
            add_half(HALF_VALUE, job, format, page, pages, page == pages - 1 ? last_tokens : 16,
                     frames[page], STATUS_OK);
          end
          add_end(job, format, pages, STATUS_OK);
        end
      endcase
      jobs++;
    endfunction

    // What the stream lacks of the content it must hold, empty when complete.
    function string missing();
      string text;
      text = "";
      foreach (profile_written[profile])
      if (profile_written[profile] == 0) text = {text, " ", PROFILE_NAMES[profile]};
      if (format_written[0] == 0 || format_written[1] == 0) text = {text, " format"};
      if (masked_written == 0) text = {text, " masked"};
      if (failed_halves == 0) text = {text, " failed-half"};
      foreach (mode_jobs[mode])
      if (mode_jobs[mode] == 0) text = {text, $sformatf(" mode-%0d", mode)};
      return text;
    endfunction

  endclass

endpackage
