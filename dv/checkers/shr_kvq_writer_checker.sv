// Assertions on the writer's AXI channels, burst lengths, B tracking and job retirement.
module shr_kvq_writer_checker
  import shr_kvq_pkg::*;
#(
    parameter  int unsigned TRACK_DEPTH   = 32,
    localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1),
    localparam int unsigned BURST_COUNT_W = $clog2(TRACK_DEPTH) + 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input id_t                               m_axi_awid,
    input addr_t                             m_axi_awaddr,
    input logic          [              7:0] m_axi_awlen,
    input logic          [              2:0] m_axi_awsize,
    input logic          [              1:0] m_axi_awburst,
    input logic          [              3:0] m_axi_awcache,
    input logic          [              2:0] m_axi_awprot,
    input logic                              m_axi_awvalid,
    input logic                              m_axi_awready,
    input data_t                             m_axi_wdata,
    input logic          [       STRB_W-1:0] m_axi_wstrb,
    input logic                              m_axi_wlast,
    input logic                              m_axi_wvalid,
    input logic                              m_axi_wready,
    input logic                              m_axi_bvalid,
    input logic                              m_axi_bready,
    input logic                              quant_writer_header_valid,
    input logic                              writer_quant_header_ready,
    input write_header_t                     quant_writer_header,
    input logic                              quant_writer_beat_valid,
    input logic                              writer_quant_beat_ready,
    input data_t                             quant_writer_beat,
    input logic                              writer_reader_stop_valid,
    input job_t                              writer_reader_stop_job,
    input logic                              writer_fe_done_valid,
    input job_done_t                         writer_fe_done,
    input logic                              fe_writer_comp_valid,
    input logic                              writer_fe_comp_ready,
    input completion_t                       fe_writer_comp,
    input logic                              writer_fe_comp_b_valid,
    input comp_tag_t                         writer_fe_comp_b_tag,
    input logic                              writer_fe_err_valid,
    input err_event_t                        writer_fe_err,
    input logic                              writer_fe_idle,
    // internal state
    input logic                              aw_push,
    input logic          [              7:0] aw_push_len,
    input logic                              w_push,
    input logic                              w_push_last,
    input logic                              burst_start,
    input logic                              comp_start,
    input logic                              in_burst,
    input logic                              current_drop,
    input job_t                              current_job,
    input logic          [         JOBS-1:0] job_failed,
    input logic          [TRACK_COUNT_W-1:0] track_count,
    input logic          [BURST_COUNT_W-1:0] bursts_issued,
    input logic          [BURST_COUNT_W-1:0] bursts_answered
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

  // RESET
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;
  always @(posedge clk) begin
    if (!rst_n && reset_edges != 0) begin
      assert (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !writer_quant_header_ready &&
              !writer_quant_beat_ready && !writer_fe_comp_ready && !writer_fe_done_valid)
      else $error("writer handshake output during reset");
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // AXI FIELDS
  aw_fields :
  assert property (m_axi_awvalid |-> m_axi_awid == ID_WRITE && m_axi_awsize == 3'd6 &&
      m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000);

  aw_within_512_bytes :
  assert property (m_axi_awvalid |-> 4'(m_axi_awaddr[8:6]) + 4'(m_axi_awlen) <= 4'd7);

  aw_beat_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[5:0] == '0);

  w_full_strobes :
  assert property (m_axi_wvalid |-> m_axi_wstrb == '1);

  bready_after_reset :
  assert property (m_axi_bready);

  // HANDSHAKES
  aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  header_input_stable :
  assert property (quant_writer_header_valid && !writer_quant_header_ready |=>
      quant_writer_header_valid && $stable(
      quant_writer_header
  ));

  beat_input_stable :
  assert property (quant_writer_beat_valid && !writer_quant_beat_ready |=>
      quant_writer_beat_valid && $stable(
      quant_writer_beat
  ));

  comp_input_stable :
  assert property (fe_writer_comp_valid && !writer_fe_comp_ready |=>
      fe_writer_comp_valid && $stable(
      fe_writer_comp
  ));

  // W BEATS AGAINST AW LENGTHS
  // The lengths of the bursts started are kept in order, and each burst's beats are counted
  // at the W queue's input and again on the bus.
  localparam int unsigned LEN_SLOTS = 16;
  logic [LEN_SLOTS-1:0][7:0] lengths;
  logic [3:0] length_push;
  logic [3:0] length_pop_queue;
  logic [3:0] length_pop_bus;
  logic [7:0] queue_beats;
  logic [7:0] bus_beats;
  logic bus_w;
  logic [7:0] queue_length;

  assign bus_w = m_axi_wvalid && m_axi_wready;
  assign queue_length = length_pop_queue == length_push ? aw_push_len : lengths[length_pop_queue];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_push <= '0;
      length_pop_queue <= '0;
      length_pop_bus <= '0;
      queue_beats <= '0;
      bus_beats <= '0;
    end else begin
      if (aw_push) begin
        lengths[length_push] <= aw_push_len;
        length_push <= length_push + 1'b1;
      end
      if (w_push) begin
        queue_beats <= w_push_last ? '0 : queue_beats + 1'b1;
        if (w_push_last) length_pop_queue <= length_pop_queue + 1'b1;
      end
      if (bus_w) begin
        bus_beats <= m_axi_wlast ? '0 : bus_beats + 1'b1;
        if (m_axi_wlast) length_pop_bus <= length_pop_bus + 1'b1;
      end
    end
  end

  w_beat_has_burst :
  assert property (w_push |-> length_pop_queue != length_push || aw_push);

  wlast_matches_aw_length :
  assert property (w_push |-> w_push_last == (queue_beats == queue_length));

  bus_wlast_matches_aw_length :
  assert property (bus_w |-> m_axi_wlast == (bus_beats == lengths[length_pop_bus]));

  length_slots_suffice :
  assert property (4'(length_push - length_pop_bus) < 4'(LEN_SLOTS - 1));

  // BURSTS AND RESPONSES
  b_has_burst :
  assert property (m_axi_bvalid |-> track_count != '0);

  track_count_matches :
  assert property (BURST_COUNT_W'(track_count) == BURST_COUNT_W'(bursts_issued - bursts_answered));

  track_bound :
  assert property (track_count <= TRACK_COUNT_W'(TRACK_DEPTH));

  one_burst_start :
  assert property (!(burst_start && comp_start));

  bursts_between_bursts :
  assert property (burst_start || comp_start |-> !in_burst);

  no_burst_after_write_error :
  assert property (burst_start |-> !job_failed[current_job]);

  drop_only_after_error :
  assert property ($rose(current_drop) |-> job_failed[current_job]);

  // JOBS
  // Every job retires once, in tag order from tag 0 after reset.
  job_t done_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_expected <= '0;
    else if (writer_fe_done_valid) done_expected <= writer_fe_done.job + 1'b1;
  end

  jobs_retire_in_order :
  assert property (writer_fe_done_valid |-> writer_fe_done.job == done_expected);

  done_is_a_pulse :
  assert property (writer_fe_done_valid |=> !writer_fe_done_valid || writer_fe_done.job != $past(
      writer_fe_done.job
  ));

  stop_once_per_failure :
  assert property (writer_reader_stop_valid |-> job_failed[writer_reader_stop_job]);

  // IDLE
  idle_holds_nothing :
  assert property (writer_fe_idle |-> !m_axi_awvalid && !m_axi_wvalid && track_count == '0 &&
      !writer_fe_comp_b_valid);

  // RECORD TAGS
  // Each record's tag comes back with its own B, in the order the records were taken, and
  // at most three records have their B outstanding.
  comp_tag_t record_tags[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) record_tags.delete();
    else begin
      if (writer_fe_comp_b_valid) begin
        assert (record_tags.size() != 0 && record_tags[0] == writer_fe_comp_b_tag)
        else $error("record tag %0d returned out of order", writer_fe_comp_b_tag.job);
        if (record_tags.size() != 0) void'(record_tags.pop_front());
      end
      if (fe_writer_comp_valid && writer_fe_comp_ready) record_tags.push_back(fe_writer_comp.tag);
      assert (record_tags.size() <= 4)
      else $error("more than three records with B outstanding beside the held one");
    end
  end
  record_error_tagged :
  assert property (writer_fe_err_valid && writer_fe_err.source == 4'(WPOINT_COMPLETION) |->
      writer_fe_comp_b_valid && writer_fe_err.job == writer_fe_comp_b_tag.job);

  // COVER
  drop_seen :
  cover property ($rose(current_drop));

  completion_between_bursts_seen :
  cover property (comp_start && bursts_issued != bursts_answered);

  // JOB RETIREMENT
  // The job of every burst is kept from its push to its B, so that a done report can be
  // checked against the bursts still open for its job.
  job_t burst_job[$];
  logic burst_frame[$];
  int open_bursts[JOBS];
  int ends_in;
  int dones_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_job.delete();
      burst_frame.delete();
      foreach (open_bursts[job]) open_bursts[job] = 0;
      ends_in   = 0;
      dones_out = 0;
    end else begin
      if (m_axi_bvalid && m_axi_bready && burst_job.size() != 0) begin
        if (burst_frame[0]) open_bursts[burst_job[0]]--;
        void'(burst_job.pop_front());
        void'(burst_frame.pop_front());
      end
      if (aw_push) begin
        burst_job.push_back(current_job);
        burst_frame.push_back(burst_start);
        if (burst_start) open_bursts[current_job]++;
      end
      if (quant_writer_header_valid && writer_quant_header_ready &&
          quant_writer_header.kind == WHDR_END) begin
        ends_in++;
      end
      if (writer_fe_done_valid) dones_out++;
    end
  end

  done_after_its_bursts :
  assert property (writer_fe_done_valid |-> open_bursts[writer_fe_done.job] == 0);

  done_after_end_header :
  assert property (writer_fe_done_valid |-> dones_out < ends_in);

endmodule

bind shr_kvq_writer shr_kvq_writer_checker #(
    .TRACK_DEPTH(TRACK_DEPTH)
) u_writer_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .m_axi_awid               (m_axi_awid),
    .m_axi_awaddr             (m_axi_awaddr),
    .m_axi_awlen              (m_axi_awlen),
    .m_axi_awsize             (m_axi_awsize),
    .m_axi_awburst            (m_axi_awburst),
    .m_axi_awcache            (m_axi_awcache),
    .m_axi_awprot             (m_axi_awprot),
    .m_axi_awvalid            (m_axi_awvalid),
    .m_axi_awready            (m_axi_awready),
    .m_axi_wdata              (m_axi_wdata),
    .m_axi_wstrb              (m_axi_wstrb),
    .m_axi_wlast              (m_axi_wlast),
    .m_axi_wvalid             (m_axi_wvalid),
    .m_axi_wready             (m_axi_wready),
    .m_axi_bvalid             (m_axi_bvalid),
    .m_axi_bready             (m_axi_bready),
    .quant_writer_header_valid(quant_writer_header_valid),
    .writer_quant_header_ready(writer_quant_header_ready),
    .quant_writer_header      (quant_writer_header),
    .quant_writer_beat_valid  (quant_writer_beat_valid),
    .writer_quant_beat_ready  (writer_quant_beat_ready),
    .quant_writer_beat        (quant_writer_beat),
    .writer_reader_stop_valid (writer_reader_stop_valid),
    .writer_reader_stop_job   (writer_reader_stop_job),
    .writer_fe_done_valid     (writer_fe_done_valid),
    .writer_fe_done           (writer_fe_done),
    .fe_writer_comp_valid     (fe_writer_comp_valid),
    .writer_fe_comp_ready     (writer_fe_comp_ready),
    .fe_writer_comp           (fe_writer_comp),
    .writer_fe_comp_b_valid   (writer_fe_comp_b_valid),
    .writer_fe_comp_b_tag     (writer_fe_comp_b_tag),
    .writer_fe_err_valid      (writer_fe_err_valid),
    .writer_fe_err            (writer_fe_err),
    .writer_fe_idle           (writer_fe_idle),
    .aw_push                  (aw_push),
    .aw_push_len              (aw_push_data.len),
    .w_push                   (w_push),
    .w_push_last              (w_push_data.last),
    .burst_start              (burst_start),
    .comp_start               (comp_start),
    .in_burst                 (in_burst),
    .current_drop             (current_drop),
    .current_job              (current.job),
    .job_failed               (job_failed),
    .track_count              (track_count),
    .bursts_issued            (bursts_issued),
    .bursts_answered          (bursts_answered)
);
