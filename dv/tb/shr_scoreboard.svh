// Scoreboard: attributes port traffic to jobs and checks it against the model.

class shr_job_record;
  shr_ref_job job;
  bit consumed[];  // per expected read
  int last_summary_page;
  int last_group;
  bit write_seen[];
  longint unsigned write_done_cycle[];  // B taken, 0 while outstanding
  bit completed;
  int errors_at_start;
  longint unsigned doorbell_cycle;
  longint unsigned completion_cycle;
  longint unsigned bytes_read;
  shr_line_t output_lines[16];  // output beats as written by the design

  // read-beat windows of pass 1 (summary beats) and pass 2 (K and V beats)
  longint unsigned pass1_first;
  longint unsigned pass1_last;
  longint unsigned pass1_beats_first;
  longint unsigned pass1_beats_last;
  longint unsigned pass2_first;
  longint unsigned pass2_last;
  longint unsigned pass2_beats_first;
  longint unsigned pass2_beats_last;

  function new(shr_ref_job job);
    this.job = job;
    consumed = new[job.reads.size()];
    write_seen = new[job.writes.size()];
    write_done_cycle = new[job.writes.size()];
    last_summary_page = 0;
    last_group = -1;
    completed = 0;
    bytes_read = 0;
    pass1_first = 0;
    pass2_first = 0;
  endfunction

  function bit reads_complete();
    foreach (consumed[i]) if (!consumed[i]) return 0;
    return 1;
  endfunction
endclass

