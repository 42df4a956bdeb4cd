// Writer: frame and completion bursts on AW and W, B tracking, page and job retirement.
module shr_kvq_writer
  import shr_kvq_pkg::*;
#(
    parameter int unsigned HEADER_DEPTH = 2,
    parameter int unsigned INTAKE_DEPTH = 2,
    parameter int unsigned W_DEPTH      = 4,
    parameter int unsigned AW_DEPTH     = 2,
    parameter int unsigned TRACK_DEPTH  = 32,
    parameter int unsigned RECORD_DEPTH = 3,
    parameter int unsigned END_DEPTH    = JOBS
) (
    input logic clk,
    input logic rst_n,

    // AXI WRITE CHANNELS
    output id_t                m_axi_awid,
    output addr_t              m_axi_awaddr,
    output logic  [       7:0] m_axi_awlen,
    output logic  [       2:0] m_axi_awsize,
    output logic  [       1:0] m_axi_awburst,
    output logic  [       3:0] m_axi_awcache,
    output logic  [       2:0] m_axi_awprot,
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output data_t              m_axi_wdata,
    output logic  [STRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    input  id_t                m_axi_bid,
    input  resp_t              m_axi_bresp,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,

    // WRITE STREAM FROM THE QUANTIZER
    input  logic          quant_writer_header_valid,
    output logic          writer_quant_header_ready,
    input  write_header_t quant_writer_header,
    input  logic          quant_writer_beat_valid,
    output logic          writer_quant_beat_ready,
    input  data_t         quant_writer_beat,

    // READER STOP
    output logic writer_reader_stop_valid,
    output job_t writer_reader_stop_job,

    // FRONT END
    output logic        writer_fe_done_valid,
    output job_done_t   writer_fe_done,
    input  logic        fe_writer_comp_valid,
    output logic        writer_fe_comp_ready,
    input  completion_t fe_writer_comp,
    output logic        writer_fe_comp_b_valid,
    output resp_t       writer_fe_comp_b_resp,
    output comp_tag_t   writer_fe_comp_b_tag,
    output logic        writer_fe_err_valid,
    output err_event_t  writer_fe_err,
    output logic        writer_fe_write_beat,
    output logic        writer_fe_idle
);

  localparam int unsigned HEADER_COUNT_W = $clog2(HEADER_DEPTH + 1);
  localparam int unsigned INTAKE_COUNT_W = $clog2(INTAKE_DEPTH + 1);
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned AW_COUNT_W = $clog2(AW_DEPTH + 1);
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned END_COUNT_W = $clog2(END_DEPTH + 1);
  localparam int unsigned BURST_COUNT_W = $clog2(TRACK_DEPTH) + 2;  // issued and answered bursts
  localparam int unsigned HEADER_BEATS_W = 6;
  localparam int unsigned BURST_BEATS_W = 4;
  localparam logic [HEADER_BEATS_W-1:0] CODE_HEADER_BEATS = HEADER_BEATS_W'(CODE_HALF_BEATS);
  localparam logic [HEADER_BEATS_W-1:0] TRAILER_HEADER_BEATS = HEADER_BEATS_W'(TRAILER_BEATS);

  typedef struct packed {
    addr_t addr;
    logic [7:0] len;
  } aw_entry_t;

  typedef struct packed {
    logic  last;
    data_t data;
  } w_entry_t;

  typedef struct packed {
    wpoint_e wpoint;
    job_t job;
    page_t page;
    logic nonfinite;
    addr_t addr;
  } track_entry_t;

  typedef struct packed {
    job_t job;
    status_t status;
    page_t fail_page;  // n when the job read clean
    logic [BURST_COUNT_W-1:0] mark;  // bursts issued before the end
  } end_entry_t;

  // INTAKE
  logic header_valid;
  logic header_pop;
  write_header_t header;
  logic [HEADER_COUNT_W-1:0] header_count;
  logic beat_valid;
  logic beat_pop;
  data_t beat_data;
  logic [INTAKE_COUNT_W-1:0] beat_count;

  shr_fifo #(
      .WIDTH($bits(write_header_t)),
      .DEPTH(HEADER_DEPTH)
  ) u_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(quant_writer_header_valid),
      .push_ready(writer_quant_header_ready),
      .push_data (quant_writer_header),
      .pop_valid (header_valid),
      .pop_ready (header_pop),
      .pop_data  (header),
      .count     (header_count)
  );

  shr_fifo #(
      .WIDTH($bits(data_t)),
      .DEPTH(INTAKE_DEPTH)
  ) u_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(quant_writer_beat_valid),
      .push_ready(writer_quant_beat_ready),
      .push_data (quant_writer_beat),
      .pop_valid (beat_valid),
      .pop_ready (beat_pop),
      .pop_data  (beat_data),
      .count     (beat_count)
  );

  // COMPLETION RECORD
  logic comp_take;
  logic comp_held;
  logic comp_held_next;
  logic comp_start;
  completion_t comp;

  assign comp_take = fe_writer_comp_valid && writer_fe_comp_ready;
  assign comp_held_next = comp_take || (comp_held && !comp_start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_held <= 1'b0;
      writer_fe_comp_ready <= 1'b0;
    end else begin
      comp_held <= comp_held_next;
      writer_fe_comp_ready <= !comp_held_next;
    end
  end

  always_ff @(posedge clk) begin
    if (comp_take) comp <= fe_writer_comp;
  end

  // BURST FORMER
  // A header is taken whole, then cut into bursts. Bursts of a job that has seen a write
  // error are not started, and the rest of the header's beats are dropped.
  logic [JOBS-1:0] job_failed;
  logic current_valid;
  write_header_t current;
  logic current_drop;
  logic [HEADER_BEATS_W-1:0] current_beats_left;
  logic [1:0] burst_index;
  logic in_burst;
  logic [BURST_BEATS_W-1:0] burst_beats_left;
  logic aw_push_ready;
  logic w_push_ready;
  logic track_push_ready;
  logic record_push_ready;
  logic end_push_ready;
  logic burst_start;
  logic drop_start;
  logic header_take;
  logic end_take;
  logic beat_move;
  logic beat_keep;
  logic beat_last;
  logic header_done;
  addr_t burst_addr;
  logic [7:0] burst_len;
  wpoint_e burst_wpoint;
  logic [BURST_COUNT_W-1:0] bursts_issued;

  assign beat_keep = in_burst && !current_drop;
  assign beat_move = current_valid && (beat_keep || current_drop) && beat_valid &&
      (current_drop || w_push_ready);
  assign beat_pop = beat_move;
  assign beat_last = burst_beats_left == BURST_BEATS_W'(1);
  assign header_done = beat_move && current_beats_left == HEADER_BEATS_W'(1);

  assign comp_start = comp_held && !in_burst && !current_drop && aw_push_ready && w_push_ready &&
      track_push_ready && record_push_ready;
  assign burst_start = !comp_start && current_valid && !in_burst && !current_drop &&
      !job_failed[current.job] && aw_push_ready && track_push_ready;
  assign drop_start = current_valid && !in_burst && !current_drop && job_failed[current.job];
  assign end_take = header_valid && header.kind == WHDR_END && end_push_ready;
  assign header_take = !current_valid && header_valid && header.kind != WHDR_END;
  assign header_pop = header_take || (!current_valid && end_take);

  always_comb begin
    burst_wpoint = WPOINT_KEY;
    burst_len = 8'(BURST_BEATS - 1);
    burst_addr = current.dst_frame + addr_t'({burst_index, 9'd0});
    if (current.kind == WHDR_VALUE) begin
      burst_wpoint = WPOINT_VALUE;
      burst_addr   = current.dst_frame + addr_t'(DST_V_OFFSET) + addr_t'({burst_index, 9'd0});
    end
    if (current.kind == WHDR_TRAILER) begin
      burst_wpoint = WPOINT_TRAILER;
      burst_len = 8'(TRAILER_BEATS - 1);
      burst_addr = current.dst_frame + addr_t'(DST_TRAILER_OFFSET);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current_drop <= 1'b0;
      in_burst <= 1'b0;
      burst_index <= '0;
      burst_beats_left <= '0;
      current_beats_left <= '0;
    end else begin
      if (header_take) begin
        current_valid <= 1'b1;
        current_drop <= 1'b0;
        burst_index <= '0;
        current_beats_left <= header.kind == WHDR_TRAILER ? TRAILER_HEADER_BEATS : CODE_HEADER_BEATS;
      end
      if (drop_start) current_drop <= 1'b1;
      if (burst_start) begin
        in_burst <= 1'b1;
        burst_index <= burst_index + 1'b1;
        burst_beats_left <= BURST_BEATS_W'(burst_len) + 1'b1;
      end
      if (beat_move) begin
        current_beats_left <= current_beats_left - 1'b1;
        if (beat_keep) begin
          burst_beats_left <= burst_beats_left - 1'b1;
          if (beat_last) in_burst <= 1'b0;
        end
      end
      if (header_done) begin
        current_valid <= 1'b0;
        current_drop  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (header_take) current <= header;
  end

  // AW AND W QUEUES
  aw_entry_t aw_push_data;
  aw_entry_t aw_head;
  logic [AW_COUNT_W-1:0] aw_count;
  w_entry_t w_push_data;
  w_entry_t w_head;
  logic [W_COUNT_W-1:0] w_count;
  logic w_head_valid;
  logic w_head_take;
  logic aw_head_valid;
  logic aw_head_take;
  logic aw_push;
  logic w_push;

  assign aw_push = burst_start || comp_start;
  assign aw_push_data = comp_start ? aw_entry_t
'{addr: comp.addr, len: 8'd0}
      : aw_entry_t
'{addr: burst_addr, len: burst_len};
  assign w_push = comp_start || (beat_move && beat_keep);
  assign w_push_data = comp_start ? w_entry_t
'{last: 1'b1, data: comp.data}
      : w_entry_t
