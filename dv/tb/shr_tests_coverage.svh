// Tests that fill the crossed cover points, chosen by name from the top-level test list.

class shr_coverage_tests;

  shr_env env;
  string test_name;
  int jobs;  // attends posted, which sets the last page's token count

  localparam int LONG_PAGES = 1024;
  localparam int MID_TOPK = 9;

  function new(shr_env env, string test_name);
    this.env = env;
    this.test_name = test_name;
    jobs = 0;
  endfunction

  static task run_test(shr_env env, string test_name);
    shr_coverage_tests tests;
    tests = new(env, test_name);
    case (test_name)
      "cover-shapes": tests.shapes();
      "cover-wide": tests.wide();
      default: env.scoreboard.error($sformatf("no coverage test named %s", test_name));
    endcase
  endtask

  // HELPERS
  // An attend over n pages whose last page holds the next token count in turn.
  function shr_context attend(int heads, int topk, int pages);
    shr_context context_;
    shr_descriptor descriptor;
    int length;
    length = 16 * (pages - 1) + 1 + jobs % 16;
    jobs++;
    context_ =
        env.new_context(pages, heads, length, env.rng.chance(50) ? SUMMARY_KEYS : SUMMARY_RANDOM);
    descriptor = env.attend_descriptor(context_, heads, topk, length);
    void'(env.post(descriptor));
    return context_;
  endfunction

  // A NaN as both bounds of channel 0 makes the page's score NaN.
  function shr_context nan_attend(int heads, int topk, int pages, int page);
    shr_context context_;
    shr_descriptor descriptor;
    shr_line_t line;
    context_ = env.new_context(pages, heads, 16 * pages, SUMMARY_RANDOM);
    line = env.memory.read_line(context_.frame_addr(page) + 8192);
    line[15:0] = 16'h7fc0;
    line[271:256] = 16'h7fc0;
    env.memory.write_line(context_.frame_addr(page) + 8192, line);
    descriptor = env.attend_descriptor(context_, heads, topk, 16 * pages);
    void'(env.post(descriptor));
    return context_;
  endfunction

  // Slots 0 to 2 of one page, then an attend over it, rung together.
  function void appends(int heads);
    shr_context context_;
    shr_descriptor descriptor;
    context_ = env.new_context(12, heads, 12 * 16, SUMMARY_RANDOM);
    void'(env.post(env.append_descriptor(context_, 3, 0)));
    void'(env.post(env.append_descriptor(context_, 3, 1)));
    void'(env.post(env.append_descriptor(context_, 3, 2)));
    descriptor = env.attend_descriptor(context_, heads, 2, 12 * 16);
    void'(env.post(descriptor));
  endfunction

  // Each batch runs under one backpressure profile of the memory.
  function void profile(int index);
    env.axi_memory.backpressure = index >= 1;
    env.axi_memory.interleave = index == 2;
    env.axi_memory.aw_hold_percent = index == 3 ? 3 : 0;
    env.axi_memory.read_latency = index == 0 ? 300 : env.rng.range(20, 300);
  endfunction

  // SHAPES
  // Every head count with k = 1 and a middle k over a full selection, a
  // scored context and a long one, and k = 256 over a full selection. The head
  // count also picks the backpressure profile of its batches.
  task shapes();
    for (int heads = 1; heads <= 4; heads++) begin
      profile(heads - 1);
      appends(heads);
      for (int topk = 1; topk <= MID_TOPK; topk += MID_TOPK - 1) begin
        void'(attend(heads, topk, topk + 5));
        void'(attend(heads, topk, topk + 6 + 7 * heads));
      end
      void'(attend(heads, 256, 20 + heads));
      void'(nan_attend(heads, 2, 30, 4 * heads));
      env.run_batch();

      void'(attend(heads, 1, LONG_PAGES));
      void'(attend(heads, MID_TOPK, LONG_PAGES + 3 * heads));
      env.run_batch();
    end
    profile(0);
  endtask

  // k = 256 over a scored and a long context for one to three heads; the
  // standard job and the limits test have four.
  task wide();
    for (int heads = 1; heads <= 3; heads++) begin
      void'(attend(heads, 256, 262 + heads));
      void'(attend(heads, 256, LONG_PAGES + heads));
      env.run_batch();
    end
  endtask

endclass
