// Port monitor of the quantizer: AXI and APB rules, reset levels and the interrupt.

class shr_kvq_monitor;

  virtual shr_axi_if axi;
  virtual shr_apb_if apb;
  shr_kvq_scoreboard scoreboard;

  shr_kvq_read reads[int][$];  // by ID, in issue order
  int outstanding;  // reads with beats to come
  shr_kvq_write_beats addresses[$];  // AW taken, W not complete
  shr_line_t early_beats[$];
  bit early_last[$];
  bit seen_reset;
  bit power_on_done;
  int reset_hold;  // edges of the current reset, set by the environment
  int reset_edges;
  int cycles_out_of_reset;
  bit rready_seen;  // high since the unit clocks first ran
  bit bready_seen;
  int rready_rise;  // cycle out of reset at which each rose
  int bready_rise;
  bit clocks_ran;  // a unit clock edge since the end of reset
  longint unsigned edges_at_release;
  bit wake_allowed;  // a descriptor has been posted with ENABLE set since reset
  bit wake_reported;
  bit enable_mirror;
  int size_mirror;
  int tail_mirror;
  int irq_unexpected_cycles;
  int irq_missing_cycles;
  logic [2:0] irq_enable;  // mirror of IRQ_ENABLE kept by the environment
  bit trace;

  localparam int READS_PER_ID = 8;  // on IDs 64 and 65

  // payloads held while valid waits for ready
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  logic [70:0] ar_held;
  logic [70:0] aw_held;
  logic [575:0] w_held;
  longint unsigned read_order;

  // BLOCK-TABLE PAIRS
  // A source table beat must be followed on the very next AR handshake by the
  // destination beat of the same index of the same job.
  shr_kvq_read pair_source;

  function new(virtual shr_axi_if axi, virtual shr_apb_if apb, shr_kvq_scoreboard scoreboard);
    this.axi = axi;
    this.apb = apb;
    this.scoreboard = scoreboard;
    irq_enable = 3'b000;
    reset_hold = 1;
    read_order = 0;
    abandon();
  endfunction

  function void abandon();
    reads.delete();
    outstanding = 0;
    pair_source = null;
    addresses.delete();
    early_beats.delete();
    early_last.delete();
    cycles_out_of_reset = 0;
    rready_seen = 0;
    bready_seen = 0;
    rready_rise = 0;
    bready_rise = 0;
    clocks_ran = 0;
    wake_allowed = 0;
    wake_reported = 0;
    enable_mirror = 0;
    size_mirror = 0;
    tail_mirror = 0;
    irq_unexpected_cycles = 0;
    irq_missing_cycles = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
  endfunction

  function int reads_outstanding();
    return outstanding;
  endfunction

  function int reads_on(int id);
    if (!reads.exists(id)) return 0;
    return reads[id].size();
  endfunction

  // A completion record has its AW or W taken and its B not yet taken.
  function bit completion_in_flight();
    foreach (addresses[i])
    if (scoreboard.in_range(addresses[i].addr, scoreboard.comp_base, 64 * scoreboard.comp_size))
      return 1;
    foreach (scoreboard.writes_open[i]) if (scoreboard.writes_open[i].record) return 1;
    return 0;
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
    check_stable();
    check_read_address();
    check_read_beat();
    check_write_address();
    check_write_data();
    check_write_response();
    observe_apb();
    check_ready_levels();
    check_interrupt();
  endfunction

  // HANDSHAKE STABILITY
  function void check_stable();
    logic [ 70:0] ar_now;
    logic [ 70:0] aw_now;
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
    if (axi.awvalid === 1'b1 && !aw_waiting && scoreboard.in_range(
            64'(axi.awaddr), scoreboard.comp_base, 64 * scoreboard.comp_size
        )) begin
      scoreboard.observe_record_issue(axi.cycle);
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
  // Page IDs carry one burst at a time. IDs 64 and 65 carry up to eight reads
  // each, answered in issue order on the ID.
  function void check_read_address();
    shr_kvq_read read;
    int id;
    if (!(axi.arvalid && axi.arready)) return;
    id = int'(axi.arid);
    check_burst("AR", 64'(axi.araddr), int'(axi.arlen), int'(axi.arsize), int'(axi.arburst),
                int'(axi.arcache), int'(axi.arprot));
    if (id < 64 && reads_on(id) > 0)
      scoreboard.error($sformatf("read ID %0d reused while outstanding", id));
    read = scoreboard.observe_read(id, 64'(axi.araddr), int'(axi.arlen) + 1, axi.cycle);
    read.order = read_order++;
    check_pair(read);
    reads[id].push_back(read);
    outstanding++;
    if (id >= 64) begin
      if (reads_on(id) > READS_PER_ID) begin
        scoreboard.error(
            $sformatf("%0d reads outstanding on ID %0d, at most %0d", reads_on(id), id, READS_PER_ID
            ));
      end
      scoreboard.coverage.sample_outstanding(id == 64 ? "descriptor" : "table", reads_on(id));
    end
    if (trace) begin
      $display("%0d: AR id %0d at %h, %0d beats", axi.cycle, id, read.addr, read.beats);
    end
  endfunction

  // Both beats of a pair on consecutive AR handshakes, source first.
  function void check_pair(shr_kvq_read read);
    if (pair_source != null) begin
      if (!read.is_table || !read.destination || read.job != pair_source.job ||
          read.beat != pair_source.beat) begin
        scoreboard.error($sformatf(
                         "source table beat %0d of job %0d not followed by its destination beat (next AR at %h, ID %0d)",
                         pair_source.beat,
                         pair_source.job.number,
                         read.addr,
                         read.id
                         ));
      end
      pair_source = null;
      return;
    end
    if (read.is_table && read.destination) begin
      scoreboard.error($sformatf(
                       "destination table beat %0d of job %0d without its source beat just before",
                       read.beat,
                       read.job.number
                       ));
    end else if (read.is_table) begin
      pair_source = read;
    end
  endfunction

  function void check_read_beat();
    shr_kvq_read read;
    int id;
    if (!(axi.rvalid && axi.rready)) return;
    id = int'(axi.rid);
    if (reads_on(id) == 0) begin
      scoreboard.error($sformatf("R beat for ID %0d with no read outstanding", id));
      return;
    end
    read = reads[id][0];
    foreach (reads[other]) begin
      if (other == id || reads[other].size() == 0) continue;
      if (reads[other][0].received > 0) scoreboard.coverage.hit("r_beats_interleaved");
      if (read.received + 1 == read.beats && reads[other][0].order < read.order) begin
        scoreboard.coverage.hit("r_bursts_reordered");
      end
    end
    if (axi.rlast !== (read.received + 1 == read.beats)) begin
      scoreboard.error(
          $sformatf(
          "rlast %0b on beat %0d of %0d for ID %0d", axi.rlast, read.received + 1, read.beats, id));
    end
    if (trace && axi.rresp != 2'b00) begin
      $display("%0d: R id %0d beat %0d answered %0d", axi.cycle, id, read.received + 1, axi.rresp);
    end
    scoreboard.observe_read_beat(read, axi.rresp, axi.cycle);
    if (read.received >= read.beats) begin
      void'(reads[id].pop_front());
      outstanding--;
    end
  endfunction

  // WRITES
  function void check_write_address();
    shr_kvq_write_beats write;
    if (!(axi.awvalid && axi.awready)) return;
    check_burst("AW", 64'(axi.awaddr), int'(axi.awlen), int'(axi.awsize), int'(axi.awburst),
                int'(axi.awcache), int'(axi.awprot));
    if (axi.awid !== 7'd0) scoreboard.error($sformatf("write ID %0d is not 0", axi.awid));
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
    if (addresses.size() == 0) begin
      scoreboard.coverage.hit("w_ahead_of_aw");
      early_beats.push_back(axi.wdata);
      early_last.push_back(axi.wlast);
      return;
    end
    take_beat(axi.wdata, axi.wlast);
  endfunction

  function void take_beat(shr_line_t data, bit last);
    shr_kvq_write_beats write;
    write = addresses[0];
    write.data.push_back(data);
    if (last !== (write.data.size() == write.beats)) begin
      scoreboard.error(
          $sformatf(
          "wlast %0b on beat %0d of %0d at %h", last, write.data.size(), write.beats, write.addr));
    end
    if (write.data.size() == write.beats || last) begin
      void'(addresses.pop_front());
      scoreboard.observe_write(write.addr, write.beats, write.data, write.aw_cycle);
    end
  endfunction

  function void check_write_response();
    if (!(axi.bvalid && axi.bready)) return;
    if (axi.bid !== 7'd0) scoreboard.error($sformatf("B with ID %0d", axi.bid));
    scoreboard.observe_write_response(axi.bresp, axi.cycle);
  endfunction

  // READY LEVELS
  // rready and bready rise when the unit clocks first run after reset and then
  // stay high, also while the clocks are stopped.
  // A rise is allowed two edges of slack against the first unit clock edge.
  function void check_ready_levels();
    if (cycles_out_of_reset == 3) edges_at_release = shr_kvq_power_pkg::all_unit_edges();
    if (cycles_out_of_reset <= 3) return;
    if (shr_kvq_power_pkg::all_unit_edges() != edges_at_release) clocks_ran = 1;
    if (clocks_ran && !wake_allowed && !wake_reported) begin
      scoreboard.error(
          $sformatf(
          "unit clocks ran %0d cycles after reset with no descriptor posted", cycles_out_of_reset));
      wake_reported = 1;
    end
    if (axi.rready === 1'b1 && !rready_seen) rready_rise = cycles_out_of_reset;
    if (axi.bready === 1'b1 && !bready_seen) bready_rise = cycles_out_of_reset;
    if (axi.rready === 1'b1) rready_seen = 1;
    else if (rready_seen) scoreboard.error("rready low after it rose");
    if (axi.bready === 1'b1) bready_seen = 1;
    else if (bready_seen) scoreboard.error("bready low after it rose");
    if (!clocks_ran && rready_seen && cycles_out_of_reset == rready_rise + 2) begin
      scoreboard.error("rready rose with the unit clocks not yet run since reset");
    end
    if (!clocks_ran && bready_seen && cycles_out_of_reset == bready_rise + 2) begin
      scoreboard.error("bready rose with the unit clocks not yet run since reset");
    end
    if (axi.arvalid === 1'b1 && axi.rready !== 1'b1)
      scoreboard.error("read issued with rready low");
    if (axi.awvalid === 1'b1 && axi.bready !== 1'b1)
      scoreboard.error("write issued with bready low");
  endfunction

  // REGISTER WRITES
  // Accepted writes to CTRL, DESC_SIZE and DESC_TAIL tell when a descriptor is
  // first posted with ENABLE set, from which the unit clocks may run.
  function void observe_apb();
    if (!(apb.psel && apb.penable && apb.pready && apb.pwrite) || apb.pslverr) return;
    case (apb.paddr)
      KVQ_REG_CTRL: enable_mirror = apb.pwdata[0];
      KVQ_REG_DESC_SIZE: begin
        size_mirror = int'(apb.pwdata[15:0]);
        tail_mirror = 0;
      end
      KVQ_REG_DESC_TAIL:
      if (int'(apb.pwdata[15:0]) < size_mirror) tail_mirror = int'(apb.pwdata[15:0]);
      default: ;
    endcase
    if (enable_mirror && tail_mirror != 0) wake_allowed = 1;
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
