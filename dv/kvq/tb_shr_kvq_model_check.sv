// Runs the quantizer's reference model alone and writes its cases for the NumPy check.
module tb_shr_kvq_model_check;

  import shr_kvq_model_pkg::*;
  import shr_kvq_stim_pkg::*;

  localparam longint unsigned SRC_TABLE = 64'h00_1000_0000;
  localparam longint unsigned DST_TABLE = 64'h00_1100_0000;
  localparam longint unsigned SRC_POOL = 64'h01_0000_0000;
  localparam longint unsigned DST_POOL = 64'h02_0000_0000;
  localparam int DUMP_PAGES = 48;

  int dump_fd;
  int failures = 0;
  int cases = 0;

  // DUMP HELPERS
  function automatic string half_text(const ref shr_kvq_half_t values);
    string text;
    text = "";
    foreach (values[token, channel]) text = {text, $sformatf("%04h", values[token][channel])};
    return text;
  endfunction

  function automatic string codes_text(const ref shr_kvq_codes_t codes);
    string text;
    text = "";
    foreach (codes[token, channel]) text = {text, $sformatf("%02h", codes[token][channel])};
    return text;
  endfunction

  function automatic string bytes_text(logic [7:0] bytes[128]);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, $sformatf("%02h", bytes[i])};
    return text;
  endfunction

  function automatic shr_kvq_format_e format_of(string name);
    return name == "e5m2" ? KVQ_E5M2 : KVQ_E4M3;
  endfunction

  // ONE HALF
  task automatic run_half(string name, string format_name, int tokens, int seed, string profile);
    shr_kvq_random rng;
    shr_kvq_half_t values;
    shr_kvq_codes_t codes;
    shr_kvq_format_e format;
    logic [7:0] minimum[128];
    logic [7:0] maximum[128];
    int scale;
    bit nonfinite;
    rng = new(longint'(seed));
    format = format_of(format_name);
    shr_kvq_values::fill(rng, profile, format, tokens, values);
    shr_kvq_ref_model::quantize_half(values, tokens, format, codes, scale, nonfinite);
    shr_kvq_ref_model::key_summary(codes, tokens, format, minimum, maximum);
    $fwrite(dump_fd, "half %s %s %0d\n", name, format_name, tokens);
    $fwrite(dump_fd, "values %s\n", half_text(values));
    $fwrite(dump_fd, "scale %0d %08h %04h %0d\n", scale, shr_kvq_ref_model::scale_bits(scale),
            shr_kvq_ref_model::max_magnitude(values, tokens), nonfinite);
    $fwrite(dump_fd, "codes %s\n", codes_text(codes));
    $fwrite(dump_fd, "minimum %s\n", bytes_text(minimum));
    $fwrite(dump_fd, "maximum %s\n", bytes_text(maximum));
  endtask

  // EVERY BF16 VALUE AT ONE SCALE
  // Values that the scale could not have come from are left out ("--").
  task automatic run_conversion(string format_name, int scale);
    shr_kvq_format_e format;
    logic [15:0] value;
    string text;
    format = format_of(format_name);
    text   = "";
    for (int bits = 0; bits < 65536; bits++) begin
      value = 16'(bits);
      if (value[14:7] != 8'h00 && value[14:7] != 8'hff && shr_kvq_ref_model::scale_from_magnitude(
              value[14:0], format
          ) > scale)
        text = {text, "--"};
      else text = {text, $sformatf("%02h", shr_kvq_ref_model::to_fp8(value, scale, format))};
    end
    $fwrite(dump_fd, "conversion %s %0d\n%s\n", format_name, scale, text);
  endtask

  // ONE JOB
  function automatic logic [1:0] resp_of(string code);
    return code == "d" ? 2'b11 : 2'b10;
  endfunction

  task automatic run_job(string name, string format_name, int pages, int last_tokens, int seed,
                         string profile, string mods, int expect_status, int expect_pages,
                         int expect_nonfinite);
    shr_kvq_random rng;
    shr_kvq_line_memory memory;
    shr_kvq_ref_model model;
    shr_kvq_desc desc;
    shr_kvq_expect expect_;
    shr_kvq_half_t values;
    shr_kvq_format_e format;
    longint unsigned src_frames[$];
    longint unsigned dst_frames[$];
    string items[$];
    string key;
    string value;
    int page;
    int number;
    int dumped;
    int tokens;

    rng = new(longint'(seed));
    memory = new(longint'(seed));
    format = format_of(format_name);
    desc = new();
    desc.format = 2'(format);
    desc.cookie = 32'(rng.next());
    desc.pages = 16'(pages);
    desc.last_tokens = 5'(last_tokens);
    desc.irq = rng.chance(50);
    desc.src_table = SRC_TABLE + 64 * rng.below(64);
    desc.dst_table = DST_TABLE + 64 * rng.below(64);
    desc.src_pool = SRC_POOL + 512 * rng.below(64);
    desc.dst_pool = DST_POOL + 512 * rng.below(64);
    dumped = pages < DUMP_PAGES ? pages : DUMP_PAGES;

    for (int index = 0; index <= dumped; index++) begin
      src_frames.push_back(longint'(rng.below(4096)));
      dst_frames.push_back(longint'(rng.below(4096)));
    end

    // Modifiers, name=page[:s|d] or name=value. The first pass sets the
    // descriptor and frames, the second the responses.
    split(mods, ",", items);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        for (int index = 0; index < dumped; index++) begin
          longint unsigned src;
          tokens = index == pages - 1 ? last_tokens : 16;
          memory.write_entry(desc.src_table, index, 32'(src_frames[index]));
          memory.write_entry(desc.dst_table, index, 32'(dst_frames[index]));
          src = desc.src_pool + 8704 * src_frames[index];
          shr_kvq_values::fill(rng, profile, format, tokens, values);
          if (src + 8191 < KVQ_ADDR_LIMIT) memory.write_half(src, values);
          shr_kvq_values::fill(rng, profile, format, tokens, values);
          if (src + 8191 < KVQ_ADDR_LIMIT) memory.write_half(src + 4096, values);
        end
      end
      foreach (items[i]) begin
        string parts[$];
        longint unsigned src;
        longint unsigned dst;
        if (items[i] == "none") continue;
        if (items[i] == "reserved") begin
          if (pass == 0) desc.reserved_fill = {8{rng.next()}};
          continue;
        end
        split(items[i], "=", parts);
        key = parts[0];
        split(parts[1], ":", parts);
        value = parts.size() > 1 ? parts[1] : "s";
        number = parts[0].atoi();
        page = number < dumped ? number : 0;
        src = desc.src_pool + 8704 * src_frames[page];
        dst = desc.dst_pool + 4608 * dst_frames[page];
        if (pass == 0) begin
          case (key)
            "srcfault": src_frames[page] = 64'hffff_ffff;
            "dstfault": dst_frames[page] = 64'hffff_ffff;
            "srcedge", "srcover":
            src_frames[page] = (KVQ_ADDR_LIMIT - 1 - 8191 - desc.src_pool) / 8704 +
                (key == "srcover" ? 1 : 0);
            "dstedge", "dstover":
            dst_frames[page] = (KVQ_ADDR_LIMIT - 1 - 4415 - desc.dst_pool) / 4608 +
                (key == "dstover" ? 1 : 0);
            // The last byte read exactly at 2^40 - 1
            "srcexact": begin
              desc.src_pool = (KVQ_ADDR_LIMIT - 8192) % 8704;
              src_frames[page] = (KVQ_ADDR_LIMIT - 8192 - desc.src_pool) / 8704;
            end
            "samedst": dst_frames[page] = dst_frames[page-1];
            "opcode": desc.opcode = 4'(number);
            "format": desc.format = 2'(number);
            "pages": desc.pages = 16'(number);
            "tokens": desc.last_tokens = 5'(number);
            "align": begin
              if (number == 0) desc.src_table += 32;
              if (number == 1) desc.dst_table += 4;
              if (number == 2) desc.src_pool += 64;
              if (number == 3) desc.dst_pool += 256;
            end
            // 0 and 1 end past the limit when n > 16, 2 and 3 exactly at it when n is a multiple of 16
            "tableend": begin
              if (number == 0) desc.src_table = KVQ_ADDR_LIMIT - 64;
              if (number == 1) desc.dst_table = KVQ_ADDR_LIMIT - 64;
              if (number == 2) desc.src_table = KVQ_ADDR_LIMIT - 4 * longint'(desc.pages);
              if (number == 3) desc.dst_table = KVQ_ADDR_LIMIT - 4 * longint'(desc.pages);
            end
            "kread", "vread", "srctable", "dsttable", "kwrite", "vwrite", "twrite", "inf", "nan": ;
            default: begin
              $error("%s: unknown modifier %s", name, items[i]);
              failures++;
            end
          endcase
        end else begin
          case (key)
            "kread", "vread": begin
              longint unsigned half;
              half = src + (key == "vread" ? 4096 : 0);
              if (value == "sd" || value == "ds") begin
                memory.read_resps[half+64*rng.below(32)] = value == "sd" ? 2'b10 : 2'b11;
                memory.read_resps[half+64*(32+rng.below(32))] = value == "sd" ? 2'b11 : 2'b10;
              end else memory.read_resps[half+64*rng.below(64)] = resp_of(value);
            end
            // An infinity in K or a NaN in V, in a valid token
            "inf", "nan": begin
              longint unsigned addr;
              shr_kvq_line_t   line;
              tokens = page == pages - 1 ? last_tokens : 16;
              addr = src + (key == "nan" ? 4096 : 0) + 256 * rng.below(tokens) + 64 * rng.below(4);
              line = memory.read_line(addr);
              line[16*rng.below(32)+:16] = key == "nan" ? 16'hffc1 : 16'h7f80;
              memory.write_line(addr, line);
            end
            "srctable": memory.read_resps[(desc.src_table+4*number)&~longint'(63)] = resp_of(value);
            "dsttable": memory.read_resps[(desc.dst_table+4*number)&~longint'(63)] = resp_of(value);
            "kwrite": memory.write_resps[dst+512*rng.below(4)] = resp_of(value);
            "vwrite": memory.write_resps[dst+2048+512*rng.below(4)] = resp_of(value);
            "twrite": memory.write_resps[dst+4096] = resp_of(value);
            default: ;
          endcase
        end
      end
    end

    model   = new(memory);
    expect_ = model.run(desc, 32'(seed % 65536));

    // Inputs as the memory holds them
    $fwrite(dump_fd, "job %s %0d %0d %0d\n", name, expect_status, expect_pages, expect_nonfinite);
    $fwrite(dump_fd, "desc %h\n", desc.pack());
    $fwrite(dump_fd, "index %0d\n", expect_.desc_index);
    for (int index = 0; index < dumped; index++) begin
      longint unsigned src_beat;
      longint unsigned dst_beat;
      longint unsigned src;
      longint unsigned dst;
      string text;
      src_beat = (desc.src_table + 4 * index) & ~longint'(63);
      dst_beat = (desc.dst_table + 4 * index) & ~longint'(63);
      src = desc.src_pool + 8704 * longint'(memory.read_line(src_beat) [32*(index%16)+:32]);
      dst = desc.dst_pool + 4608 * longint'(memory.read_line(dst_beat) [32*(index%16)+:32]);
      $fwrite(dump_fd, "page %0d %0d %0d %0d %0d\n", index, memory.read_line(src_beat
              ) [32*(index%16)+:32], memory.read_line(dst_beat) [32*(index%16)+:32],
              memory.read_resp(src_beat), memory.read_resp(dst_beat));
      text = "";
      for (int beat = 0; beat < 128; beat++)
      text = {text, $sformatf("%0d", memory.read_resp(src + 64 * beat))};
      $fwrite(dump_fd, "reads %s\n", text);
      text = "";
      for (int burst = 0; burst < 4; burst++)
      text = {text, $sformatf("%0d", memory.write_resp(dst + 512 * burst))};
      for (int burst = 0; burst < 4; burst++)
      text = {text, $sformatf("%0d", memory.write_resp(dst + 2048 + 512 * burst))};
      text = {text, $sformatf("%0d", memory.write_resp(dst + 4096))};
      $fwrite(dump_fd, "writes %s\n", text);
      if (src + 8191 < KVQ_ADDR_LIMIT) begin
        text = "";
        for (int beat = 0; beat < 128; beat++)
        text = {text, $sformatf("%h", memory.read_line(src + 64 * beat))};
        $fwrite(dump_fd, "source %s\n", text);
      end
    end

    // Outcome
    $fwrite(dump_fd, "outcome %02h %0d %0d\n", expect_.status, expect_.pages, expect_.nonfinite);
    $fwrite(dump_fd, "record %h\n", expect_.record_line());
    foreach (expect_.lines[i])
      $fwrite(dump_fd, "line %010h %h\n", expect_.lines[i].addr, expect_.lines[i].data);
    foreach (expect_.optional_lines[i])
      $fwrite(
          dump_fd,
          "optional %010h %h\n",
          expect_.optional_lines[i].addr,
          expect_.optional_lines[i].data
      );
    foreach (expect_.undefined[i])
      $fwrite(
          dump_fd, "undefined %010h %0d\n", expect_.undefined[i].first, expect_.undefined[i].bytes
      );
    $fwrite(dump_fd, "end\n");

    // The case's own expectation, from the specification's rules
    if (expect_.status != 8'(expect_status) || expect_.pages != expect_pages ||
        expect_.nonfinite != expect_nonfinite) begin
      $error("%s: model status %02h pages %0d non-finite %0d, case expects %02h %0d %0d", name,
             expect_.status, expect_.pages, expect_.nonfinite, expect_status, expect_pages,
             expect_nonfinite);
      failures++;
    end
  endtask

  function automatic void split(string text, string separator, ref string parts[$]);
    int start;
    parts.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.substr(i, i) == separator) begin
        parts.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  initial begin
    string cases_path;
    string dump_path;
    string line;
    string kind;
    string name;
    string format_name;
    string profile;
    string mods;
    int tokens;
    int pages;
    int seed;
    int scale;
    int status;
    int expect_pages;
    int expect_nonfinite;
    int fields;
    int cases_fd;

    if (!$value$plusargs("CASES=%s", cases_path)) cases_path = "dv/tests/cases/kvq_model_cases.txt";
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "build/kvq-model/model_cases.txt";
    cases_fd = $fopen(cases_path, "r");
    dump_fd  = $fopen(dump_path, "w");
    if (cases_fd == 0 || dump_fd == 0) begin
      $error("cannot open %s or %s", cases_path, dump_path);
      $finish;
    end

    while ($fgets(
        line, cases_fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%s", kind);
      case (kind)
        "half": begin
          fields =
              $sscanf(line, "%s %s %s %d %d %s", kind, name, format_name, tokens, seed, profile);
          if (fields == 6) run_half(name, format_name, tokens, seed, profile);
        end
        "conversion": begin
          fields = $sscanf(line, "%s %s %d", kind, format_name, scale);
          if (fields == 3) run_conversion(format_name, scale);
          fields = fields == 3 ? 6 : 0;
        end
        "job": begin
          fields = $sscanf(
              line,
              "%s %s %s %d %d %d %s %s %h %d %d",
              kind,
              name,
              format_name,
              pages,
              tokens,
              seed,
              profile,
              mods,
              status,
              expect_pages,
              expect_nonfinite
          );
          if (fields == 11)
            run_job(name, format_name, pages, tokens, seed, profile, mods, status, expect_pages,
                    expect_nonfinite);
          fields = fields == 11 ? 6 : 0;
        end
        default: fields = 0;
      endcase
      if (fields != 6) begin
        $error("unparsed case line: %s", line);
        failures++;
      end else cases++;
    end
    $fclose(dump_fd);
    $fclose(cases_fd);
    if (cases == 0) begin
      $error("no cases in %s", cases_path);
      failures++;
    end
    $display("kvq-model-dump: %0d cases, %0d failed", cases, failures);
    if (failures != 0) $fatal(1, "model dump failed");
    $finish;
  end

endmodule
