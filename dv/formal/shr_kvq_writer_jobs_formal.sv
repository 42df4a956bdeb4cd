// Formal harness of the writer's job retirement: one done report per job, in job order.
module shr_kvq_writer_jobs_formal
  import shr_kvq_pkg::*;
#(
    parameter int unsigned TRACK_DEPTH  = 4,
    parameter int unsigned HEADER_DEPTH = 2,
    parameter int unsigned END_DEPTH    = 4,
    parameter int unsigned AW_DEPTH     = 2,
    parameter bit          CHECK_RETIRE = 1'b0  // also check that no end waits on a passed mark
) (
    input logic clk,
    input logic rst_n,
    input logic awready,
    input logic wready,
    input resp_t bresp,
    input logic bvalid,
    input logic header_valid,
    input write_header_t header,
    input logic beat_valid,
    input data_t beat,
    input logic comp_valid,
    input completion_t comp,
    input logic [JOB_W+1:0] watch  // the job end whose bursts are followed, held from reset
);

  localparam int unsigned INDEX_W = JOB_W + 2;
  localparam int unsigned COUNT_W = $clog2(TRACK_DEPTH) + 2;  // bursts, counted modulo
  localparam int unsigned MARK_SLACK = 2 * TRACK_DEPTH;  // bursts answered past a mark
  localparam int unsigned END_POINTER_W = $clog2(END_DEPTH);
  localparam int unsigned TRACK_POINTER_W = $clog2(TRACK_DEPTH);
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned END_COUNT_W = $clog2(END_DEPTH + 1);
  localparam int unsigned END_W = JOB_W + $bits(status_t) + PAGES_W + COUNT_W;

  // DESIGN
  logic header_ready;
  logic beat_ready;
  logic comp_ready;
  logic awvalid;
  logic bready;
  logic done_valid;
  job_done_t done;

  /* verilator lint_off PINCONNECTEMPTY */
  shr_kvq_writer #(
      .HEADER_DEPTH(HEADER_DEPTH),
      .TRACK_DEPTH (TRACK_DEPTH),
      .AW_DEPTH    (AW_DEPTH),
      .END_DEPTH   (END_DEPTH)
  ) u_writer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .m_axi_awid               (),
      .m_axi_awaddr             (),
      .m_axi_awlen              (),
      .m_axi_awsize             (),
      .m_axi_awburst            (),
      .m_axi_awcache            (),
      .m_axi_awprot             (),
      .m_axi_awvalid            (awvalid),
      .m_axi_awready            (awready),
      .m_axi_wdata              (),
      .m_axi_wstrb              (),
      .m_axi_wlast              (),
      .m_axi_wvalid             (),
      .m_axi_wready             (wready),
      .m_axi_bid                (ID_WRITE),
      .m_axi_bresp              (bresp),
      .m_axi_bvalid             (bvalid),
      .m_axi_bready             (bready),
      .quant_writer_header_valid(header_valid),
      .writer_quant_header_ready(header_ready),
      .quant_writer_header      (header),
      .quant_writer_beat_valid  (beat_valid),
      .writer_quant_beat_ready  (beat_ready),
      .quant_writer_beat        (beat),
      .writer_reader_stop_valid (),
      .writer_reader_stop_job   (),
      .writer_fe_done_valid     (done_valid),
      .writer_fe_done           (done),
      .fe_writer_comp_valid     (comp_valid),
      .writer_fe_comp_ready     (comp_ready),
      .fe_writer_comp           (comp),
      .writer_fe_comp_b_valid   (),
      .writer_fe_comp_b_resp    (),
      .writer_fe_comp_b_tag     (),
      .writer_fe_err_valid      (),
      .writer_fe_err            (),
      .writer_fe_write_beat     (),
      .writer_fe_idle           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  logic settled = 1'b0;  // the queues' ready flags leave their reset value
  logic [JOB_W+1:0] watch_q;
  always_ff @(posedge clk) settled <= started;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // STREAM AND BUS MODEL
  // Jobs end in tag order. Every burst is counted from the writer's AW queue to its B; the
  // count at each job's end header marks the bursts the job must see answered.
  logic [INDEX_W-1:0] end_count;
  logic [INDEX_W-1:0] done_count;
  logic [INDEX_W-1:0] ends_taken;
  logic [COUNT_W-1:0] b_received_before;
  logic [COUNT_W-1:0] bursts_pushed;
  logic [COUNT_W-1:0] aw_sent;
  logic [COUNT_W-1:0] b_received;
  logic [COUNT_W-1:0] watch_mark;
  logic header_take;
  logic end_taken;
  logic header_waiting;
  logic beat_waiting;
  logic comp_waiting;
  write_header_t header_before;
  completion_t comp_before;

  assign header_take = header_valid && header_ready;
  assign end_taken   = u_writer.header_pop && u_writer.header.kind == WHDR_END;

  // ENVIRONMENT
  // The quantizer holds what it offers until taken and ends jobs in tag order, and the front
  // end holds its record. B answers a burst whose address has gone out. The beats are free,
  // since the writer only waits on them.
  always_comb begin
    if (!rst_n) begin
      assume (!header_valid);
      assume (!beat_valid);
      assume (!comp_valid);
      assume (!bvalid);
    end
    if (started) assume (watch == watch_q);
    if (header_valid) assume (header.job == end_count[JOB_W-1:0]);
    if (header_waiting) assume (header_valid && header == header_before);
    if (beat_waiting) assume (beat_valid);
    if (comp_waiting) assume (comp_valid && comp == comp_before);
    if (bvalid) assume (b_received != aw_sent);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_count <= '0;
      done_count <= '0;
      ends_taken <= '0;
      b_received_before <= '0;
      bursts_pushed <= '0;
      aw_sent <= '0;
      b_received <= '0;
      header_waiting <= 1'b0;
      beat_waiting <= 1'b0;
      comp_waiting <= 1'b0;
    end else begin
      if (header_take && header.kind == WHDR_END) end_count <= end_count + 1'b1;
      if (done_valid) done_count <= done_count + 1'b1;
      if (end_taken) ends_taken <= ends_taken + 1'b1;
      b_received_before <= b_received;
      if (u_writer.aw_push) bursts_pushed <= bursts_pushed + 1'b1;
      if (awvalid && awready) aw_sent <= aw_sent + 1'b1;
      if (bvalid && bready) b_received <= b_received + 1'b1;
      header_waiting <= header_valid && !header_ready;
      beat_waiting   <= beat_valid && !beat_ready;
      comp_waiting   <= comp_valid && !comp_ready;
    end
  end

  // An end leaves the header queue only once every burst before it is formed.
  always_ff @(posedge clk) begin
    if (end_taken && ends_taken == watch) watch_mark <= bursts_pushed;
    watch_q <= watch;
  end

  // Queue entries inside the writer
  write_header_t header_first;
  write_header_t header_second;
  logic [1:0] header_ends;
  logic [END_DEPTH-1:0][JOB_W-1:0] end_job;
  logic [END_DEPTH-1:0][COUNT_W-1:0] end_mark;

  always_comb begin
    header_first = u_writer.u_headers.entries[u_writer.u_headers.read_pointer];
    header_second = u_writer.u_headers.entries[!u_writer.u_headers.read_pointer];
    header_ends = 2'(u_writer.u_headers.count != '0 && header_first.kind == WHDR_END) +
        2'(u_writer.u_headers.count == 2'd2 && header_second.kind == WHDR_END);
    for (int position = 0; position < END_DEPTH; position++) begin
      end_job[position] = u_writer.u_ends.entries[END_POINTER_W'(
          u_writer.u_ends.read_pointer + END_POINTER_W'(position))][END_W-1-:JOB_W];
      end_mark[position] = u_writer.u_ends.entries[END_POINTER_W'(
          u_writer.u_ends.read_pointer + END_POINTER_W'(position))][COUNT_W-1:0];
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // one done report per end header, in tag order, each after every burst formed before
      // its end header is answered
      if (done_valid) begin
        assert (done_count != end_count);
        assert (done.job == done_count[JOB_W-1:0]);
      end
      if (done_valid && done_count == watch) begin
        assert (COUNT_W'(b_received_before - watch_mark) < COUNT_W'(MARK_SLACK));
      end
      assert (INDEX_W'(ends_taken - done_count) <= INDEX_W'(end_count - done_count));

      // the header queue holds the ends not yet taken, each header tagged with its job
      assert (INDEX_W'(end_count - ends_taken) == INDEX_W'(header_ends));
      if (u_writer.u_headers.count != '0) assert (header_first.job == ends_taken[JOB_W-1:0]);
      if (u_writer.u_headers.count == 2'd2) begin
        assert (header_second.job == JOB_W'(ends_taken + INDEX_W'(header_first.kind == WHDR_END)));
      end

      // the end queue holds the ends taken and not retired, in order, with their marks
      assert (INDEX_W'(u_writer.u_ends.count) + INDEX_W'(done_valid) ==
          INDEX_W'(ends_taken - done_count));
      for (int position = 0; position < END_DEPTH; position++) begin
        if (position < u_writer.u_ends.count) begin
          assert (end_job[position] == JOB_W'(done_count + INDEX_W'(done_valid) +
              INDEX_W'(position)));
          if (done_count + INDEX_W'(done_valid) + INDEX_W'(position) == watch) begin
            assert (end_mark[position] == watch_mark ||
                end_mark[position] == COUNT_W'(watch_mark + 1'b1));
          end
        end
        // A queued end's mark is ahead of the answered count or behind it by less than the
        // ends that can still retire before it. Marks do not decrease along the queue, the head
        // retires in the cycle its mark is reached, and the count moves one burst a cycle.
        if (position < u_writer.u_ends.count) begin
          assert (COUNT_W'(end_mark[position] - b_received) <= COUNT_W'(bursts_pushed - b_received) ||
              COUNT_W'(b_received - end_mark[position]) < COUNT_W'(END_DEPTH - position));
        end
        if (position + 1 < u_writer.u_ends.count) begin
          assert (COUNT_W'(end_mark[position+1] - end_mark[position]) <=
              COUNT_W'(bursts_pushed - end_mark[position]));
        end
      end

      // the head end retires in the cycle that its bursts are all answered
      if (CHECK_RETIRE && u_writer.u_ends.count != '0) begin
        if (COUNT_W'(b_received - end_mark[0]) <= COUNT_W'(END_DEPTH)) assert (u_writer.retire);
      end

      // queue pointers and flags follow their counts
      assert (u_writer.u_headers.write_pointer ==
          1'(u_writer.u_headers.read_pointer + u_writer.u_headers.count));
      assert (u_writer.u_headers.count <= 2'(HEADER_DEPTH));
      assert (u_writer.u_headers.pop_valid == (u_writer.u_headers.count != '0));
      if (settled) begin
        assert (u_writer.u_headers.push_ready == (u_writer.u_headers.count != 2'(HEADER_DEPTH)));
        assert (u_writer.u_ends.push_ready == (u_writer.u_ends.count != END_COUNT_W'(END_DEPTH)));
      end
      assert (u_writer.u_ends.write_pointer ==
          END_POINTER_W'(u_writer.u_ends.read_pointer + u_writer.u_ends.count));
      assert (u_writer.u_ends.count <= END_COUNT_W'(END_DEPTH));
      assert (u_writer.u_ends.pop_valid == (u_writer.u_ends.count != '0));

      assert (u_writer.u_aw.write_pointer == 1'(u_writer.u_aw.read_pointer + u_writer.u_aw.count));
      assert (u_writer.u_aw.count <= 2'(AW_DEPTH));
      assert (u_writer.u_aw.pop_valid == (u_writer.u_aw.count != '0));
      assert (u_writer.u_track.write_pointer ==
          TRACK_POINTER_W'(u_writer.u_track.read_pointer + u_writer.u_track.count));
      assert (u_writer.u_track.count <= TRACK_COUNT_W'(TRACK_DEPTH));
      assert (u_writer.u_track.pop_valid == (u_writer.u_track.count != '0));
      if (settled) begin
        assert (u_writer.u_aw.push_ready == (u_writer.u_aw.count != 2'(AW_DEPTH)));
        assert (u_writer.u_track.push_ready ==
            (u_writer.u_track.count != TRACK_COUNT_W'(TRACK_DEPTH)));
      end

      // the burst counts agree with the model
      assert (u_writer.bursts_issued == bursts_pushed);
      assert (u_writer.bursts_answered == b_received);
      assert (COUNT_W'(u_writer.u_aw.count) + COUNT_W'(awvalid) == COUNT_W'(bursts_pushed - aw_sent));
      assert (COUNT_W'(u_writer.track_count) == COUNT_W'(bursts_pushed - b_received));
      assert (COUNT_W'(bursts_pushed - b_received) <= COUNT_W'(TRACK_DEPTH));
      assert (COUNT_W'(aw_sent - b_received) <= COUNT_W'(bursts_pushed - b_received));
    end
  end
`endif

endmodule
