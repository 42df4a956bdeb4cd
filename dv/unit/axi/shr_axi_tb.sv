// Unit testbench of the AXI engine.
module shr_axi_tb;
  import shr_pkg::*;
  import shr_axi_tb_pkg::*;

  localparam time HALF_PERIOD = 1.25ns;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  shr_axi_tb_if bus (.clk(clk));

  shr_axi u_dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .m_axi_awid(bus.m_axi_awid),
      .m_axi_awaddr(bus.m_axi_awaddr),
      .m_axi_awlen(bus.m_axi_awlen),
      .m_axi_awsize(bus.m_axi_awsize),
      .m_axi_awburst(bus.m_axi_awburst),
      .m_axi_awcache(bus.m_axi_awcache),
      .m_axi_awprot(bus.m_axi_awprot),
      .m_axi_awvalid(bus.m_axi_awvalid),
      .m_axi_awready(bus.m_axi_awready),
      .m_axi_wdata(bus.m_axi_wdata),
      .m_axi_wstrb(bus.m_axi_wstrb),
      .m_axi_wlast(bus.m_axi_wlast),
      .m_axi_wvalid(bus.m_axi_wvalid),
      .m_axi_wready(bus.m_axi_wready),
      .m_axi_bid(bus.m_axi_bid),
      .m_axi_bresp(bus.m_axi_bresp),
      .m_axi_bvalid(bus.m_axi_bvalid),
      .m_axi_bready(bus.m_axi_bready),
      .m_axi_arid(bus.m_axi_arid),
      .m_axi_araddr(bus.m_axi_araddr),
      .m_axi_arlen(bus.m_axi_arlen),
      .m_axi_arsize(bus.m_axi_arsize),
      .m_axi_arburst(bus.m_axi_arburst),
      .m_axi_arcache(bus.m_axi_arcache),
      .m_axi_arprot(bus.m_axi_arprot),
      .m_axi_arvalid(bus.m_axi_arvalid),
      .m_axi_arready(bus.m_axi_arready),
      .m_axi_rid(bus.m_axi_rid),
      .m_axi_rdata(bus.m_axi_rdata),
      .m_axi_rresp(bus.m_axi_rresp),
      .m_axi_rlast(bus.m_axi_rlast),
      .m_axi_rvalid(bus.m_axi_rvalid),
      .m_axi_rready(bus.m_axi_rready),
      .fe_axi_rd_valid(bus.fe_axi_rd_valid),
      .axi_fe_rd_ready(bus.axi_fe_rd_ready),
      .fe_axi_rd_req(bus.fe_axi_rd_req),
      .walker_axi_rd_valid(bus.walker_axi_rd_valid),
      .axi_walker_rd_ready(bus.axi_walker_rd_ready),
      .walker_axi_rd_req(bus.walker_axi_rd_req),
      .axi_walker_rd_error_valid(bus.axi_walker_rd_error_valid),
      .axi_walker_rd_error_job(bus.axi_walker_rd_error_job),
      .axi_fe_beat_valid(bus.axi_fe_beat_valid),
      .fe_axi_beat_ready(bus.fe_axi_beat_ready),
      .axi_fe_beat(bus.axi_fe_beat),
      .axi_walker_beat_valid(bus.axi_walker_beat_valid),
      .walker_axi_beat_ready(bus.walker_axi_beat_ready),
      .axi_walker_beat(bus.axi_walker_beat),
      .axi_mul_beat_valid(bus.axi_mul_beat_valid),
      .mul_axi_beat_ready(bus.mul_axi_beat_ready),
      .axi_mul_beat(bus.axi_mul_beat),
      .output_axi_wr_valid(bus.output_axi_wr_valid),
      .axi_output_wr_ready(bus.axi_output_wr_ready),
      .output_axi_wr(bus.output_axi_wr),
      .axi_output_b_valid(bus.axi_output_b_valid),
      .axi_output_b_resp(bus.axi_output_b_resp),
      .walker_axi_summary_wr_valid(bus.walker_axi_summary_wr_valid),
      .axi_walker_summary_wr_ready(bus.axi_walker_summary_wr_ready),
      .walker_axi_summary_wr(bus.walker_axi_summary_wr),
      .axi_walker_summary_b_valid(bus.axi_walker_summary_b_valid),
      .axi_walker_summary_b_resp(bus.axi_walker_summary_b_resp),
      .walker_axi_list_wr_valid(bus.walker_axi_list_wr_valid),
      .axi_walker_list_wr_ready(bus.axi_walker_list_wr_ready),
      .walker_axi_list_wr(bus.walker_axi_list_wr),
      .axi_walker_list_b_valid(bus.axi_walker_list_b_valid),
      .axi_walker_list_b_resp(bus.axi_walker_list_b_resp),
      .fe_axi_wr_valid(bus.fe_axi_wr_valid),
      .axi_fe_wr_ready(bus.axi_fe_wr_ready),
      .fe_axi_wr(bus.fe_axi_wr),
      .axi_fe_b_valid(bus.axi_fe_b_valid),
      .axi_fe_b_resp(bus.axi_fe_b_resp),
      .axi_fe_err(bus.axi_fe_err),
      .axi_fe_busy(bus.axi_fe_busy),
      .axi_fe_read_beat(bus.axi_fe_read_beat)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // TEST SETTINGS
  function automatic axi_tb_options settings(input string name);
    axi_tb_options options;
    options = new();
    options.name = name;
    case (name)
      "random": begin
      end
      "stress": begin
        options.ar_ready_percent = 30;
        options.r_valid_percent = 50;
        options.aw_ready_percent = 30;
        options.w_ready_percent = 40;
        options.consumer_ready_percent = 25;
        options.interleave_percent = 80;
        options.request_gap_percent = 0;
        options.read_error_percent = 5;
        options.client_gap_percent = 5;
      end
      "fast": begin
        options.latency_max = 20;
        options.ar_ready_percent = 100;
        options.r_valid_percent = 100;
        options.aw_ready_percent = 100;
        options.w_ready_percent = 100;
        options.consumer_ready_percent = 100;
        options.request_gap_percent = 0;
        options.b_latency_max = 10;
        options.client_gap_percent = 0;
        options.fe_requests = 1000;
        options.walker_requests = 3000;
        options.writes_per_client = 200;
      end
      "errors": begin
        // Frequent failures, so that read and write failures meet in one cycle.
        options.read_error_percent = 15;
        options.write_error_percent = 60;
        options.expect_collisions = 1;
        options.aw_ready_percent = 100;
        options.w_ready_percent = 100;
        options.b_latency_max = 4;
        options.client_gap_percent = 0;
        options.writes_per_client = 300;
      end
      "skid": begin
        // One-beat reads returned in random order at full rate fill one bank's skid queue.
        options.fixed_len = 0;
        options.latency_max = 60;
        options.ar_ready_percent = 100;
        options.r_valid_percent = 100;
        options.consumer_ready_percent = 100;
        options.request_gap_percent = 0;
        options.walker_requests = 6000;
        options.fe_requests = 0;
      end
      "reset": begin
        options.reset_at = 3000;
        options.watchdog = 600000;
      end
      "rate8", "rate7", "rate1": begin
        options.in_order = 1;
        options.latency_min = 300;
        options.latency_max = 300;
        options.ar_ready_percent = 100;
        options.consumer_ready_percent = 100;
        options.request_gap_percent = 0;
        options.fe_requests = 0;
        options.walker_requests = 700;
        options.marker_percent = 0;
        options.read_error_percent = 0;
        options.writes_per_client = 0;
        options.measure_rate = 1;
        options.fixed_len = name == "rate8" ? 7 : name == "rate7" ? 6 : 0;
        if (name == "rate1") begin
          // 64 one-beat slots cover a round trip of 64 cycles at most.
          options.latency_min = 40;
          options.latency_max = 40;
          options.walker_requests = 6000;
        end
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
    return options;
  endfunction

  // RUN
  initial begin
    string name;
    int unsigned latency;
    axi_tb_options options;
    axi_env env;
    if (!$value$plusargs("test=%s", name)) name = "random";
    options = settings(name);
    if ($value$plusargs("latency=%d", latency)) begin
      options.latency_min = latency;
      options.latency_max = latency;
    end
    // Reset falls after time 0 so that flops starting from a random state see its edge.
    bus.rst_n = 1'b1;
    #(HALF_PERIOD / 4) bus.rst_n = 1'b0;
    cycle = 0;
    env   = new(bus, options);
    env.start();
    repeat (5) @(posedge clk);
    bus.rst_n <= 1'b1;
    if (options.reset_at != 0) begin
      fork
        begin
          while (cycle < options.reset_at) @(posedge clk);
          $display("reset at cycle %0d with %0d beats and %0d write bursts outstanding", cycle,
                   env.scoreboard.expected_beats.size(),
                   env.scoreboard.b_order.size() + env.scoreboard.sent_bursts.size());
          bus.rst_n <= 1'b0;
          repeat (4) @(posedge clk);
          bus.rst_n <= 1'b1;
        end
      join_none
    end
    env.run();
    $display("shr_axi_tb %s: %0d passed, %0d failed", name, passes, failures);
    if (failures != 0) $fatal(1, "shr_axi_tb %s failed", name);
    $finish;
  end

endmodule
