// Directed tests for corners that the random tests reach too rarely, included in shr_kvq_tests.

// Holds arready low for a number of cycles, then restores the memory's settings.
task hold_read_addresses(int cycles);
  bit backpressure;
  int stalls[5];
  backpressure = env.axi_memory.backpressure;
  stalls = env.axi_memory.stall_percent;
  foreach (env.axi_memory.stall_percent[i]) env.axi_memory.stall_percent[i] = 0;
  env.axi_memory.stall_percent[CHANNEL_AR] = 100;
  env.axi_memory.backpressure = 1;
  repeat (cycles) @(posedge env.axi.clk);
  env.axi_memory.stall_percent = stalls;
  env.axi_memory.backpressure  = backpressure;
endtask

// TABLE CLOSE UNDER AN AR STALL
// A one-page job, then a long job whose first page fails on a table error or an
// address fault. The long job's second pair is due as it becomes the head job,
// and arready is held low from a swept offset after the first job's table beats,
// so that the job can fail while that pair still waits for the AR channel. Fails
// if no run ends the long job with its second pair never read.
task table_close_stall();
  localparam int OFFSETS = 28;
  int holds[3] = '{4, 8, 40};
  kvq_fault_e faults[4] = '{FAULT_SRC_TABLE, FAULT_DST_TABLE, FAULT_SRC_ADDRESS, FAULT_DST_ADDRESS};
  int unread;
  int runs;
  env.axi_memory.backpressure = 0;
  env.axi_memory.interleave = 0;
  env.axi_memory.reorder = 0;
  unread = 0;
  runs = 0;
  foreach (holds[h]) begin
    for (int offset = 0; offset < OFFSETS; offset++) begin
      shr_kvq_job failing;
      kvq_fault_e fault;
      bit decerr;
      bit table_fault;
      int table_beats;
      int waited;
      fault = faults[(offset+h)%4];
      decerr = offset % 8 >= 4;
      table_fault = fault inside {FAULT_SRC_TABLE, FAULT_DST_TABLE};
      void'(post_one_page(offset % 2));
      failing = env.post_item(fault_item(fault, POSITION_FIRST, decerr, 17, 48));
      env.doorbell();

      // both table beats of the first job, then the hold
      table_beats = 0;
      waited = 0;
      while (table_beats < 2 && waited < 5000) begin
        @(posedge env.axi.clk);
        waited++;
        if (env.axi.rvalid === 1'b1 && env.axi.rready === 1'b1 && env.axi.rid == 7'd65)
          table_beats++;
      end
      if (table_beats < 2) scoreboard.error("the first job's table beats did not return");
      repeat (offset) @(posedge env.axi.clk);
      hold_read_addresses(holds[h]);
      env.wait_jobs();
      runs++;

      if (failing.src_beats_read > 1 || failing.dst_beats_read > 1) begin
        $display("table-close-stall: hold %0d at offset %0d, %s, second pair read", holds[h],
                 offset, fault.name());
      end else begin
        $display("table-close-stall: hold %0d at offset %0d, %s, second pair never read", holds[h],
                 offset, fault.name());
        unread++;
      end
      if (table_fault) begin
        check_capture(0, decerr, failing.tag, fault == FAULT_SRC_TABLE ? 1 : 2,
                      fault == FAULT_SRC_TABLE ? failing.desc.src_table : failing.desc.dst_table);
      end else begin
        env.registers.check(KVQ_REG_ERR_INFO, 32'd0, 32'h0000_0001);
      end
    end
  end
  $display("table-close-stall: %0d runs, %0d closed with the second pair never read", runs, unread);
  if (unread == 0) scoreboard.error("no run closed the job before its second pair was read");
  env.check_counters();
endtask
