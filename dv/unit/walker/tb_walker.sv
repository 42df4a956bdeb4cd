// Testbench of the page walker, playing the front end, the AXI engine and the selector.
module tb_walker;
  import shr_pkg::*;

  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned READ_LATENCY_MIN = 150;
  localparam int unsigned READ_LATENCY_SPREAD = 150;

  typedef struct {
    int         job;
    logic       bt;
    addr_t      addr;
    len_t       len;
    class_e     cls;
    page_t      page;
    logic [2:0] part;
    logic [4:0] tokens;
    logic       last;
    status_t    status;
    longint     cycle;
  } read_t;

  typedef struct {
    read_t  read;
    int     job;
    longint due;
    logic   walker;
    logic   error;
    resp_t  resp;
    logic   notified;
    data_t  data[8];
  } slot_t;

  typedef struct {
    int    job;
    addr_t addr;
    int    beat;
    data_t data;
  } write_t;

  typedef struct {
    int    job;
    addr_t addr;
    resp_t resp;
    int    delay;
  } error_t;

  typedef struct {
    longint due;
    int     job;
    resp_t  resp;
    addr_t  addr;
    data_t  data[8];
  } b_t;

  typedef struct {
    int    job;
    job_t  tag;
    page_t page;
    logic  last;
    logic  none;
  } scan_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always #5 clk = ~clk;

  // DUT
  logic                   fe_walker_dispatch_valid = 1'b0;
  logic                   walker_fe_dispatch_ready;
  job_t                   fe_walker_dispatch_job = '0;
  job_params_t [JOBS-1:0] fe_all_job_params = '0;
  logic                   walker_fe_done_valid;
  done_t                  walker_fe_done;
  logic                   walker_fe_pass1;
  logic                   walker_fe_pass2;
  logic                   walker_axi_rd_valid;
  logic                   axi_walker_rd_ready = 1'b0;
  rd_req_t                walker_axi_rd_req;
  logic                   axi_walker_rd_error_valid = 1'b0;
  job_t                   axi_walker_rd_error_job = '0;
  logic                   axi_walker_beat_valid = 1'b0;
  logic                   walker_axi_beat_ready;
  stream_t                axi_walker_beat = '0;
  logic                   topk_walker_scan_valid = 1'b0;
  logic                   walker_topk_scan_ready;
  scan_t                  topk_walker_scan = '0;
  logic                   walker_axi_summary_wr_valid;
  logic                   axi_walker_summary_wr_ready = 1'b0;
  wr_beat_t               walker_axi_summary_wr;
  logic                   axi_walker_summary_b_valid = 1'b0;
  resp_t                  axi_walker_summary_b_resp = RESP_OKAY;
  logic                   walker_axi_list_wr_valid;
  logic                   axi_walker_list_wr_ready = 1'b0;
  wr_beat_t               walker_axi_list_wr;
  logic                   axi_walker_list_b_valid = 1'b0;
  resp_t                  axi_walker_list_b_resp = RESP_OKAY;

  shr_walker u_walker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .fe_walker_dispatch_valid   (fe_walker_dispatch_valid),
      .walker_fe_dispatch_ready   (walker_fe_dispatch_ready),
      .fe_walker_dispatch_job     (fe_walker_dispatch_job),
      .fe_all_job_params          (fe_all_job_params),
      .walker_fe_done_valid       (walker_fe_done_valid),
      .walker_fe_done             (walker_fe_done),
      .walker_fe_pass1            (walker_fe_pass1),
      .walker_fe_pass2            (walker_fe_pass2),
      .walker_axi_rd_valid        (walker_axi_rd_valid),
      .axi_walker_rd_ready        (axi_walker_rd_ready),
      .walker_axi_rd_req          (walker_axi_rd_req),
      .axi_walker_rd_error_valid  (axi_walker_rd_error_valid),
      .axi_walker_rd_error_job    (axi_walker_rd_error_job),
      .axi_walker_beat_valid      (axi_walker_beat_valid),
      .walker_axi_beat_ready      (walker_axi_beat_ready),
      .axi_walker_beat            (axi_walker_beat),
      .topk_walker_scan_valid     (topk_walker_scan_valid),
      .walker_topk_scan_ready     (walker_topk_scan_ready),
      .topk_walker_scan           (topk_walker_scan),
      .walker_axi_summary_wr_valid(walker_axi_summary_wr_valid),
      .axi_walker_summary_wr_ready(axi_walker_summary_wr_ready),
      .walker_axi_summary_wr      (walker_axi_summary_wr),
      .axi_walker_summary_b_valid (axi_walker_summary_b_valid),
      .axi_walker_summary_b_resp  (axi_walker_summary_b_resp),
      .walker_axi_list_wr_valid   (walker_axi_list_wr_valid),
      .axi_walker_list_wr_ready   (axi_walker_list_wr_ready),
      .walker_axi_list_wr         (walker_axi_list_wr),
      .axi_walker_list_b_valid    (axi_walker_list_b_valid),
      .axi_walker_list_b_resp     (axi_walker_list_b_resp)
  );

  // VECTORS
  int job_count = 0;
  job_params_t params[MAX_JOBS];
  status_t expect_end[MAX_JOBS];
  bit end_prefix[MAX_JOBS];
  bit expect_done_seen[MAX_JOBS];
  status_t expect_done[MAX_JOBS];
  bit lookahead[MAX_JOBS];
  bit slow_scan[MAX_JOBS];
  page_t scans[MAX_JOBS][$];
  read_t expect_reads[$];
  write_t expect_list[$];
  write_t expect_summary[$];
  int expect_summary_jobs[$];
  error_t read_errors[$];
  error_t write_errors[$];
  data_t memory[addr_t];

  task automatic fail(input string message);
    failed++;
    $error("%s", message);
  endtask

  task automatic load_vectors();
    string path;
    string line;
    string kind;
    int file;
    int fields;
    int unsigned job;
    int unsigned a, b, c, d, e, f, g, h, i, j, k;
    addr_t addr, addr2, addr3, addr4, addr5;
    data_t data;
    read_t read;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, file
    ) > 0) begin
      fields = $sscanf(line, "%s", kind);
      if (fields != 1) continue;
      case (kind)
        "jobs":  fields = $sscanf(line, "jobs %h", job_count) + 1;
        "mem": begin
          fields = $sscanf(line, "mem %h %h", addr, data);
          memory[addr] = data;
        end
        "job": begin
          fields = $sscanf(
              line,
              "job %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              job,
              a,
              b,
              c,
              d,
              e,
              f,
              g,
              h,
              i,
              j,
              addr,
              addr2,
              addr3,
              addr4,
              addr5
          );
          params[job] = '0;
          params[job].opcode = opcode_e'(a);
          params[job].page_list = b[0];
          params[job].heads = 3'(c);
          params[job].topk = TOPK_W'(d);
          params[job].length = LENGTH_W'(e);
          params[job].pages = count_t'(f);
          params[job].last_tokens = 5'(g);
          params[job].full_select = h[0];
          params[job].append_page = page_t'(i);
          params[job].append_slot = 4'(j);
          params[job].block_table = addr;
          params[job].pool = addr2;
          params[job].query = addr3;
          params[job].output_addr = addr4;
          params[job].page_list_addr = addr5;
        end
        "read": begin
          fields = $sscanf(line, "read %h %h %h %h %h %h %h %h %h", job, a, addr, b, c, d, e, f, g);
          read = '{default: '0, cls: CLASS_DESC};
          read.job = job;
          read.bt = a[0];
          read.addr = addr;
          read.len = len_t'(b);
          read.cls = class_e'(c);
          read.page = page_t'(d);
          read.part = 3'(e);
          read.tokens = 5'(f);
          read.last = g[0];
          expect_reads.push_back(read);
        end
        "scan": begin
          fields = $sscanf(line, "scan %h %h", job, a);
          scans[job].push_back(page_t'(a));
        end
        "end": begin
          fields = $sscanf(line, "end %h %h %h", job, a, b);
          expect_end[job] = status_t'(a);
          end_prefix[job] = b[0];
        end
        "done": begin
          fields = $sscanf(line, "done %h %h", job, a);
          expect_done_seen[job] = 1'b1;
          expect_done[job] = status_t'(a);
        end
        "list": begin
          fields = $sscanf(line, "list %h %h %h", job, addr, data);
          expect_list.push_back('{job, addr, 0, data});
        end
        "sum": begin
          fields = $sscanf(line, "sum %h %h %h %h", job, addr, a, data);
          expect_summary.push_back('{job, addr, int'(a), data});
          if (a == 0) expect_summary_jobs.push_back(job);
        end
        "rerr": begin
          fields = $sscanf(line, "rerr %h %h %h", job, addr, a);
          read_errors.push_back('{job, addr, resp_t'(a), 0});
        end
        "werr": begin
          fields = $sscanf(line, "werr %h %h %h %h", job, addr, a, b);
          write_errors.push_back('{job, addr, resp_t'(a), int'(b)});
        end
        "lookahead": begin
          fields = $sscanf(line, "lookahead %h", job) + 1;
          lookahead[job] = 1'b1;
        end
        "slow": begin
          fields = $sscanf(line, "slow %h", job) + 1;
          slow_scan[job] = 1'b1;
        end
        default: $fatal(1, "unknown vector record: %s", line);
      endcase
      if (fields < 2) $fatal(1, "bad vector record: %s", line);
    end
    $fclose(file);
    if (job_count == 0 || job_count > MAX_JOBS) $fatal(1, "%0d jobs in %s", job_count, path);
  endtask

  // MODEL STATE
  int tag_job[JOBS];
  bit tag_busy[JOBS];
  bit attend_ended[MAX_JOBS];
  bit attend_failed[MAX_JOBS];
  bit scan_sent[MAX_JOBS];
  bit job_failed[MAX_JOBS];
  status_t job_status[MAX_JOBS];
  addr_t hazard[int];
  int next_job = 0;
  int issue_job = 0;
  int jobs_finished = 0;
  read_t got_reads[$];
  write_t got_list[$];
  status_t got_done[MAX_JOBS];
  int got_done_count[MAX_JOBS];
  longint pass1_cycles[MAX_JOBS];
  longint pass2_cycles[MAX_JOBS];
  slot_t slots[$];
  int beat_index = 0;
  bit presenting = 1'b0;
  scan_item_t scan_queue[$];
  write_t summary_beats[$];
  b_t summary_b[$];
  b_t list_b[$];
  longint last_summary_due = 0;
  longint last_list_due = 0;
  int list_outstanding = 0;
  int list_answered[MAX_JOBS];

  function automatic bit is_walker_class(input class_e cls);
    return cls inside {CLASS_BT_PASS1, CLASS_BT_PASS2, CLASS_BT_APPEND, CLASS_APPEND_KEY,
                       CLASS_APPEND_SUMMARY, CLASS_END_APPEND};
  endfunction

  function automatic bit is_bt_class(input class_e cls);
    return cls inside {CLASS_BT_PASS1, CLASS_BT_PASS2, CLASS_BT_APPEND};
  endfunction

  function automatic int find_write_error(input int job, input addr_t addr);
    foreach (write_errors[index]) begin
      if (write_errors[index].job == job && write_errors[index].addr == addr) return index;
    end
    return -1;
  endfunction

  // READ REQUESTS
  task automatic accept_read(input rd_req_t req);
    slot_t slot;
    read_t read;
    int job;
    job = tag_job[req.tag.job];
    if (!tag_busy[req.tag.job]) fail($sformatf("read for idle job tag %0d", req.tag.job));
    if (job != issue_job) begin
      fail($sformatf("read of job %0d while job %0d is being issued", job, issue_job));
    end
    read = '{default: '0, cls: CLASS_DESC};
    read.job = job;
    read.bt = is_bt_class(req.tag.cls);
    read.addr = req.addr;
    read.len = req.len;
    read.cls = req.tag.cls;
    read.page = req.tag.page;
    read.part = req.tag.part;
    read.tokens = req.tag.tokens;
    read.last = req.tag.last;
    read.status = req.status;
    read.cycle = cycle;
    got_reads.push_back(read);
    slot = '{default: '0};
    slot.read = read;
    slot.job = job;
    slot.walker = is_walker_class(req.tag.cls);
    slot.due = cycle + READ_LATENCY_MIN + $urandom_range(0, READ_LATENCY_SPREAD);
    if (req.tag.cls inside {CLASS_END_ATTEND, CLASS_END_APPEND}) begin
      slot.due = cycle + 1;
      issue_job++;
    end else begin
      for (int beat = 0; beat <= int'(req.len); beat++) begin
        addr_t beat_addr;
        beat_addr = req.addr + addr_t'(64 * beat);
        if (memory.exists(beat_addr)) slot.data[beat] = memory[beat_addr];
        else if (is_bt_class(req.tag.cls)) begin
          fail($sformatf("job %0d reads block-table beat %h outside the table", job, beat_addr));
        end
      end
      foreach (read_errors[index]) begin
        if (read_errors[index].job == job && read_errors[index].addr == req.addr) begin
          slot.error = 1'b1;
          slot.resp  = read_errors[index].resp;
        end
      end
    end
    if (req.tag.cls inside {CLASS_SUMMARY, CLASS_APPEND_SUMMARY}) begin
      foreach (hazard[other]) begin
        if (other != job && hazard[other] == req.addr) begin
          fail($sformatf(
               "job %0d reads summary %h while job %0d's write is outstanding", job, req.addr, other
               ));
        end
      end
    end
    if (req.tag.cls == CLASS_APPEND_KEY) begin
      hazard[job] = req.addr - addr_t'(256 * params[job].append_slot) + addr_t'(SUMMARY_OFFSET);
    end
    slots.push_back(slot);
  endtask

  // STREAM DELIVERY
  task automatic retire_beat();
    slot_t slot;
    page_t pages[$];
    slot = slots[0];
    if (slot.error && beat_index == 0 && !job_failed[slot.job]) begin
      job_failed[slot.job] = 1'b1;
      job_status[slot.job] = (slot.resp == RESP_DECERR ? STATUS_READ_DECERR : STATUS_READ_SLVERR) |
          status_t'(slot.read.cls);
    end
    if (beat_index < int'(slot.read.len)) begin
      beat_index++;
      return;
    end
    beat_index = 0;
    void'(slots.pop_front());
    case (slot.read.cls)
      CLASS_SUMMARY: begin
        if (slot.read.last && !job_failed[slot.job] && !scan_sent[slot.job]) begin
          scan_sent[slot.job] = 1'b1;
          pages = scans[slot.job];
          foreach (pages[index]) begin
            scan_queue.push_back('{slot.job, job_t'(slot.job % JOBS), pages[index],
                                 index == pages.size() - 1, 1'b0});
          end
        end
      end
      CLASS_END_ATTEND: begin
        // A marker that finds no scan of its job, full-select jobs included, gets the abort item.
        if (!scan_sent[slot.job]) begin
          scan_sent[slot.job] = 1'b1;
          scan_queue.push_back('{slot.job, job_t'(slot.job % JOBS), '0, 1'b1, 1'b1});
        end
        attend_ended[slot.job]  = 1'b1;
        attend_failed[slot.job] = job_failed[slot.job] || slot.read.status != STATUS_OK;
      end
      CLASS_END_APPEND: begin
        if (job_failed[slot.job] || slot.read.status != STATUS_OK) void'(hazard.delete(slot.job));
      end
      default: ;
    endcase
  endtask

  function automatic stream_t present_beat();
    stream_t beat;
    slot_t   slot;
    slot = slots[0];
    beat = '0;
    beat.tag.job = job_t'(slot.job % JOBS);
    beat.tag.cls = slot.read.cls;
    beat.tag.page = slot.read.page;
    beat.tag.part = slot.read.part;
    beat.tag.tokens = slot.read.tokens;
    beat.tag.last = slot.read.last;
    beat.beat = 3'(beat_index);
    beat.data = slot.data[beat_index];
    if (slot.error && beat_index == 0) begin
      beat.error = 1'b1;
      beat.status = (slot.resp == RESP_DECERR ? STATUS_READ_DECERR : STATUS_READ_SLVERR) |
          status_t'(slot.read.cls);
    end
    if (slot.read.cls == CLASS_END_APPEND) begin
      beat.status = job_failed[slot.job] ? job_status[slot.job] : slot.read.status;
    end
    return beat;
  endfunction

  // MODEL CLOCK
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // front end
      if (fe_walker_dispatch_valid && walker_fe_dispatch_ready) begin
        fe_walker_dispatch_valid <= 1'b0;
        next_job++;
      end else if (!fe_walker_dispatch_valid && next_job < job_count &&
                   !tag_busy[next_job % JOBS]) begin
        fe_all_job_params[next_job%JOBS] <= params[next_job];
        tag_job[next_job%JOBS]  = next_job;
        tag_busy[next_job%JOBS] = 1'b1;
        fe_walker_dispatch_job   <= job_t'(next_job % JOBS);
        fe_walker_dispatch_valid <= 1'b1;
      end
      if (walker_fe_pass1) pass1_cycles[issue_job]++;
      if (walker_fe_pass2) pass2_cycles[issue_job]++;

      // read requests and error notices
      if (walker_axi_rd_valid && axi_walker_rd_ready) accept_read(walker_axi_rd_req);
      axi_walker_rd_ready <= slots.size() < ROB_SLOTS && $urandom_range(0, 99) < 85;
      axi_walker_rd_error_valid <= 1'b0;
      foreach (slots[index]) begin
        if (slots[index].error && !slots[index].notified && cycle >= slots[index].due) begin
          slots[index].notified = 1'b1;
          axi_walker_rd_error_valid <= 1'b1;
          axi_walker_rd_error_job   <= job_t'(slots[index].job % JOBS);
          break;
        end
      end

      // ordered stream
      if (presenting && walker_axi_beat_ready) begin
        presenting = 1'b0;
        retire_beat();
      end else if (!presenting && slots.size() != 0 && !slots[0].walker &&
                   cycle >= slots[0].due && $urandom_range(
              0, 9
          ) != 0) begin
        retire_beat();
      end
      if (!presenting && slots.size() != 0 && slots[0].walker && cycle >= slots[0].due) begin
        presenting = 1'b1;
        axi_walker_beat <= present_beat();
      end
      axi_walker_beat_valid <= presenting;

      // selector
      if (topk_walker_scan_valid && walker_topk_scan_ready) begin
        void'(scan_queue.pop_front());
        topk_walker_scan_valid <= 1'b0;
      end else if (!topk_walker_scan_valid && scan_queue.size() != 0 && $urandom_range(
              0, slow_scan[scan_queue[0].job] ? 15 : 3
          ) == 0) begin
        topk_walker_scan_valid <= 1'b1;
        topk_walker_scan <= '{
            scan_queue[0].tag,
            scan_queue[0].page,
            scan_queue[0].last,
            scan_queue[0].none
        };
      end

      // summary writes
      axi_walker_summary_b_valid <= 1'b0;
      if (walker_axi_summary_wr_valid && axi_walker_summary_wr_ready) begin
        summary_beats.push_back('{0, walker_axi_summary_wr.addr, summary_beats.size(),
                                walker_axi_summary_wr.data});
        if (walker_axi_summary_wr.len != 3'd7) fail("summary write burst is not 8 beats");
        if (expect_summary_jobs.size() != 0 &&
            walker_axi_summary_wr.job != job_t'(expect_summary_jobs[0] % JOBS)) begin
          fail("summary write carries another job's tag");
        end
        if (walker_axi_summary_wr.last != (summary_beats.size() == 8)) begin
          fail("summary write last flag misplaced");
        end
        if (summary_beats.size() == 8) write_summary();
      end
      axi_walker_summary_wr_ready <= $urandom_range(0, 99) < 70;
      if (summary_b.size() != 0 && cycle >= summary_b[0].due) begin
        b_t b;
        b = summary_b.pop_front();
        axi_walker_summary_b_valid <= 1'b1;
        axi_walker_summary_b_resp  <= b.resp;
        if (b.resp == RESP_OKAY) begin
          for (int beat = 0; beat < 8; beat++) memory[b.addr+addr_t'(64*beat)] = b.data[beat];
        end
        void'(hazard.delete(b.job));
      end

      // page-list writes
      axi_walker_list_b_valid <= 1'b0;
      if (walker_axi_list_wr_valid && axi_walker_list_wr_ready) write_list();
      axi_walker_list_wr_ready <= $urandom_range(0, 99) < 70;
      if (list_b.size() != 0 && cycle >= list_b[0].due) begin
        b_t b;
        b = list_b.pop_front();
        axi_walker_list_b_valid <= 1'b1;
        axi_walker_list_b_resp  <= b.resp;
        list_outstanding--;
        list_answered[b.job]++;
      end

      // done reports and job retirement
      if (walker_fe_done_valid) begin
        int job;
        job = tag_job[walker_fe_done.job];
        if (!tag_busy[walker_fe_done.job] || params[job].opcode != OP_APPEND) begin
          fail($sformatf("done report for tag %0d, which holds no append", walker_fe_done.job));
        end else begin
          got_done[job] = walker_fe_done.status;
          got_done_count[job]++;
          tag_busy[walker_fe_done.job] = 1'b0;
          jobs_finished++;
        end
      end
      // A failed attend completes on its end marker, while the selector may still be sending
      // its items. Any other attend completes only after its last selected page.
      for (int tag = 0; tag < JOBS; tag++) begin
        if (tag_busy[tag] && params[tag_job[tag]].opcode == OP_ATTEND &&
            attend_ended[tag_job[tag]] &&
            (attend_failed[tag_job[tag]] || !scan_pending(
                tag_job[tag]
            ))) begin
          tag_busy[tag] = 1'b0;
          jobs_finished++;
        end
      end
    end
  end

  function automatic bit scan_pending(input int job);
    foreach (scan_queue[index]) if (scan_queue[index].job == job) return 1'b1;
    return 1'b0;
  endfunction

  task automatic write_summary();
    b_t b;
    int job;
    int error;
    if (expect_summary_jobs.size() == 0) begin
      fail($sformatf("unexpected summary write to %h", summary_beats[0].addr));
      summary_beats.delete();
      return;
    end
    job = expect_summary_jobs.pop_front();
    b = '{default: '0};
    b.job = job;
    b.addr = summary_beats[0].addr;
    foreach (expect_summary[index]) begin
      if (expect_summary[index].job == job) begin
        int beat;
        beat = expect_summary[index].beat;
        if (summary_beats[beat].addr != expect_summary[index].addr ||
            summary_beats[beat].data != expect_summary[index].data) begin
          fail($sformatf(
               "job %0d summary beat %0d: got %h at %h, expected %h at %h",
               job,
               beat,
               summary_beats[beat].data,
               summary_beats[beat].addr,
               expect_summary[index].data,
               expect_summary[index].addr
               ));
        end else begin
          passed++;
        end
      end
      b.data[expect_summary[index].beat] = summary_beats[expect_summary[index].beat].data;
    end
    error  = find_write_error(job, b.addr);
    b.resp = error >= 0 ? write_errors[error].resp : RESP_OKAY;
    b.due  = cycle + (error >= 0 ? write_errors[error].delay : $urandom_range(10, 60));
    if (b.due <= last_summary_due) b.due = last_summary_due + 1;
    last_summary_due = b.due;
    summary_b.push_back(b);
    summary_beats.delete();
  endtask

  task automatic write_list();
    b_t b;
    int job;
    int error;
    job = -1;
    foreach (params[index]) begin
      if (index < job_count && params[index].opcode == OP_ATTEND && params[index].page_list &&
          walker_axi_list_wr.addr >= params[index].page_list_addr &&
          walker_axi_list_wr.addr < params[index].page_list_addr + 64 * 512) begin
        job = index;
      end
    end
    if (walker_axi_list_wr.len != '0 || !walker_axi_list_wr.last) begin
      fail("page-list write is not a single beat");
    end
    if (job < 0) begin
      fail($sformatf("page-list write to %h belongs to no job", walker_axi_list_wr.addr));
      return;
    end
    if (walker_axi_list_wr.job != job_t'(job % JOBS)) begin
      fail("page-list write carries another job's tag");
    end
    got_list.push_back('{job, walker_axi_list_wr.addr, 0, walker_axi_list_wr.data});
    b = '{default: '0};
    b.job = job;
    error = find_write_error(job, walker_axi_list_wr.addr);
    b.resp = error >= 0 ? write_errors[error].resp : RESP_OKAY;
    b.due = cycle + (error >= 0 ? write_errors[error].delay : $urandom_range(10, 60));
    if (b.due <= last_list_due) b.due = last_list_due + 1;
    last_list_due = b.due;
    list_b.push_back(b);
    list_outstanding++;
  endtask

  // END MARKER AND PAGE-LIST ORDER
  function automatic int list_beats(input int job);
    int beats;
    beats = 0;
    foreach (expect_list[index]) if (expect_list[index].job == job) beats++;
    return beats;
  endfunction

  always @(posedge clk) begin
    if (rst_n && walker_axi_rd_valid && axi_walker_rd_ready &&
        walker_axi_rd_req.tag.cls == CLASS_END_ATTEND) begin
      int job;
      job = tag_job[walker_axi_rd_req.tag.job];
      if (list_outstanding != 0 || (expect_end[job] == STATUS_OK && !end_prefix[job] &&
                                    list_answered[job] != list_beats(
              job
          ))) begin
        fail($sformatf(
             "end marker of job %0d issued with %0d of %0d page-list writes answered",
             job,
             list_answered[job],
             list_beats(
                 job
             )
             ));
      end
    end
  end

  // CHECKS
  function automatic bit same_read(input read_t got, input read_t expected);
    bit same;
    same = got.addr == expected.addr && got.len == expected.len && got.cls == expected.cls &&
        got.page == expected.page && got.last == expected.last;
    if (expected.cls inside {CLASS_KEY, CLASS_VALUE, CLASS_QUERY, CLASS_BT_PASS1}) begin
      same = same && got.part == expected.part;
    end
    if (expected.cls inside {CLASS_KEY, CLASS_VALUE}) same = same && got.tokens == expected.tokens;
    return same;
  endfunction

  function automatic string show(input read_t read);
    return $sformatf(
        "%s addr %h len %0d page %0d part %0d tokens %0d last %0d",
        read.cls.name(),
        read.addr,
        read.len,
        read.page,
        read.part,
        read.tokens,
        read.last
    );
  endfunction

  task automatic check_list(input int job, input bit bt, input bit prefix);
    read_t got[$];
    read_t expected[$];
    int mismatches;
    foreach (got_reads[index]) begin
      if (got_reads[index].job == job && got_reads[index].bt == bt &&
          !(got_reads[index].cls inside {CLASS_END_ATTEND, CLASS_END_APPEND})) begin
        got.push_back(got_reads[index]);
      end
    end
    foreach (expect_reads[index]) begin
      if (expect_reads[index].job == job && expect_reads[index].bt == bt) begin
        expected.push_back(expect_reads[index]);
      end
    end
    mismatches = 0;
    if (got.size() > expected.size() || (!prefix && got.size() != expected.size())) begin
      fail($sformatf(
           "job %0d: %0d %s reads issued, %0d expected",
           job,
           got.size(),
           bt ? "block-table" : "data",
           expected.size()
           ));
      mismatches++;
    end
    foreach (got[index]) begin
      if (index < expected.size() && !same_read(got[index], expected[index])) begin
        if (mismatches < 4) begin
          fail($sformatf(
               "job %0d read %0d: got %s, expected %s",
               job,
               index,
               show(
                   got[index]
               ),
               show(
                   expected[index]
               )
               ));
        end
        mismatches++;
      end
    end
    if (mismatches == 0) passed++;
    else failed++;
  endtask

  task automatic check_job(input int job);
    int ends;
    int last_index;
    bit prefix;
    write_t expected[$];
    write_t got[$];
    prefix = end_prefix[job] || expect_end[job] != STATUS_OK;
    check_list(job, 1'b0, end_prefix[job]);
    check_list(job, 1'b1, prefix);

    // end marker
    ends = 0;
    last_index = -1;
    foreach (got_reads[index]) begin
      if (got_reads[index].job == job) begin
        last_index = index;
        if (got_reads[index].cls inside {CLASS_END_ATTEND, CLASS_END_APPEND}) begin
          ends++;
          if (got_reads[index].status != expect_end[job]) begin
            fail($sformatf(
                 "job %0d: end marker status %h, expected %h",
                 job,
                 got_reads[index].status,
                 expect_end[job]
                 ));
          end else begin
            passed++;
          end
          if (got_reads[index].len != '0 || got_reads[index].cls !=
              (params[job].opcode == OP_APPEND ? CLASS_END_APPEND : CLASS_END_ATTEND)) begin
            fail($sformatf("job %0d: malformed end marker", job));
          end
        end
      end
    end
    if (ends != 1 || last_index < 0 ||
        !(got_reads[last_index].cls inside {CLASS_END_ATTEND, CLASS_END_APPEND})) begin
      fail($sformatf("job %0d: %0d end markers, or reads after it", job, ends));
    end

    // page list
    foreach (expect_list[index])
      if (expect_list[index].job == job) expected.push_back(expect_list[index]);
    foreach (got_list[index]) if (got_list[index].job == job) got.push_back(got_list[index]);
    if (got.size() > expected.size() || (!prefix && got.size() != expected.size())) begin
      fail($sformatf(
           "job %0d: %0d page-list beats written, %0d expected", job, got.size(), expected.size()));
    end else begin
      foreach (got[index]) begin
        if (got[index].addr != expected[index].addr || got[index].data != expected[index].data) begin
          fail($sformatf(
               "job %0d page-list beat %0d: got %h at %h, expected %h at %h",
               job,
               index,
               got[index].data,
               got[index].addr,
               expected[index].data,
               expected[index].addr
               ));
        end else begin
          passed++;
        end
      end
    end

    // done report
    if (expect_done_seen[job]) begin
      if (got_done_count[job] != 1 || got_done[job] != expect_done[job]) begin
        fail($sformatf(
             "job %0d: %0d done reports, status %h, expected one with %h",
             job,
             got_done_count[job],
             got_done[job],
             expect_done[job]
             ));
      end else begin
        passed++;
      end
    end else if (got_done_count[job] != 0) begin
      fail($sformatf("job %0d: done report from the walker for an attend job", job));
    end

    // pass windows
    if (params[job].opcode == OP_ATTEND && !prefix) begin
      if (params[job].full_select != (pass1_cycles[job] == 0) || pass2_cycles[job] == 0) begin
        fail($sformatf(
             "job %0d: pass-1 window %0d cycles, pass-2 window %0d cycles",
             job,
             pass1_cycles[job],
             pass2_cycles[job]
             ));
      end else begin
        passed++;
      end
    end

    if (lookahead[job]) check_lookahead(job);
  endtask

  // Each selected page's block-table beat must be issued before the K of the page three back.
  task automatic check_lookahead(input int job);
    read_t keys[$];
    read_t lines[$];
    int violations;
    foreach (got_reads[index]) begin
      if (got_reads[index].job == job && got_reads[index].cls == CLASS_KEY &&
          got_reads[index].part == 3'd0) begin
        keys.push_back(got_reads[index]);
      end
      if (got_reads[index].job == job && got_reads[index].cls == CLASS_BT_PASS2) begin
        lines.push_back(got_reads[index]);
      end
    end
    violations = 0;
    for (int index = 0; index + 3 < keys.size(); index++) begin
      foreach (lines[line]) begin
        if (lines[line].page <= keys[index+3].page &&
            (line + 1 == lines.size() || lines[line+1].page > keys[index+3].page) &&
            lines[line].cycle > keys[index].cycle) begin
          violations++;
        end
      end
    end
    if (violations != 0) begin
      fail($sformatf("job %0d: %0d pages with less than three pages of lookahead", job, violations
           ));
    end else passed++;
  endtask

  task automatic report_rates();
    longint gaps[$];
    longint previous;
    int previous_job;
    longint total;
    longint beats;
    previous_job = -2;
    foreach (got_reads[index]) begin
      if (got_reads[index].cls == CLASS_BT_APPEND) begin
        if (previous_job == got_reads[index].job - 1 &&
            params[previous_job].append_page >= 16 && params[previous_job].append_page < 32) begin
          gaps.push_back(got_reads[index].cycle - previous);
        end
        previous = got_reads[index].cycle;
        previous_job = got_reads[index].job;
      end
    end
    total = 0;
    foreach (gaps[index]) total += gaps[index];
    if (gaps.size() != 0) begin
      $display(
          "test-walker: append spacing over %0d independent appends: min %0d, max %0d, mean %0d cycles",
          gaps.size() + 1, gaps.min() [0], gaps.max() [0], total / gaps.size());
    end else begin
      fail("no append spacing measured");
    end
    beats = 0;
    foreach (got_reads[index]) begin
      if (got_reads[index].job == 4 && got_reads[index].cls inside {CLASS_KEY, CLASS_VALUE})
        beats += 8;
    end
    $display(
        "test-walker: job 4 (every selected page on a new line): %0d K and V beats in a %0d-cycle pass-2 window",
        beats, pass2_cycles[4]);
  endtask

  initial begin
    load_vectors();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (jobs_finished == job_count && slots.size() == 0 && scan_queue.size() == 0);
    repeat (2000) @(negedge clk);
    if (summary_b.size() != 0 || list_b.size() != 0 || expect_summary_jobs.size() != 0) begin
      fail("writes or responses left over at the end");
    end
    if (u_walker.scan_open_q != '0) begin
      fail($sformatf("%0d selection streams still open at the end", u_walker.scan_open_q));
    end
    for (int job = 0; job < job_count; job++) check_job(job);
    report_rates();
    $display("test-walker: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test-walker failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: issuing job %0d, next dispatch %0d, %0d slots held, %0d scan items",
             issue_job, next_job, slots.size(), scan_queue.size());
    if (slots.size() != 0)
      $display("watchdog: head slot %s of job %0d", show(slots[0].read), slots[0].job);
    $display("watchdog: walker in %s for tag %0d, abort %0d, producer %s at page %0d",
             u_walker.state_q.name(), u_walker.job_q, u_walker.abort_q, u_walker.prod_q.name(),
             u_walker.prod_page_q);
    $display("test-walker: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "test-walker: watchdog expired after %0d cycles (%0d of %0d jobs finished)",
           WATCHDOG_CYCLES, jobs_finished, job_count);
  end

endmodule
