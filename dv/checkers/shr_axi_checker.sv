// Assertions on the AXI engine's handshakes, slot order, queues and busy flag.
module shr_axi_checker
  import shr_pkg::*;
#(
    parameter  int unsigned SKID_DEPTH   = 4,
    localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1),
    localparam int unsigned OUT_COUNT_W  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [ID_W-1:0] m_axi_awid,
    input addr_t m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input data_t m_axi_wdata,
    input logic [STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [ID_W-1:0] m_axi_bid,
    input resp_t m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [ID_W-1:0] m_axi_arid,
    input addr_t m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_rid,
    input data_t m_axi_rdata,
    input resp_t m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic fe_axi_rd_valid,
    input logic axi_fe_rd_ready,
    input rd_req_t fe_axi_rd_req,
    input logic walker_axi_rd_valid,
    input logic axi_walker_rd_ready,
    input rd_req_t walker_axi_rd_req,
    input logic axi_walker_rd_error_valid,
    input job_t axi_walker_rd_error_job,
    input logic axi_fe_beat_valid,
    input logic fe_axi_beat_ready,
    input stream_t axi_fe_beat,
    input logic axi_walker_beat_valid,
    input logic walker_axi_beat_ready,
    input stream_t axi_walker_beat,
    input logic axi_mul_beat_valid,
    input logic mul_axi_beat_ready,
    input stream_t axi_mul_beat,
    input logic output_axi_wr_valid,
    input logic axi_output_wr_ready,
    input wr_beat_t output_axi_wr,
    input logic axi_output_b_valid,
    input resp_t axi_output_b_resp,
    input logic walker_axi_summary_wr_valid,
    input logic axi_walker_summary_wr_ready,
    input wr_beat_t walker_axi_summary_wr,
    input logic axi_walker_summary_b_valid,
    input resp_t axi_walker_summary_b_resp,
    input logic walker_axi_list_wr_valid,
    input logic axi_walker_list_wr_ready,
    input wr_beat_t walker_axi_list_wr,
    input logic axi_walker_list_b_valid,
    input resp_t axi_walker_list_b_resp,
    input logic fe_axi_wr_valid,
    input logic axi_fe_wr_ready,
    input wr_beat_t fe_axi_wr,
    input logic axi_fe_b_valid,
    input resp_t axi_fe_b_resp,
    input err_capture_t axi_fe_err,
    input logic axi_fe_busy,
    input logic axi_fe_read_beat,
    input logic [1:0][SKID_COUNT_W-1:0] skid_count,
    input logic [1:0] skid_push,
    input logic [1:0] skid_write,
    input logic [OUT_COUNT_W-1:0] out_count,
    input logic out_push,
    input logic out_pop
);

  // Properties start one edge after reset, so that $past and |=> never reach
  // back into reset or across the stopped clock before it.
  logic warm;
  logic armed;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      warm  <= 1'b0;
      armed <= 1'b0;
    end else begin
      warm  <= 1'b1;
      armed <= warm;
    end

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned USED_W = SLOT_W + 2;

  // RESET
  property p_quiet_in_reset;
    @(posedge clk) !rst_n ##1 !rst_n |-> !(m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready ||
        m_axi_bready || axi_fe_rd_ready || axi_walker_rd_ready || axi_fe_beat_valid ||
        axi_walker_beat_valid || axi_mul_beat_valid || axi_output_wr_ready ||
        axi_walker_summary_wr_ready || axi_walker_list_wr_ready || axi_fe_wr_ready ||
        axi_output_b_valid || axi_walker_summary_b_valid || axi_walker_list_b_valid ||
        axi_fe_b_valid || axi_walker_rd_error_valid || axi_fe_err.valid);
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("valid or ready high in reset");

  // AXI HANDSHAKE STABILITY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("AR changed before arready");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen}
  ))
  else $error("AW changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $error("W changed before wready");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_arlen < 8'd8 &&
      m_axi_araddr[5:0] == '0 && {1'b0, m_axi_araddr[8:6]} + m_axi_arlen[3:0] < 4'd8)
  else $error("AR fields out of the AXI rules");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awlen < 8'd8)
  else $error("AW fields out of the AXI rules");

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("W strobes not all set");

  // DELIVERED STREAM STABILITY
  a_fe_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_fe_beat_valid && !fe_axi_beat_ready |=> axi_fe_beat_valid && $stable(
      axi_fe_beat
  ))
  else $error("front-end beat changed before ready");

  a_walker_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_walker_beat_valid && !walker_axi_beat_ready |=> axi_walker_beat_valid &&
      $stable(
      axi_walker_beat
  ))
  else $error("walker beat changed before ready");

  a_mul_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_mul_beat_valid && !mul_axi_beat_ready |=> axi_mul_beat_valid && $stable(
      axi_mul_beat
  ))
  else $error("multiply-array beat changed before ready");

  a_one_consumer :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(
      {axi_fe_beat_valid, axi_walker_beat_valid, axi_mul_beat_valid}
  ))
  else $error("more than one consumer offered the head beat");

  // REQUEST AND CLIENT READIES
  a_one_request_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(axi_fe_rd_ready && axi_walker_rd_ready))
  else $error("both request ports ready");

  a_one_client_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(
      {axi_output_wr_ready, axi_walker_summary_wr_ready, axi_walker_list_wr_ready, axi_fe_wr_ready}
  ))
  else $error("more than one write client ready");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $past(rst_n) |-> m_axi_bready)
  else $error("bready low out of reset");

  // REPORT PULSES
  logic ar_accept;
  logic r_accept;
  logic r_error;
  logic b_accept;
  logic b_pulse;

  assign ar_accept = m_axi_arvalid && m_axi_arready;
  assign r_accept = m_axi_rvalid && m_axi_rready;
  assign r_error = r_accept && m_axi_rresp[1];
  assign b_accept = m_axi_bvalid && m_axi_bready;
  assign b_pulse = axi_output_b_valid || axi_walker_summary_b_valid || axi_walker_list_b_valid ||
      axi_fe_b_valid;

  a_read_beat_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) axi_fe_read_beat == $past(
      r_accept
  ))
  else $error("read-beat pulse does not follow the R handshake");

  // The notice leaves two flops after the beat: the R input stage and its own.
  a_error_notice :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) axi_walker_rd_error_valid |-> $past(
      r_error, 2
  ))
  else $error("read error notice without a failing R beat");

  a_b_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) b_pulse == $past(b_accept))
  else $error("B pulses do not follow the B handshakes one to one");

  a_b_one_client :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(
      {axi_output_b_valid, axi_walker_summary_b_valid, axi_walker_list_b_valid, axi_fe_b_valid}
  ))
  else $error("B pulse to more than one client");

  // ERROR EVENTS
  // Both failure paths leave two flops after the handshake, and a read failure
  // takes the event when both meet.
  logic b_error;
  logic failure;

  assign b_error = b_accept && m_axi_bresp[1];
  assign failure = r_error || b_error;

  // Written as two implications because $past(failure, 2) has no history
  // for the first edges of the gated clock after reset.
  a_error_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) axi_fe_err.valid |-> $past(
      failure, 2
  ))
  else $error("error event with no failing R beat or B two cycles back");

  a_error_event_each :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) failure |-> ##2 axi_fe_err.valid)
  else $error("failing R beat or B gave no error event two cycles later");

  a_error_event_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_fe_err.valid |=> !axi_fe_err.valid || $past(
      failure, 2
  ))
  else $error("error event held high with no new failure");

  a_error_event_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) axi_fe_err.valid && $past(
      r_error, 2
  ) |-> !axi_fe_err.write && axi_fe_err.resp == $past(
      m_axi_rresp, 2
  ))
  else $error("read failure reported with the wrong kind or response");

  a_error_event_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) axi_fe_err.valid && !$past(
      r_error, 2
  ) |-> axi_fe_err.write && axi_fe_err.resp == $past(
      m_axi_bresp, 2
  ))
  else $error("write failure reported with the wrong kind or response");

  // OUTSTANDING IDS
  logic [ROB_SLOTS-1:0] id_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_outstanding <= '0;
    end else begin
      if (r_accept && m_axi_rlast) id_outstanding[m_axi_rid] <= 1'b0;
      if (ar_accept) id_outstanding[m_axi_arid] <= 1'b1;
    end
  end

  a_id_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ar_accept |-> !id_outstanding[m_axi_arid])
  else $error("AR issued with ID %0d still outstanding", m_axi_arid);

  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) r_accept |-> id_outstanding[m_axi_rid])
  else $error("R beat for ID %0d with no read outstanding", m_axi_rid);

  // SLOT ORDER
  // The slots accepted are replayed in order against the beats taken by the consumers.
  typedef struct packed {
    tag_t tag;
    len_t len;
    logic marker;
  } slot_record_t;

  slot_record_t slot_order[$];
  logic [LEN_W-1:0] expected_beat;
  logic request_accept;
  rd_req_t request;
  logic stream_accept;
  stream_t stream_beat;
  logic delivery_in_order;
  logic delivery_slot_last;

  assign request_accept = (fe_axi_rd_valid && axi_fe_rd_ready) ||
      (walker_axi_rd_valid && axi_walker_rd_ready);
  assign request = axi_fe_rd_ready ? fe_axi_rd_req : walker_axi_rd_req;
  assign stream_accept = (axi_fe_beat_valid && fe_axi_beat_ready) ||
      (axi_walker_beat_valid && walker_axi_beat_ready) ||
      (axi_mul_beat_valid && mul_axi_beat_ready);
  assign stream_beat = axi_fe_beat_valid ? axi_fe_beat :
      axi_walker_beat_valid ? axi_walker_beat : axi_mul_beat;

  always_comb begin
    delivery_in_order  = 1'b0;
    delivery_slot_last = 1'b0;
    if (slot_order.size() != 0) begin
      delivery_in_order = stream_beat.tag == slot_order[0].tag && stream_beat.beat == expected_beat;
      delivery_slot_last = slot_order[0].marker || expected_beat == slot_order[0].len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_order.delete();
      expected_beat <= '0;
    end else begin
      if (stream_accept && slot_order.size() != 0) begin
        if (delivery_slot_last) begin
          void'(slot_order.pop_front());
          expected_beat <= '0;
        end else begin
          expected_beat <= expected_beat + 1'b1;
        end
      end
      if (request_accept) begin
        slot_order.push_back(
            '{tag: request.tag, len: request.len,
            marker: request.tag.cls == CLASS_END_ATTEND || request.tag.cls == CLASS_END_APPEND});
      end
    end
  end

  a_delivery_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) stream_accept |-> delivery_in_order)
  else $error("beat delivered out of slot order");

  // SKID AND OUTPUT QUEUE BOUNDS
  for (genvar bank = 0; bank < 2; bank++) begin : g_skid
    a_skid_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        skid_count[bank] <= SKID_COUNT_W'(SKID_DEPTH))
    else $error("skid queue %0d over its depth", bank);

    a_skid_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        skid_push[bank] && skid_count[bank] == SKID_COUNT_W'(SKID_DEPTH) |-> skid_write[bank])
    else $error("beat pushed into full skid queue %0d", bank);
  end

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      out_push && out_count == OUT_COUNT_W'(OUT_DEPTH) |-> out_pop)
  else $error("beat pushed into the full output queue");

  // BUSY
  logic [USED_W-1:0] slots_in_use;
  logic [USED_W-1:0] reads_outstanding;
  logic [7:0] writes_outstanding;
  logic write_beat_accept;
  logic write_first_beat;
  logic write_in_burst;

  assign write_beat_accept = (output_axi_wr_valid && axi_output_wr_ready) ||
      (walker_axi_summary_wr_valid && axi_walker_summary_wr_ready) ||
      (walker_axi_list_wr_valid && axi_walker_list_wr_ready) ||
      (fe_axi_wr_valid && axi_fe_wr_ready);
  assign write_first_beat = write_beat_accept && !write_in_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_in_use <= '0;
      reads_outstanding <= '0;
      writes_outstanding <= '0;
      write_in_burst <= 1'b0;
    end else begin
      slots_in_use <= slots_in_use + USED_W'(request_accept) -
          USED_W'(stream_accept && delivery_slot_last);
      reads_outstanding <= reads_outstanding + USED_W'(ar_accept) -
          USED_W'(r_accept && m_axi_rlast);
      writes_outstanding <= writes_outstanding + 8'(write_first_beat) - 8'(b_accept);
      if (write_beat_accept) begin
        write_in_burst <= !((output_axi_wr_valid && axi_output_wr_ready && output_axi_wr.last) ||
            (walker_axi_summary_wr_valid && axi_walker_summary_wr_ready &&
             walker_axi_summary_wr.last) ||
            (walker_axi_list_wr_valid && axi_walker_list_wr_ready && walker_axi_list_wr.last) ||
            (fe_axi_wr_valid && axi_fe_wr_ready && fe_axi_wr.last));
      end
    end
  end

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !axi_fe_busy |-> slots_in_use == '0 && reads_outstanding == '0 &&
      writes_outstanding == '0 && !write_in_burst)
  else $error("busy low with traffic outstanding");

  // The front end stops the clock one cycle after busy falls, so busy must
  // cover the cycle before every event or the event would stay high.
  a_event_under_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) axi_fe_err.valid |-> $past(
      axi_fe_busy
  ))
  else $error("error event in a cycle after busy was low");

  a_slots_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) slots_in_use <= USED_W'(ROB_SLOTS))
  else $error("more than %0d slots in use", ROB_SLOTS);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) b_accept |-> writes_outstanding != '0)
  else $error("B response with no write outstanding");

