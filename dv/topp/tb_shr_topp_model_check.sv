// Runs the top-p reference model alone on fixed cases and writes them for the NumPy check.
module tb_shr_topp_model_check;

  import shr_topp_model_pkg::*;

  localparam longint unsigned ROW_BASE = 64'h10_0000_0000;
  localparam logic [31:0] NEG_INF = 32'hff80_0000;

  int dump_fd;
  int failures = 0;
  int cases = 0;
  shr_topp_model model;

  // GENERATOR
  class topp_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h6a09_e667_f3bc_c908;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function longint below(longint limit);
      if (limit <= 1) return 0;
      return longint'(next() % longint'(limit));
    endfunction

    function longint range(longint low, longint high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ROW PROFILES
  // FP32 of value * 2^-fraction_bits, rounded to nearest even
  function automatic logic [31:0] fixed_logit(longint value, int fraction_bits);
    longint magnitude;
    magnitude = value < 0 ? -value : value;
    return shr_ref_fp::round_pack(value < 0, -fraction_bits, 128'(magnitude), 24);
  endfunction

  function automatic logic [31:0] random_bits(topp_random rng, int exponent_low, int exponent_high);
    logic [31:0] value;
    value = 32'(rng.next());
    value[30:23] = 8'(rng.range(exponent_low, exponent_high));
    return value;
  endfunction

  function automatic void fill(shr_topp_row row, topp_random rng, string profile);
    string parts[$];
    string name;
    int parameter_value;
    int unsigned length;
    longint offset;
    longint sum;
    int unsigned spacing;
    logic [31:0] value;
    split(profile, ":", parts);
    name = parts[0];
    parameter_value = parts.size() < 2 ? 0 :
        name == "equal" ? int'(hex_value(parts[1])) : parts[1].atoi();
    length = row.logits.size();
    offset = rng.range(-40, 40) <<< 16;

    for (int unsigned i = 0; i < length; i++) begin
      case (name)
        // Near-Gaussian with a standard deviation of parameter / 4
        "normal": begin
          sum = 0;
          for (int k = 0; k < 4; k++) sum += rng.below(65536);
          value = fixed_logit(offset + (sum - 131072) * parameter_value * 7 / 16, 16);
        end
        "uniform":
        value = fixed_logit(
            rng.range(-(longint'(parameter_value) << 16), longint'(parameter_value) << 16), 16);
        "wide": begin
          value = random_bits(rng, 1, 254);
          if (rng.chance(2)) value[30:23] = 8'h00;
        end
        "tiny": value = random_bits(rng, 0, 6);
        "equal": value = 32'(parameter_value);
        "zeros": begin
          value = fixed_logit(-rng.range(65536, 8 * 65536), 16);
          if (rng.chance(3)) begin
            case (rng.below(
                4
            ))
              0: value = 32'h0000_0000;
              1: value = 32'h8000_0000;
              2: value = {1'b0, 8'h00, 23'(rng.range(1, 8388607))};
              default: value = {1'b1, 8'h00, 23'(rng.range(1, 8388607))};
            endcase
          end
        end
        "masked": begin
          sum = 0;
          for (int k = 0; k < 4; k++) sum += rng.below(65536);
          value = fixed_logit(offset + (sum - 131072) * 7, 16);
          if (rng.chance(parameter_value)) value = NEG_INF;
        end
        "neginf": value = NEG_INF;
        "spike": begin
          value = fixed_logit(
              rng.range(
                  longint'(2 - parameter_value) << 16, longint'(3 - parameter_value) << 16
              ),
              16
          );
          if (i == length / 2) value = 32'h4040_0000;
        end
        // parameter tokens at 0.0, one at -0.54 in the last place, the rest from -20 to -14
        "cluster": begin
          spacing = length / (parameter_value + 1);
          value   = fixed_logit(rng.range(-20 * 65536, -14 * 65536), 16);
          if (spacing > 0 && i % spacing == 0 && i / spacing < parameter_value)
            value = 32'h0000_0000;
          if (i == length - 1) value = fixed_logit(-35389, 16);
        end
        "single": value = i == length / 3 ? 32'h3f80_0000 : NEG_INF;
        default: begin
          $error("unknown profile %s", profile);
          failures++;
          return;
        end
      endcase
      row.set_logit(i, value);
    end
  endfunction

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

  function automatic longint unsigned hex_value(string text);
    longint unsigned value;
    if ($sscanf(text, "%h", value) != 1) begin
      $error("unparsed hex value %s", text);
      failures++;
      return 0;
    end
    return value;
  endfunction

  // ONE CASE
  task automatic run_case(string name, int opcode, int length, int seed, string profile,
                          logic [31:0] scale, int top_p, logic [31:0] draw, string mods,
                          int expect_status, int expect_pass, string expect_skip,
                          string expect_token);
    topp_random rng;
    shr_topp_row row;
    topp_desc_t desc;
    topp_desc_t decoded;
    topp_record_t record;
    logic [511:0] beat;
    logic [511:0] record_beat;
    logic [511:0] used;
    logic [15:0] key_field;  // -1 is written as ffff
    string items[$];
    string parts[$];
    string lines[$];
    int unsigned desc_index;
    bit reserved;

    rng = new(longint'(seed));
    row = new((length >= 1 && length <= TOPP_LENGTH_MAX) ? length : 1);
    fill(row, rng, profile);
    desc = '0;
    desc.opcode = 4'(opcode);
    desc.cookie = 32'(rng.next());
    desc.row = 40'(ROW_BASE + 64 * rng.below(4096));
    desc.length = 19'(length);
    desc.scale = scale;
    desc.top_p = 17'(top_p);
    desc.draw = draw;
    desc_index = 32'(rng.below(65536));
    reserved = 0;

    // Modifiers
    split(mods, ",", items);
    foreach (items[k]) begin
      if (items[k] == "none") continue;
      if (items[k] == "reserved") begin
        reserved = 1;
        continue;
      end
      if (items[k] == "irq") begin
        desc.irq = 1'b1;
        continue;
      end
      split(items[k], "=", parts);
      if (parts.size() != 2) begin
        $error("%s: unparsed modifier %s", name, items[k]);
        failures++;
        continue;
      end
      case (parts[0])
        "row":   desc.row = 40'(hex_value(parts[1]));
        "index": desc_index = parts[1].atoi();
        "put": begin
          split(parts[1], ":", parts);
          row.set_logit(parts[0].atoi(), 32'(hex_value(parts[1])));
        end
        "set": begin
          split(parts[1], ":", parts);
          row.override(parts[0].atoi(), parts[1].atoi(), 32'(hex_value(parts[2])));
        end
        "err": begin
          split(parts[1], ":", parts);
          row.set_error(parts[0].atoi(), parts[1].atoi(),
                        parts[2] == "d" ? TOPP_RESP_DECERR : TOPP_RESP_SLVERR);
        end
        default: begin
          $error("%s: unknown modifier %s", name, items[k]);
          failures++;
        end
      endcase
    end

    // Descriptor as it lies in memory, reserved bits filled on request
    beat = topp_desc_encode(desc);
    if (reserved) begin
      used = topp_desc_used_bits();
      for (int word = 0; word < 8; word++) beat[64*word+:64] |= rng.next() & ~used[64*word+:64];
    end
    decoded = topp_desc_decode(beat);
    if (decoded != desc) begin
      $error("%s: descriptor does not decode to its fields", name);
      failures++;
    end

    record = model.predict(decoded, desc_index, row);
    record_beat = topp_record_encode(record);
    if (topp_record_decode(record_beat) != record) begin
      $error("%s: record does not decode to its fields", name);
      failures++;
    end

    // Dump
    $fwrite(dump_fd, "case %s %s %02h %0d %s %s\n", name, profile, expect_status, expect_pass,
            expect_skip, expect_token);
    $fwrite(dump_fd, "desc %0128h\n", beat);
    $fwrite(dump_fd, "index %0d\n", desc_index);
    if (model.pass >= 1) begin
      $fwrite(dump_fd, "logits %0d ", row.logits.size());
      foreach (row.logits[i]) $fwrite(dump_fd, "%08h", row.logits[i]);
      $fwrite(dump_fd, "\n");
    end
    row.changes(lines);
    foreach (lines[k]) $fwrite(dump_fd, "%s\n", lines[k]);
    $fwrite(dump_fd, "result %02h %0d %0d %08h %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", model.status,
            model.pass, model.skipped, model.m, model.argmax, model.total, model.target, model.b1,
            model.key_limit, model.nucleus_weight, model.count, model.r, model.token);
    if (model.keys.size() > 0) begin
      $fwrite(dump_fd, "keys ");
      foreach (model.keys[i]) begin
        key_field = 16'(model.keys[i]);
        $fwrite(dump_fd, "%04h", key_field);
      end
      $fwrite(dump_fd, "\n");
    end
    $fwrite(dump_fd, "record %0128h\n", record_beat);
    $fwrite(dump_fd, "end\n");

    // The case's own expectation, from the specification's rules
    if (model.status != 8'(expect_status) || model.pass != expect_pass ||
        (expect_skip != "-" && model.skipped != expect_skip.atoi()) ||
        (expect_token != "-" && model.token != expect_token.atoi())) begin
      $error("%s: model gives %s, case expects status %02h pass %0d skipped %s token %s", name,
             model.describe(), expect_status, expect_pass, expect_skip, expect_token);
      failures++;
    end
  endtask

  initial begin
    string cases_path;
    string dump_path;
    string line;
    string kind;
    string name;
    string profile;
    string mods;
    string expect_skip;
    string expect_token;
    logic [31:0] scale;
    logic [31:0] draw;
    int opcode;
    int length;
    int seed;
    int top_p;
    int expect_status;
    int expect_pass;
    int fields;
    int cases_fd;

    if (!$value$plusargs("CASES=%s", cases_path))
      cases_path = "dv/tests/cases/topp_model_cases.txt";
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "build/topp-model/model_cases.txt";
    cases_fd = $fopen(cases_path, "r");
    dump_fd  = $fopen(dump_path, "w");
    if (cases_fd == 0 || dump_fd == 0) $fatal(1, "cannot open %s or %s", cases_path, dump_path);
    model = new();

    $fwrite(dump_fd, "table ");
    foreach (model.weight_table[f]) $fwrite(dump_fd, "%08h", 32'(model.weight_table[f]));
    $fwrite(dump_fd, "\n");

    while ($fgets(
        line, cases_fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%s %s %d %d %d %s %h %d %h %s %h %d %s %s",
          kind,
          name,
          opcode,
          length,
          seed,
          profile,
          scale,
          top_p,
          draw,
          mods,
          expect_status,
          expect_pass,
          expect_skip,
          expect_token
      );
      if (fields != 14 || kind != "case") begin
        $error("unparsed case line: %s", line);
        failures++;
        continue;
      end
      run_case(name, opcode, length, seed, profile, scale, top_p, draw, mods, expect_status,
               expect_pass, expect_skip, expect_token);
      cases++;
    end
    $fclose(dump_fd);
    $fclose(cases_fd);
    if (cases == 0) begin
      $error("no cases in %s", cases_path);
      failures++;
    end
    $display("topp-model-dump: %0d cases, %0d failed", cases, failures);
    if (failures != 0) $fatal(1, "model dump failed");
    $finish;
  end

endmodule
