// Timing tests of the quantizer, included in shr_kvq_tests.

// WRITE ERROR ANSWERED LATE
// The failing K burst of page 1 is answered 1,500 cycles late, so pages 2 and
// 3 are sent and answered OKAY behind it. Their pages must not count in PAGES.
task write_error_late();
  localparam int DELAY = 1500;
  for (int decerr = 0; decerr < 2; decerr++) begin
    shr_kvq_job failing;
    shr_kvq_job_item item;
    item = fault_item(FAULT_WRITE_KEY, POSITION_FIRST, decerr, 6, 6);
    item.fault_page = 1;
    failing = env.build(item);
    env.axi_memory.add_write_delay(failing.dst_frames[1], 2048, DELAY);
    void'(env.post(failing));
    void'(env.post_item(clean_item(4)));
    env.run_batch();
    env.axi_memory.write_delays.delete();
    if (!failing.write_failed) scoreboard.error("the job saw no write error");
  end
endtask

// TABLE LOOKAHEAD AT THE HEAD'S CLOSE
// A job of two or three pages, then a second job rung at steps around the
// cycle where its descriptor reaches the reader just as the first job closes,
// so that the reader starts the second job's first table read in the cycle it
// becomes the head. The second job has one table beat, then two. Bursts
// return in issue order, so every step is one cycle.
task lookahead_close();
  localparam int FIRST_STEP = -32;
  localparam int LAST_STEP = -4;
  int second_pages[2] = '{9, 20};
  env.axi_memory.interleave = 0;
  env.axi_memory.reorder = 0;

  for (int pages = 2; pages <= 3; pages++) begin
    shr_kvq_job first;
    int center;

    // The first job alone: its page data returns one read latency after its
    // page read, and a descriptor takes one read latency to arrive. The
    // crossing falls about 18 cycles before this estimate.
    first = post_of(DATA_HASHED, 0, pages, 16);
    env.run_batch();
    center = int'(first.first_page_beat - first.doorbell_cycle) - 2 * env.axi_memory.read_latency;

    foreach (second_pages[i]) begin
      for (int step = FIRST_STEP; step <= LAST_STEP; step++) begin
        void'(post_of(DATA_HASHED, i, pages, 16));
        env.doorbell();
        repeat (center + step) @(posedge env.axi.clk);
        void'(post_of(DATA_WIDE, 1 - i, second_pages[i], env.rng.range(1, 16)));
        env.doorbell();
        env.wait_jobs();
      end
    end
  end
endtask