endmodule

bind shr_axi shr_axi_checker u_axi_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot(m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot(m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rdata(m_axi_rdata),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .fe_axi_rd_valid(fe_axi_rd_valid),
    .axi_fe_rd_ready(axi_fe_rd_ready),
    .fe_axi_rd_req(fe_axi_rd_req),
    .walker_axi_rd_valid(walker_axi_rd_valid),
    .axi_walker_rd_ready(axi_walker_rd_ready),
    .walker_axi_rd_req(walker_axi_rd_req),
    .axi_walker_rd_error_valid(axi_walker_rd_error_valid),
    .axi_walker_rd_error_job(axi_walker_rd_error_job),
    .axi_fe_beat_valid(axi_fe_beat_valid),
    .fe_axi_beat_ready(fe_axi_beat_ready),
    .axi_fe_beat(axi_fe_beat),
    .axi_walker_beat_valid(axi_walker_beat_valid),
    .walker_axi_beat_ready(walker_axi_beat_ready),
    .axi_walker_beat(axi_walker_beat),
    .axi_mul_beat_valid(axi_mul_beat_valid),
    .mul_axi_beat_ready(mul_axi_beat_ready),
    .axi_mul_beat(axi_mul_beat),
    .output_axi_wr_valid(output_axi_wr_valid),
    .axi_output_wr_ready(axi_output_wr_ready),
    .output_axi_wr(output_axi_wr),
    .axi_output_b_valid(axi_output_b_valid),
    .axi_output_b_resp(axi_output_b_resp),
    .walker_axi_summary_wr_valid(walker_axi_summary_wr_valid),
    .axi_walker_summary_wr_ready(axi_walker_summary_wr_ready),
    .walker_axi_summary_wr(walker_axi_summary_wr),
    .axi_walker_summary_b_valid(axi_walker_summary_b_valid),
    .axi_walker_summary_b_resp(axi_walker_summary_b_resp),
    .walker_axi_list_wr_valid(walker_axi_list_wr_valid),
    .axi_walker_list_wr_ready(axi_walker_list_wr_ready),
    .walker_axi_list_wr(walker_axi_list_wr),
    .axi_walker_list_b_valid(axi_walker_list_b_valid),
    .axi_walker_list_b_resp(axi_walker_list_b_resp),
    .fe_axi_wr_valid(fe_axi_wr_valid),
    .axi_fe_wr_ready(axi_fe_wr_ready),
    .fe_axi_wr(fe_axi_wr),
    .axi_fe_b_valid(axi_fe_b_valid),
    .axi_fe_b_resp(axi_fe_b_resp),
    .axi_fe_err(axi_fe_err),
    .axi_fe_busy(axi_fe_busy),
    .axi_fe_read_beat(axi_fe_read_beat),
    .skid_count(u_rob.skid_count),
    .skid_push(u_rob.skid_push),
    .skid_write(u_rob.skid_write),
    .out_count(u_rob.out_count),
    .out_push(u_rob.d1_valid),
    .out_pop(u_rob.u_out_queue.head_pop)
);