class shr_scoreboard extends shr_error_sink;

  string test_name;
  shr_coverage coverage;
  shr_job_record records[$];
  int read_job;  // job that the next read is attributed to
  int completed_jobs;
  int errors;
  int passes;
  int printed;
  longint unsigned desc_base;
  longint unsigned desc_bytes;
  longint unsigned comp_base;
  longint unsigned comp_bytes;
  longint unsigned total_beats;  // R beats taken since time zero

  // interrupt causes expected in IRQ_STATUS
  logic [2:0] irq_expected;

  // A completion write error halts the block once the jobs in its job table are
  // done. halt_jobs counts the jobs that must complete first, or -1 for all rung.
  bit fatal_pending;
  int halt_jobs;

  // accuracy against float64 attention
  longint unsigned ulp_elements;
  longint unsigned ulp_within_one;
  real ulp_max;
  int ulp_misses_printed;

  function new(string test_name);
    this.test_name = test_name;
    coverage = new();
    read_job = 0;
    completed_jobs = 0;
    errors = 0;
    passes = 0;
    printed = 0;
    total_beats = 0;
    irq_expected = 3'b000;
    fatal_pending = 0;
    halt_jobs = -1;
    ulp_elements = 0;
    ulp_within_one = 0;
    ulp_max = 0.0;
    ulp_misses_printed = 0;
  endfunction

  virtual function void error(string text);
    errors++;
    if (printed < 60) $display("ERROR %s: %s", test_name, text);
    else if (printed == 60) $display("ERROR %s: further errors not printed", test_name);
    printed++;
  endfunction

  function void pass(string text);
    passes++;
    $display("%s: pass: %s", test_name, text);
  endfunction

  function void add_job(shr_ref_job job, longint unsigned doorbell_cycle);
    shr_job_record record;
    record = new(job);
    record.doorbell_cycle = doorbell_cycle;
    record.errors_at_start = errors;
    records.push_back(record);
    coverage.sample_job(job);
  endfunction

  // Forgets every job, as a reset abandons them.
  function void abandon();
    coverage.close_appends();
    records.delete();
    read_job = 0;
    completed_jobs = 0;
    irq_expected = 3'b000;
    fatal_pending = 0;
    halt_jobs = -1;
  endfunction

  function int pending_jobs();
    return records.size() - completed_jobs;
  endfunction

  // Tags are given in turn from reset, and the records hold the jobs in job
  // order, so a job's tag is its place among them modulo four. -1 for a job
  // never added.
  function int job_tag(shr_ref_job job);
    foreach (records[i]) if (records[i].job == job) return i % 4;
    return -1;
  endfunction

  // READS
  function bit in_ring(longint unsigned addr, longint unsigned base, longint unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  // Returns the job index and read class of a new burst, or -1 for a descriptor.
  function int observe_read(longint unsigned addr, int beats, longint unsigned cycle,
                            output int cls);
    cls = SHR_CLASS_DESC;
    if (in_ring(addr, desc_base, desc_bytes)) begin
      if (!in_ring(addr + 64 * beats - 1, desc_base, desc_bytes)) begin
        error($sformatf("descriptor read at %h runs past the ring", addr));
      end
      coverage.sample_read(null, cls);
      return -1;
    end
    for (int index = read_job; index < records.size(); index++) begin
      shr_job_record record;
      int match;
      record = records[index];
      match  = -1;
      foreach (record.job.reads[i]) begin
        if (!record.consumed[i] && record.job.reads[i].addr == addr &&
            record.job.reads[i].beats == beats) begin
          match = i;
          break;
        end
      end
      if (match >= 0) begin
        if (index != read_job) close_reads(index);
        if (index > completed_jobs) coverage.hit("jobs_overlapping");
        take_read(record, match, cycle);
        cls = record.job.reads[match].cls;
        coverage.sample_read(record.job, cls);
        return index;
      end

      // a later job may read only once this one has issued all it must
      if (record.job.status == 8'h00 && !record.reads_complete()) reclaim_reads(index);
      if (!(record.reads_complete() || record.job.status != 8'h00)) break;
    end
    error($sformatf(
          "read at %h of %0d beats matches no expected read of job %0d", addr, beats, read_job));
    return -2;
  endfunction

  // A failing job stops issuing at a point the model cannot know, so a read that
  // the next job issues at the same address may have been given to the failing
  // job. Such a read moves to the later job when that job would miss it.
  function void reclaim_reads(int index);
    shr_job_record record;
    record = records[index];
    foreach (record.job.reads[i]) begin
      if (record.consumed[i]) continue;
      for (int earlier = index - 1; earlier >= 0; earlier--) begin
        shr_job_record failing;
        bit moved;
        failing = records[earlier];
        if (failing.job.status == 8'h00) break;
        moved = 0;
        foreach (failing.job.reads[j]) begin
          if (failing.consumed[j] && failing.job.reads[j].addr == record.job.reads[i].addr &&
              failing.job.reads[j].beats == record.job.reads[i].beats) begin
            failing.consumed[j] = 0;
            record.consumed[i] = 1;
            moved = 1;
            break;
          end
        end
        if (moved) break;
      end
    end
  endfunction

  function void close_reads(int index);
    for (int earlier = read_job; earlier < index; earlier++) begin
      if (records[earlier].job.status == 8'h00 && !records[earlier].reads_complete()) begin
        error($sformatf("job %0d read from before job %0d finished its reads", index, earlier));
      end
    end
    read_job = index;
  endfunction

  function void take_read(shr_job_record record, int match, longint unsigned cycle);
    shr_read_t read;
    read = record.job.reads[match];
    record.consumed[match] = 1;
    record.bytes_read += 64 * read.beats;
    if (read.cls == SHR_CLASS_SUMMARY || read.cls == SHR_CLASS_APPEND_SUMMARY) begin
      foreach (records[earlier]) begin
        if (records[earlier] == record) break;
        if (!records[earlier].completed && records[earlier].job.descriptor.opcode == 4'd2 &&
            records[earlier].job.summary_addr == read.addr) begin
          coverage.hit("append_then_read_same_frame");
        end
      end
    end
    if (read.cls == SHR_CLASS_SUMMARY) begin
      if (read.page <= record.last_summary_page) begin
        error($sformatf(
              "summary of page %0d read after page %0d", read.page, record.last_summary_page));
      end
      record.last_summary_page = read.page;
    end
    if (read.cls == SHR_CLASS_KEY || read.cls == SHR_CLASS_VALUE) begin
      if (read.group < record.last_group) begin
        error($sformatf(
              "%s burst of page %0d out of the K(0), K(1), V(0) order",
              read.cls == SHR_CLASS_KEY ? "K" : "V",
              read.page
              ));
      end
      record.last_group = read.group;
    end
  endfunction

  // R beats feed the rate windows of the job's passes.
  function void observe_beat(int index, int cls, longint unsigned cycle);
    shr_job_record record;
    total_beats++;
    if (index < 0 || index >= records.size()) return;
    record = records[index];
    coverage.observe_beat(record.job, cls, cycle);
    if (cls == SHR_CLASS_SUMMARY) begin
      if (record.pass1_first == 0) begin
        record.pass1_first = cycle;
        record.pass1_beats_first = total_beats;
      end
      record.pass1_last = cycle;
      record.pass1_beats_last = total_beats;
    end
    if (cls == SHR_CLASS_KEY || cls == SHR_CLASS_VALUE) begin
      if (record.pass2_first == 0) begin
        record.pass2_first = cycle;
        record.pass2_beats_first = total_beats;
      end
      record.pass2_last = cycle;
      record.pass2_beats_last = total_beats;
    end
  endfunction

  // WRITES
  // Matches a whole write burst to the oldest open job that expects it.
  function void observe_write(longint unsigned addr, int beats, shr_line_t data[$],
                              longint unsigned aw_cycle, output int index, output int slot);
    index = -1;
    slot  = -1;
    for (int candidate = completed_jobs; candidate < records.size(); candidate++) begin
      shr_job_record record;
      record = records[candidate];
      foreach (record.job.writes[i]) begin
        if (!record.write_seen[i] && record.job.writes[i].addr == addr &&
            record.job.writes[i].beats == beats) begin
          index = candidate;
          slot  = i;
          break;
        end
      end
      if (index >= 0) break;
    end
    if (index < 0) begin
      error($sformatf("write at %h of %0d beats matches no expected write", addr, beats));
      return;
    end
    check_write(records[index], slot, data, aw_cycle);
  endfunction

  function void check_write(shr_job_record record, int slot, shr_line_t data[$],
                            longint unsigned aw_cycle);
    shr_write_t write;
    write = record.job.writes[slot];
    record.write_seen[slot] = 1;
    coverage.sample_write(write.point);
    if (write.first_line >= 0) begin
      for (int beat = 0; beat < write.beats; beat++) begin
        shr_line_t expected;
        expected = record.job.write_lines[write.first_line+beat];
        if (data[beat] !== expected) begin
          int differing;
          int first;
          differing = 0;
          first = -1;
          for (int i = 31; i >= 0; i--) begin
            if (data[beat][16*i+:16] !== expected[16*i+:16]) begin
              differing++;
              first = i;
            end
          end
          error($sformatf(
                "%s beat %0d at %h of job %0d: %0d halfwords differ, first %0d: got %h expected %h",
                point_name(
                    write.point
                ),
                beat,
                write.addr + 64 * beat,
                record.job.desc_index,
                differing,
                first,
                data[beat][16*first+:16],
                expected[16*first+:16]
                ));
        end
      end
    end

    if (write.point == SHR_WRITE_OUTPUT) begin
      for (int beat = 0; beat < 4; beat++) begin
        record.output_lines[4*((write.addr-record.job.descriptor.output_addr)/256)+beat] =
            data[beat];
      end
    end

    // the completion follows every other write response of the job
    if (write.point == SHR_WRITE_COMPLETION) begin
      foreach (record.job.writes[i]) begin
        if (i == slot) continue;
        if (record.write_seen[i] && (record.write_done_cycle[i] == 0 ||
                                     record.write_done_cycle[i] > aw_cycle)) begin
          error($sformatf(
                "completion of job %0d written before its %s response",
                record.job.desc_index,
                point_name(
                    record.job.writes[i].point
                )
                ));
        end
      end
    end

    // the output follows every page-list response
    if (write.point == SHR_WRITE_OUTPUT) begin
      foreach (record.job.writes[i]) begin
        if (record.job.writes[i].point != SHR_WRITE_PAGE_LIST) continue;
        if (!record.write_seen[i] || record.write_done_cycle[i] == 0 ||
            record.write_done_cycle[i] > aw_cycle) begin
          error($sformatf(
                "output of job %0d written before page-list response", record.job.desc_index));
        end
      end
    end
  endfunction

  function void observe_write_response(int index, int slot, logic [1:0] resp,
                                       longint unsigned cycle);
    shr_job_record record;
    if (index < 0) return;
    record = records[index];
    record.write_done_cycle[slot] = cycle;
    coverage.observe_write_done(record.job, record.job.writes[slot].point, cycle);
    if (record.job.writes[slot].point != SHR_WRITE_COMPLETION) return;
    if (resp != 2'b00) fatal_pending = 1;
    complete(index, cycle, resp == 2'b00);
    if (fatal_pending && (halt_jobs < 0 ? pending_jobs() == 0 : completed_jobs >= halt_jobs)) begin
      irq_expected[2] = 1'b1;
      fatal_pending   = 0;
    end
  endfunction

  static function string point_name(int point);
    case (point)
      SHR_WRITE_OUTPUT: return "output";
      SHR_WRITE_SUMMARY: return "summary";
      SHR_WRITE_PAGE_LIST: return "page list";
      default: return "completion";
    endcase
  endfunction

  // COMPLETION
  // A record whose write failed raises neither DONE nor ERROR.
  function void complete(int index, longint unsigned cycle, bit written = 1);
    shr_job_record record;
    shr_ref_job job;
    record = records[index];
    job = record.job;
    if (index != completed_jobs) begin
      error($sformatf(
            "completion of job %0d ahead of job %0d",
            job.desc_index,
            records[completed_jobs].job.desc_index
            ));
    end
    completed_jobs++;
    record.completed = 1;
    record.completion_cycle = cycle;

    if (job.status == 8'h00 && !record.reads_complete()) reclaim_reads(index);
    if (job.status == 8'h00 && !record.reads_complete()) begin
      foreach (job.reads[i]) begin
        if (!record.consumed[i]) begin
          error($sformatf(
                "job %0d completed without reading class %0d at %h (page %0d)",
                job.desc_index,
                job.reads[i].cls,
                job.reads[i].addr,
                job.reads[i].page
                ));
          break;
        end
      end
    end
    foreach (job.writes[i]) begin
      if (job.writes[i].required && !record.write_seen[i]) begin
        error($sformatf(
              "job %0d completed without its %s write at %h",
              job.desc_index,
              point_name(
                  job.writes[i].point
              ),
              job.writes[i].addr
              ));
      end
      if (!job.writes[i].required && record.write_seen[i] && job.status == 8'h00) begin
        error($sformatf(
              "job %0d wrote an unexpected %s", job.desc_index, point_name(job.writes[i].point)));
      end
    end
    if (job.is_attend() && job.status == 8'h00) measure_accuracy(record);

    if (job.descriptor.irq && written) irq_expected[0] = 1'b1;
    if (job.status != 8'h00 && written) irq_expected[1] = 1'b1;

    if (errors == record.errors_at_start) begin
      pass($sformatf(
           "job %0d (opcode %0d, status %02h, %0d pages) in %0d cycles",
           job.desc_index,
           job.descriptor.opcode,
           job.status,
           job.reported_pages,
           cycle - record.doorbell_cycle
           ));
    end
  endfunction

  // Distance of each output element from float64 attention, in BF16 ulps of
  // the float64 value.
  function void measure_accuracy(shr_job_record record);
    shr_ref_job job;
    job = record.job;
    for (int head = 0; head < int'(job.descriptor.heads); head++) begin
      for (int c = 0; c < 128; c++) begin
        real exact;
        real got;
        real ulp;
        real distance;
        int  exponent;
        exact = job.reference[head][c];
        got =
            shr_ref_fp::to_real(shr_ref_fp::widen(record.output_lines[4*head+c/32][16*(c%32)+:16]));
        exponent = (exact == 0.0) ? -126 :
            $rtoi($floor($ln(exact < 0 ? -exact : exact) / $ln(2.0)));
        if (exponent < -126) exponent = -126;
        ulp = 2.0 ** (exponent - 7);
        distance = (got - exact) / ulp;
        if (distance < 0) distance = -distance;
        if (got != got) distance = 1.0e9;
        ulp_elements++;
        if (distance <= 1.0) ulp_within_one++;
        else if (ulp_misses_printed < 20) begin
          $display("%s: job %0d head %0d channel %0d is %0.2f ulp from float64 (%g against %g)",
                   test_name, job.desc_index, head, c, distance, got, exact);
          ulp_misses_printed++;
        end
        if (distance > ulp_max) ulp_max = distance;
      end
    end
  endfunction

  function void report_accuracy();
    if (ulp_elements == 0) return;
    $display("%s: %0d output elements, %0.3f%% within 1 BF16 ulp of float64, max %0.2f ulp",
             test_name, ulp_elements, 100.0 * ulp_within_one / ulp_elements, ulp_max);
  endfunction

endclass
