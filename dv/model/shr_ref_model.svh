// Transaction-level reference model of attend and append jobs.

// READ CLASSES AND WRITE POINTS
localparam int SHR_CLASS_DESC = 0;
localparam int SHR_CLASS_BT_PASS1 = 1;
localparam int SHR_CLASS_BT_PASS2 = 2;
localparam int SHR_CLASS_BT_APPEND = 3;
localparam int SHR_CLASS_QUERY = 4;
localparam int SHR_CLASS_SUMMARY = 5;
localparam int SHR_CLASS_KEY = 6;
localparam int SHR_CLASS_VALUE = 7;
localparam int SHR_CLASS_APPEND_KEY = 8;
localparam int SHR_CLASS_APPEND_SUMMARY = 9;

localparam int SHR_WRITE_OUTPUT = 1;
localparam int SHR_WRITE_SUMMARY = 2;
localparam int SHR_WRITE_PAGE_LIST = 3;
localparam int SHR_WRITE_COMPLETION = 4;

localparam longint unsigned SHR_ADDR_LIMIT = 64'd1 << 40;
localparam int SHR_FRAME_BYTES = 8704;

typedef struct {
  longint unsigned addr;
  int beats;
  int cls;
  int page;  // logical page, or head for the query
  int group;  // pass-2 K and V: position in the page order K(0), K(1), V(0), ...
} shr_read_t;

typedef struct {
  longint unsigned addr;
  int beats;
  int point;
  bit required;  // must be written; otherwise it may be
  int first_line;  // index of its data in the job's write_lines, or -1 when unknown
} shr_write_t;

class shr_ref_job;
  shr_descriptor descriptor;
  int desc_index;
  int comp_index;
  longint unsigned comp_addr;
  logic [7:0] status;
  int pages;  // n
  int last_tokens;
  bit full_select;
  int reported_pages;
  shr_line_t record;

  int selected[$];
  logic [31:0] scores[int];
  longint unsigned frames[int];
  shr_read_t reads[$];  // every read the job may issue, in issue order where it is fixed
  shr_write_t writes[$];
  shr_line_t write_lines[$];

  int negative_query_channels;
  logic [15:0] result[4][128];
  logic [31:0] sums[4];
  real reference[4][128];  // float64 attention over the selected pages
  longint unsigned summary_addr;

  function bit is_attend();
    return descriptor.opcode == 4'd1;
  endfunction
endclass

