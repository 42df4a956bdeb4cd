// Classes of the AXI engine's unit testbench: memory model, drivers, consumers and scoreboard.
package shr_axi_tb_pkg;
  import shr_pkg::*;

  // RESULTS
  int unsigned passes;
  int unsigned failures;
  longint unsigned cycle;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passes++;
    end else begin
      failures++;
      if (failures <= 40) $display("MISMATCH at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned chance(input int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // DATA FROM ADDRESS
  function automatic logic [31:0] mix32(input longint unsigned key, input int unsigned word);
    longint unsigned x;
    x = key * 64'h9e37_79b9_7f4a_7c15 + longint'(word + 1) * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 31);
    x = x * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 29);
    return x[31:0];
  endfunction

  function automatic data_t beat_data(input addr_t addr);
    data_t data;
    for (int word = 0; word < DATA_W / 32; word++) begin
      data[32*word+:32] = mix32(longint'(addr >> 6), word);
    end
    return data;
  endfunction

  function automatic bit is_marker(input class_e cls);
    return cls == CLASS_END_ATTEND || cls == CLASS_END_APPEND;
  endfunction

  // 0 front end, 1 walker, 2 multiply array
  function automatic int unsigned consumer_of(input class_e cls);
    case (cls)
      CLASS_DESC: return 0;
      CLASS_BT_PASS1, CLASS_BT_PASS2, CLASS_BT_APPEND, CLASS_APPEND_KEY, CLASS_APPEND_SUMMARY,
          CLASS_END_APPEND:
      return 1;
      default: return 2;
    endcase
  endfunction

  // SETTINGS OF ONE RUN
  class axi_tb_options;
    string name = "random";
    int unsigned latency_min = 1;
    int unsigned latency_max = 300;
    bit in_order = 0;
    int unsigned ar_ready_percent = 70;
    int unsigned r_valid_percent = 80;
    int unsigned aw_ready_percent = 60;
    int unsigned w_ready_percent = 70;
    int unsigned b_latency_max = 200;
    int unsigned interleave_percent = 40;
    int unsigned consumer_ready_percent = 70;
    int unsigned request_gap_percent = 20;
    int unsigned fe_requests = 300;
    int unsigned walker_requests = 1500;
    int fixed_len = -1;
    int unsigned marker_percent = 8;
    int unsigned read_error_percent = 2;
    int unsigned write_error_percent = 10;
    int unsigned writes_per_client = 40;
    int unsigned client_gap_percent = 50;
    bit expect_collisions = 0;  // read and write failures must meet in one cycle
    longint unsigned reset_at = 0;  // 0: no reset in mid-traffic
    bit measure_rate = 0;
    int unsigned rate_floor_percent = 98;
    longint unsigned watchdog = 400000;
  endclass

  // ADDRESSES AND ERROR MAP
  // Reads and writes draw 512-byte blocks from a small pool so that injected errors are hit.
  class address_pool;
    addr_t blocks[$];
    resp_t read_error[addr_t];
    resp_t write_error[addr_t];

    function new(input int unsigned count, input int unsigned read_percent,
                 input int unsigned write_percent);
      for (int block = 0; block < count; block++) begin
        addr_t base;
        base = {$urandom(), $urandom()};
        base[8:0] = '0;
        blocks.push_back(base);
        for (int beat = 0; beat < BURST_MAX; beat++) begin
          if (chance(read_percent)) read_error[base+addr_t'(64*beat)] = chance(50) ? 2'b10 : 2'b11;
        end
      end
      foreach (blocks[block]) begin
        for (int beat = 0; beat < BURST_MAX; beat++) begin
          if (chance(write_percent)) begin
            write_error[blocks[block]+addr_t'(64*beat)] = chance(50) ? 2'b10 : 2'b11;
          end
        end
      end
    endfunction

    function automatic resp_t read_resp(input addr_t addr);
      return read_error.exists(addr) ? read_error[addr] : 2'b00;
    endfunction

    function automatic resp_t write_resp(input addr_t addr);
      return write_error.exists(addr) ? write_error[addr] : 2'b00;
    endfunction

    // A burst of len + 1 beats that stays inside one 512-byte block.
    function automatic addr_t pick(input int unsigned len);
      int unsigned offset;
      offset = $urandom_range(BURST_MAX - 1 - len, 0);
      return blocks[$urandom_range(blocks.size()-1, 0)] + addr_t'(64 * offset);
    endfunction
  endclass

  // RECORDS SHARED BY THE SCOREBOARD AND THE MEMORY
  typedef struct {
    wclient_e client;
    addr_t addr;
    int unsigned len;
    job_t job;
    data_t beats[$];
  } write_burst_t;

  typedef struct {
    logic error;
    status_t status;
    tag_t tag;
    logic [2:0] beat;
    data_t data;
    int unsigned consumer;
  } expected_beat_t;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    addr_t addr;
    len_t len;
  } expected_ar_t;

  typedef struct {
    logic write;
    resp_t resp;
    job_t job;
    logic [3:0] source;
    addr_t addr;
  } error_event_t;

  // SCOREBOARD
  class axi_scoreboard;
    virtual shr_axi_tb_if vif;
    axi_tb_options options;
    address_pool pool;

    int unsigned accepted;
    rd_req_t slot_request[ROB_SLOTS];
    expected_beat_t expected_beats[$];
    expected_ar_t expected_ars[$];
    job_t expected_error_jobs[$];
    logic [JOBS-1:0] job_error_valid;
    status_t job_error_status[JOBS];
    int unsigned read_beats_seen;
    int unsigned read_beat_pulses;

    write_burst_t sent_bursts[$];
    write_burst_t client_burst[WCLIENTS];
    bit client_in_burst[WCLIENTS];
    int client_busy;
    write_burst_t b_order[$];
    wclient_e expected_b_client[$];
    resp_t expected_b_resp[$];
    int unsigned writes_sent;
    int unsigned b_pulses;

    bit event_expected;
    error_event_t expected_event;
    error_event_t pending_events[$];
    error_event_t previous_events[$];

    longint unsigned delivery_cycles[$];
    int unsigned delivered;
    int unsigned rready_stalls;
    int unsigned error_beats;
    int unsigned error_markers;
    int unsigned markers;
    int unsigned write_errors;
    int unsigned failures_seen;
    int unsigned events_seen;
    int unsigned writes_unreported;

    function new(input virtual shr_axi_tb_if vif, input axi_tb_options options,
                 input address_pool pool);
      this.vif = vif;
      this.options = options;
      this.pool = pool;
      reset();
    endfunction

    function automatic void reset();
      accepted = 0;
      expected_beats.delete();
      expected_ars.delete();
      expected_error_jobs.delete();
      job_error_valid  = '0;
      read_beats_seen  = 0;
      read_beat_pulses = 0;
      sent_bursts.delete();
      b_order.delete();
      expected_b_client.delete();
      expected_b_resp.delete();
      foreach (client_in_burst[client]) client_in_burst[client] = 0;
      client_busy = -1;
      event_expected = 0;
      failures_seen = 0;
      events_seen = 0;
      writes_unreported = 0;
      pending_events.delete();
      previous_events.delete();
    endfunction

    // Expected beats of an accepted request, in issue order.
    function automatic void accept(input rd_req_t request);
      logic [SLOT_W-1:0] slot;
      expected_beat_t item;
      slot = SLOT_W'(accepted);
      accepted++;
      slot_request[slot] = request;
      item.tag = request.tag;
      item.consumer = consumer_of(request.tag.cls);
      if (is_marker(request.tag.cls)) begin
        item.beat = '0;
        item.error = 1'b0;
        item.data = '0;
        item.status = job_error_valid[request.tag.job] ? job_error_status[request.tag.job] :
            request.status;
        job_error_valid[request.tag.job] = 1'b0;
        expected_beats.push_back(item);
        return;
      end
      expected_ars.push_back('{slot: slot, addr: request.addr, len: request.len});
      for (int beat = 0; beat <= int'(request.len); beat++) begin
        addr_t addr;
        resp_t resp;
        addr = request.addr + addr_t'(64 * beat);
        resp = pool.read_resp(addr);
        item.beat = 3'(beat);
        item.data = beat_data(addr);
        item.error = resp[1];
        item.status = resp[1] ? read_status(request.tag.cls, resp) : STATUS_OK;
        if (resp[1] && request.tag.cls != CLASS_DESC && !job_error_valid[request.tag.job]) begin
          job_error_valid[request.tag.job]  = 1'b1;
          job_error_status[request.tag.job] = item.status;
        end
        expected_beats.push_back(item);
      end
    endfunction

    function automatic void check_beat(input int unsigned consumer, input stream_t beat);
      expected_beat_t item;
      if (expected_beats.size() == 0) begin
        check(0, $sformatf("consumer %0d took a beat with none expected", consumer));
        return;
      end
      item = expected_beats.pop_front();
      delivered++;
      if (is_marker(item.tag.cls)) begin
        markers++;
        if (item.status[7:4] == 4'h1 || item.status[7:4] == 4'h2) error_markers++;
      end else if (item.error) begin
        error_beats++;
      end
      delivery_cycles.push_back(cycle);
      check(
          consumer == item.consumer, $sformatf(
          "class %0d delivered to consumer %0d, expected %0d", item.tag.cls, consumer, item.consumer
          ));
      check(beat.tag == item.tag, $sformatf(
            "tag %h, expected %h (beat %0d)", beat.tag, item.tag, item.beat));
      check(beat.beat == item.beat, $sformatf("beat index %0d, expected %0d", beat.beat, item.beat
            ));
      check(beat.error == item.error && beat.status == item.status, $sformatf(
            "class %0d job %0d beat %0d error %0d status %h, expected %0d %h",
            item.tag.cls,
            item.tag.job,
            item.beat,
            beat.error,
            beat.status,
            item.error,
            item.status
            ));
      if (!is_marker(item.tag.cls)) begin
        check(beat.data == item.data, $sformatf(
              "data of class %0d beat %0d differs", item.tag.cls, item.beat));
      end
    endfunction

    // Bursts the memory assembled, in AW order.
    function automatic void received(input write_burst_t burst);
      write_burst_t sent;
      if (sent_bursts.size() == 0) begin
        check(0, $sformatf("write to %h with no burst sent", burst.addr));
        return;
      end
      sent = sent_bursts.pop_front();
      check(
          burst.addr == sent.addr && burst.len == sent.len, $sformatf(
          "write burst %h len %0d, expected %h len %0d", burst.addr, burst.len, sent.addr, sent.len
          ));
      check(burst.beats.size() == sent.beats.size(), "write burst beat count");
      foreach (sent.beats[beat]) begin
        if (beat < burst.beats.size()) begin
          check(burst.beats[beat] == sent.beats[beat], $sformatf(
                "write data of client %0d beat %0d", sent.client, beat));
        end
      end
      b_order.push_back(sent);
    endfunction

    function automatic void error_event(input error_event_t event_);
      failures_seen++;
      pending_events.push_back(event_);
    endfunction

    // Event model: a failure handshaken in cycle k is seen on axi_fe_err in cycle k + 2. Of a
    // read and a write failure in one cycle only the read is reported.
    function automatic void step_events();
      error_event_t seen;
      seen = '{
          write: vif.axi_fe_err.write,
          resp: vif.axi_fe_err.resp,
          job: vif.axi_fe_err.job,
          source: vif.axi_fe_err.source,
          addr: vif.axi_fe_err.addr
      };
      if (vif.axi_fe_err.valid) events_seen++;
      check(vif.axi_fe_err.valid == event_expected && (!event_expected || seen == expected_event),
            $sformatf(
            "error event %0d %p, expected %0d %p",
            vif.axi_fe_err.valid,
            seen,
            event_expected,
            expected_event
            ));
      event_expected = previous_events.size() != 0;
      if (event_expected) expected_event = previous_events[0];
      if (previous_events.size() > 1) writes_unreported++;
      previous_events = pending_events;
      pending_events.delete();
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          reset();
          continue;
        end
        monitor();
      end
    endtask

    function automatic void monitor();
      bit fe_take;
      bit walker_take;
      error_event_t read_event;
      error_event_t write_event;
      bit read_failed;
      bit write_failed;
      fe_take = vif.fe_axi_rd_valid && vif.axi_fe_rd_ready;
      walker_take = vif.walker_axi_rd_valid && vif.axi_walker_rd_ready;
      read_failed = 0;
      write_failed = 0;

      // requests, one a cycle
      if (fe_take && walker_take) check(0, "two requests taken in one cycle");
      if (fe_take) accept(vif.fe_axi_rd_req);
      if (walker_take) accept(vif.walker_axi_rd_req);

      // AR
      if (vif.m_axi_arvalid && vif.m_axi_arready) begin
        if (expected_ars.size() == 0) begin
          check(0, "AR with no request");
        end else begin
          expected_ar_t ar;
          ar = expected_ars.pop_front();
          check(
              vif.m_axi_arid == ar.slot && vif.m_axi_araddr == ar.addr &&
                vif.m_axi_arlen == 8'(ar.len) && vif.m_axi_arsize == 3'd6 &&
                vif.m_axi_arburst == 2'b01 && vif.m_axi_arcache == 4'b0011 &&
                vif.m_axi_arprot == 3'd0,
              $sformatf(
              "AR id %0d addr %h len %0d, expected %0d %h %0d",
              vif.m_axi_arid,
              vif.m_axi_araddr,
              vif.m_axi_arlen,
              ar.slot,
              ar.addr,
              ar.len
              ));
        end
      end

      // R
      if (vif.m_axi_rvalid && !vif.m_axi_rready) rready_stalls++;
      if (vif.m_axi_rvalid && vif.m_axi_rready) begin
        rd_req_t request;
        read_beats_seen++;
        request = slot_request[vif.m_axi_rid];
        if (vif.m_axi_rresp[1]) begin
          if (request.tag.cls != CLASS_DESC) expected_error_jobs.push_back(request.tag.job);
          read_failed = 1;
          read_event = '{
              write: 1'b0,
              resp: vif.m_axi_rresp,
              job: request.tag.job,
              source: 4'(request.tag.cls),
              addr: request.addr
          };
        end
      end
      if (vif.axi_fe_read_beat) read_beat_pulses++;
      if (vif.axi_walker_rd_error_valid) begin
        if (expected_error_jobs.size() == 0) begin
          check(0, "read error notice with no error beat");
        end else begin
          job_t job;
          job = expected_error_jobs.pop_front();
          check(vif.axi_walker_rd_error_job == job, $sformatf(
                "read error notice for job %0d, expected %0d", vif.axi_walker_rd_error_job, job));
        end
      end

      // delivered stream
      if (vif.axi_fe_beat_valid && vif.fe_axi_beat_ready) check_beat(0, vif.axi_fe_beat);
      if (vif.axi_walker_beat_valid && vif.walker_axi_beat_ready)
        check_beat(1, vif.axi_walker_beat);
      if (vif.axi_mul_beat_valid && vif.mul_axi_beat_ready) check_beat(2, vif.axi_mul_beat);

      // write clients
      monitor_client(WCLIENT_OUTPUT, vif.output_axi_wr_valid && vif.axi_output_wr_ready,
                     vif.output_axi_wr);
      monitor_client(WCLIENT_SUMMARY,
                     vif.walker_axi_summary_wr_valid && vif.axi_walker_summary_wr_ready,
                     vif.walker_axi_summary_wr);
      monitor_client(WCLIENT_PAGE_LIST,
                     vif.walker_axi_list_wr_valid && vif.axi_walker_list_wr_ready,
                     vif.walker_axi_list_wr);
      monitor_client(WCLIENT_COMPLETION, vif.fe_axi_wr_valid && vif.axi_fe_wr_ready, vif.fe_axi_wr);

      // B from memory, then the pulse to the client
      if (vif.m_axi_bvalid && vif.m_axi_bready) begin
        if (b_order.size() == 0) begin
          check(0, "B with no burst received");
        end else begin
          write_burst_t burst;
          burst = b_order.pop_front();
          expected_b_client.push_back(burst.client);
          expected_b_resp.push_back(vif.m_axi_bresp);
          if (vif.m_axi_bresp[1]) begin
            write_errors++;
            write_failed = 1;
            write_event = '{
                write: 1'b1,
                resp: vif.m_axi_bresp,
                job: burst.job,
                source: 4'(burst.client),
                addr: burst.addr
            };
          end
        end
      end

      // a read failure goes ahead of a write failure of the same cycle
      if (read_failed) error_event(read_event);
      if (write_failed) error_event(write_event);
      check_b_pulse(WCLIENT_OUTPUT, vif.axi_output_b_valid, vif.axi_output_b_resp);
      check_b_pulse(WCLIENT_SUMMARY, vif.axi_walker_summary_b_valid, vif.axi_walker_summary_b_resp);
      check_b_pulse(WCLIENT_PAGE_LIST, vif.axi_walker_list_b_valid, vif.axi_walker_list_b_resp);
      check_b_pulse(WCLIENT_COMPLETION, vif.axi_fe_b_valid, vif.axi_fe_b_resp);

      step_events();
    endfunction

    function automatic void monitor_client(input wclient_e client, input bit take,
                                           input wr_beat_t beat);
      if (!take) return;
      if (client_busy >= 0 && client_busy != int'(client)) begin
        check(0, $sformatf("client %0d beat inside the burst of client %0d", client, client_busy));
      end
      if (!client_in_burst[client]) begin
        client_in_burst[client] = 1;
        client_burst[client].client = client;
        client_burst[client].addr = beat.addr;
        client_burst[client].len = beat.len;
        client_burst[client].job = beat.job;
        client_burst[client].beats.delete();
        client_busy = client;
      end
      client_burst[client].beats.push_back(beat.data);
      if (beat.last) begin
        client_in_burst[client] = 0;
        client_busy = -1;
        sent_bursts.push_back(client_burst[client]);
        writes_sent++;
      end
    endfunction

    function automatic void check_b_pulse(input wclient_e client, input bit valid,
                                          input resp_t resp);
      if (!valid) return;
      b_pulses++;
      if (expected_b_client.size() == 0) begin
        check(0, $sformatf("B pulse to client %0d with no B", client));
        return;
      end
      check(client == expected_b_client[0] && resp == expected_b_resp[0], $sformatf(
            "B pulse to client %0d resp %0d, expected %0d resp %0d",
            client,
            resp,
            expected_b_client[0],
            expected_b_resp[0]
            ));
      void'(expected_b_client.pop_front());
      void'(expected_b_resp.pop_front());
    endfunction

    function automatic bit drained();
      return expected_beats.size() == 0 && expected_ars.size() == 0 && sent_bursts.size() == 0 &&
          b_order.size() == 0 && expected_b_client.size() == 0 && expected_error_jobs.size() == 0;
    endfunction
  endclass

  // MEMORY MODEL
  class axi_memory;
    virtual shr_axi_tb_if vif;
    axi_tb_options options;
    address_pool pool;
    axi_scoreboard scoreboard;

    typedef struct {
      logic [ID_W-1:0] id;
      addr_t addr;
      int unsigned len;
      int unsigned sent;
      longint unsigned due;
    } read_burst_t;

    typedef struct {
      addr_t addr;
      int unsigned len;
    } write_address_t;

    typedef struct {
      longint unsigned due;
      resp_t resp;
    } write_response_t;

    read_burst_t reads[$];
    int presenting;  // index in reads of the beat on R, -1 for none
    write_address_t write_addresses[$];
    data_t write_beats[$];
    data_t write_data[$][$];
    write_response_t responses[$];
    bit b_presenting;
    longint unsigned last_b_due;

    function new(input virtual shr_axi_tb_if vif, input axi_tb_options options,
                 input address_pool pool, input axi_scoreboard scoreboard);
      this.vif = vif;
      this.options = options;
      this.pool = pool;
      this.scoreboard = scoreboard;
      reset();
    endfunction

    function automatic void reset();
      reads.delete();
      presenting = -1;
      write_addresses.delete();
      write_beats.delete();
      write_data.delete();
      responses.delete();
      b_presenting = 0;
      last_b_due   = 0;
    endfunction

    function automatic void drive_idle();
      vif.m_axi_arready <= 1'b0;
      vif.m_axi_rvalid <= 1'b0;
      vif.m_axi_awready <= 1'b0;
      vif.m_axi_wready <= 1'b0;
      vif.m_axi_bvalid <= 1'b0;
      vif.m_axi_rid <= '0;
      vif.m_axi_rresp <= '0;
      vif.m_axi_rlast <= 1'b0;
      vif.m_axi_bid <= '0;
      vif.m_axi_bresp <= '0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          reset();
          drive_idle();
          continue;
        end
        step();
      end
    endtask

    function automatic void step();
      // handshakes of the edge just taken
      if (vif.m_axi_arvalid && vif.m_axi_arready) begin
        int unsigned latency;
        latency = $urandom_range(options.latency_max, options.latency_min);
        reads.push_back('{id: vif.m_axi_arid, addr: vif.m_axi_araddr, len: vif.m_axi_arlen,
                        sent: 0, due: cycle + latency});
      end
      if (vif.m_axi_rvalid && vif.m_axi_rready) begin
        reads[presenting].sent++;
        if (reads[presenting].sent > reads[presenting].len) reads.delete(presenting);
        presenting = -1;
      end
      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        write_addresses.push_back('{addr: vif.m_axi_awaddr, len: vif.m_axi_awlen});
      end
      if (vif.m_axi_wvalid && vif.m_axi_wready) begin
        check(&vif.m_axi_wstrb, "W strobes");
        write_beats.push_back(vif.m_axi_wdata);
        check(write_beats.size() <= BURST_MAX, "W burst longer than 8 beats");
        if (vif.m_axi_wlast) begin
          write_data.push_back(write_beats);
          write_beats.delete();
        end
      end
      if (vif.m_axi_bvalid && vif.m_axi_bready) begin
        void'(responses.pop_front());
        b_presenting = 0;
      end

      // pair AW with W bursts
      while (write_addresses.size() != 0 && write_data.size() != 0) begin
        write_burst_t   burst;
        write_address_t address;
        address = write_addresses.pop_front();
        burst.addr = address.addr;
        burst.len = address.len;
        burst.beats = write_data.pop_front();
        burst.client = WCLIENT_OUTPUT;
        check(burst.beats.size() == address.len + 1, $sformatf(
              "W burst of %0d beats for AW len %0d", burst.beats.size(), address.len));
        scoreboard.received(burst);
        last_b_due = (last_b_due > cycle ? last_b_due : cycle) +
            $urandom_range(options.b_latency_max, 1);
        responses.push_back('{due: last_b_due, resp: pool.write_resp(burst.addr)});
      end

      // next values
      vif.m_axi_arready <= chance(options.ar_ready_percent);
      vif.m_axi_awready <= chance(options.aw_ready_percent);
      vif.m_axi_wready  <= chance(options.w_ready_percent);

      if (!b_presenting && responses.size() != 0 && responses[0].due <= cycle) begin
        b_presenting = 1;
      end
      vif.m_axi_bvalid <= b_presenting;
      vif.m_axi_bid <= '0;
      vif.m_axi_bresp <= b_presenting ? responses[0].resp : 2'b00;

      if (presenting < 0) choose_beat();
      if (presenting >= 0) begin
        addr_t addr;
        addr = reads[presenting].addr + addr_t'(64 * reads[presenting].sent);
        vif.m_axi_rvalid <= 1'b1;
        vif.m_axi_rid <= reads[presenting].id;
        vif.m_axi_rdata <= beat_data(addr);
        vif.m_axi_rresp <= pool.read_resp(addr);
        vif.m_axi_rlast <= reads[presenting].sent == reads[presenting].len;
      end else begin
        vif.m_axi_rvalid <= 1'b0;
      end
    endfunction

    // Any due burst may send its next beat, so bursts of different IDs reorder and interleave.
    function automatic void choose_beat();
      int candidates[$];
      if (options.in_order) begin
        if (reads.size() != 0 && reads[0].due <= cycle) presenting = 0;
        return;
      end
      if (!chance(options.r_valid_percent)) return;
      foreach (reads[index]) if (reads[index].due <= cycle) candidates.push_back(index);
      if (candidates.size() == 0) return;
      presenting = candidates[$urandom_range(candidates.size()-1, 0)];
      foreach (candidates[index]) begin
        if (reads[candidates[index]].sent != 0 && !chance(options.interleave_percent)) begin
          presenting = candidates[index];
        end
      end
    endfunction
  endclass

  // READ REQUEST PORT
  class read_requester;
    virtual shr_axi_tb_if vif;
    axi_tb_options options;
    address_pool pool;
    bit walker;
    int unsigned remaining;
    bit valid;
    rd_req_t request;

    function new(input virtual shr_axi_tb_if vif, input axi_tb_options options,
                 input address_pool pool, input bit walker);
      this.vif = vif;
      this.options = options;
      this.pool = pool;
      this.walker = walker;
      remaining = walker ? options.walker_requests : options.fe_requests;
      valid = 0;
    endfunction

    function automatic rd_req_t make();
      rd_req_t next;
      int unsigned len;
      next = '0;
      len = options.fixed_len >= 0 ? options.fixed_len : $urandom_range(BURST_MAX - 1, 0);
      next.len = len_t'(len);
      next.addr = pool.pick(len);
      next.tag.job = job_t'($urandom());
      next.tag.page = page_t'($urandom());
      next.tag.part = 3'($urandom());
      next.tag.tokens = 5'($urandom());
      next.tag.last = 1'($urandom());
      next.status = STATUS_OK;
      if (!walker) begin
        next.tag.cls = CLASS_DESC;
      end else if (chance(options.marker_percent)) begin
        next.tag.cls = chance(50) ? CLASS_END_ATTEND : CLASS_END_APPEND;
        next.status = chance(50) ? STATUS_OK : status_t'($urandom_range(255, 1));
        next.addr = addr_t'({$urandom(), $urandom()});
        next.len = len_t'($urandom());
      end else begin
        next.tag.cls = class_e'($urandom_range(CLASS_APPEND_SUMMARY, CLASS_BT_PASS1));
      end
      return next;
    endfunction

    task run();
      forever begin
        bit ready;
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          valid = 0;
        end else begin
          ready = walker ? vif.axi_walker_rd_ready : vif.axi_fe_rd_ready;
          if (valid && ready) valid = 0;
          if (!valid && remaining != 0 && !chance(options.request_gap_percent)) begin
            request = make();
            valid   = 1;
            remaining--;
          end
        end
        if (walker) begin
          vif.walker_axi_rd_valid <= valid;
          vif.walker_axi_rd_req   <= request;
        end else begin
          vif.fe_axi_rd_valid <= valid;
          vif.fe_axi_rd_req   <= request;
        end
      end
    endtask
  endclass

  // WRITE CLIENT
  class write_client;
    virtual shr_axi_tb_if vif;
    axi_tb_options options;
    address_pool pool;
    wclient_e client;
    int unsigned remaining;
    bit valid;
    wr_beat_t beat;
    int unsigned beat_index;

    function new(input virtual shr_axi_tb_if vif, input axi_tb_options options,
                 input address_pool pool, input wclient_e client);
      this.vif = vif;
      this.options = options;
      this.pool = pool;
      this.client = client;
      remaining = options.writes_per_client;
      valid = 0;
    endfunction

    task run();
      forever begin
        bit ready;
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          valid = 0;
        end else begin
          case (client)
            WCLIENT_OUTPUT: ready = vif.axi_output_wr_ready;
            WCLIENT_SUMMARY: ready = vif.axi_walker_summary_wr_ready;
            WCLIENT_PAGE_LIST: ready = vif.axi_walker_list_wr_ready;
            default: ready = vif.axi_fe_wr_ready;
          endcase
          if (valid && ready) begin
            if (beat.last) begin
              valid = 0;
            end else begin
              beat_index++;
              beat.last = beat_index == beat.len;
              beat.data = {16{$urandom()}};
            end
          end
          if (!valid && remaining != 0 && !chance(options.client_gap_percent)) begin
            int unsigned len;
            len = $urandom_range(BURST_MAX - 1, 0);
            beat.len = len_t'(len);
            beat.addr = pool.pick(len);
            beat.job = job_t'($urandom());
            beat_index = 0;
            beat.last = len == 0;
            beat.data = {16{$urandom()}};
            valid = 1;
            remaining--;
          end
        end
        case (client)
          WCLIENT_OUTPUT: begin
            vif.output_axi_wr_valid <= valid;
            vif.output_axi_wr <= beat;
          end
          WCLIENT_SUMMARY: begin
            vif.walker_axi_summary_wr_valid <= valid;
            vif.walker_axi_summary_wr <= beat;
          end
          WCLIENT_PAGE_LIST: begin
            vif.walker_axi_list_wr_valid <= valid;
            vif.walker_axi_list_wr <= beat;
          end
          default: begin
            vif.fe_axi_wr_valid <= valid;
            vif.fe_axi_wr <= beat;
          end
        endcase
      end
    endtask
  endclass

  // CONSUMERS
  class consumers;
    virtual shr_axi_tb_if vif;
    axi_tb_options options;

    function new(input virtual shr_axi_tb_if vif, input axi_tb_options options);
      this.vif = vif;
      this.options = options;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        vif.fe_axi_beat_ready <= chance(options.consumer_ready_percent);
        vif.walker_axi_beat_ready <= chance(options.consumer_ready_percent);
        vif.mul_axi_beat_ready <= chance(options.consumer_ready_percent);
      end
    endtask
  endclass

  // ENVIRONMENT
  class axi_env;
    virtual shr_axi_tb_if vif;
    axi_tb_options options;
    address_pool pool;
    axi_scoreboard scoreboard;
    axi_memory memory;
    read_requester fe_port;
    read_requester walker_port;
    write_client clients[WCLIENTS];
    consumers sinks;

    function new(input virtual shr_axi_tb_if vif, input axi_tb_options options);
      this.vif = vif;
      this.options = options;
      pool = new(64, options.read_error_percent, options.write_error_percent);
      scoreboard = new(vif, options, pool);
      memory = new(vif, options, pool, scoreboard);
      fe_port = new(vif, options, pool, 0);
      walker_port = new(vif, options, pool, 1);
      for (int client = 0; client < WCLIENTS; client++) begin
        clients[client] = new(vif, options, pool, wclient_e'(client));
      end
      sinks = new(vif, options);
    endfunction

    function automatic bit sources_done();
      bit done;
      done = fe_port.remaining == 0 && !fe_port.valid && walker_port.remaining == 0 &&
          !walker_port.valid;
      foreach (clients[client]) done &= clients[client].remaining == 0 && !clients[client].valid;
      return done;
    endfunction

    task start();
      fork
        scoreboard.run();
        memory.run();
        fe_port.run();
        walker_port.run();
        sinks.run();
        clients[0].run();
        clients[1].run();
        clients[2].run();
        clients[3].run();
      join_none
    endtask

    task run();
      int unsigned quiet;
      quiet = 0;
      while (quiet < 20 && cycle < options.watchdog) begin
        @(posedge vif.clk);
        if (vif.rst_n && sources_done() && scoreboard.drained() && !vif.axi_fe_busy) quiet++;
        else quiet = 0;
      end
      check(cycle < options.watchdog, $sformatf(
            "cycle watchdog: %0d beats and %0d writes still expected",
            scoreboard.expected_beats.size(),
            scoreboard.sent_bursts.size()
            ));
      check(scoreboard.read_beat_pulses == scoreboard.read_beats_seen, $sformatf(
            "%0d read-beat pulses for %0d R beats",
            scoreboard.read_beat_pulses,
            scoreboard.read_beats_seen
            ));
      check(scoreboard.b_pulses == scoreboard.writes_sent || options.reset_at != 0, $sformatf(
            "%0d B pulses for %0d bursts", scoreboard.b_pulses, scoreboard.writes_sent));
      check(scoreboard.events_seen + scoreboard.writes_unreported == scoreboard.failures_seen,
            $sformatf(
            "%0d error events and %0d unreported write failures for %0d failures",
            scoreboard.events_seen,
            scoreboard.writes_unreported,
            scoreboard.failures_seen
            ));
      if (options.expect_collisions) begin
        check(scoreboard.writes_unreported != 0, "no read and write failures met in one cycle");
      end
      $display("%s: %0d beats delivered, %0d error beats, %0d end markers (%0d with a read error)",
               options.name, scoreboard.delivered, scoreboard.error_beats, scoreboard.markers,
               scoreboard.error_markers);
      $display("%s: %0d write bursts, %0d write errors, %0d R stall cycles", options.name,
               scoreboard.writes_sent, scoreboard.write_errors, scoreboard.rready_stalls);
      $display("%s: %0d failures, %0d error events, %0d write failures met by a read failure",
               options.name, scoreboard.failures_seen, scoreboard.events_seen,
               scoreboard.writes_unreported);
      if (options.measure_rate) report_rate();
    endtask

    // Beats delivered per cycle from 1,000 cycles after the first delivery to the last one.
    function automatic void report_rate();
      longint unsigned start;
      longint unsigned stop;
      int unsigned beats;
      real rate;
      start = scoreboard.delivery_cycles[0] + 1000;
      stop  = scoreboard.delivery_cycles[$];
      beats = 0;
      foreach (scoreboard.delivery_cycles[index]) begin
        if (scoreboard.delivery_cycles[index] > start) beats++;
      end
      rate = 100.0 * beats / (stop - start);
      $display("%s: %0d beats in %0d cycles after warm-up, %.2f%% of cycles", options.name, beats,
               stop - start, rate);
      check(rate >= options.rate_floor_percent, $sformatf(
            "delivery rate %.2f%% below %0d%%", rate, options.rate_floor_percent));
    endfunction
  endclass

endpackage
