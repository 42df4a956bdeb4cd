// Port monitor: AXI rules, read and write bookkeeping, reset values and the interrupt.

class shr_outstanding_read;
  longint unsigned order;  // position in AR order
  longint unsigned addr;
  int beats;
  int received;
  int job;
  int cls;
endclass

class shr_observed_write;
  longint unsigned addr;
  int beats;
  longint unsigned aw_cycle;
  shr_line_t data[$];
  int job;
  int slot;
endclass

class shr_axi_monitor;

  virtual shr_axi_if axi;
  virtual shr_apb_if apb;
  shr_scoreboard scoreboard;

  shr_outstanding_read reads[int];  // by ID
  shr_observed_write addresses[$];  // AW taken, W not complete
  shr_observed_write responses[$];  // W complete, B not taken
  shr_line_t early_beats[$];
  bit early_last[$];
  bit seen_reset;  // nothing is checked before the first reset
  bit power_on_done;  // the first reset has been released
  int reset_hold;  // edges of the current reset, set by the environment
  int reset_edges;
  int cycles_out_of_reset;
  int rready_low_cycles;
  int irq_unexpected_cycles;
  int irq_missing_cycles;
  int bready_low_cycles;
  bit clocks_started;  // bready has risen since reset
  bit wake_allowed;  // a descriptor has been posted with ENABLE set since reset
  bit enable_mirror;
  int size_mirror;
  int tail_mirror;
  bit job_window;  // from a descriptor read until every rung job has completed
  int rready_low_limit;
  logic [2:0] irq_enable;  // mirror of IRQ_ENABLE kept by the environment
  bit trace;  // print every burst

  // payloads held while valid waits for ready
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  logic [63:0] ar_held;
  logic [63:0] aw_held;
  logic [575:0] w_held;

  longint unsigned read_order;

  // first read that answered an error, for the capture registers
  bit error_seen;
  longint unsigned error_burst_addr;
  longint unsigned error_beat_addr;

  // read-beat and byte counters for the targets
  longint unsigned read_bytes;
  longint unsigned read_beats;

  function new(virtual shr_axi_if axi, virtual shr_apb_if apb, shr_scoreboard scoreboard);
    this.axi = axi;
    this.apb = apb;
    this.scoreboard = scoreboard;
    rready_low_limit = 32;
    irq_enable = 3'b000;
    read_bytes = 0;
    read_beats = 0;
    read_order = 0;
    reset_hold = 1;
    abandon();
  endfunction

  function bit completion_in_flight();
    foreach (addresses[i])
    if (scoreboard.in_ring(addresses[i].addr, scoreboard.comp_base, scoreboard.comp_bytes))
      return 1;
    foreach (responses[i])
    if (scoreboard.in_ring(responses[i].addr, scoreboard.comp_base, scoreboard.comp_bytes))
      return 1;
    return 0;
  endfunction

  function void abandon();
    reads.delete();
    addresses.delete();
    responses.delete();
    early_beats.delete();
    early_last.delete();
    cycles_out_of_reset = 0;
    rready_low_cycles = 0;
    irq_unexpected_cycles = 0;
    irq_missing_cycles = 0;
    bready_low_cycles = 0;
    clocks_started = 0;
    wake_allowed = 0;
    enable_mirror = 0;
    size_mirror = 0;
    tail_mirror = 0;
    job_window = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
  endfunction

  task run();
    forever begin
      @(posedge axi.clk);
      if (axi.rst_n === 1'b0) begin
        seen_reset = 1;
        reset_edges++;

        // From a random start the flops are known only once reset has been held,
        // so the power-on reset is checked on its last edge and later ones on every edge.
        if (power_on_done || reset_edges >= reset_hold) check_reset_outputs("in reset");
        abandon();
      end else if (seen_reset) begin
        if (reset_edges > 0) power_on_done = 1;
        reset_edges = 0;

        // The edge that ends the partial cycle in which rst_n rose counts as the
        // first, so the two whole cycles after it are the second and third.
        cycles_out_of_reset++;
        if (cycles_out_of_reset <= 3) check_reset_outputs("up to the third edge after reset");
        step();
      end
    end
  endtask

  function void check_reset_outputs(string when);
    if (axi.arvalid !== 1'b0 || axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0 ||
        axi.rready !== 1'b0 || axi.bready !== 1'b0) begin
      scoreboard.error($sformatf(
                       "AXI valid or ready not low %s (ar %b aw %b w %b r %b b %b)",
                       when,
                       axi.arvalid,
                       axi.awvalid,
                       axi.wvalid,
                       axi.rready,
                       axi.bready
                       ));
    end
    if (apb.pready !== 1'b0 || apb.pslverr !== 1'b0 || apb.irq !== 1'b0) begin
      scoreboard.error(
          $sformatf(
          "pready, pslverr or irq not low %s (%b %b %b)", when, apb.pready, apb.pslverr, apb.irq));
    end
  endfunction

  function void step();
    if (axi.rvalid && !axi.rready) scoreboard.coverage.hit("rready_low");
    if (axi.arvalid && !axi.arready) scoreboard.coverage.hit("ar_stalled");
    if (axi.awvalid && !axi.awready) scoreboard.coverage.hit("aw_stalled");
    if (axi.wvalid && !axi.wready) scoreboard.coverage.hit("w_stalled");
    check_stable();
    check_read_address();
    check_read_beat();
    check_write_address();
    check_write_data();
    check_write_response();
    check_ready_levels();
    observe_apb();
    check_interrupt();
  endfunction

  // HANDSHAKE STABILITY
  function void check_stable();
    logic [ 63:0] ar_now;
    logic [ 63:0] aw_now;
    logic [575:0] w_now;
    ar_now = {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arcache, axi.arprot};
    aw_now = {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awcache, axi.awprot};
    w_now  = {axi.wdata, axi.wstrb};
    if (ar_waiting && (!axi.arvalid || ar_now !== ar_held)) begin
      scoreboard.error("AR changed or dropped before arready");
    end
    if (aw_waiting && (!axi.awvalid || aw_now !== aw_held)) begin
      scoreboard.error("AW changed or dropped before awready");
    end
    if (w_waiting && (!axi.wvalid || w_now !== w_held)) begin
      scoreboard.error("W changed or dropped before wready");
    end
    ar_waiting = axi.arvalid && !axi.arready;
    aw_waiting = axi.awvalid && !axi.awready;
    w_waiting = axi.wvalid && !axi.wready;
    ar_held = ar_now;
    aw_held = aw_now;
    w_held = w_now;
  endfunction

  function void check_burst(string channel, longint unsigned addr, int len, int size, int burst,
                            int cache, int prot);
    if (burst != 1 || size != 6 || len > 7 || cache != 3 || prot != 0) begin
      scoreboard.error($sformatf(
                       "%s at %h: burst %0d, size %0d, len %0d, cache %0d, prot %0d",
                       channel,
                       addr,
                       burst,
                       size,
                       len,
                       cache,
                       prot
                       ));
    end
    if (addr % 64 != 0 || (addr / 512) != ((addr + 64 * (len + 1) - 1) / 512)) begin
      scoreboard.error(
          $sformatf(
          "%s at %h of %0d beats is unaligned or crosses 512 bytes", channel, addr, len + 1));
    end
  endfunction

  // READS
  function void check_read_address();
    shr_outstanding_read read;
    int id;
    if (!(axi.arvalid && axi.arready)) return;
    id = int'(axi.arid);
    check_burst("AR", 64'(axi.araddr), int'(axi.arlen), int'(axi.arsize), int'(axi.arburst),
                int'(axi.arcache), int'(axi.arprot));
    if (reads.exists(id)) scoreboard.error($sformatf("read ID %0d reused while outstanding", id));
    foreach (responses[i]) check_overlap(responses[i]);
    foreach (addresses[i]) check_overlap(addresses[i]);
    read = new();
    read.order = read_order++;
    read.addr = 64'(axi.araddr);
    read.beats = int'(axi.arlen) + 1;
    read.received = 0;
    read.job = scoreboard.observe_read(read.addr, read.beats, axi.cycle, read.cls);
    if (read.job == -1) job_window = 1;
    reads[id] = read;
    if (trace) begin
      $display("%0d: AR id %0d at %h, %0d beats, job %0d class %0d", axi.cycle, id, read.addr,
               read.beats, read.job, read.cls);
    end
    read_bytes += 64 * read.beats;
  endfunction

  // A read may not overlap a write whose response has not been taken.
  function void check_overlap(shr_observed_write write);
    longint unsigned first;
    longint unsigned last;
    first = 64'(axi.araddr);
    last  = first + 64 * (int'(axi.arlen) + 1);
    if (first < write.addr + 64 * write.beats && write.addr < last) begin
      scoreboard.error(
          $sformatf("read at %h issued while a write at %h awaits its response", first, write.addr
          ));
    end
  endfunction

  function void check_read_beat();
    shr_outstanding_read read;
    int id;
    if (!(axi.rvalid && axi.rready)) return;
    id = int'(axi.rid);
    read_beats++;
    if (!reads.exists(id)) begin
      scoreboard.error($sformatf("R beat for ID %0d with no read outstanding", id));
      return;
    end
    read = reads[id];
    foreach (reads[other]) begin
      if (other != id && reads[other].received > 0) scoreboard.coverage.hit("r_beats_interleaved");
      if (read.received + 1 == read.beats && reads[other].order < read.order) begin
        scoreboard.coverage.hit("r_bursts_reordered");
      end
    end
    read.received++;
    if (trace && axi.rresp != 2'b00) begin
      $display("%0d: R id %0d beat %0d answered %0d", axi.cycle, id, read.received, axi.rresp);
    end
    if (axi.rlast !== (read.received == read.beats)) begin
      scoreboard.error(
          $sformatf(
          "rlast %0b on beat %0d of %0d for ID %0d", axi.rlast, read.received, read.beats, id));
    end
    if (axi.rresp != 2'b00 && !error_seen) begin
      error_seen = 1;
      error_burst_addr = read.addr;
      error_beat_addr = read.addr + 64 * (read.received - 1);
    end
    if (axi.rresp != 2'b00 && read.job == -1) scoreboard.irq_expected[2] = 1'b1;
    scoreboard.observe_beat(read.job, read.cls, axi.cycle);
    if (read.received >= read.beats) reads.delete(id);
  endfunction

  // WRITES
  function void check_write_address();
    shr_observed_write write;
    if (!(axi.awvalid && axi.awready)) return;
    check_burst("AW", 64'(axi.awaddr), int'(axi.awlen), int'(axi.awsize), int'(axi.awburst),
                int'(axi.awcache), int'(axi.awprot));
    if (axi.awid !== 6'd0) scoreboard.error($sformatf("write ID %0d is not 0", axi.awid));
    write = new();
    write.addr = 64'(axi.awaddr);
    write.beats = int'(axi.awlen) + 1;
    write.aw_cycle = axi.cycle;
    addresses.push_back(write);
    if (trace) $display("%0d: AW at %h, %0d beats", axi.cycle, write.addr, write.beats);
    while (early_beats.size() > 0 && addresses.size() > 0) begin
      take_beat(early_beats.pop_front(), early_last.pop_front());
    end
  endfunction

  // W data may lead its address, as AXI4 allows; bursts pair with addresses in order.
  function void check_write_data();
    if (!(axi.wvalid && axi.wready)) return;
    if (axi.wstrb !== '1) scoreboard.error("write strobes not all set");
    if (trace) begin
      $display("%0d: W beat%s%s", axi.cycle, axi.wlast ? ", last" : "",
               addresses.size() == 0 ? ", ahead of its AW" : "");
    end
    if (addresses.size() == 0) begin
      scoreboard.coverage.hit("w_ahead_of_aw");
      early_beats.push_back(axi.wdata);
      early_last.push_back(axi.wlast);
      return;
    end
    take_beat(axi.wdata, axi.wlast);
  endfunction

  function void take_beat(shr_line_t data, bit last);
    shr_observed_write write;
    write = addresses[0];
    write.data.push_back(data);
    if (last !== (write.data.size() == write.beats)) begin
      scoreboard.error(
          $sformatf(
          "wlast %0b on beat %0d of %0d at %h", last, write.data.size(), write.beats, write.addr));
    end
    if (write.data.size() == write.beats || last) begin
      void'(addresses.pop_front());
      scoreboard.observe_write(write.addr, write.beats, write.data, write.aw_cycle, write.job,
                               write.slot);
      responses.push_back(write);
    end
  endfunction

  function void check_write_response();
    shr_observed_write write;
    if (!(axi.bvalid && axi.bready)) return;
    if (responses.size() == 0) begin
      scoreboard.error("B with no write outstanding");
      return;
    end
    write = responses.pop_front();
    scoreboard.observe_write_response(write.job, write.slot, axi.bresp, axi.cycle);
  endfunction

  // READY LEVELS
  // bready is low from reset until the unit clocks first run and high from then
  // on, also while they are stopped. The clocks can first run only once a
  // descriptor is posted with ENABLE set, and they must run with a read or
  // write outstanding, a request presented, or from a descriptor read until
  // every rung job has completed. rready falls only briefly.
  function bit clocks_must_run();
    return reads.size() > 0 || addresses.size() > 0 || responses.size() > 0 ||
        early_beats.size() > 0 || axi.arvalid === 1'b1 || axi.awvalid === 1'b1 ||
        axi.wvalid === 1'b1 || job_window;
  endfunction

  function bit write_outstanding();
    return addresses.size() > 0 || responses.size() > 0 || early_beats.size() > 0;
  endfunction

  function void check_ready_levels();
    if (scoreboard.pending_jobs() == 0) job_window = 0;
    if (cycles_out_of_reset <= 3) return;
    if (axi.bready === 1'b1) begin
      if (!clocks_started && !wake_allowed) begin
        scoreboard.error("bready rose with no descriptor posted since reset");
      end
      clocks_started = 1;
      bready_low_cycles = 0;
    end else begin
      bready_low_cycles++;
      if (bready_low_cycles == 1 && clocks_started) begin
        scoreboard.error("bready fell after the unit clocks had run");
      end
      if (bready_low_cycles == 1 && clocks_must_run()) begin
        scoreboard.error($sformatf(
                         "bready low with the unit clocks needed (reads %0d, writes %0d, jobs %0d)",
                         reads.size(),
                         addresses.size() + responses.size(),
                         scoreboard.pending_jobs()
                         ));
      end
    end
    if (axi.rvalid && !axi.rready) rready_low_cycles++;
    else rready_low_cycles = 0;
    if (rready_low_cycles == rready_low_limit) begin
      scoreboard.error($sformatf("rready low for %0d cycles with a beat waiting", rready_low_limit
                       ));
    end
  endfunction

  // REGISTER ACCESSES
  // Accepted writes to CTRL, DESC_SIZE and DESC_TAIL tell when a descriptor is
  // first posted with ENABLE set. DESC_HEAD is 0 until the clocks have run.
  function void observe_apb();
    if (!(apb.psel && apb.penable && apb.pready)) return;
    if (apb.pwrite && !apb.pslverr) begin
      case (apb.paddr)
        SHR_REG_CTRL: enable_mirror = apb.pwdata[0];
        SHR_REG_DESC_SIZE: begin
          size_mirror = int'(apb.pwdata[15:0]);
          tail_mirror = 0;
        end
        SHR_REG_DESC_TAIL:
        if (int'(apb.pwdata[15:0]) < size_mirror) tail_mirror = int'(apb.pwdata[15:0]);
        default: ;
      endcase
      if (enable_mirror && tail_mirror != 0) wake_allowed = 1;
    end
    if (!apb.pwrite && apb.paddr == SHR_REG_STATUS) check_asleep(apb.prdata[2]);
  endfunction

  // A STATUS read shows whether the unit clocks run.
  function void check_asleep(bit asleep);
    if (asleep && (write_outstanding() || reads.size() > 0)) begin
      scoreboard.error("STATUS.ASLEEP reads 1 with a read or write outstanding");
    end
    if (!asleep && axi.bready !== 1'b1) begin
      scoreboard.error("bready low while STATUS.ASLEEP reads 0");
    end
  endfunction

  // INTERRUPT
  // The pin follows the expected causes within a few cycles either way.
  function void check_interrupt();
    bit expected;
    expected = |(scoreboard.irq_expected & irq_enable);
    if (apb.irq === 1'b1 && !expected) irq_unexpected_cycles++;
    else irq_unexpected_cycles = 0;
    if (apb.irq !== 1'b1 && expected) irq_missing_cycles++;
    else irq_missing_cycles = 0;
    if (irq_unexpected_cycles == 8) scoreboard.error("irq high with no enabled cause");
    if (irq_missing_cycles == 32) scoreboard.error("irq low with an enabled cause set");
  endfunction

endclass