class shr_ref_model;

  shr_memory_image image;
  int dump_fd;

  function new(shr_memory_image memory);
    image   = new(memory.hash_seed, memory);
    dump_fd = 0;
  endfunction

  // Forgets the model's own writes, as after a reset of the memory under test.
  function void forget();
    image.lines.delete();
  endfunction

  static function longint unsigned frame_addr(longint unsigned pool, longint unsigned frame);
    return pool + SHR_FRAME_BYTES * frame;
  endfunction

  static function bit frame_faults(longint unsigned pool, longint unsigned frame);
    return pool + SHR_FRAME_BYTES * (frame + 1) > SHR_ADDR_LIMIT;
  endfunction

  static function logic [7:0] read_status(int cls, logic [1:0] resp);
    return 8'((resp == 2'b11 ? 8'h20 : 8'h10) | cls);
  endfunction

  static function logic [7:0] write_status(int point, logic [1:0] resp);
    return 8'((resp == 2'b11 ? 8'h40 : 8'h30) + point);
  endfunction

  function void add_read(shr_ref_job job, longint unsigned addr, int beats, int cls, int page,
                         int group = 0);
    shr_read_t read;
    read.addr  = addr;
    read.beats = beats;
    read.cls   = cls;
    read.page  = page;
    read.group = group;
    job.reads.push_back(read);
  endfunction

  function void add_write(shr_ref_job job, longint unsigned addr, int beats, int point,
                          bit required, shr_line_t lines[$]);
    shr_write_t write;
    write.addr = addr;
    write.beats = beats;
    write.point = point;
    write.required = required;
    write.first_line = (lines.size() == beats) ? job.write_lines.size() : -1;
    if (lines.size() == beats) foreach (lines[i]) job.write_lines.push_back(lines[i]);
    job.writes.push_back(write);
  endfunction

  // VALIDATION
  function logic [7:0] validate(shr_descriptor d);
    int pages;
    int listed;
    if (d.opcode != 4'd1 && d.opcode != 4'd2) return 8'h01;
    if (d.opcode == 4'd1) begin
      if (d.heads < 1 || d.heads > 4) return 8'h02;
      if (d.topk < 1 || d.topk > 256) return 8'h03;
      if (d.length < 1 || d.length > 131072) return 8'h04;
    end
    if (d.block_table % 256 != 0 || d.pool % 512 != 0) return 8'h05;
    if (d.opcode == 4'd1) begin
      if (d.query % 256 != 0 || d.output_addr % 256 != 0) return 8'h05;
      if (d.page_list && d.page_list_addr % 64 != 0) return 8'h05;
      pages  = (int'(d.length) + 15) / 16;
      listed = (pages < int'(d.topk) + 5) ? pages : int'(d.topk) + 5;
      if (d.block_table + 4 * pages > SHR_ADDR_LIMIT) return 8'h06;
      if (d.query + 256 * d.heads > SHR_ADDR_LIMIT) return 8'h06;
      if (d.output_addr + 256 * d.heads > SHR_ADDR_LIMIT) return 8'h06;
      if (d.page_list && d.page_list_addr + 64 * ((listed + 31) / 32) > SHR_ADDR_LIMIT)
        return 8'h06;
    end else begin
      if (d.block_table + 4 * (longint'(d.append_page) + 1) > SHR_ADDR_LIMIT) return 8'h06;
    end
    return 8'h00;
  endfunction

  // PREDICTION
  function shr_ref_job predict(longint unsigned desc_addr, int desc_index,
                               longint unsigned comp_addr, int comp_index);
    shr_ref_job job;
    job = new();
    job.descriptor = new();
    job.descriptor.unpack(image.read_line(desc_addr));
    job.desc_index = desc_index;
    job.comp_index = comp_index;
    job.comp_addr = comp_addr;
    job.status = validate(job.descriptor);
    if (job.status == 8'h00) begin
      if (job.is_attend()) attend(job);
      else append(job);
    end
    job.reported_pages = 0;
    if (job.is_attend() && job.status == 8'h00) begin
      job.reported_pages = (job.pages < job.descriptor.topk + 5) ? job.pages :
          job.descriptor.topk + 5;
    end
    job.record = '0;
    job.record[31:0] = job.descriptor.cookie;
    job.record[32+:8] = job.status;
    job.record[40+:4] = job.descriptor.opcode;
    job.record[48+:16] = 16'(desc_index);
    job.record[64+:14] = 14'(job.reported_pages);
    image.write_line(comp_addr, job.record);
    add_write(job, comp_addr, 1, SHR_WRITE_COMPLETION, 1, '{job.record});
    return job;
  endfunction

  // ATTEND
  function void attend(shr_ref_job job);
    shr_descriptor d;
    int heads;
    int topk;
    int pages;
    int scored_last;
    int listed;
    int first_read;
    logic [7:0] list_status;
    logic [15:0] query[4][128];
    shr_line_t line;
    d = job.descriptor;
    list_status = 8'h00;
    heads = int'(d.heads);
    topk = int'(d.topk);
    pages = (int'(d.length) + 15) / 16;
    job.pages = pages;
    job.last_tokens = int'(d.length) - 16 * (pages - 1);
    job.full_select = pages <= topk + 5;
    listed = job.full_select ? pages : topk + 5;
    scored_last = pages - 5;

    // PASS 1 READS
    for (int head = 0; head < heads; head++) begin
      add_read(job, d.query + 256 * head, 4, SHR_CLASS_QUERY, head);
    end
    if (!job.full_select) begin
      for (int page = 1; page <= scored_last; page++) begin
        if (page == 1 || page % 64 == 0) begin
          int first_beat;
          int last_beat;
          first_beat = (page / 64) * 4;
          last_beat  = first_beat + 3;
          if (last_beat > scored_last / 16) last_beat = scored_last / 16;
          add_read(job, d.block_table + 64 * first_beat, last_beat - first_beat + 1,
                   SHR_CLASS_BT_PASS1, first_beat);
        end
        job.frames[page] = 64'(image.read_word(d.block_table + 4 * page));
        add_read(job, frame_addr(d.pool, job.frames[page]) + 8192, 8, SHR_CLASS_SUMMARY, page);
      end
    end
    // With every page selected, pass 2 needs nothing from the query, so its
    // reads and the page list may go out before a failing query read returns.
    if (first_failure(job, 0)) begin
      add_forced_lines(job);
      if (job.full_select) begin
        for (int page = 0; page < pages; page++) job.selected.push_back(page);
        add_pass2_reads(job);
        void'(add_page_list(job, listed));
      end
      return;
    end

    // QUERY
    for (int head = 0; head < heads; head++) begin
      for (int group = 0; group < 4; group++) begin
        line = image.read_line(d.query + 256 * head + 64 * group);
        for (int i = 0; i < 32; i++) begin
          query[head][32*group+i] = line[16*i+:16];
          if (line[16*i+15] && line[16*i+:15] != 0) job.negative_query_channels++;
        end
      end
    end
    if (dump_fd != 0) dump_inputs(job, query);

    // PASS 1 AND SELECTION
    if (job.full_select) begin
      for (int page = 0; page < pages; page++) job.selected.push_back(page);
    end else begin
      int ranked[$];
      for (int page = 1; page <= scored_last; page++) begin
        job.scores[page] = score_page(job, query, page);
        ranked.push_back(page);
      end
      rank_pages(job, ranked);
      job.selected.push_back(0);
      for (int i = 0; i < topk; i++) job.selected.push_back(ranked[i]);
      job.selected.sort();
      for (int page = pages - 4; page < pages; page++) job.selected.push_back(page);
    end

    // PASS 2 READS AND PAGE LIST
    first_read = job.reads.size();
    add_pass2_reads(job);
    list_status = add_page_list(job, listed);

    // a read error in pass 2 comes first in issue order
    if (first_failure(job, first_read)) return;
    if (d.page_list) begin
      job.status = list_status;
      if (job.status != 8'h00) return;
      foreach (job.writes[i]) begin
        if (job.writes[i].point == SHR_WRITE_PAGE_LIST) job.writes[i].required = 1;
      end
    end

    // PASS 2 ARITHMETIC AND OUTPUT
    pass2(job, query);
    for (int head = 0; head < heads; head++) begin
      logic [1:0] resp;
      shr_line_t out_lines[$];
      for (int group = 0; group < 4; group++) begin
        shr_line_t out_line;
        for (int i = 0; i < 32; i++) out_line[16*i+:16] = job.result[head][32*group+i];
        out_lines.push_back(out_line);
      end
      resp = image.burst_write_resp(d.output_addr + 256 * head, 4);
      add_write(job, d.output_addr + 256 * head, 4, SHR_WRITE_OUTPUT, 1, out_lines);
      if (resp != 2'b00) begin
        if (job.status == 8'h00) job.status = write_status(SHR_WRITE_OUTPUT, resp);
        continue;
      end
      foreach (out_lines[group])
      image.write_line(d.output_addr + 256 * head + 64 * group, out_lines[group]);
    end
  endfunction

  // K and V of the selected pages in the order K(0), K(1), V(0), ..., each
  // page's block-table beat ahead of its K unless the previous page shares it.
  function void add_pass2_reads(shr_ref_job job);
    shr_descriptor d;
    int previous_line;
    d = job.descriptor;
    previous_line = -1;
    foreach (job.selected[i]) begin
      int page;
      page = job.selected[i];
      if (page / 16 != previous_line) begin
        add_read(job, d.block_table + 64 * (page / 16), 1, SHR_CLASS_BT_PASS2, page);
      end
      previous_line = page / 16;
      job.frames[page] = 64'(image.read_word(d.block_table + 4 * page));
      for (int part = 0; part < 8; part++) begin
        add_read(job, frame_addr(d.pool, job.frames[page]) + 512 * part, 8, SHR_CLASS_KEY, page,
                 2 * i);
      end
      if (i > 0) add_value_reads(job, i - 1);
    end
    add_value_reads(job, job.selected.size() - 1);
  endfunction

  // Page-list writes, none required yet. Returns the status of the first
  // failing beat.
  function logic [7:0] add_page_list(shr_ref_job job, int listed);
    shr_descriptor d;
    logic [7:0] list_status;
    d = job.descriptor;
    list_status = 8'h00;
    if (!d.page_list) return list_status;
    for (int beat = 0; beat < (listed + 31) / 32; beat++) begin
      shr_line_t list_line;
      list_line = '1;
      for (int i = 0; i < 32; i++) begin
        if (32 * beat + i < listed) list_line[16*i+:16] = 16'(job.selected[32*beat+i]);
      end
      add_write(job, d.page_list_addr + 64 * beat, 1, SHR_WRITE_PAGE_LIST, 0, '{list_line});
      if (image.write_resp(d.page_list_addr + 64 * beat) != 2'b00) begin
        if (list_status == 8'h00) begin
          list_status =
              write_status(SHR_WRITE_PAGE_LIST, image.write_resp(d.page_list_addr + 64 * beat));
        end
      end else begin
        image.write_line(d.page_list_addr + 64 * beat, list_line);
      end
    end
    return list_status;
  endfunction

  // Page 0 and the last four pages are selected whatever pass 1 finds, so their
  // pass-2 block-table lines may be read before pass 1 ends.
  function void add_forced_lines(shr_ref_job job);
    int lines[$];
    if (job.full_select) return;
    lines.push_back(0);
    for (int page = job.pages - 4; page < job.pages; page++) begin
      if (page / 16 != lines[lines.size()-1]) lines.push_back(page / 16);
    end
    foreach (lines[i]) begin
      add_read(job, job.descriptor.block_table + 64 * lines[i], 1, SHR_CLASS_BT_PASS2,
               16 * lines[i]);
    end
  endfunction

  function void add_value_reads(shr_ref_job job, int index);
    int page;
    page = job.selected[index];
    for (int part = 0; part < 8; part++) begin
      add_read(job, frame_addr(job.descriptor.pool, job.frames[page]) + 4096 + 512 * part, 8,
               SHR_CLASS_VALUE, page, 2 * index + 3);
    end
  endfunction

  // Walks the reads from first in issue order and stops at the first error or
  // address fault. Reads past it stay in the list, as the block may have issued
  // them already.
  function bit first_failure(shr_ref_job job, int first);
    logic [1:0] resp;
    for (int i = first; i < job.reads.size(); i++) begin
      shr_read_t read;
      read = job.reads[i];
      if ((read.cls == SHR_CLASS_SUMMARY || read.cls == SHR_CLASS_KEY ||
           read.cls == SHR_CLASS_VALUE || read.cls == SHR_CLASS_APPEND_KEY) &&
          frame_faults(
              job.descriptor.pool, job.frames[read.page]
          )) begin
        job.status = 8'h08;
        strip_faulty_reads(job);
        return 1;
      end
      resp = image.burst_read_resp(read.addr, read.beats);
      if (resp != 2'b00) begin
        job.status = read_status(read.cls, resp);
        return 1;
      end
    end
    return 0;
  endfunction

  // A frame that faults never goes out as an address.
  function void strip_faulty_reads(shr_ref_job job);
    shr_read_t kept[$];
    foreach (job.reads[i]) begin
      if (job.reads[i].cls inside {SHR_CLASS_SUMMARY, SHR_CLASS_KEY, SHR_CLASS_VALUE,
                                   SHR_CLASS_APPEND_KEY, SHR_CLASS_APPEND_SUMMARY} &&
          frame_faults(
              job.descriptor.pool, job.frames[job.reads[i].page]
          ))
        continue;
      kept.push_back(job.reads[i]);
    end
    job.reads = kept;
  endfunction

  // Orders pages best first: higher score, NaN lowest, lower page on ties.
  function void rank_pages(shr_ref_job job, ref int ranked[$]);
    int pages[$];
    pages = ranked;
    merge_sort(job, pages, 0, pages.size());
    ranked = pages;
  endfunction

  function void merge_sort(shr_ref_job job, ref int pages[$], input int low, input int high);
    int middle;
    int left;
    int right;
    int merged [$];
    if (high - low < 2) return;
    middle = (low + high) / 2;
    merge_sort(job, pages, low, middle);
    merge_sort(job, pages, middle, high);
    left  = low;
    right = middle;
    while (left < middle || right < high) begin
      if (right >= high || (left < middle && shr_ref_fp::ranks_above(
              job.scores[pages[left]], pages[left], job.scores[pages[right]], pages[right]
          ))) begin
        merged.push_back(pages[left]);
        left++;
      end else begin
        merged.push_back(pages[right]);
        right++;
      end
    end
    foreach (merged[i]) pages[low+i] = merged[i];
  endfunction

  // PASS 1
  function logic [31:0] tree(logic [31:0] values[$]);
    logic [31:0] level[$];
    while (values.size() > 1) begin
      level.delete();
      for (int i = 0; i < values.size(); i += 2) begin
        level.push_back(shr_ref_fp::add(values[i], values[i+1]));
      end
      values = level;
    end
    return values[0];
  endfunction

  function logic [31:0] score_page(shr_ref_job job, logic [15:0] query[4][128], int page);
    logic [31:0] bound[4];
    logic [31:0] beat_sums[$];
    logic [31:0] lanes[$];
    logic [31:0] score;
    shr_line_t beats[8];
    longint unsigned base;
    base = frame_addr(job.descriptor.pool, job.frames[page]) + 8192;
    for (int beat = 0; beat < 8; beat++) beats[beat] = image.read_line(base + 64 * beat);
    if (dump_fd != 0) begin
      $fwrite(dump_fd, "summary %0d", page);
      for (int beat = 0; beat < 8; beat++) $fwrite(dump_fd, " %0128h", beats[beat]);
      $fwrite(dump_fd, "\n");
    end
    for (int head = 0; head < int'(job.descriptor.heads); head++) begin
      beat_sums.delete();
      for (int beat = 0; beat < 8; beat++) begin
        lanes.delete();
        for (int i = 0; i < 16; i++) begin
          logic [31:0] q;
          q = shr_ref_fp::widen(query[head][16*beat+i]);
          lanes.push_back(shr_ref_fp::max(
                          shr_ref_fp::mul(
                              q, shr_ref_fp::widen(beats[beat][16*i+:16])
                          ),
                          shr_ref_fp::mul(
                              q, shr_ref_fp::widen(beats[beat][256+16*i+:16]))
                          ));
        end
        beat_sums.push_back(tree(lanes));
      end
      bound[head] = tree(beat_sums);
    end
    score = bound[0];
    for (int head = 1; head < int'(job.descriptor.heads); head++) begin
      score = shr_ref_fp::max(score, bound[head]);
    end
    if (dump_fd != 0) $fwrite(dump_fd, "score %0d %08h\n", page, score);
    return score;
  endfunction

  // PASS 2
  function void pass2(shr_ref_job job, logic [15:0] query[4][128]);
    int heads;
    int running_max[4];
    logic [31:0] sum[4];
    logic [31:0] accumulator[4][128];
    logic [31:0] scaled[16][4];
    logic [31:0] prob[16][4];
    logic [15:0] keys[16][128];
    logic [15:0] values[16][128];
    real logit64[$];
    real value64[$];
    real weight_max;
    real weight_sum;
    shr_line_t line;
    heads = int'(job.descriptor.heads);
    for (int head = 0; head < 4; head++) begin
      running_max[head] = -512;
      sum[head] = 32'd0;
      for (int c = 0; c < 128; c++) accumulator[head][c] = 32'd0;
    end

    foreach (job.selected[index]) begin
      int page;
      int valid;
      longint unsigned base;
      page  = job.selected[index];
      valid = (page == job.pages - 1) ? job.last_tokens : 16;
      base  = frame_addr(job.descriptor.pool, job.frames[page]);
      for (int token = 0; token < 16; token++) begin
        for (int group = 0; group < 4; group++) begin
          line = image.read_line(base + 256 * token + 64 * group);
          for (int i = 0; i < 32; i++) keys[token][32*group+i] = line[16*i+:16];
          line = image.read_line(base + 4096 + 256 * token + 64 * group);
          for (int i = 0; i < 32; i++) values[token][32*group+i] = line[16*i+:16];
        end
      end
      if (dump_fd != 0) dump_page(page, base);

      // logits and scale
      for (int token = 0; token < valid; token++) begin
        for (int head = 0; head < heads; head++) begin
          logic [31:0] partial [$];
          logic [31:0] products[$];
          partial.delete();
          for (int group = 0; group < 4; group++) begin
            products.delete();
            for (int i = 0; i < 32; i++) begin
              products.push_back(shr_ref_fp::mul(
                                 shr_ref_fp::widen(
                                     query[head][32*group+i]
                                 ),
                                 shr_ref_fp::widen(
                                     keys[token][32*group+i])
                                 ));
            end
            partial.push_back(tree(products));
          end
          scaled[token][head] = shr_ref_fp::mul(tree(partial), shr_ref_fp::SCALE_C);
        end
      end

      // running maximum, shift and probabilities
      for (int head = 0; head < heads; head++) begin
        logic [31:0] page_max;
        int ceiling;
        int shift;
        logic [31:0] offset;
        page_max = shr_ref_fp::FP32_NEG_INF;
        for (int token = 0; token < valid; token++) begin
          if (shr_ref_fp::kind_of(scaled[token][head]) == shr_ref_fp::KIND_NAN) continue;
          if (shr_ref_fp::greater(scaled[token][head], page_max)) page_max = scaled[token][head];
        end
        ceiling = shr_ref_fp::ceil_clamped(page_max);
        shift = (ceiling > running_max[head]) ? ceiling - running_max[head] : 0;
        running_max[head] = running_max[head] + shift;
        offset = shr_ref_fp::from_int(-running_max[head]);
        for (int token = 0; token < valid; token++) begin
          prob[token][head] = shr_ref_fp::exp2(shr_ref_fp::add(scaled[token][head], offset));
        end
        sum[head] = shr_ref_fp::rescale(sum[head], shift);
        for (int token = 0; token < valid; token++) begin
          sum[head] = shr_ref_fp::add(sum[head], prob[token][head]);
        end
        for (int c = 0; c < 128; c++) begin
          accumulator[head][c] = shr_ref_fp::rescale(accumulator[head][c], shift);
          for (int token = 0; token < valid; token++) begin
            accumulator[head][c] = shr_ref_fp::add(
                accumulator[head][c],
                shr_ref_fp::mul(
                    shr_ref_fp::widen(values[token][c]), prob[token][head])
            );
          end
        end
      end

      // float64 attention inputs
      for (int token = 0; token < valid; token++) begin
        for (int head = 0; head < heads; head++) begin
          real dot;
          dot = 0.0;
          for (int c = 0; c < 128; c++) begin
            dot += shr_ref_fp::to_real(shr_ref_fp::widen(query[head][c])) *
                shr_ref_fp::to_real(shr_ref_fp::widen(keys[token][c]));
          end
          logit64.push_back(dot / $sqrt(128.0));
        end
        for (int c = 0; c < 128; c++) begin
          value64.push_back(shr_ref_fp::to_real(shr_ref_fp::widen(values[token][c])));
        end
      end
    end

    // normalize
    for (int head = 0; head < heads; head++) begin
      logic [31:0] inverse;
      job.sums[head] = sum[head];
      inverse = shr_ref_fp::reciprocal(sum[head]);
      for (int c = 0; c < 128; c++) begin
        job.result[head][c] = shr_ref_fp::mul_bf16(accumulator[head][c], inverse);
      end
    end

    // float64 reference
    for (int head = 0; head < heads; head++) begin
      weight_max = -1.0e300;
      for (int token = 0; token < value64.size() / 128; token++) begin
        if (logit64[token*heads+head] > weight_max) weight_max = logit64[token*heads+head];
      end
      weight_sum = 0.0;
      for (int c = 0; c < 128; c++) job.reference[head][c] = 0.0;
      for (int token = 0; token < value64.size() / 128; token++) begin
        real weight;
        weight = $exp(logit64[token*heads+head] - weight_max);
        weight_sum += weight;
        for (int c = 0; c < 128; c++) job.reference[head][c] += weight * value64[128*token+c];
      end
      for (int c = 0; c < 128; c++) job.reference[head][c] /= weight_sum;
    end

    if (dump_fd != 0) begin
      $fwrite(dump_fd, "select");
      foreach (job.selected[i]) $fwrite(dump_fd, " %0d", job.selected[i]);
      $fwrite(dump_fd, "\n");
      for (int head = 0; head < heads; head++) begin
        $fwrite(dump_fd, "sum %0d %08h\noutput %0d", head, job.sums[head], head);
        for (int c = 0; c < 128; c++) $fwrite(dump_fd, " %04h", job.result[head][c]);
        $fwrite(dump_fd, "\n");
      end
    end
  endfunction

  // APPEND
  function void append(shr_ref_job job);
    shr_descriptor d;
    longint unsigned frame;
    longint unsigned base;
    int slot;
    shr_line_t key_lines[4];
    shr_line_t old_summary[8];
    shr_line_t new_summary[8];
    logic [1:0] resp;
    d = job.descriptor;
    slot = int'(d.append_slot);
    add_read(job, d.block_table + 64 * (d.append_page / 16), 1, SHR_CLASS_BT_APPEND,
             int'(d.append_page));
    frame = 64'(image.read_word(d.block_table + 4 * d.append_page));
    job.frames[int'(d.append_page)] = frame;
    base = frame_addr(d.pool, frame);
    add_read(job, base + 256 * slot, 4, SHR_CLASS_APPEND_KEY, int'(d.append_page));
    if (slot != 0) add_read(job, base + 8192, 8, SHR_CLASS_APPEND_SUMMARY, int'(d.append_page));
    if (first_failure(job, 0)) return;

    for (int group = 0; group < 4; group++)
    key_lines[group] = image.read_line(base + 256 * slot + 64 * group);
    for (int beat = 0; beat < 8; beat++)
    old_summary[beat] = image.read_line(base + 8192 + 64 * beat);
    for (int beat = 0; beat < 8; beat++) begin
      for (int i = 0; i < 16; i++) begin
        int channel;
        logic [15:0] key;
        channel = 16 * beat + i;
        key = key_lines[channel/32][16*(channel%32)+:16];
        if (slot == 0) begin
          new_summary[beat][16*i+:16] = shr_ref_fp::clean_bf16(key);
          new_summary[beat][256+16*i+:16] = shr_ref_fp::clean_bf16(key);
        end else begin
          new_summary[beat][16*i+:16] = shr_ref_fp::min_bf16(old_summary[beat][16*i+:16], key);
          new_summary[beat][256+16*i+:16] =
              shr_ref_fp::max_bf16(old_summary[beat][256+16*i+:16], key);
        end
      end
    end
    if (dump_fd != 0) begin
      $fwrite(dump_fd, "merge %0d", slot);
      for (int beat = 0; beat < 8; beat++) $fwrite(dump_fd, " %0128h", old_summary[beat]);
      for (int group = 0; group < 4; group++) $fwrite(dump_fd, " %0128h", key_lines[group]);
      for (int beat = 0; beat < 8; beat++) $fwrite(dump_fd, " %0128h", new_summary[beat]);
      $fwrite(dump_fd, "\n");
    end

    job.summary_addr = base + 8192;
    begin
      shr_line_t summary_lines[$];
      foreach (new_summary[beat]) summary_lines.push_back(new_summary[beat]);
      add_write(job, base + 8192, 8, SHR_WRITE_SUMMARY, 1, summary_lines);
    end
    resp = image.burst_write_resp(base + 8192, 8);
    if (resp != 2'b00) begin
      job.status = write_status(SHR_WRITE_SUMMARY, resp);
      return;
    end
    for (int beat = 0; beat < 8; beat++)
    image.write_line(base + 8192 + 64 * beat, new_summary[beat]);
  endfunction

  // CASE DUMP
  function void dump_inputs(shr_ref_job job, logic [15:0] query[4][128]);
    $fwrite(dump_fd, "case heads %0d topk %0d length %0d\n", job.descriptor.heads,
            job.descriptor.topk, job.descriptor.length);
    for (int head = 0; head < int'(job.descriptor.heads); head++) begin
      $fwrite(dump_fd, "query %0d", head);
      for (int c = 0; c < 128; c++) $fwrite(dump_fd, " %04h", query[head][c]);
      $fwrite(dump_fd, "\n");
    end
  endfunction

  function void dump_page(int page, longint unsigned base);
    $fwrite(dump_fd, "page %0d", page);
    for (int line = 0; line < 128; line++)
    $fwrite(dump_fd, " %0128h", image.read_line(base + 64 * line));
    $fwrite(dump_fd, "\n");
  endfunction

endclass
