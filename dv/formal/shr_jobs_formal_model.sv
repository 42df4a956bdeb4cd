// Job-table model shared by the front ends' formal harnesses: tags, take order and record order.
module shr_jobs_formal_model #(
    parameter int unsigned JOBS          = 4,
    parameter int unsigned TAG_W         = 2,
    parameter int unsigned COUNT_W       = 3,
    parameter int unsigned INDEX_BITS    = TAG_W + 2,
    parameter bit          FREE_AT_ISSUE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic started,
    input logic take,
    input logic [TAG_W-1:0] job_alloc,
    input logic take_done,  // a job that is done at its take
    input logic [JOBS-1:0] done_set,  // entries reported done
    input logic record_issue,
    input logic [TAG_W-1:0] job_write,
    input logic answer,
    input logic [TAG_W-1:0] job_retire,
    input logic [COUNT_W-1:0] jobs_count,
    input logic [COUNT_W-1:0] jobs_unwritten,
    input logic [JOBS-1:0] job_done,
    output logic [JOBS-1:0] entry_taken,
    output logic [JOBS-1:0] entry_done,
    output logic [JOBS-1:0][INDEX_BITS-1:0] entry_index,
    output logic [JOBS-1:0][COUNT_W-1:0] entry_offset,  // behind the oldest held tag
    output logic [INDEX_BITS-1:0] take_count,
    output logic [INDEX_BITS-1:0] issue_count,
    output logic [INDEX_BITS-1:0] answer_count,
    output logic [INDEX_BITS-1:0] held_base  // take number of the oldest held tag
);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_TAKEN,
    ENTRY_ISSUED
  } entry_e;

`ifdef FORMAL
  // ENTRY MODEL
  // Every take is numbered, and records must be issued and answered in that order. A tag
  // is free again at its record's issue or at its answer.
  entry_e [JOBS-1:0] entry_state;
  logic [TAG_W-1:0] answer_job;
  logic [TAG_W-1:0] held_pointer;
  logic [INDEX_BITS-1:0] issued_held;  // records issued whose tags are still held

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state  <= {JOBS{ENTRY_FREE}};
      entry_done   <= '0;
      take_count   <= '0;
      issue_count  <= '0;
      answer_count <= '0;
    end else begin
      if (take) begin
        entry_state[job_alloc] <= ENTRY_TAKEN;
        entry_done[job_alloc] <= take_done;
        entry_index[job_alloc] <= take_count;
        take_count <= take_count + 1'b1;
      end
      for (int entry = 0; entry < JOBS; entry++) begin
        if (done_set[entry]) entry_done[entry] <= 1'b1;
      end
      if (record_issue) begin
        entry_state[job_write] <= FREE_AT_ISSUE ? ENTRY_FREE : ENTRY_ISSUED;
        issue_count <= issue_count + 1'b1;
      end
      if (answer) begin
        if (!FREE_AT_ISSUE) entry_state[answer_job] <= ENTRY_FREE;
        answer_count <= answer_count + 1'b1;
      end
    end
  end

  // The oldest issued record is answered first.
  always_comb begin
    answer_job = '0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (entry_state[entry] == ENTRY_ISSUED && entry_index[entry] == answer_count) begin
        answer_job = TAG_W'(entry);
      end
    end
  end

  always_comb begin
    held_pointer = FREE_AT_ISSUE ? job_write : job_retire;
    held_base = FREE_AT_ISSUE ? issue_count : answer_count;
    issued_held = INDEX_BITS'(issue_count - held_base);
    for (int entry = 0; entry < JOBS; entry++) begin
      entry_taken[entry]  = entry_state[entry] == ENTRY_TAKEN;
      entry_offset[entry] = COUNT_W'(TAG_W'(TAG_W'(entry) - held_pointer));
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // a tag is taken only when free
      if (take) assert (entry_state[job_alloc] == ENTRY_FREE);

      // records are issued in take order, each once, only for finished jobs
      if (record_issue) begin
        assert (entry_state[job_write] == ENTRY_TAKEN);
        assert (entry_done[job_write]);
        assert (entry_index[job_write] == issue_count);
      end

      // a B response answers the oldest record issued
      if (answer) assert (issue_count != answer_count);
      if (answer && !FREE_AT_ISSUE) assert (entry_state[answer_job] == ENTRY_ISSUED);

      // the pointers and counts of the table agree with the model
      assert (job_alloc == take_count[TAG_W-1:0]);
      assert (job_write == issue_count[TAG_W-1:0]);
      assert (job_retire == answer_count[TAG_W-1:0]);
      assert (jobs_count == COUNT_W'(take_count - held_base));
      assert (jobs_unwritten == COUNT_W'(take_count - issue_count));
      assert (jobs_count <= COUNT_W'(JOBS));
      assert (INDEX_BITS'(take_count - held_base) <= INDEX_BITS'(JOBS));
      assert (INDEX_BITS'(issue_count - held_base) <= INDEX_BITS'(take_count - held_base));
      assert (INDEX_BITS'(issue_count - answer_count) <= INDEX_BITS'(take_count - answer_count));

      // held tags sit in take order behind the oldest, issued records first
      for (int entry = 0; entry < JOBS; entry++) begin
        if (entry_offset[entry] < COUNT_W'(issued_held)) begin
          assert (entry_state[entry] == ENTRY_ISSUED);
        end else if (entry_offset[entry] < jobs_count) begin
          assert (entry_state[entry] == ENTRY_TAKEN);
        end else begin
          assert (entry_state[entry] == ENTRY_FREE);
        end
        if (entry_offset[entry] < jobs_count) begin
          assert (entry_index[entry] == held_base + INDEX_BITS'(entry_offset[entry]));
          assert (job_done[entry] == entry_done[entry]);
        end
      end
    end
  end
`endif

endmodule
