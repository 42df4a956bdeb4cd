// Scoreboard: attributes port traffic to jobs and checks it against the model.

class shr_kvq_line_slot;
  shr_kvq_job job;
  shr_kvq_line_t data;
  bit written;
endclass

class shr_kvq_read;
  int id;
  longint unsigned addr;
  int beats;
  int received;
  shr_kvq_job job;  // null for a descriptor read
  bit is_page;
  bit is_table;
  bit destination;  // destination table beat
  int beat;  // table beat
  int page;
  int half;
  longint unsigned order;  // position in AR order
  longint unsigned cycle;  // of the AR handshake
endclass

class shr_kvq_write;
  longint unsigned addr;
  int beats;
  shr_kvq_job job;  // owner, null for a completion record
  bit record;
  longint unsigned aw_cycle;
endclass

// A write burst as the monitor assembles it from AW and W.
class shr_kvq_write_beats;
  longint unsigned addr;
  int beats;
  longint unsigned aw_cycle;
  shr_line_t data[$];
endclass

class shr_kvq_scoreboard extends shr_error_sink;

  string test_name;
  shr_kvq_coverage coverage;
  int errors;
  int passes;
  int printed;

  // RINGS
  longint unsigned desc_base;
  int desc_size;
  longint unsigned comp_base;
  int comp_size;
  int next_comp_index;

  // JOBS
  shr_kvq_job jobs[$];  // every job posted since reset, in ring order, which is tag order
  shr_kvq_job pending[$];  // rung and without a record, in job order
  int page_read_job;  // number of the job whose page reads were last seen
  int completed_jobs;

  // Jobs take the eight tags in turn. A first read within this many cycles
  // of the record AW of the job eight ahead counts as a tag reused at once.
  localparam int TAGS = 8;
  localparam int TAG_REUSE_CYCLES = 24;

  // EXPECTED MEMORY
  // Lines to be written, by line index, in the order they must land: pages
  // and jobs on one destination frame write it in page and job order.
  shr_kvq_line_slot expected[longint unsigned][$];
  shr_kvq_line_t optional[longint unsigned];  // by line index

  // TRAFFIC
  shr_kvq_write writes_open[$];  // bursts whose B is not taken, in order
  int last_slot;
  longint unsigned bytes_read;
  longint unsigned bytes_written;
  longint unsigned record_bytes;
  longint unsigned frame_bytes;
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned page_bytes_read;
  longint unsigned table_bytes_read;
  longint unsigned desc_bytes_read;
  longint unsigned last_desc_read_cycle;

  // counters since the last reset or clear
  longint unsigned perf_jobs;
  longint unsigned perf_pages;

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

  function void pass(string text);
    passes++;
    $display("%s: pass: %s", test_name, text);
  endfunction

  function void clear_traffic();
    page_read_job   = -1;
    next_comp_index = 0;
    writes_open.delete();
    last_slot = -1;
    bytes_read = 0;
    bytes_written = 0;
    record_bytes = 0;
    frame_bytes = 0;
    read_beats = 0;
    write_beats = 0;
    page_bytes_read = 0;
    table_bytes_read = 0;
    desc_bytes_read = 0;
    last_desc_read_cycle = 0;
    perf_jobs = 0;
    perf_pages = 0;
  endfunction

  function void clear_counters();
    read_beats  = 0;
    write_beats = 0;
    perf_jobs   = 0;
    perf_pages  = 0;
  endfunction

  // Forgets every job, as a reset of the block and the memory does.
  function void abandon();
    jobs.delete();
    pending.delete();
    expected.delete();
    optional.delete();
    irq_expected = 3'b000;
    clear_traffic();
  endfunction

  function bit in_range(longint unsigned addr, longint unsigned base, longint unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  // JOBS
  function void add_job(shr_kvq_job job);
    shr_kvq_expect expect_;
    expect_ = job.expect_;
    job.tag = jobs.size() % TAGS;
    job.take_index = jobs.size();
    jobs.push_back(job);
    foreach (expect_.lines[i]) begin
      shr_kvq_line_slot slot;
      slot = new();
      slot.job = job;
      slot.data = expect_.lines[i].data;
      slot.written = 0;
      expected[expect_.lines[i].addr>>6].push_back(slot);
      job.lines_open++;
    end
    foreach (expect_.optional_lines[i]) begin
      optional[expect_.optional_lines[i].addr>>6] = expect_.optional_lines[i].data;
    end
  endfunction

  function void ring(shr_kvq_job job, longint unsigned cycle);
    job.rung = 1;
    job.errors_at_start = errors;
    job.doorbell_cycle = cycle;
    pending.push_back(job);
  endfunction

  function int pending_jobs();
    return pending.size();
  endfunction

  function shr_kvq_job job_of_table(longint unsigned addr, output bit destination, output int beat);
    foreach (jobs[i]) begin
      shr_kvq_job job;
      job = jobs[i];
      if (job.completed || !job.valid_job()) continue;
      if (in_range(addr, job.desc.src_table, 64 * job.table_beats)) begin
        destination = 0;
        beat = int'((addr - job.desc.src_table) / 64);
        return job;
      end
      if (in_range(addr, job.desc.dst_table, 64 * job.table_beats)) begin
        destination = 1;
        beat = int'((addr - job.desc.dst_table) / 64);
        return job;
      end
    end
    return null;
  endfunction

  // Page reads keep job order among themselves, and so do block-table reads.
  function void order_reads(shr_kvq_job job, string what, ref int last_job);
    if (job.number < last_job) begin
      if (!job.order_reported) begin
        error($sformatf("%s of job %0d after one of job %0d", what, job.number, last_job));
      end
      job.order_reported = 1;
    end else if (job.number > last_job) begin
      if (last_job >= 0) coverage.hit("job_boundary_reads");
      last_job = job.number;
    end
  endfunction

  // Only the first pair of a later job may go out ahead of pairs still due
  // from an earlier job. The rule is checked against earlier jobs that read
  // every table beat, those with no fault of any kind.
  function void order_pairs(shr_kvq_job job, int beat);
    foreach (jobs[i]) begin
      shr_kvq_job earlier;
      earlier = jobs[i];
      if (earlier.number >= job.number) break;
      if (!earlier.clean() || !earlier.rung) continue;
      if (earlier.src_beats_read < earlier.table_beats) begin
        error($sformatf(
              "job %0d read its table beat %0d with job %0d at beat %0d of %0d",
              job.number,
              beat,
              earlier.number,
              earlier.src_beats_read,
              earlier.table_beats
              ));
        return;
      end
    end
  endfunction

  // A job holds its tag from before its first read until its record is
  // issued, and takes the tag of the job eight ahead of it. The record can be
  // queued in the design before its AW shows, so a job counts as holding its
  // tag at the port only while its record is not presented and it still has
  // a read or burst outstanding or a line to write, which no issued record
  // allows.
  function bit holds_tag(shr_kvq_job job);
    if (job.first_read_cycle == 0 || job.record_issue_cycle != 0) return 0;
    return job.reads_open > 0 || job.bursts_open > 0 || job.lines_open > 0;
  endfunction

  function void first_read(shr_kvq_job job, longint unsigned cycle);
    shr_kvq_job ahead;
    int holding;
    if (job.first_read_cycle != 0) return;
    job.first_read_cycle = cycle;
    holding = 0;
    foreach (pending[i]) if (holds_tag(pending[i])) holding++;
    coverage.sample_outstanding("jobs", holding);
    if (holding > TAGS) begin
      error($sformatf("%0d jobs hold a tag at cycle %0d, at most %0d", holding, cycle, TAGS));
    end
    if (job.take_index < TAGS) return;
    ahead = jobs[job.take_index-TAGS];
    if (holds_tag(ahead) || (ahead.valid_job() && ahead.first_read_cycle == 0)) begin
      error($sformatf(
            "job %0d (tag %0d) read at cycle %0d while job %0d on the same tag had transfers to come",
            job.number,
            job.tag,
            cycle,
            ahead.number
            ));
    end else if (ahead.record_issue_cycle != 0 && cycle - ahead.record_issue_cycle <= TAG_REUSE_CYCLES) begin
      coverage.hit("tag_reused_at_once");
    end
  endfunction

  // The record of the next job without one is presented on AW.
  function void observe_record_issue(longint unsigned cycle);
    foreach (pending[i]) begin
      shr_kvq_job job;
      shr_kvq_job behind;
      job = pending[i];
      if (job.record_issue_cycle != 0) continue;
      job.record_issue_cycle = cycle;
      perf_pages += job.expect_.pages;
      if (job.take_index + TAGS < jobs.size()) begin
        behind = jobs[job.take_index+TAGS];
        if (behind.first_read_cycle != 0 && behind.first_read_cycle <= cycle &&
            cycle - behind.first_read_cycle <= TAG_REUSE_CYCLES)
          coverage.hit("tag_reused_at_once");
      end
      return;
    end
    error("completion record presented with no job waiting for one");
  endfunction

  // READS
  function shr_kvq_read observe_read(int id, longint unsigned addr, int beats,
                                     longint unsigned cycle);
    shr_kvq_read read;
    read = new();
    read.id = id;
    read.addr = addr;
    read.cycle = cycle;
    read.beats = beats;
    read.received = 0;
    bytes_read += 64 * beats;
    if (id == 64) begin
      coverage.hit("descriptor_read");
      last_desc_read_cycle = cycle;
      desc_bytes_read += 64 * beats;
      if (!in_range(addr, desc_base, 64 * desc_size) || beats != 1 || addr % 64 != 0) begin
        error($sformatf("descriptor read at %h of %0d beats outside the ring", addr, beats));
      end
    end else if (id == 65) begin
      observe_table_read(read);
    end else if (id < 64) begin
      observe_page_read(read);
    end else begin
      error($sformatf("read at %h with ID %0d, which no read uses", addr, id));
    end
    return read;
  endfunction

  function void observe_table_read(shr_kvq_read read);
    shr_kvq_job job;
    bit destination;
    int beat;
    table_bytes_read += 64 * read.beats;
    job = job_of_table(read.addr, destination, beat);
    if (job == null) begin
      error($sformatf("block-table read at %h belongs to no job in flight", read.addr));
      return;
    end
    read.job = job;
    read.is_table = 1;
    read.destination = destination;
    read.beat = beat;
    job.reads_open++;
    job.bytes_read += 64 * read.beats;
    first_read(job, read.cycle);
    if (!destination && beat > 0) order_pairs(job, beat);
    if (read.beats != 1 || read.addr % 64 != 0) begin
      error($sformatf("block-table read at %h of %0d beats", read.addr, read.beats));
    end
    if (destination) begin
      if (beat != job.dst_beats_read) begin
        error($sformatf(
              "job %0d read destination table beat %0d, expected beat %0d",
              job.number,
              beat,
              job.dst_beats_read
              ));
      end
      job.dst_beats_read = beat + 1;
    end else begin
      if (beat != job.src_beats_read) begin
        error($sformatf(
              "job %0d read source table beat %0d, expected beat %0d",
              job.number,
              beat,
              job.src_beats_read
              ));
      end
      job.src_beats_read = beat + 1;
    end
  endfunction

  function void observe_page_read(shr_kvq_read read);
    shr_kvq_job job;
    int index;
    int slot;
    int burst;
    page_bytes_read += 64 * read.beats;
    job = job_of_page_read(read.addr, index);
    if (job == null) begin
      error($sformatf("page read at %h (ID %0d) is no burst of a job's pages", read.addr, read.id));
      return;
    end
    read.job = job;
    read.is_page = 1;
    first_read(job, read.cycle);
    read.page = index / 16;
    read.half = index / 8 % 2;
    burst = index % 8;
    job.reads_open++;
    job.bytes_read += 64 * read.beats;
    order_reads(job, "page read", page_read_job);
    if (index != job.next_read) begin
      error($sformatf(
            "job %0d read page %0d half %0d burst %0d, expected page %0d half %0d burst %0d",
            job.number,
            read.page,
            read.half,
            burst,
            job.next_read / 16,
            job.next_read / 8 % 2,
            job.next_read % 8
            ));
    end
    job.next_read = index + 1;
    if (read.beats != 8) error($sformatf("page read at %h of %0d beats", read.addr, read.beats));
    if (read.id % 8 != burst) begin
      error($sformatf("burst %0d of a half read with ID %0d", burst, read.id));
    end
    if (read.page / 16 >= job.src_beats_read || read.page / 16 >= job.dst_beats_read) begin
      error($sformatf(
            "job %0d read page %0d before both table beats that map it", job.number, read.page));
    end
    if (!job.valid_job()) begin
      error($sformatf("job %0d failed validation and read page %0d", job.number, read.page));
    end else if (read.page >= page_limit(job)) begin
      error($sformatf(
            "job %0d read page %0d, at or past page %0d, which must not be read",
            job.number,
            read.page,
            page_limit(
                job
            )
            ));
    end

    // the eight bursts of a half share one half-slot
    slot = read.id / 8;
    if (burst == 0) begin
      if (last_slot == 7 && slot == 0) coverage.hit("half_slot_wrap");
      last_slot = slot;
      coverage.sample_slot(slot);
    end else if (slot != last_slot) begin
      error($sformatf(
            "burst %0d of job %0d page %0d half %0d on slot %0d, its half on slot %0d",
            burst,
            job.number,
            read.page,
            read.half,
            slot,
            last_slot
            ));
    end
  endfunction

  function longint unsigned page_addr(shr_kvq_job job, int index);
    return (job.src_frames[index/16] + 4096 * (index / 8 % 2) + 512 * (index % 8)) &
        64'hff_ffff_ffff;
  endfunction

  // The next burst of a job in flight, or failing that any burst of the job
  // whose reads were last seen, for the message.
  function shr_kvq_job job_of_page_read(longint unsigned addr, output int index);
    foreach (jobs[i]) begin
      shr_kvq_job job;
      job = jobs[i];
      if (job.completed || !job.valid_job()) continue;
      if (job.next_read < 16 * job.src_frames.size() && page_addr(job, job.next_read) == addr) begin
        index = job.next_read;
        return job;
      end
    end
    foreach (jobs[i]) begin
      if (jobs[i].number != page_read_job) continue;
      for (int candidate = 0; candidate < 16 * jobs[i].src_frames.size(); candidate++) begin
        if (page_addr(jobs[i], candidate) == addr) begin
          index = candidate;
          return jobs[i];
        end
      end
    end
    return null;
  endfunction

  // First page that must not be read: the failing page of a table fault or
  // address fault, and five pages past a failing K or V read, which is more
  // than eight half-slots can hold.
  function int page_limit(shr_kvq_job job);
    logic [7:0] status;
    int failing;
    status  = job.expect_.read_fail_status;
    failing = int'(job.expect_.read_fail_page);
    if (failing >= int'(job.expect_.page_count)) return int'(job.expect_.page_count);
    if (status == 8'h08 || status[3:0] inside {4'd1, 4'd2}) return failing;
    return failing + 5;
  endfunction

  function void observe_read_beat(shr_kvq_read read, logic [1:0] resp, longint unsigned cycle);
    shr_kvq_job job;
    read.received++;
    read_beats++;
    job = read.job;
    if (resp != 2'b00) coverage.hit(resp == 2'b11 ? "read_decerr" : "read_slverr");
    if (job == null) begin
      if (resp != 2'b00) coverage.hit("descriptor_read_error");
      return;
    end
    if (read.is_page) begin
      if (job.first_page_beat == 0) begin
        job.first_page_beat  = cycle;
        job.first_beat_count = read_beats;
      end
      job.last_page_beat  = cycle;
      job.last_beat_count = read_beats;
      job.page_beats++;
    end
    if (read.received == read.beats) job.reads_open--;
  endfunction

  // WRITES
  function void observe_write(longint unsigned addr, int beats, shr_line_t data[$],
                              longint unsigned aw_cycle);
    shr_kvq_write write;
    write = new();
    write.addr = addr;
    write.beats = beats;
    write.aw_cycle = aw_cycle;
    bytes_written += 64 * beats;
    write_beats += beats;
    if (in_range(addr, comp_base, 64 * comp_size)) begin
      write.record = 1;
      record_bytes += 64 * beats;
      observe_record(addr, beats, data);
    end else begin
      frame_bytes += 64 * beats;
      write.job = observe_frame_write(addr, beats, data);
      if (write.job != null) begin
        write.job.bursts_open++;
        order_write(write.job, addr, beats);
      end
    end
    writes_open.push_back(write);
  endfunction

  function shr_kvq_job observe_frame_write(longint unsigned addr, int beats, shr_line_t data[$]);
    shr_kvq_job owner;
    owner = null;
    for (int beat = 0; beat < beats; beat++) begin
      longint unsigned line_addr;
      shr_kvq_job job;
      line_addr = addr + 64 * beat;
      job = null;
      if (expected.exists(line_addr >> 6)) begin
        shr_kvq_line_slot slot;
        if (expected[line_addr>>6].size() == 0) begin
          error($sformatf("line %h written more often than its jobs write it", line_addr));
          continue;
        end
        slot = expected[line_addr>>6].pop_front();
        job  = slot.job;
        job.lines_open--;
        if (data[beat] !== slot.data) report_line(job, line_addr, data[beat], slot.data);
        else job.lines_written++;
        slot.written = 1;
      end else begin
        foreach (pending[i]) begin
          if (pending[i].expect_.is_undefined(line_addr)) begin
            job = pending[i];
            break;
          end
        end
        if (job == null) begin
          error($sformatf("write of line %h outside every job's expected lines", line_addr));
        end else if (optional.exists(line_addr >> 6) && data[beat] !== optional[line_addr>>6]) begin
          report_line(job, line_addr, data[beat], optional[line_addr>>6]);
        end
      end
      if (job != null) begin
        if (job.completed)
          error($sformatf("job %0d wrote %h after its record", job.number, line_addr));
        job.bytes_written += 64;
        if (owner == null) owner = job;
      end
    end
    return owner;
  endfunction

  // A job's bursts go out page by page: K as four bursts, V as four, then the
  // five-beat trailer, each in address order.
  function void order_write(shr_kvq_job job, longint unsigned addr, int beats);
    longint unsigned wanted;
    int page;
    int burst;
    page  = job.next_write / 9;
    burst = job.next_write % 9;
    if (page >= job.dst_frames.size()) begin
      error($sformatf("job %0d wrote %h after the trailer of its last page", job.number, addr));
      return;
    end
    wanted = job.dst_frames[page] + 512 * burst;
    if (addr != wanted || beats != (burst == 8 ? 5 : 8)) begin
      error($sformatf(
            "job %0d wrote %0d beats at %h, expected page %0d burst %0d at %h",
            job.number,
            beats,
            addr,
            page,
            burst,
            wanted
            ));
    end
    job.next_write++;
  endfunction

  // The first differing byte of a line, with the part of the frame it lies in.
  function void report_line(shr_kvq_job job, longint unsigned addr, shr_line_t seen,
                            shr_line_t wanted);
    int page;
    longint unsigned offset;
    string part;
    int first;
    page   = -1;
    offset = 0;
    foreach (job.dst_frames[i]) begin
      if (addr >= job.dst_frames[i] && addr < job.dst_frames[i] + 4608) begin
        page   = i;
        offset = addr - job.dst_frames[i];
      end
    end
    if (offset < 2048) part = "K codes";
    else if (offset < 4096) part = "V codes";
    else part = "trailer";
    first = 0;
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      if (seen[8*byte_index+:8] !== wanted[8*byte_index+:8]) begin
        first = byte_index;
        break;
      end
    end
    error($sformatf(
          "job %0d page %0d %s at +%0d byte %0d: wrote %h, model %h (line %h)",
          job.number,
          page,
          part,
          offset,
          first,
          seen[8*first+:8],
          wanted[8*first+:8],
          addr
          ));
  endfunction

  function void observe_record(longint unsigned addr, int beats, shr_line_t data[$]);
    shr_kvq_job job;
    shr_kvq_line_t record;
    job = null;
    foreach (pending[i]) begin
      if (pending[i].comp_index < 0) begin
        job = pending[i];
        break;
      end
    end
    if (job == null) begin
      error($sformatf("completion record at %h with no job waiting for one", addr));
      return;
    end
    job.comp_index = next_comp_index;
    if (beats != 1 || addr != comp_base + 64 * next_comp_index) begin
      error($sformatf(
            "record of job %0d at %h of %0d beats, expected slot %0d at %h",
            job.number,
            addr,
            beats,
            next_comp_index,
            comp_base + 64 * next_comp_index
            ));
    end
    next_comp_index = (next_comp_index + 1) % comp_size;
    record = job.expect_.record_line();
    if (data[0] !== record) begin
      error($sformatf(
            "job %0d record: status %h pages %0d nonfinite %0b cookie %h index %0d, model status %h pages %0d nonfinite %0b cookie %h index %0d (%s)",
            job.number,
            data[0][39:32],
            data[0][79:64],
            data[0][80],
            data[0][31:0],
            data[0][63:48],
            record[39:32],
            record[79:64],
            record[80],
            record[31:0],
            record[63:48],
            job.item.describe()
            ));
      if (data[0][511:81] !== '0)
        error($sformatf("job %0d record has nonzero reserved bits", job.number));
    end
    if (job.reads_open != 0) begin
      error(
          $sformatf(
          "record of job %0d written with %0d of its reads outstanding", job.number, job.reads_open
          ));
    end
    if (job.bursts_open != 0) begin
      error(
          $sformatf(
          "record of job %0d written with %0d of its bursts unanswered", job.number, job.bursts_open
          ));
    end
    if (job.lines_written != job.expect_.lines.size()) begin
      error($sformatf(
            "record of job %0d written after %0d of its %0d lines",
            job.number,
            job.lines_written,
            job.expect_.lines.size()
            ));
    end
  endfunction

  function void observe_write_response(logic [1:0] resp, longint unsigned cycle);
    shr_kvq_write write;
    shr_kvq_job   job;
    if (writes_open.size() == 0) begin
      error("B with no write burst outstanding");
      return;
    end
    write = writes_open.pop_front();
    if (write.record) begin
      observe_record_response(resp, cycle);
      return;
    end
    job = write.job;
    if (job == null) return;
    job.bursts_open--;
    if (resp != 2'b00 && !job.write_failed) begin
      job.write_failed = 1;
      job.bytes_read_at_write_error = job.bytes_read;
    end
  endfunction

  function void observe_record_response(logic [1:0] resp, longint unsigned cycle);
    shr_kvq_job job;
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
      coverage.hit(resp == 2'b11 ? "completion_decerr" : "completion_slverr");
    end else begin
      perf_jobs++;
      if (job.desc.irq) irq_expected |= KVQ_IRQ_DONE;
      if (job.expect_.status != 8'h00) irq_expected |= KVQ_IRQ_ERROR;
      coverage.sample_job(job);
    end
    check_job(job);
  endfunction

  // Checks of a job once its record is answered.
  function void check_job(shr_kvq_job job);
    int missing;
    missing = job.lines_open;
    if (missing != 0)
      error($sformatf("job %0d left %0d expected lines unwritten", job.number, missing));
    if (errors == job.errors_at_start) passes++;
  endfunction

  function void report_jobs();
    foreach (jobs[i]) begin
      if (jobs[i].rung && !jobs[i].completed) begin
        error($sformatf("job %0d (%s) never completed", jobs[i].number, jobs[i].item.describe()));
      end
    end
  endfunction

endclass
