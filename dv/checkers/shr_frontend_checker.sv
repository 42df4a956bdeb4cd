// Assertions on the front end's APB port, handshakes, job order and clock enables.
module shr_frontend_checker
  import shr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pwrite,
    input logic         [ APB_ADDR_W-1:0] apb_paddr,
    input logic         [ APB_DATA_W-1:0] apb_pwdata,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic                           irq,
    input logic                           fe_axi_rd_valid,
    input logic                           axi_fe_rd_ready,
    input rd_req_t                        fe_axi_rd_req,
    input logic                           axi_fe_beat_valid,
    input logic                           fe_axi_beat_ready,
    input logic                           fe_axi_wr_valid,
    input logic                           axi_fe_wr_ready,
    input wr_beat_t                       fe_axi_wr,
    input logic                           axi_fe_b_valid,
    input logic                           axi_fe_busy,
    input err_capture_t                   axi_fe_err,
    input logic                           fe_walker_dispatch_valid,
    input logic                           walker_fe_dispatch_ready,
    input job_t                           fe_walker_dispatch_job,
    input logic                           walker_fe_done_valid,
    input done_t                          walker_fe_done,
    input logic                           output_fe_done_valid,
    input done_t                          output_fe_done,
    input logic         [GATED_UNITS-1:0] fe_top_clock_enable,
    // internal state
    input logic                           take,
    input logic                           take_runs,
    input logic         [           15:0] take_index,
    input logic                           record_issue,
    input job_t                           job_alloc,
    input job_t                           job_write,
    input logic         [            2:0] jobs_count,
    input logic         [            1:0] held_count,
    input logic         [            1:0] desc_inflight,
    input logic         [            1:0] check_count,
    input logic         [            1:0] desc_used,
    input logic         [       JOBS-1:0] job_runs,
    input logic                           write_err_info,
    input err_capture_t                   err_capture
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
  // Checked from the second edge in reset, as a random start state may hold rst_n low with no edge.
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;
  always @(posedge clk) begin
    if (!rst_n && reset_edges != 0) begin
      assert (!apb_pready && !apb_pslverr && !irq)
      else $error("APB response or irq during reset");
      assert (!fe_axi_rd_valid && !fe_axi_wr_valid && !fe_walker_dispatch_valid &&
              !fe_axi_beat_ready)
      else $error("handshake output during reset");
      assert (fe_top_clock_enable == '1)
      else $error("clock enables low during reset");
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // APB
  apb_access_stable :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));
  apb_setup_first :
  assert property ($rose(apb_psel) |-> !apb_penable);
  apb_slverr_with_ready :
  assert property (apb_pslverr |-> apb_pready);
  apb_zero_wait :
  assert property (apb_psel && !apb_penable |=> apb_pready);

  // HANDSHAKE STABILITY
  rd_stable :
  assert property (fe_axi_rd_valid && !axi_fe_rd_ready |=> fe_axi_rd_valid && $stable(
      fe_axi_rd_req
  ));
  wr_stable :
  assert property (fe_axi_wr_valid && !axi_fe_wr_ready |=> fe_axi_wr_valid && $stable(fe_axi_wr));
  dispatch_stable :
  assert property (fe_walker_dispatch_valid && !walker_fe_dispatch_ready |=>
      fe_walker_dispatch_valid && $stable(
      fe_walker_dispatch_job
  ));
  rd_request_shape :
  assert property (fe_axi_rd_valid |-> fe_axi_rd_req.len == '0 &&
      fe_axi_rd_req.tag.cls == CLASS_DESC && fe_axi_rd_req.addr[5:0] == '0);
  wr_record_shape :
  assert property (fe_axi_wr_valid |-> fe_axi_wr.len == '0 && fe_axi_wr.last &&
      fe_axi_wr.addr[5:0] == '0);

  // BUFFERS AND JOB TABLE
  desc_room :
  assert property (3'(held_count) + 3'(desc_inflight) + 3'(check_count) <= 3'd2);
  desc_used_sum :
  assert property (3'(held_count) + 3'(desc_inflight) + 3'(check_count) == 3'(desc_used));
  job_table_bound :
  assert property (jobs_count <= 3'(JOBS));
  dispatch_valid_job :
  assert property (fe_walker_dispatch_valid |-> job_runs[fe_walker_dispatch_job]);
  take_with_room :
  assert property (take |-> jobs_count < 3'(JOBS) && held_count != '0);

  // Tags are taken, dispatched and written in order, and every record names
  // the descriptor its job was taken from.
  typedef struct {
    job_t tag;
    logic runs;
    logic [15:0] index;
  } taken_t;

  taken_t to_dispatch[$];
  taken_t to_write[$];
  logic [15:0] to_answer[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_dispatch.delete();
      to_write.delete();
      to_answer.delete();
    end else begin
      if (fe_axi_wr_valid && axi_fe_wr_ready) begin
        assert (to_answer.size() != 0 && fe_axi_wr.data[63:48] == to_answer[0])
        else $error("record written out of job order");
        if (to_answer.size() != 0) void'(to_answer.pop_front());
      end
      if (record_issue) begin
        assert (to_write.size() != 0 && to_write[0].tag == job_write)
        else $error("record issued out of job order");
        if (to_write.size() != 0) to_answer.push_back(to_write.pop_front().index);
      end
      if (fe_walker_dispatch_valid && walker_fe_dispatch_ready) begin
        while (to_dispatch.size() != 0 && !to_dispatch[0].runs) void'(to_dispatch.pop_front());
        assert (to_dispatch.size() != 0 && to_dispatch[0].tag == fe_walker_dispatch_job)
        else $error("job dispatched out of order");
        if (to_dispatch.size() != 0) void'(to_dispatch.pop_front());
      end
      if (take) begin
        to_dispatch.push_back('{tag: job_alloc, runs: take_runs, index: take_index});
        to_write.push_back('{tag: job_alloc, runs: take_runs, index: take_index});
      end
    end
  end

  // JOB TABLE ENTRIES
  // Each tag is free, taken, or issued with its record awaiting the B response. A tag is
  // taken again only once free, and its record is issued in take order after its job is done.
  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_TAKEN,
    ENTRY_ISSUED
  } entry_e;

  entry_e [JOBS-1:0] entry_state;
  logic [JOBS-1:0] entry_done;
  logic [JOBS-1:0][2:0] entry_order;
  logic [2:0] take_order;
  logic [2:0] issue_order;
  logic [2:0] answer_order;
  logic answer_issued;

  always_comb begin
    answer_issued = 1'b0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (entry_state[entry] == ENTRY_ISSUED && entry_order[entry] == answer_order) begin
        answer_issued = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state  <= {JOBS{ENTRY_FREE}};
      entry_done   <= '0;
      take_order   <= '0;
      issue_order  <= '0;
      answer_order <= '0;
    end else begin
      if (take) begin
        entry_state[job_alloc] <= ENTRY_TAKEN;
        entry_done[job_alloc] <= !take_runs;
        entry_order[job_alloc] <= take_order;
        take_order <= take_order + 1'b1;
      end
      if (walker_fe_done_valid) entry_done[walker_fe_done.job] <= 1'b1;
      if (output_fe_done_valid) entry_done[output_fe_done.job] <= 1'b1;
      if (record_issue) begin
        entry_state[job_write] <= ENTRY_ISSUED;
        issue_order <= issue_order + 1'b1;
      end
      if (axi_fe_b_valid) begin
        for (int entry = 0; entry < JOBS; entry++) begin
          if (entry_state[entry] == ENTRY_ISSUED && entry_order[entry] == answer_order) begin
            entry_state[entry] <= ENTRY_FREE;
          end
        end
        answer_order <= answer_order + 1'b1;
      end
    end
  end

  entry_taken_when_free :
  assert property (take |-> entry_state[job_alloc] == ENTRY_FREE)
  else $error("job tag %0d taken before its record was answered", job_alloc);
  record_of_done_entry :
  assert property (record_issue |-> entry_state[job_write] == ENTRY_TAKEN && entry_done[job_write])
  else $error("record issued for tag %0d before its job was done", job_write);
  record_in_take_order :
  assert property (record_issue |-> entry_order[job_write] == issue_order)
  else $error("record issued out of take order");
  answer_of_issued_record :
  assert property (axi_fe_b_valid |-> answer_issued)
  else $error("completion B with no record issued");

  // Done reports only for dispatched jobs that passed validation.
  done_walker_runs :
  assert property (walker_fe_done_valid |-> job_runs[walker_fe_done.job]);
  done_output_runs :
  assert property (output_fe_done_valid |-> job_runs[output_fe_done.job]);
  done_ports_differ :
  assert property (walker_fe_done_valid && output_fe_done_valid |->
      walker_fe_done.job != output_fe_done.job);

  // CLOCK ENABLES
  enables_together :
  assert property (fe_top_clock_enable == '0 || fe_top_clock_enable == '1);
  read_after_enables :
  assert property (fe_axi_rd_valid |-> fe_top_clock_enable[UNIT_AXI] && $past(
      fe_top_clock_enable[UNIT_AXI], 1
  ) && $past(
      fe_top_clock_enable[UNIT_AXI], 2
  ));
  // An error event held under a stopped engine clock would refill the capture
  // after every clear, so events come only while the engine is clocked.
  gated_quiet :
  assert property (!fe_top_clock_enable[UNIT_AXI] |-> !axi_fe_busy && !fe_axi_rd_valid &&
      !fe_axi_wr_valid && !axi_fe_beat_valid && !axi_fe_b_valid && !axi_fe_err.valid);
  walker_gated_quiet :
  assert property (!fe_top_clock_enable[UNIT_WALKER] |-> !fe_walker_dispatch_valid &&
      jobs_count == '0);
  awake_with_jobs :
  assert property (jobs_count != '0 || held_count != '0 || desc_inflight != '0 |=>
      fe_top_clock_enable == '1);


  // ERROR CAPTURE
  err_first_kept :
  assert property (err_capture.valid && !write_err_info |=> $stable(err_capture));
  err_event_taken :
  assert property (axi_fe_err.valid && (!err_capture.valid || write_err_info) |=>
      err_capture == $past(
      axi_fe_err
  ));
  err_cleared :
  assert property (write_err_info && !axi_fe_err.valid |=> !err_capture.valid);

endmodule

bind shr_frontend shr_frontend_checker u_frontend_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_psel                (apb_psel),
    .apb_penable             (apb_penable),
    .apb_pwrite              (apb_pwrite),
    .apb_paddr               (apb_paddr),
    .apb_pwdata              (apb_pwdata),
    .apb_pready              (apb_pready),
    .apb_pslverr             (apb_pslverr),
    .irq                     (irq),
    .fe_axi_rd_valid         (fe_axi_rd_valid),
    .axi_fe_rd_ready         (axi_fe_rd_ready),
    .fe_axi_rd_req           (fe_axi_rd_req),
    .axi_fe_beat_valid       (axi_fe_beat_valid),
    .fe_axi_beat_ready       (fe_axi_beat_ready),
    .fe_axi_wr_valid         (fe_axi_wr_valid),
    .axi_fe_wr_ready         (axi_fe_wr_ready),
    .fe_axi_wr               (fe_axi_wr),
    .axi_fe_b_valid          (axi_fe_b_valid),
    .axi_fe_busy             (axi_fe_busy),
    .axi_fe_err              (axi_fe_err),
    .fe_walker_dispatch_valid(fe_walker_dispatch_valid),
    .walker_fe_dispatch_ready(walker_fe_dispatch_ready),
    .fe_walker_dispatch_job  (fe_walker_dispatch_job),
    .walker_fe_done_valid    (walker_fe_done_valid),
    .walker_fe_done          (walker_fe_done),
    .output_fe_done_valid    (output_fe_done_valid),
    .output_fe_done          (output_fe_done),
    .fe_top_clock_enable     (fe_top_clock_enable),
    .take                    (take),
    .take_runs               (take_desc.status == STATUS_OK),
    .take_index              (take_desc.index),
    .record_issue            (record_issue),
    .job_alloc               (job_alloc),
    .job_write               (job_write),
    .jobs_count              (jobs_count),
    .held_count              (held_count),
    .desc_inflight           (desc_inflight),
    .check_count             (check_count),
    .desc_used               (desc_used),
    .job_runs                (job_runs),
    .write_err_info          (write_err_info),
    .err_capture             (err_capture)
);
