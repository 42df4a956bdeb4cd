// Scoreboard: attributes port traffic to jobs and checks it against the model's records.

class shr_topp_read;
  int id;
  longint unsigned addr;
  int beats;
  int received;
  shr_topp_job job;  // null for a descriptor read
  int sweep;
  int first_beat;
  longint unsigned order;  // position in AR order
  longint unsigned cycle;  // of the AR handshake
endclass

// A write burst as the monitor assembles it from AW and W.
class shr_topp_write;
  longint unsigned addr;
  int beats;
  longint unsigned aw_cycle;
  shr_line_t data[$];
  bit record;
endclass

class shr_topp_scoreboard extends shr_error_sink;

  string test_name;
  shr_topp_coverage coverage;
  int errors;
  int passes;
  int printed;

  // RINGS
  longint unsigned desc_base;
  int desc_size;
  longint unsigned comp_base;
  int comp_size;
  int next_comp_index;
  int comp_head;  // COMP_HEAD as software last wrote it
  int desc_next_read;  // ring index that the next descriptor read must fetch
  int desc_unread;  // rung descriptors not yet read

  // JOBS
  shr_topp_job jobs[$];  // every job posted since reset, in ring order, which is tag order
  shr_topp_job pending[$];  // rung and without an answered record, in job order
  shr_topp_job by_region[longint unsigned];
  int logits_job;  // take index of the job whose logits were last read
  int completed_jobs;

  // TRAFFIC
  shr_topp_write writes_open[$];  // bursts whose B is not taken, in order
  longint unsigned bytes_read;
  longint unsigned logits_bytes;
  longint unsigned desc_bytes;
  longint unsigned bytes_written;
  longint unsigned record_bytes;
  longint unsigned read_beats;
  longint unsigned write_beats;

  // counters since the last reset or clear
  longint unsigned perf_jobs;
  longint unsigned perf_passes;

  // interrupt causes expected in IRQ_STATUS, and a completion write error
  logic [2:0] irq_expected;
  bit fatal_seen;

  function new(string test_name);
    this.test_name = test_name;
    coverage = new();
    errors = 0;
    passes = 0;
    printed = 0;
    irq_expected = 3'b000;
    fatal_seen = 0;
    completed_jobs = 0;
    clear_traffic();
  endfunction

  virtual function void error(string text);
    errors++;
    if (printed < 60) $display("ERROR %s: %s", test_name, text);
    else if (printed == 60) $display("ERROR %s: further errors not printed", test_name);
    printed++;
  endfunction

  function void clear_traffic();
    logits_job = -1;
    next_comp_index = 0;
    comp_head = 0;
    desc_next_read = 0;
    desc_unread = 0;
    writes_open.delete();
    bytes_read = 0;
    logits_bytes = 0;
    desc_bytes = 0;
    bytes_written = 0;
    record_bytes = 0;
    read_beats = 0;
    write_beats = 0;
    perf_jobs = 0;
    perf_passes = 0;
  endfunction

  function void clear_counters();
    read_beats  = 0;
    write_beats = 0;
    perf_jobs   = 0;
    perf_passes = 0;
  endfunction

  // Forgets every job, as a reset of the block and the memory does.
  function void abandon();
    jobs.delete();
    pending.delete();
    by_region.delete();
    irq_expected = 3'b000;
    clear_traffic();
  endfunction

  function bit in_range(longint unsigned addr, longint unsigned base, longint unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  // JOBS
  function void add_job(shr_topp_job job);
    job.take_index = jobs.size();
    job.tag = jobs.size() % TOPP_JOBS;
    jobs.push_back(job);
    if (job.has_row) by_region[job.row_addr>>shr_topp_memory_view::REGION_SHIFT] = job;
  endfunction

  function void ring(shr_topp_job job, longint unsigned cycle);
    job.rung = 1;
    job.errors_at_start = errors;
    job.doorbell_cycle = cycle;
    pending.push_back(job);
    desc_unread++;
  endfunction

  function int pending_jobs();
    return pending.size();
  endfunction

  // After a halt the block fetches again from DESC_HEAD.
  function void rewind_descriptors(int head, int tail);
    desc_next_read = head;
    desc_unread = (tail - head + desc_size) % desc_size;
  endfunction

  // READS
  function shr_topp_read observe_read(int id, longint unsigned addr, int beats,
                                      longint unsigned cycle);
    shr_topp_read read;
    read = new();
    read.id = id;
    read.addr = addr;
    read.beats = beats;
    read.received = 0;
    read.cycle = cycle;
    bytes_read += 64 * beats;
    if (id == TOPP_ID_DESCRIPTOR) observe_descriptor_read(read);
    else if (id == TOPP_ID_LOGITS) observe_logits_read(read);
    else error($sformatf("read at %h with ID %0d, which no read uses", addr, id));
    return read;
  endfunction

  // One beat at the next ring index, and never past the last rung descriptor.
  function void observe_descriptor_read(shr_topp_read read);
    longint unsigned wanted;
    desc_bytes += 64 * read.beats;
    coverage.hit("descriptor_read");
    wanted = desc_base + 64 * desc_next_read;
    if (read.beats != 1 || read.addr != wanted) begin
      error($sformatf(
            "descriptor read at %h of %0d beats, expected index %0d at %h",
            read.addr,
            read.beats,
            desc_next_read,
            wanted
            ));
    end
    if (desc_unread == 0) begin
      error($sformatf("descriptor read at %h past the last rung descriptor", read.addr));
    end else begin
      desc_unread--;
    end
    desc_next_read = (desc_next_read + 1) % desc_size;
  endfunction

  function shr_topp_job job_of_addr(longint unsigned addr);
    longint unsigned region;
    region = addr >> shr_topp_memory_view::REGION_SHIFT;
    if (!by_region.exists(region)) return null;
    return by_region[region];
  endfunction

  // Each sweep reads the row from beat 0 in ascending order, in bursts that
  // end at every 512-byte boundary and at the row's end. A new sweep begins
  // only once the previous one has issued its last beat.
  function void observe_logits_read(shr_topp_read read);
    shr_topp_job job;
    int beat;
    int limit;
    int wanted;
    logits_bytes += 64 * read.beats;
    job = job_of_addr(read.addr);
    if (job == null || read.addr < job.row_addr ||
        read.addr >= job.row_addr + 64 * longint'(job.row_beats)) begin
      error($sformatf("logits read at %h of %0d beats belongs to no row", read.addr, read.beats));
      return;
    end
    read.job = job;
    beat = int'((read.addr - job.row_addr) / 64);
    read.first_beat = beat;
    job.reads_open++;
    job.bytes_read += 64 * read.beats;
    if (!job.rung) error($sformatf("job %0d read before its doorbell", job.number));
    if (!job.valid_job()) begin
      error($sformatf("job %0d failed validation and read its row at %h", job.number, read.addr));
    end
    if (job.completed || job.issued) begin
      error($sformatf("job %0d read its row after its record", job.number));
    end
    first_read(job, read.cycle);
    order_reads(job);

    if (beat == 0) begin
      if (job.sweeps > 0 && job.next_beat != job.row_beats) begin
        error($sformatf(
              "job %0d began sweep %0d with sweep %0d stopped at beat %0d of %0d",
              job.number,
              job.sweeps + 1,
              job.sweeps,
              job.next_beat,
              job.row_beats
              ));
      end
      job.sweeps++;
      job.next_beat = 0;
      limit = job.greedy() ? 1 : 4;
      if (job.sweeps > limit) begin
        error($sformatf("job %0d began sweep %0d, at most %0d", job.number, job.sweeps, limit));
      end
    end else if (job.sweeps == 0) begin
      error($sformatf("job %0d read beat %0d before any sweep began", job.number, beat));
    end
    read.sweep = job.sweeps;
    if (beat != job.next_beat) begin
      error($sformatf(
            "job %0d sweep %0d read beat %0d, expected beat %0d",
            job.number,
            job.sweeps,
            beat,
            job.next_beat
            ));
    end
    wanted = int'((512 - read.addr % 512) / 64);
    if (wanted > job.row_beats - beat) wanted = job.row_beats - beat;
    if (read.beats != wanted) begin
      error($sformatf(
            "job %0d sweep %0d burst at beat %0d has %0d beats, expected %0d",
            job.number,
            job.sweeps,
            beat,
            read.beats,
            wanted
            ));
    end
    job.next_beat = beat + read.beats;
    if (job.sweeps >= 1 && job.sweeps <= 4) job.sweep_beats[job.sweeps] += read.beats;
  endfunction

  // Logits reads keep job order.
  function void order_reads(shr_topp_job job);
    if (job.take_index < logits_job) begin
      if (!job.order_reported) begin
        error($sformatf(
              "logits read of job %0d after one of job %0d", job.number, jobs[logits_job].number));
      end
      job.order_reported = 1;
    end else if (job.take_index > logits_job) begin
      if (logits_job >= 0) coverage.hit("job_boundary_reads");
      logits_job = job.take_index;
    end
  endfunction

  // A job takes the tag of the job four ahead of it, which the block frees
  // only when that job's record is issued, after its last read returned.
  function void first_read(shr_topp_job job, longint unsigned cycle);
    shr_topp_job ahead;
    if (job.first_read_cycle != 0) return;
    job.first_read_cycle = cycle;
    if (job.take_index < TOPP_JOBS) return;
    ahead = jobs[job.take_index-TOPP_JOBS];
    if (ahead.reads_open > 0) begin
      error($sformatf(
            "job %0d (tag %0d) read at cycle %0d with %0d reads of job %0d on the same tag outstanding",
            job.number,
            job.tag,
            cycle,
            ahead.reads_open,
            ahead.number
            ));
    end
  endfunction

  function void observe_read_beat(shr_topp_read read, logic [1:0] resp, longint unsigned cycle);
    shr_topp_job job;
    read.received++;
    read_beats++;
    job = read.job;
    if (resp != 2'b00) coverage.hit(resp == 2'b11 ? "read_decerr" : "read_slverr");
    if (job == null) begin
      if (read.id == TOPP_ID_DESCRIPTOR && resp != 2'b00) coverage.hit("descriptor_read_error");
      return;
    end
    if (job.first_logits_beat == 0) job.first_logits_beat = cycle;
    job.last_logits_beat = cycle;
    job.logits_beats++;
    if (read.sweep >= 1 && read.sweep <= 4) begin
      if (job.sweep_first_beat[read.sweep] == 0) job.sweep_first_beat[read.sweep] = cycle;
      job.sweep_last_beat[read.sweep] = cycle;
      job.sweep_received[read.sweep]++;
    end
    if (read.received == read.beats) job.reads_open--;
  endfunction

  // RECORDS
  // The record of the next job without one is presented on AW. Every read
  // of the job has returned by then.
  function void observe_record_issue(longint unsigned cycle);
    foreach (pending[i]) begin
      shr_topp_job job;
      job = pending[i];
      if (job.issued) continue;
      job.issued = 1;
      job.record_issue_cycle = cycle;
      perf_passes += job.expect_.pass;
      if (job.reads_open != 0) begin
        error(
            $sformatf(
            "record of job %0d issued with %0d of its reads outstanding", job.number, job.reads_open
            ));
      end
      check_sweeps(job);
      return;
    end
    error("completion record presented with no job waiting for one");
  endfunction

  // The sweeps that the model's outcome needs were read: whole sweeps for the
  // passes before the last, and the last pass up to the sampled token.
  function void check_sweeps(shr_topp_job job);
    topp_record_t expect_;
    int token_beats;
    int needed[5];
    expect_ = job.expect_;
    foreach (needed[i]) needed[i] = 0;
    if (expect_.pass == 0) return;
    token_beats = int'(expect_.token) / 16 + 1;
    if (expect_.status == TOPP_OK) begin
      needed[1] = job.row_beats;
      if (!job.greedy()) begin
        needed[2] = job.row_beats;
        if (expect_.skipped) begin
          needed[3] = token_beats;
        end else begin
          needed[3] = job.row_beats;
          needed[4] = token_beats;
        end
      end
    end else begin
      // whether a failing job skipped pass 3 is not known, so sweep 3 only has to begin
      for (int pass = 1; pass < int'(expect_.pass) && pass <= 2; pass++)
      needed[pass] = job.row_beats;
      needed[expect_.pass==4?3 : int'(expect_.pass)] = 1;
      if (expect_.status inside {TOPP_READ_SLVERR, TOPP_READ_DECERR} && job.error_sweep > 0 &&
          needed[job.error_sweep] < job.error_beat + 1)
        needed[job.error_sweep] = job.error_beat + 1;
    end
    for (int sweep = 1; sweep <= 4; sweep++) begin
      if (job.sweep_beats[sweep] < needed[sweep]) begin
        error($sformatf(
              "job %0d issued %0d beats of sweep %0d, its outcome needs %0d (%s)",
              job.number,
              job.sweep_beats[sweep],
              sweep,
              needed[sweep],
              job.describe()
              ));
      end
    end
    if (job.greedy() && job.sweeps > 1) begin
      error($sformatf("greedy job %0d began %0d sweeps", job.number, job.sweeps));
    end
    if (expect_.skipped && job.sweep_beats[4] != 0) coverage.hit("skip_sweep_cut");
    if (expect_.status == TOPP_OK && !job.greedy() &&
        job.sweep_beats[job.sample_sweep()] < job.row_beats)
      coverage.hit("sample_sweep_cut");
  endfunction

  // WRITES
  function void observe_write(shr_topp_write write);
    bytes_written += 64 * write.beats;
    write_beats += write.beats;
    if (!in_range(write.addr, comp_base, 64 * comp_size)) begin
      error($sformatf(
            "write of %0d beats at %h outside the completion ring", write.beats, write.addr));
    end else begin
      write.record = 1;
      record_bytes += 64 * write.beats;
      observe_record(write);
    end
    writes_open.push_back(write);
  endfunction

  function void observe_record(shr_topp_write write);
    shr_topp_job job;
    logic [511:0] wanted;
    topp_record_t seen;
    topp_record_t model;
    job = null;
    foreach (pending[i]) begin
      if (pending[i].comp_index < 0) begin
        job = pending[i];
        break;
      end
    end
    if (job == null) begin
      error($sformatf("completion record at %h with no job waiting for one", write.addr));
      return;
    end
    job.comp_index = next_comp_index;
    if ((next_comp_index - comp_head + comp_size) % comp_size >= comp_size - 1) begin
      error($sformatf(
            "record of job %0d written to slot %0d with COMP_HEAD at %0d, so the ring was full",
            job.number,
            next_comp_index,
            comp_head
            ));
    end
    if (write.beats != 1 || write.addr != comp_base + 64 * next_comp_index) begin
      error($sformatf(
            "record of job %0d at %h of %0d beats, expected slot %0d at %h",
            job.number,
            write.addr,
            write.beats,
            next_comp_index,
            comp_base + 64 * next_comp_index
            ));
    end
    next_comp_index = (next_comp_index + 1) % comp_size;
    wanted = topp_record_encode(job.expect_);
    if (write.data[0] !== wanted) begin
      seen  = topp_record_decode(write.data[0]);
      model = job.expect_;
      error($sformatf(
            "job %0d record: status %h pass %0d skipped %0b token %0d argmax %0d max %h nucleus %0d cookie %h index %0d opcode %0d; model status %h pass %0d skipped %0b token %0d argmax %0d max %h nucleus %0d cookie %h index %0d opcode %0d (%s)",
            job.number,
            seen.status,
            seen.pass,
            seen.skipped,
            seen.token,
            seen.argmax,
            seen.max,
            seen.nucleus,
            seen.cookie,
            seen.desc_index,
            seen.opcode,
            model.status,
            model.pass,
            model.skipped,
            model.token,
            model.argmax,
            model.max,
            model.nucleus,
            model.cookie,
            model.desc_index,
            model.opcode,
            job.describe()
            ));
      if (topp_record_encode(seen) !== write.data[0]) begin
        error($sformatf(
              "job %0d record has bits set outside its fields: %h",
              job.number,
              write.data[0] ^ topp_record_encode(
                  seen
              )
              ));
      end
    end
  endfunction

  function void observe_write_response(logic [1:0] resp, longint unsigned cycle);
    shr_topp_write write;
    shr_topp_job   job;
    if (writes_open.size() == 0) begin
      error("B with no write burst outstanding");
      return;
    end
    write = writes_open.pop_front();
    if (!write.record) return;
    if (pending.size() == 0 || pending[0].comp_index < 0) begin
      error("record response with no record outstanding");
      return;
    end
    job = pending.pop_front();
    job.completed = 1;
    job.record_cycle = cycle;
    completed_jobs++;
    if (resp != 2'b00) begin
      fatal_seen = 1;
      job.write_failed = 1;
      coverage.hit(resp == 2'b11 ? "completion_decerr" : "completion_slverr");
    end else begin
      perf_jobs++;
      if (job.desc.irq) irq_expected |= TOPP_IRQ_DONE;
      if (job.expect_.status != TOPP_OK) irq_expected |= TOPP_IRQ_ERROR;
      coverage.sample_job(job);
    end
    if (errors == job.errors_at_start) passes++;
  endfunction

  function void report_jobs();
    foreach (jobs[i]) begin
      if (jobs[i].rung && !jobs[i].completed) begin
        error($sformatf("job %0d (%s) never completed", jobs[i].number, jobs[i].describe()));
      end
    end
  endfunction

endclass
