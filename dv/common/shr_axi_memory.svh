// AXI4 subordinate memory with long read latency, reordering and error ranges.

class shr_read_burst;
  int id;
  longint unsigned addr;
  int beats;
  int sent;
  longint unsigned ready_cycle;
  shr_line_t data[8];
  logic [1:0] resp[8];
endclass

// Supplies or alters the data and responses of a read burst when its address is taken.
virtual class shr_read_source;
  pure virtual function void fill(shr_read_burst burst);
endclass

class shr_write_burst;
  longint unsigned addr;
  int beats;
  int received;
  shr_line_t data[8];
  logic [1:0] resp;
  longint unsigned ready_cycle;
endclass

typedef struct {
  longint unsigned base;
  longint unsigned limit;
  int cycles;
} shr_write_delay_t;

typedef enum int {
  CHANNEL_AR,
  CHANNEL_R,
  CHANNEL_AW,
  CHANNEL_W,
  CHANNEL_B
} shr_channel_e;

class shr_axi_memory;

  virtual shr_axi_if vif;
  shr_memory_image memory;
  shr_random rng;

  // SETTINGS
  int read_latency;  // cycles from AR to the first R beat
  int read_latency_max;  // above read_latency: each burst draws its own latency up to this
  int write_latency;  // cycles from the last W beat to B
  bit backpressure;  // random stalls on AR, R, AW, W and B
  int stall_percent[5];  // per channel, in shr_channel_e order
  bit reorder;  // bursts of different IDs return in any order
  bit interleave;  // beats of different IDs interleave on R
  int aw_hold_percent;  // chance per cycle of holding awready low for a run of cycles
  shr_write_delay_t write_delays[$];  // extra B latency for writes that start in a range
  shr_read_source source;  // null: every read is served from the memory image alone

  // STATE
  shr_read_burst reads[$];
  shr_read_burst current;  // burst whose beat is on R
  shr_write_burst addresses[$];  // AW taken, W not complete
  shr_write_burst responses[$];  // W complete, B not yet taken
  shr_line_t early_beats[$];  // W beats ahead of their AW
  bit early_last[$];
  bit r_valid;
  bit b_valid;
  bit ar_ready;
  bit aw_ready;
  bit w_ready;
  int aw_hold_cycles;

  function new(virtual shr_axi_if vif, shr_memory_image memory, shr_random rng);
    this.vif = vif;
    this.memory = memory;
    this.rng = rng;
    read_latency = 300;
    read_latency_max = 0;
    write_latency = 20;
    backpressure = 0;
    foreach (stall_percent[i]) stall_percent[i] = 30;
    reorder = 1;
    interleave = 0;
    aw_hold_percent = 0;
    aw_hold_cycles = 0;
    source = null;
  endfunction

  // Drops every transaction in flight, as a reset of the memory system does.
  function void abandon();
    reads.delete();
    addresses.delete();
    responses.delete();
    early_beats.delete();
    early_last.delete();
    aw_hold_cycles = 0;
    current = null;
    r_valid = 0;
    b_valid = 0;
  endfunction

  function void add_write_delay(longint unsigned base, longint unsigned bytes, int cycles);
    shr_write_delay_t delay;
    delay.base   = base;
    delay.limit  = base + bytes;
    delay.cycles = cycles;
    write_delays.push_back(delay);
  endfunction

  function bit stall(shr_channel_e channel);
    return backpressure && rng.chance(stall_percent[channel]);
  endfunction

  task run();
    abandon();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        abandon();
        drive_idle();
      end else begin
        step();
      end
    end
  endtask

  function void drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rlast <= 1'b0;
    vif.rid <= '0;
    vif.rresp <= '0;
    vif.rdata <= '0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    ar_ready = 0;
    aw_ready = 0;
    w_ready  = 0;
  endfunction

  // One clock edge: take what was handshaken, then choose what to offer next.
  function void step();
    take_read_address();
    take_read_beat();
    take_write_address();
    take_write_data();
    take_write_response();
    offer_read_beat();
    offer_write_response();
    ar_ready = !stall(CHANNEL_AR);
    aw_ready = !stall(CHANNEL_AW);

    // long awready stalls let W data run ahead of its address
    if (aw_hold_cycles > 0) aw_hold_cycles--;
    else if (aw_hold_percent > 0 && rng.chance(aw_hold_percent)) aw_hold_cycles = rng.range(1, 40);
    if (aw_hold_cycles > 0) aw_ready = 0;
    w_ready = !stall(CHANNEL_W);
    vif.arready <= ar_ready;
    vif.awready <= aw_ready;
    vif.wready  <= w_ready;
  endfunction

  // READS
  function void take_read_address();
    shr_read_burst burst;
    if (!(vif.arvalid && ar_ready)) return;
    burst = new();
    burst.id = int'(vif.arid);
    burst.addr = 64'(vif.araddr);
    burst.beats = int'(vif.arlen) + 1;
    if (burst.beats > 8) burst.beats = 8;
    burst.sent = 0;
    burst.ready_cycle = vif.cycle + 64'(read_latency);
    if (read_latency_max > read_latency) begin
      burst.ready_cycle += 64'(rng.range(0, read_latency_max - read_latency));
    end

    // data is taken when the address is accepted
    for (int beat = 0; beat < burst.beats; beat++) begin
      burst.data[beat] = memory.read_line(burst.addr + 64 * beat);
      burst.resp[beat] = memory.read_resp(burst.addr + 64 * beat);
    end
    if (source != null) source.fill(burst);
    reads.push_back(burst);
  endfunction

  function void take_read_beat();
    if (!(r_valid && vif.rready)) return;
    current.sent++;
    if (current.sent == current.beats) begin
      foreach (reads[i]) begin
        if (reads[i] == current) begin
          reads.delete(i);
          break;
        end
      end
      current = null;
    end
    r_valid = 0;
  endfunction

  function void offer_read_beat();
    shr_read_burst eligible[$];
    if (r_valid) return;
    if (stall(CHANNEL_R)) begin
      vif.rvalid <= 1'b0;
      return;
    end
    if (current == null || interleave) begin
      foreach (reads[i]) begin
        bit blocked;
        if (reads[i].ready_cycle > vif.cycle) continue;
        blocked = 0;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) blocked = 1;
        if (!blocked) eligible.push_back(reads[i]);
      end
      if (eligible.size() == 0) begin
        vif.rvalid <= 1'b0;
        return;
      end
      current = reorder ? eligible[rng.below(eligible.size())] : eligible[0];
    end
    r_valid = 1;
    vif.rvalid <= 1'b1;
    vif.rid <= SHR_AXI_ID_W'(current.id);
    vif.rdata <= current.data[current.sent];
    vif.rresp <= current.resp[current.sent];
    vif.rlast <= (current.sent == current.beats - 1);
  endfunction

  // WRITES
  // W beats that arrive ahead of their AW wait in early_beats and join a burst
  // only when its AW is taken, so no data lands without its address.
  function void take_write_address();
    shr_write_burst burst;
    if (!(vif.awvalid && aw_ready)) return;
    burst = new();
    burst.addr = 64'(vif.awaddr);
    burst.beats = int'(vif.awlen) + 1;
    if (burst.beats > 8) burst.beats = 8;
    burst.received = 0;
    addresses.push_back(burst);
    while (early_beats.size() > 0 && addresses.size() > 0) begin
      accept_beat(early_beats.pop_front(), early_last.pop_front());
    end
  endfunction

  function void take_write_data();
    if (!(vif.wvalid && w_ready)) return;
    if (addresses.size() == 0) begin
      early_beats.push_back(vif.wdata);
      early_last.push_back(vif.wlast);
      return;
    end
    accept_beat(vif.wdata, vif.wlast);
  endfunction

  function void accept_beat(shr_line_t data, bit last);
    shr_write_burst burst;
    burst = addresses[0];
    burst.data[burst.received] = data;
    burst.received++;
    if (burst.received == burst.beats || last) begin
      void'(addresses.pop_front());
      burst.resp = memory.burst_write_resp(burst.addr, burst.beats);
      burst.ready_cycle = vif.cycle + 64'(write_latency);
      foreach (write_delays[i]) begin
        if (burst.addr >= write_delays[i].base && burst.addr < write_delays[i].limit) begin
          burst.ready_cycle += 64'(write_delays[i].cycles);
        end
      end
      responses.push_back(burst);
    end
  endfunction

  // The write lands in memory when its B is taken, so a read issued before
  // the response may still see the old data.
  function void take_write_response();
    shr_write_burst burst;
    if (!(b_valid && vif.bready)) return;
    burst = responses.pop_front();
    if (burst.resp == 2'b00) begin
      for (int beat = 0; beat < burst.beats; beat++) begin
        memory.write_line(burst.addr + 64 * beat, burst.data[beat]);
      end
    end
    b_valid = 0;
  endfunction

  function void offer_write_response();
    if (b_valid) return;
    if (responses.size() == 0 || responses[0].ready_cycle > vif.cycle || stall(CHANNEL_B)) begin
      vif.bvalid <= 1'b0;
      return;
    end
    b_valid = 1;
    vif.bvalid <= 1'b1;
    vif.bid <= '0;
    vif.bresp <= responses[0].resp;
  endfunction

endclass
