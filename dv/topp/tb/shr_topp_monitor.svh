// Port monitor of the sampler: AXI rules, reset levels, ready levels and the interrupt.

class shr_topp_monitor;

  virtual shr_axi_if axi;
  virtual shr_apb_if apb;
  shr_topp_scoreboard scoreboard;

  shr_topp_read reads[int][$];  // by ID, in issue order
  shr_topp_write addresses[$];  // AW taken, W not complete
  int aw_taken;  // AW handshakes since reset
  int w_bursts;  // W bursts begun since reset
  bit w_in_burst;
  bit seen_reset;
  bit power_on_done;
  int reset_hold;  // edges of the current reset, set by the environment
  int reset_edges;
  int cycles_out_of_reset;
  bit rready_seen;  // high since it first rose after reset
  bit bready_seen;
  bit wake_allowed;  // a descriptor has been posted with ENABLE set since reset
  bit early_ready_reported;
  bit enable_mirror;
  int size_mirror;
  int tail_mirror;
  int irq_unexpected_cycles;
  int irq_missing_cycles;
  logic [2:0] irq_enable;  // mirror of IRQ_ENABLE kept by the environment
  int most_logits_outstanding;
  int most_descriptors_outstanding;
  bit trace;

  // payloads held while valid waits for ready
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  logic [70:0] ar_held;
  logic [70:0] aw_held;
  logic [576:0] w_held;
  bit record_presented;  // the AW on the port has been reported to the scoreboard
  longint unsigned read_order;

  function new(virtual shr_axi_if axi, virtual shr_apb_if apb, shr_topp_scoreboard scoreboard);
    this.axi = axi;
    this.apb = apb;
    this.scoreboard = scoreboard;
    irq_enable = 3'b000;
    reset_hold = 1;
    read_order = 0;
    most_logits_outstanding = 0;
    most_descriptors_outstanding = 0;
    abandon();
  endfunction

  function void abandon();
    reads.delete();
    addresses.delete();
    aw_taken = 0;
    w_bursts = 0;
    w_in_burst = 0;
    cycles_out_of_reset = 0;
    rready_seen = 0;
    bready_seen = 0;
    wake_allowed = 0;
    early_ready_reported = 0;
    enable_mirror = 0;
    size_mirror = 0;
    tail_mirror = 0;
    irq_unexpected_cycles = 0;
    irq_missing_cycles = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
    record_presented = 0;
  endfunction

  function int reads_on(int id);
    if (!reads.exists(id)) return 0;
    return reads[id].size();
  endfunction

  function int reads_outstanding();
    return reads_on(TOPP_ID_LOGITS) + reads_on(TOPP_ID_DESCRIPTOR);
  endfunction

  // A completion record has its AW or W taken and its B not yet taken.
  function bit completion_in_flight();
    return addresses.size() != 0 || scoreboard.writes_open.size() != 0;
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
    logic [576:0] w_now;
    ar_now = {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arcache, axi.arprot};
    aw_now = {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awcache, axi.awprot};
    w_now  = {axi.wdata, axi.wstrb, axi.wlast};
    if (ar_waiting && (axi.arvalid !== 1'b1 || ar_now !== ar_held)) begin
      scoreboard.error("AR changed or dropped before arready");
    end
    if (aw_waiting && (axi.awvalid !== 1'b1 || aw_now !== aw_held)) begin
      scoreboard.error("AW changed or dropped before awready");
    end
    if (w_waiting && (axi.wvalid !== 1'b1 || w_now !== w_held)) begin
      scoreboard.error("W changed or dropped before wready");
    end
    if (axi.awvalid === 1'b1 && !record_presented) begin
      record_presented = 1;
      scoreboard.observe_record_issue(axi.cycle);
    end
    if (axi.awvalid === 1'b1 && axi.awready === 1'b1) record_presented = 0;
    ar_waiting = axi.arvalid === 1'b1 && axi.arready !== 1'b1;
    aw_waiting = axi.awvalid === 1'b1 && axi.awready !== 1'b1;
    w_waiting = axi.wvalid === 1'b1 && axi.wready !== 1'b1;
    ar_held = ar_now;
    aw_held = aw_now;
    w_held = w_now;
  endfunction

  // INCR bursts of 64-byte beats, 1 to 8 beats, inside one 512-byte block.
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
    shr_topp_read read;
    int id;
    if (!(axi.arvalid === 1'b1 && axi.arready === 1'b1)) return;
    id = int'(axi.arid);
    check_burst("AR", 64'(axi.araddr), int'(axi.arlen), int'(axi.arsize), int'(axi.arburst),
                int'(axi.arcache), int'(axi.arprot));
    read = scoreboard.observe_read(id, 64'(axi.araddr), int'(axi.arlen) + 1, axi.cycle);
    read.order = read_order++;
    reads[id].push_back(read);
    if (id == TOPP_ID_LOGITS) begin
      if (reads_on(id) > TOPP_LOGITS_OUTSTANDING) begin
        scoreboard.error(
            $sformatf(
            "%0d logits reads outstanding, at most %0d", reads_on(id), TOPP_LOGITS_OUTSTANDING));
      end
      if (reads_on(id) > most_logits_outstanding) most_logits_outstanding = reads_on(id);
    end else if (id == TOPP_ID_DESCRIPTOR) begin
      if (read.beats != 1) scoreboard.error($sformatf("descriptor read of %0d beats", read.beats));
      if (reads_on(id) > TOPP_DESCRIPTORS_OUTSTANDING) begin
        scoreboard.error($sformatf(
                         "%0d descriptor reads outstanding, at most %0d",
                         reads_on(
                             id
                         ),
                         TOPP_DESCRIPTORS_OUTSTANDING
                         ));
      end
      if (reads_on(id) > most_descriptors_outstanding) most_descriptors_outstanding = reads_on(id);
    end
    if (trace) $display("%0d: AR id %0d at %h, %0d beats", axi.cycle, id, read.addr, read.beats);
  endfunction

  function void check_read_beat();
    shr_topp_read read;
    int id;
    if (!(axi.rvalid === 1'b1 && axi.rready === 1'b1)) return;
    id = int'(axi.rid);
    if (reads_on(id) == 0) begin
      scoreboard.error($sformatf("R beat for ID %0d with no read outstanding", id));
      return;
    end
    read = reads[id][0];
    foreach (reads[other]) begin
      if (other == id || reads[other].size() == 0) continue;
      if (reads[other][0].received > 0) scoreboard.coverage.hit("r_beats_interleaved");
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
    if (read.received >= read.beats) void'(reads[id].pop_front());
  endfunction

  // WRITES
  // Records are one-beat bursts on ID 0, and each W beat comes after its AW.
  function void check_write_address();
    shr_topp_write write;
    if (!(axi.awvalid === 1'b1 && axi.awready === 1'b1)) return;
    check_burst("AW", 64'(axi.awaddr), int'(axi.awlen), int'(axi.awsize), int'(axi.awburst),
                int'(axi.awcache), int'(axi.awprot));
    if (axi.awid !== 7'd0) scoreboard.error($sformatf("write ID %0d is not 0", axi.awid));
    write = new();
    write.addr = 64'(axi.awaddr);
    write.beats = int'(axi.awlen) + 1;
    write.aw_cycle = axi.cycle;
    addresses.push_back(write);
    aw_taken++;
    if (trace) $display("%0d: AW at %h, %0d beats", axi.cycle, write.addr, write.beats);
  endfunction

  function void check_write_data();
    shr_topp_write write;
    if (!(axi.wvalid === 1'b1 && axi.wready === 1'b1)) return;
    if (axi.wstrb !== '1) scoreboard.error("write strobes not all set");
    if (!w_in_burst) w_bursts++;
    w_in_burst = !axi.wlast;
    if (addresses.size() == 0 || w_bursts > aw_taken) begin
      scoreboard.error("W beat sent ahead of its AW");
      return;
    end
    write = addresses[0];
    write.data.push_back(axi.wdata);
    if (axi.wlast !== (write.data.size() == write.beats)) begin
      scoreboard.error($sformatf(
                       "wlast %0b on beat %0d of %0d at %h",
                       axi.wlast,
                       write.data.size(),
                       write.beats,
                       write.addr
                       ));
    end
    if (write.data.size() == write.beats || axi.wlast) begin
      void'(addresses.pop_front());
      scoreboard.observe_write(write);
    end
  endfunction

  function void check_write_response();
    if (!(axi.bvalid === 1'b1 && axi.bready === 1'b1)) return;
    if (axi.bid !== 7'd0) scoreboard.error($sformatf("B with ID %0d", axi.bid));
    scoreboard.observe_write_response(axi.bresp, axi.cycle);
  endfunction

  // READY LEVELS
  // rready and bready stay low after reset until the unit clocks first run,
  // which needs a posted descriptor, then stay high. Every read and write is
  // presented with them high, so no R beat or B waits once the block runs.
  function void check_ready_levels();
    if (cycles_out_of_reset <= 3) return;
    if ((axi.rready === 1'b1 || axi.bready === 1'b1) && !wake_allowed && !early_ready_reported) begin
      scoreboard.error($sformatf(
                       "rready or bready high %0d cycles after reset with no descriptor posted",
                       cycles_out_of_reset
                       ));
      early_ready_reported = 1;
    end
    if (axi.rready === 1'b1) rready_seen = 1;
    else if (rready_seen) scoreboard.error("rready low after it rose");
    if (axi.bready === 1'b1) bready_seen = 1;
    else if (bready_seen) scoreboard.error("bready low after it rose");
    if (axi.arvalid === 1'b1 && axi.rready !== 1'b1)
      scoreboard.error("read issued with rready low");
    if (axi.awvalid === 1'b1 && axi.bready !== 1'b1)
      scoreboard.error("write issued with bready low");
  endfunction

  // REGISTER WRITES
  // Accepted writes to CTRL, DESC_SIZE and DESC_TAIL tell when a descriptor is
  // first posted with ENABLE set.
  function void observe_apb();
    if (!(apb.psel && apb.penable && apb.pready && apb.pwrite) || apb.pslverr) return;
    case (apb.paddr)
      TOPP_REG_CTRL: enable_mirror = apb.pwdata[0];
      TOPP_REG_DESC_SIZE: begin
        size_mirror = int'(apb.pwdata[15:0]);
        tail_mirror = 0;
      end
      TOPP_REG_DESC_TAIL:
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