'{last: beat_last, data: beat_data};

  shr_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_push),
      .push_ready(aw_push_ready),
      .push_data (aw_push_data),
      .pop_valid (aw_head_valid),
      .pop_ready (aw_head_take),
      .pop_data  (aw_head),
      .count     (aw_count)
  );

  shr_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_push),
      .push_ready(w_push_ready),
      .push_data (w_push_data),
      .pop_valid (w_head_valid),
      .pop_ready (w_head_take),
      .pop_data  (w_head),
      .count     (w_count)
  );

  // OUTPUT REGISTERS
  // The bus takes its address and beat from registers and not from the queues' entry muxes.
  aw_entry_t aw_out;
  w_entry_t  w_out;

  assign aw_head_take = aw_head_valid && (!m_axi_awvalid || m_axi_awready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_awvalid <= 1'b0;
    else if (aw_head_take || m_axi_awready) m_axi_awvalid <= aw_head_take;
  end

  always_ff @(posedge clk) begin
    if (aw_head_take) aw_out <= aw_head;
  end

  assign w_head_take = w_head_valid && (!m_axi_wvalid || m_axi_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_wvalid <= 1'b0;
    else if (w_head_take || m_axi_wready) m_axi_wvalid <= w_head_take;
  end

  always_ff @(posedge clk) begin
    if (w_head_take) w_out <= w_head;
  end

  assign m_axi_awid = ID_WRITE;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wdata = w_out.data;
  assign m_axi_wlast = w_out.last;
  assign m_axi_wstrb = '1;

  // OUTSTANDING BURSTS
  // One write ID, so B returns in AW order and the head of this queue names its burst.
  track_entry_t track_push_data;
  track_entry_t track_head;
  logic track_valid;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic b_take;
  logic b_completion;

  assign track_push_data = comp_start ? track_entry_t
'{wpoint: WPOINT_COMPLETION, job: comp.tag.job, page: '0, nonfinite: 1'b0, addr: comp.addr}
      : track_entry_t
'{
          wpoint: burst_wpoint,
          job: current.job,
          page: current.page,
          nonfinite: current.nonfinite,
          addr: burst_addr
      };
  assign b_take = m_axi_bvalid && m_axi_bready;

  shr_fifo #(
      .WIDTH($bits(track_entry_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_push),
      .push_ready(track_push_ready),
      .push_data (track_push_data),
      .pop_valid (track_valid),
      .pop_ready (b_take),
      .pop_data  (track_head),
      .count     (track_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_bready <= 1'b0;
    else m_axi_bready <= 1'b1;
  end

  // RECORD TAGS
  // A record's tag waits here for its B. The depth bounds the records with B
  // outstanding.
  comp_tag_t record_head;
  logic record_valid;
  logic [$clog2(RECORD_DEPTH+1)-1:0] record_count;

  shr_fifo #(
      .WIDTH($bits(comp_tag_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(comp_start),
      .push_ready(record_push_ready),
      .push_data (comp.tag),
      .pop_valid (record_valid),
      .pop_ready (b_take && b_completion),
      .pop_data  (record_head),
      .count     (record_count)
  );

  // JOB ENDS
  end_entry_t end_head;
  logic end_valid;
  logic end_pop;
  logic [END_COUNT_W-1:0] end_count;
  logic [BURST_COUNT_W-1:0] bursts_answered;

  shr_fifo #(
      .WIDTH($bits(end_entry_t)),
      .DEPTH(END_DEPTH)
  ) u_ends (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(header_pop && header.kind == WHDR_END),
      .push_ready(end_push_ready),
      .push_data(end_entry_t
'{
          job: header.job,
          status: header.status,
          fail_page: header.page,
          mark: bursts_issued + BURST_COUNT_W'(aw_push)
      }
      ),
      .pop_valid(end_valid),
      .pop_ready(end_pop),
      .pop_data(end_head),
      .count(end_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_issued   <= '0;
      bursts_answered <= '0;
    end else begin
      if (aw_push) bursts_issued <= bursts_issued + 1'b1;
      if (b_take) bursts_answered <= bursts_answered + 1'b1;
    end
  end

  // RESPONSES AND RETIREMENT
  logic b_error;
  job_t b_job;
  logic [JOBS-1:0] page_bad;
  logic [JOBS-1:0] job_nonfinite;
  page_t job_ok_pages[JOBS];
  page_t job_fail_page[JOBS];
  status_t job_fail_status[JOBS];
  logic [BURST_COUNT_W-1:0] end_outstanding;  // bursts before the head's mark not yet answered
  logic retire;
  job_t retire_job;
  logic retire_write_first;

  assign b_error = m_axi_bresp[1];
  assign b_completion = track_head.wpoint == WPOINT_COMPLETION;
  assign b_job = track_head.job;
  // A job that formed no burst of its own can find the count already past its mark, so the
  // head retires once the bursts before its mark are answered, on a wrapping difference.
  assign end_outstanding = end_head.mark - bursts_answered;
  assign retire = end_valid && (end_outstanding == '0 || end_outstanding[BURST_COUNT_W-1]);
  assign end_pop = retire;
  assign retire_job = end_head.job;
  assign retire_write_first = job_failed[retire_job] && job_fail_page[retire_job] < end_head.fail_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_failed <= '0;
      page_bad <= '0;
      job_nonfinite <= '0;
      for (int job = 0; job < JOBS; job++) begin
        job_ok_pages[job] <= '0;
        job_fail_page[job] <= '0;
        job_fail_status[job] <= STATUS_OK;
      end
      writer_reader_stop_valid <= 1'b0;
      writer_reader_stop_job <= '0;
      writer_fe_comp_b_valid <= 1'b0;
      writer_fe_comp_b_resp <= RESP_OKAY;
      writer_fe_comp_b_tag <= '0;
      writer_fe_err_valid <= 1'b0;
      writer_fe_err <= '0;
      writer_fe_done_valid <= 1'b0;
      writer_fe_done <= '0;
      writer_fe_write_beat <= 1'b0;
    end else begin
      writer_reader_stop_valid <= 1'b0;
      writer_fe_comp_b_valid <= 1'b0;
      writer_fe_err_valid <= 1'b0;
      writer_fe_done_valid <= 1'b0;
      writer_fe_write_beat <= m_axi_wvalid && m_axi_wready;

      if (b_take && b_error) begin
        writer_fe_err_valid <= 1'b1;
        writer_fe_err <= '{
            write: 1'b1,
            resp: m_axi_bresp,
            job: b_job,
            source: 4'(track_head.wpoint),
            addr: track_head.addr
        };
      end

      if (b_take && b_completion) begin
        writer_fe_comp_b_valid <= 1'b1;
        writer_fe_comp_b_resp  <= m_axi_bresp;
        writer_fe_comp_b_tag   <= record_head;
      end

      if (b_take && !b_completion) begin
        if (b_error && !job_failed[b_job]) begin
          job_failed[b_job] <= 1'b1;
          job_fail_page[b_job] <= track_head.page;
          job_fail_status[b_job] <= write_status(track_head.wpoint, m_axi_bresp);
          writer_reader_stop_valid <= 1'b1;
          writer_reader_stop_job <= b_job;
        end
        if (b_error) page_bad[b_job] <= 1'b1;
        if (track_head.wpoint == WPOINT_TRAILER) begin
          page_bad[b_job] <= 1'b0;
          if (!b_error && !page_bad[b_job] && !job_failed[b_job]) begin
            job_ok_pages[b_job]  <= job_ok_pages[b_job] + 1'b1;
            job_nonfinite[b_job] <= job_nonfinite[b_job] || track_head.nonfinite;
          end
        end
      end

      // A job's own bursts are all answered here, so no response updates its state this cycle.
      if (retire) begin
        writer_fe_done_valid <= 1'b1;
        writer_fe_done <= '{
            job: retire_job,
            status: retire_write_first ? job_fail_status[retire_job] : end_head.status,
            pages: retire_write_first ? job_fail_page[retire_job] : end_head.fail_page,
            nonfinite: job_nonfinite[retire_job]
        };
        job_failed[retire_job] <= 1'b0;
        page_bad[retire_job] <= 1'b0;
        job_nonfinite[retire_job] <= 1'b0;
        job_ok_pages[retire_job] <= '0;
      end
    end
  end

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_fe_idle <= 1'b1;
    end else begin
      // The done and record-response pulses are left out: they clear on the next edge, which
      // the front end's enable always lets through, so the clocks can stop by the third edge.
      writer_fe_idle <= header_count == '0 && beat_count == '0 && !current_valid && !comp_held &&
          aw_count == '0 && !m_axi_awvalid && w_count == '0 && !m_axi_wvalid && track_count == '0 && end_count == '0;
    end
  end

  // Write responses carry ID 0 only, and the end header alone reads the header's status.
  logic unused_writer_inputs;
  assign unused_writer_inputs = ^{
    m_axi_bid, track_valid, record_valid, record_count, current.last_page, current.status
  };

endmodule
