// Formal harness of the reader's block-table queue and AR arbiter: pair issue, beat landing, drops.
module shr_kvq_reader_table_formal
  import shr_kvq_pkg::*;
  import shr_kvq_reader_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       job_valid,
    input job_t       job_tag,
    input logic       job_bad,
    input logic [5:0] job_pages_less,  // pages less one
    input logic       head_pop,
    input logic       head_closing,
    input logic       pair_pop,
    input logic       beat_valid,
    input logic       desc_req_valid,
    input logic       page_req_valid,
    input logic       arready
);

  // Table addresses carry the job's dispatch number, so every beat names the job, side and
  // beat index it was read for whatever the job's tag.
  localparam int unsigned SEQ_W = 5;
  localparam int unsigned MARK_W = SEQ_W + 3;  // dispatch number, side, beat index
  localparam int unsigned READS = 2 * TABLE_PAIRS;
  localparam int unsigned READ_W = $clog2(READS);
  localparam int unsigned READ_COUNT_W = READ_W + 2;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [MARK_W-1:0] mark_t;

  function automatic mark_t mark_of(input addr_t address);
    return address[6+:MARK_W];
  endfunction

  function automatic addr_t table_base(input seq_t seq, input logic side);
    return ADDR_W'({seq, side, 8'b0});
  endfunction

  // DESIGN
  seq_t tail_seq;
  kvq_job_t job;
  logic job_ready;
  logic head_valid;
  kvq_job_t head_job;
  table_beat_t head_beat;
  logic head_tables_busy;
  logic pair_valid;
  data_t pair_src_data;
  data_t pair_dst_data;
  logic table_req_valid;
  logic table_req_second;
  addr_t table_req_addr;
  logic table_req_taken;
  kvq_beat_t beat;
  id_t arid;
  addr_t araddr;
  logic arvalid;

  always_comb begin
    job = '0;
    job.job = job_tag;
    job.status = job_bad ? STATUS_BAD_PAGES : STATUS_OK;
    job.pages = page_t'(job_pages_less) + 1'b1;
    job.last_tokens = tokens_t'(TOKENS);
    job.src_table = table_base(tail_seq, 1'b0);
    job.dst_table = table_base(tail_seq, 1'b1);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  shr_kvq_reader_table u_table (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_reader_job_valid      (job_valid),
      .reader_fe_job_ready      (job_ready),
      .fe_reader_job            (job),
      .head_valid               (head_valid),
      .head_job                 (head_job),
      .head_pop                 (head_pop),
      .head_closing             (head_closing),
      .head_beat                (head_beat),
      .head_tables_busy         (head_tables_busy),
      .pair_valid               (pair_valid),
      .pair_src_data            (pair_src_data),
      .pair_src_resp            (),
      .pair_dst_data            (pair_dst_data),
      .pair_dst_resp            (),
      .pair_pop                 (pair_pop),
      .table_req_valid          (table_req_valid),
      .table_req_second         (table_req_second),
      .table_req_addr           (table_req_addr),
      .table_req_taken          (table_req_taken),
      .buffer_reader_table_valid(beat_valid),
      .buffer_reader_table      (beat),
      .reader_fe_err_valid      (),
      .reader_fe_err            (),
      .idle                     ()
  );

  shr_kvq_reader_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_req_valid  (desc_req_valid),
      .desc_req_addr   ('0),
      .desc_req_taken  (),
      .table_req_valid (table_req_valid),
      .table_req_second(table_req_second),
      .table_req_addr  (table_req_addr),
      .table_req_taken (table_req_taken),
      .page_req_valid  (page_req_valid),
      .page_req_id     ('0),
      .page_req_addr   ('0),
      .page_req_taken  (),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (),
      .m_axi_arsize    (),
      .m_axi_arburst   (),
      .m_axi_arcache   (),
      .m_axi_arprot    (),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // JOB MODEL
  // Jobs close in dispatch order, so the open jobs are the dispatch numbers from head_seq up
  // to tail_seq.
  seq_t head_seq;
  seq_t open_count;
  logic [JOBS-1:0] tag_open;
  logic closing_before;
  logic head_done;  // the head's last pair has been taken
  table_beat_t last_beat;
  logic job_accept;
  logic ar_table;

  assign job_accept = job_valid && job_ready;
  assign open_count = tail_seq - head_seq;
  assign last_beat  = table_beat_t'((head_job.pages - 1'b1) >> 4);
  assign ar_table   = arvalid && arready && arid == ID_TABLE;

  function automatic logic seq_open(input seq_t seq);
    return seq_t'(seq - head_seq) < open_count;
  endfunction

  // READS IN FLIGHT
  // Every read taken from the table is queued with the store entry and half it was issued
  // for. The AR channel sends them in order and beats return in order, one per read.
  mark_t [READS-1:0] read_mark;
  pair_index_t [READS-1:0] read_entry;
  logic [READS-1:0] read_dst;
  logic [READ_W-1:0] read_tail;
  logic [READ_W-1:0] read_sent;
  logic [READ_W-1:0] read_head;
  logic [READ_COUNT_W-1:0] taken_count;
  logic [READ_COUNT_W-1:0] sent_count;
  logic [READ_COUNT_W-1:0] taken_after;
  mark_t return_mark;
  logic pair_second_due;
  mark_t pair_src_mark;

  assign return_mark = read_mark[read_head];
  assign taken_after = taken_count + READ_COUNT_W'(table_req_taken) - READ_COUNT_W'(beat_valid);

  always_comb begin
    beat = '0;
    beat.data = DATA_W'(return_mark);
  end

  // ENVIRONMENT
  // Tags are unique among open jobs. The page sequencer's close is sticky until the head
  // leaves, the head leaves only with no pair held or read and once it is done, failed
  // validation or closing, and a pair is taken only while presented for a running head.
  always_comb begin
    if (!rst_n) begin
      assume (!job_valid);
      assume (!beat_valid);
      assume (!head_pop);
      assume (!pair_pop);
    end
    if (job_valid) assume (!tag_open[job_tag]);
    if (head_closing) assume (head_valid);
    if (closing_before && started) assume (head_closing);
    if (head_pop) begin
      assume (head_valid && !head_tables_busy);
      assume (head_job.status != STATUS_OK || head_closing || head_done);
    end
    if (pair_pop) begin
      assume (pair_valid && head_valid && head_job.status == STATUS_OK);
      assume (!head_closing && !head_done && !head_pop);
    end
    if (beat_valid) assume (sent_count != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_seq <= '0;
      head_seq <= '0;
      tag_open <= '0;
      closing_before <= 1'b0;
      head_done <= 1'b0;
      head_beat <= '0;
      read_tail <= '0;
      read_sent <= '0;
      read_head <= '0;
      taken_count <= '0;
      sent_count <= '0;
      pair_second_due <= 1'b0;
    end else begin
      closing_before <= head_closing && !head_pop;
      if (job_accept) begin
        tail_seq <= tail_seq + 1'b1;
        tag_open[job_tag] <= 1'b1;
      end
      if (head_pop) begin
        head_seq <= head_seq + 1'b1;
        tag_open[head_job.job] <= 1'b0;
        head_done <= 1'b0;
        head_beat <= '0;
      end
      if (pair_pop) begin
        if (head_beat == last_beat) head_done <= 1'b1;
        else head_beat <= head_beat + 1'b1;
      end
      if (table_req_taken) read_tail <= read_tail + 1'b1;
      if (ar_table) read_sent <= read_sent + 1'b1;
      if (beat_valid) read_head <= read_head + 1'b1;
      taken_count <= taken_after;
      sent_count  <= sent_count + READ_COUNT_W'(ar_table) - READ_COUNT_W'(beat_valid);
      if (ar_table) pair_second_due <= !pair_second_due;
    end
  end

  always_ff @(posedge clk) begin
    if (table_req_taken) begin
      read_mark[read_tail]  <= mark_of(table_req_addr);
      read_entry[read_tail] <= u_table.request_entry;
      read_dst[read_tail]   <= table_req_second;
    end
    if (ar_table && !pair_second_due) pair_src_mark <= mark_of(araddr);
  end

  // Beat landing, checked one cycle later on the store
  logic landed;
  logic landed_dst;
  pair_index_t landed_entry;
  mark_t landed_mark;
  logic landed_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) landed <= 1'b0;
    else landed <= beat_valid;
  end

  always_ff @(posedge clk) begin
    landed_dst <= read_dst[read_head];
    landed_entry <= read_entry[read_head];
    landed_mark <= return_mark;
    landed_drop <= !seq_open(
        return_mark[3+:SEQ_W]
    ) || (return_mark[3+:SEQ_W] == head_seq && head_closing);
  end

  // PROPERTIES
  mark_t head_src_mark;
  mark_t head_dst_mark;
  int unsigned other_entries;

  assign head_src_mark = {head_seq, 1'b0, head_beat[1:0]};
  assign head_dst_mark = {head_seq, 1'b1, head_beat[1:0]};

  always_comb begin
    other_entries = 0;
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      if (u_table.pair_state[entry] != PAIR_FREE &&
          (!head_valid || u_table.pair_job[entry] != head_job.job)) begin
        other_entries++;
      end
    end
  end

  always_comb begin
    if (started) begin
      // the model's head is the design's
      assert (head_valid == (open_count != '0));

      // at most four pairs outstanding, taken or sent
      assert (taken_count <= READ_COUNT_W'(READS));
      assert (sent_count <= taken_count);
      if (table_req_taken && !table_req_second) begin
        assert (taken_count - READ_COUNT_W'(beat_valid) < READ_COUNT_W'(READS - 1));
      end

      // the two reads of a pair on consecutive AR handshakes, source first, same job and beat
      if (arvalid && arready && pair_second_due) begin
        assert (arid == ID_TABLE);
        assert (mark_of(araddr) == (pair_src_mark | mark_t'(4)));
      end
      if (ar_table) begin
        assert (mark_of(araddr) == read_mark[read_sent]);
        assert (araddr[8] == pair_second_due);
      end

      // each returning beat goes to the entry and half its read was issued for
      if (beat_valid) begin
        assert (u_table.arrival.entry == read_entry[read_head]);
        assert (u_table.arrival_is_dst == read_dst[read_head]);
      end
      if (landed) begin
        if (landed_dst)
          assert (u_table.dst_data[landed_entry][MARK_W-1:0] == landed_mark);
          else assert (u_table.src_data[landed_entry][MARK_W-1:0] == landed_mark);
      end

      // a pair of a closed or closing job is freed as its second beat lands, else held full
      if (landed && landed_dst) begin
        if (landed_drop)
          assert (u_table.pair_state[landed_entry] == PAIR_FREE);
          else assert (u_table.pair_state[landed_entry] == PAIR_FULL);
      end

      // a full entry holds both beats of one beat index of one open job
      for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
        if (u_table.pair_state[entry] == PAIR_FULL) begin
          assert (u_table.src_data[entry][MARK_W-1:0] | mark_t'(4) ==
                  u_table.dst_data[entry][MARK_W-1:0]);
          assert (!u_table.src_data[entry][2]);
          assert (seq_open(u_table.src_data[entry][3+:SEQ_W]));
        end
      end

      // the page sequencer is offered only its head's current pair
      if (pair_valid && !head_closing) begin
        assert (head_valid);
        assert (pair_src_data[MARK_W-1:0] == head_src_mark);
        assert (pair_dst_data[MARK_W-1:0] == head_dst_mark);
      end

      // one entry always left for the head job's next beat
      assert (other_entries < PAIR_ENTRIES);

      // what the bound reaches
      cover (taken_count == READ_COUNT_W'(4));
      cover (taken_count == READ_COUNT_W'(6));
      cover (landed && landed_dst && landed_drop);
      cover (pair_pop);
      cover (head_pop && head_seq == seq_t'(1));
    end
  end
`endif

endmodule
