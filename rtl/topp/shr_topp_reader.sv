// Stream reader: pass sweeps of each job in 512-byte bursts, landing credits and the AR channel.
module shr_topp_reader
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AR CHANNEL
    output id_t         m_axi_arid,
    output addr_t       m_axi_araddr,
    output logic  [7:0] m_axi_arlen,
    output logic  [2:0] m_axi_arsize,
    output logic  [1:0] m_axi_arburst,
    output logic  [3:0] m_axi_arcache,
    output logic  [2:0] m_axi_arprot,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,

    // FRONT END
    input  logic      fe_reader_desc_valid,
    output logic      reader_fe_desc_ready,
    input  addr_t     fe_reader_desc_addr,
    input  logic      fe_reader_job_valid,
    output logic      reader_fe_job_ready,
    input  topp_job_t fe_reader_job,

    // STREAM BUFFER
    output logic        reader_buffer_entry_valid,
    output side_entry_t reader_buffer_entry,
    input  logic        buffer_reader_read_done,
    input  logic        buffer_reader_beat_free,
    input  logic        buffer_reader_entry_free,

    // CUTS AND SKIPS
    input logic lanes_stream_cut_valid,
    input job_t lanes_stream_cut_job,
    input logic hist_stream_cut_valid,
    input job_t hist_stream_cut_job,
    input logic select_stream_cut_valid,
    input job_t select_stream_cut_job,
    input logic hist_stream_skip_valid,
    input job_t hist_stream_skip_job,

    output logic reader_fe_idle
);

  // DESCRIPTOR READS
  // The front end limits the reads outstanding on ID 1. A request waits in one register for
  // the AR stage, and ready is low while that register is full.
  logic  desc_pending;
  logic  desc_pending_next;
  addr_t desc_addr;
  logic  desc_accept;
  logic  desc_taken;

  assign desc_accept = fe_reader_desc_valid && reader_fe_desc_ready;
  assign desc_pending_next = (desc_pending && !desc_taken) || desc_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pending <= 1'b0;
      reader_fe_desc_ready <= 1'b0;
    end else begin
      desc_pending <= desc_pending_next;
      reader_fe_desc_ready <= !desc_pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_accept) desc_addr <= fe_reader_desc_addr;
  end

  // CUTS AND SKIPS PER TAG
  // Set by the events and cleared when a job with the tag is taken. A tag is taken again only
  // after every event of its previous job, so the clear and a set never meet.
  logic [JOBS-1:0] cut;
  logic [JOBS-1:0] skipped;
  logic job_accept;

  assign job_accept = fe_reader_job_valid && reader_fe_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut <= '0;
      skipped <= '0;
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (job_accept && fe_reader_job.job == job_t'(job)) begin
          cut[job] <= 1'b0;
          skipped[job] <= 1'b0;
        end else begin
          if ((lanes_stream_cut_valid && lanes_stream_cut_job == job_t'(job)) ||
              (hist_stream_cut_valid && hist_stream_cut_job == job_t'(job)) ||
              (select_stream_cut_valid && select_stream_cut_job == job_t'(job)))
            cut[job] <= 1'b1;
          if (hist_stream_skip_valid && hist_stream_skip_job == job_t'(job)) skipped[job] <= 1'b1;
        end
      end
    end
  end

  // SWEEPS
  logic beat_room;
  logic entry_room;
  logic read_room;
  logic issue_valid;
  logic issue_marker;
  logic [BURST_LEN_W-1:0] issue_beats;
  addr_t issue_addr;
  side_entry_t issue_entry;
  logic issue_taken;
  logic sweep_idle;

  shr_topp_reader_sweep u_sweep (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_reader_job_valid(fe_reader_job_valid),
      .reader_fe_job_ready(reader_fe_job_ready),
      .fe_reader_job      (fe_reader_job),
      .cut                (cut),
      .skipped            (skipped),
      .beat_room          (beat_room),
      .entry_room         (entry_room),
      .read_room          (read_room),
      .issue_valid        (issue_valid),
      .issue_marker       (issue_marker),
      .issue_beats        (issue_beats),
      .issue_addr         (issue_addr),
      .issue_entry        (issue_entry),
      .issue_taken        (issue_taken),
      .idle               (sweep_idle)
  );

  // CREDITS
  logic credits_home;

  shr_topp_reader_credit u_credit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .burst_taken             (issue_taken && !issue_marker),
      .burst_beats             (issue_beats),
      .entry_taken             (issue_taken),
      .buffer_reader_beat_free (buffer_reader_beat_free),
      .buffer_reader_entry_free(buffer_reader_entry_free),
      .buffer_reader_read_done (buffer_reader_read_done),
      .beat_room               (beat_room),
      .entry_room              (entry_room),
      .read_room               (read_room),
      .home                    (credits_home)
  );

  // AR CHANNEL
  shr_topp_reader_ar u_ar (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .desc_req_valid           (desc_pending),
      .desc_req_addr            (desc_addr),
      .desc_req_taken           (desc_taken),
      .issue_valid              (issue_valid),
      .issue_marker             (issue_marker),
      .issue_addr               (issue_addr),
      .issue_entry              (issue_entry),
      .issue_taken              (issue_taken),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .reader_buffer_entry_valid(reader_buffer_entry_valid),
      .reader_buffer_entry      (reader_buffer_entry)
  );

  // IDLE
  // Idle also waits for every beat and entry credit to come home, so that no return pulse from
  // the buffer can fall on a stopped clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_fe_idle <= 1'b1;
    end else begin
      reader_fe_idle <= sweep_idle && credits_home && !desc_pending && !m_axi_arvalid &&
          !fe_reader_job_valid && !fe_reader_desc_valid;
    end
  end

endmodule
