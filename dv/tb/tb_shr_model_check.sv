// Runs the reference model alone and writes its cases for the Python check.
module tb_shr_model_check;

  import shr_dv_pkg::*;
  import shr_model_pkg::*;
  import shr_stim_pkg::*;

  localparam int OPERATOR_VECTORS = 4000;
  localparam longint unsigned DESC_ADDR = 64'h00_2000_0000;
  localparam longint unsigned COMP_ADDR = 64'h00_2100_0000;
  localparam longint unsigned CONTEXT_ADDR = 64'h01_0000_0000;

  int dump_fd;
  int failures;

  // OPERANDS
  function automatic logic [31:0] operand(shr_random rng, logic [31:0] near);
    logic [31:0] value;
    value = 32'(rng.next());
    case (rng.below(
        12
    ))
      0: value[30:0] = 31'd0;
      1: value[30:23] = 8'h00;
      2: value[30:0] = 31'h7f80_0000;
      3: value[30:23] = 8'hff;
      4: value[30:23] = 8'(1 + rng.below(3));
      5: value[30:23] = 8'(252 + rng.below(3));
      6, 7: value[30:23] = 8'(int'(near[30:23]) - 2 + rng.below(5));
      8: value = {~near[31], near[30:0]};
      default: value[30:23] = 8'(110 + rng.below(36));
    endcase
    return value;
  endfunction

  task automatic write_operators(shr_random rng);
    logic [31:0] a;
    logic [31:0] b;
    logic [15:0] x;
    logic [15:0] y;
    int shift;
    for (int i = 0; i < OPERATOR_VECTORS; i++) begin
      a = operand(rng, 32'h3f80_0000);
      b = operand(rng, a);
      $fwrite(dump_fd, "op add %08h %08h %08h\n", a, b, shr_ref_fp::add(a, b));
      $fwrite(dump_fd, "op mul %08h %08h %08h\n", a, b, shr_ref_fp::mul(a, b));
      $fwrite(dump_fd, "op mul_bf16 %08h %08h %04h\n", a, b, shr_ref_fp::mul_bf16(a, b));
      $fwrite(dump_fd, "op max %08h %08h %08h\n", a, b, shr_ref_fp::max(a, b));
      shift = rng.below(4) == 0 ? rng.below(300) : rng.below(8);
      $fwrite(dump_fd, "op rescale %08h %0d %08h\n", a, shift, shr_ref_fp::rescale(a, shift));
      $fwrite(dump_fd, "op reciprocal %08h %08h\n", a, shr_ref_fp::reciprocal(a));
      $fwrite(dump_fd, "op ceil %08h %0d\n", a, shr_ref_fp::ceil_clamped(a));

      // exp2 over its whole input range
      a = shr_ref_fp::from_int(rng.range(-140, 140));
      a = shr_ref_fp::add(a, {1'b0, 8'(100 + rng.below(27)), 23'(rng.next())});
      if (rng.below(8) == 0) a = operand(rng, 32'h4000_0000);
      $fwrite(dump_fd, "op exp2 %08h %08h\n", a, shr_ref_fp::exp2(a));

      x = rng.special_bf16();
      y = rng.below(3) == 0 ? {~x[15], x[14:0]} : rng.special_bf16();
      $fwrite(dump_fd, "op min_bf16 %04h %04h %04h\n", x, y, shr_ref_fp::min_bf16(x, y));
      $fwrite(dump_fd, "op max_bf16 %04h %04h %04h\n", x, y, shr_ref_fp::max_bf16(x, y));
    end
  endtask

  // ONE ATTEND CASE
  task automatic run_attend(string name, longint unsigned seed, int heads, int topk, int length,
                            string profile);
    shr_memory_image memory;
    shr_ref_model model;
    shr_random rng;
    shr_context context_;
    shr_descriptor descriptor;
    shr_ref_job job;
    shr_summary_e summaries;
    int pages;
    rng = new(seed);
    memory = new(seed);
    if (profile == "large") memory.hash_exponent_low = 129;
    if (profile == "tiny") memory.hash_exponent_low = 100;
    pages = (length + 15) / 16;
    context_ = new();
    context_.place(CONTEXT_ADDR, pages, heads, length);
    case (profile)
      "keys": summaries = SUMMARY_KEYS;
      "equal": summaries = SUMMARY_EQUAL;
      "leaders": summaries = SUMMARY_LINE_LEADERS;
      "special", "nonfinite": summaries = SUMMARY_SPECIAL;
      default: summaries = SUMMARY_RANDOM;
    endcase
    context_.build(memory, rng, summaries, profile == "negative");
    if (profile == "onetoken") context_.poison_unused_rows(memory);
    if (profile == "special") context_.sprinkle_specials(memory, rng, 200, 1);
    if (profile == "nonfinite") context_.sprinkle_specials(memory, rng, 40, 0);

    descriptor = new();
    descriptor.opcode = 4'd1;
    descriptor.heads = 3'(heads);
    descriptor.topk = 9'(topk);
    descriptor.length = 18'(length);
    descriptor.block_table = context_.block_table;
    descriptor.pool = context_.pool;
    descriptor.query = context_.query;
    descriptor.output_addr = context_.output_addr;
    memory.write_line(DESC_ADDR, descriptor.pack());

    model = new(memory);
    model.dump_fd = dump_fd;
    $fwrite(dump_fd, "name %s\n", name);
    job = model.predict(DESC_ADDR, 0, COMP_ADDR, 0);
    $fwrite(dump_fd, "status %02h\nend\n", job.status);
    if (job.status != 8'h00) begin
      $display("%s: model status %02h", name, job.status);
      failures++;
    end
  endtask

  // SIXTEEN APPENDS ON ONE PAGE
  task automatic run_append(string name, longint unsigned seed);
    shr_memory_image memory;
    shr_ref_model model;
    shr_random rng;
    shr_context context_;
    shr_descriptor descriptor;
    shr_ref_job job;
    rng = new(seed);
    memory = new(seed);
    context_ = new();
    context_.place(CONTEXT_ADDR, 4, 1, 64);
    context_.build(memory, rng, SUMMARY_SPECIAL, 0);
    context_.sprinkle_specials(memory, rng, 200, 0);
    model = new(memory);
    model.dump_fd = dump_fd;
    $fwrite(dump_fd, "name %s\n", name);
    for (int slot = 0; slot < 16; slot++) begin
      descriptor = new();
      descriptor.opcode = 4'd2;
      descriptor.block_table = context_.block_table;
      descriptor.pool = context_.pool;
      descriptor.append_page = 13'(rng.below(4));
      descriptor.append_slot = 4'(slot);
      memory.write_line(DESC_ADDR + 64 * slot, descriptor.pack());
      job = model.predict(DESC_ADDR + 64 * slot, slot, COMP_ADDR + 64 * slot, slot);
      if (job.status != 8'h00) failures++;
    end
    $fwrite(dump_fd, "end\n");
  endtask

  initial begin
    string cases_path;
    string dump_path;
    string line;
    string name;
    string profile;
    int cases_fd;
    int seed;
    int heads;
    int topk;
    int length;
    int fields;
    int cases;
    shr_random rng;
    failures = 0;
    cases = 0;
    if (!$value$plusargs("CASES=%s", cases_path)) cases_path = "dv/tests/cases/model_cases.txt";
    if (!$value$plusargs("DUMP=%s", dump_path)) dump_path = "build/tb/model_cases.txt";
    cases_fd = $fopen(cases_path, "r");
    dump_fd  = $fopen(dump_path, "w");
    if (cases_fd == 0 || dump_fd == 0) begin
      $error("cannot open %s or %s", cases_path, dump_path);
      $finish;
    end

    rng = new(64'd20261220);
    write_operators(rng);

    while ($fgets(
        line, cases_fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%s %d %d %d %d %s", name, seed, heads, topk, length, profile);
      if (fields != 6) begin
        $error("unparsed case line: %s", line);
        failures++;
        continue;
      end
      cases++;
      if (profile == "append") run_append(name, longint'(seed));
      else run_attend(name, longint'(seed), heads, topk, length, profile);
    end
    $fclose(dump_fd);
    $fclose(cases_fd);
    if (cases == 0) begin
      $error("no cases in %s", cases_path);
      failures++;
    end
    $display("model-dump: %0d passed, %0d failed", cases - failures, failures);
    if (failures != 0) $fatal(1, "model dump failed");
    $finish;
  end

endmodule
