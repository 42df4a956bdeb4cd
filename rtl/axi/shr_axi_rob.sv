// Reorder buffer: R beats into two banks through skid queues, drained in slot order by class.
module shr_axi_rob
  import shr_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4,
    parameter int unsigned SLOTS = ROB_SLOTS,
    parameter int unsigned DATA_BITS = DATA_W,  // bits of a beat kept in the banks
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned PTR_W = SLOT_BITS + 1,
    localparam int unsigned BANKS = 2,
    localparam int unsigned BANK_WORDS = SLOTS * BURST_MAX / BANKS,
    localparam int unsigned WORD_W = $clog2(BANK_WORDS),
    localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // R CHANNEL
    input  logic  [ID_W-1:0] m_axi_rid,
    input  data_t            m_axi_rdata,
    input  resp_t            m_axi_rresp,
    input  logic             m_axi_rvalid,
    output logic             m_axi_rready,

    // SLOT TABLES
    input  logic                    issue_rob_alloc_valid,
    input  logic    [SLOT_BITS-1:0] issue_rob_alloc_slot,
    input  logic    [    PTR_W-1:0] issue_rob_alloc_pointer,
    input  logic    [      LEN_W:0] issue_rob_alloc_beats,
    input  tag_t    [    SLOTS-1:0] issue_rob_tag,
    input  status_t [    SLOTS-1:0] issue_rob_status,
    input  len_t    [    SLOTS-1:0] issue_rob_len,
    input  logic    [    SLOTS-1:0] issue_rob_marker,
    input  logic    [    SLOTS-1:0] issue_rob_first_bank,
    input  addr_t   [    SLOTS-1:0] issue_rob_addr,
    output logic                    rob_issue_free,

    // DELIVERED STREAM
    output logic    axi_fe_beat_valid,
    input  logic    fe_axi_beat_ready,
    output stream_t axi_fe_beat,
    output logic    axi_walker_beat_valid,
    input  logic    walker_axi_beat_ready,
    output stream_t axi_walker_beat,
    output logic    axi_mul_beat_valid,
    input  logic    mul_axi_beat_ready,
    output stream_t axi_mul_beat,

    // ERRORS
    output logic   axi_walker_rd_error_valid,
    output job_t   axi_walker_rd_error_job,
    output logic   rob_error_valid,
    output resp_t  rob_error_resp,
    output job_t   rob_error_job,
    output class_e rob_error_class,
    output addr_t  rob_error_addr,
    output logic   axi_fe_read_beat
);

  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned LANE_FE = 0;
  localparam int unsigned LANE_WALKER = 1;
  localparam int unsigned LANE_MUL = 2;
  localparam int unsigned LANES = 3;
  localparam int unsigned REMAIN_W = LEN_W + 1;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    word_t word;
    logic [DATA_BITS-1:0] data;
  } skid_entry_t;

  typedef struct packed {
    logic slot_last;
    stream_t beat;
  } out_entry_t;

  // R INPUT STAGE
  logic r_accept;
  logic r_valid_s0;
  logic [SLOT_BITS-1:0] r_slot_s0;
  resp_t r_resp_s0;
  data_t r_data_s0;

  assign r_accept = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s0 <= 1'b0;
      axi_fe_read_beat <= 1'b0;
    end else begin
      r_valid_s0 <= r_accept;
      axi_fe_read_beat <= r_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      r_slot_s0 <= m_axi_rid[SLOT_BITS-1:0];
      r_resp_s0 <= m_axi_rresp;
      r_data_s0 <= m_axi_rdata;
    end
  end

  // ARRIVAL COUNT AND PLACEMENT
  logic [SLOTS-1:0][LEN_W-1:0] arrived;
  resp_t [SLOTS-1:0][BURST_MAX-1:0] beat_resp;
  logic [LEN_W-1:0] r_beat_s0;
  logic r_bank_s0;
  word_t r_word_s0;

  assign r_beat_s0 = arrived[r_slot_s0];
  assign r_bank_s0 = issue_rob_first_bank[r_slot_s0] ^ r_beat_s0[0];
  assign r_word_s0 = {r_slot_s0, r_beat_s0[LEN_W-1:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (issue_rob_alloc_valid && issue_rob_alloc_slot == SLOT_BITS'(slot)) arrived[slot] <= '0;
        else if (r_valid_s0 && r_slot_s0 == SLOT_BITS'(slot)) arrived[slot] <= arrived[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_s0) beat_resp[r_slot_s0][r_beat_s0] <= r_resp_s0;
  end

  // READ ERRORS
  job_t   r_job_s0;
  class_e r_class_s0;
  logic   r_error_s0;

  assign r_job_s0 = issue_rob_tag[r_slot_s0].job;
  assign r_class_s0 = issue_rob_tag[r_slot_s0].cls;
  assign r_error_s0 = r_valid_s0 && r_resp_s0[1];
  assign rob_error_valid = r_error_s0;
  assign rob_error_resp = r_resp_s0;
  assign rob_error_job = r_job_s0;
  assign rob_error_class = r_class_s0;
  assign rob_error_addr = issue_rob_addr[r_slot_s0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_walker_rd_error_valid <= 1'b0;
    end else begin
      axi_walker_rd_error_valid <= r_error_s0 && r_class_s0 != CLASS_DESC;
    end
  end

  always_ff @(posedge clk) begin
    if (r_error_s0) axi_walker_rd_error_job <= r_job_s0;
  end

  // SKID QUEUES AND BANKS
  logic [BANKS-1:0] skid_push;
  logic [BANKS-1:0] skid_valid;
  logic [BANKS-1:0] skid_write;
  skid_entry_t [BANKS-1:0] skid_head;
  logic [BANKS-1:0][SKID_COUNT_W-1:0] skid_count;
  logic [BANKS-1:0] bank_read;
  word_t drain_word;
  logic [BANKS-1:0][DATA_BITS-1:0] bank_rdata;
  logic [BANKS-1:0] skid_room;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign skid_push[bank]  = r_valid_s0 && r_bank_s0 == 1'(bank);

    // Reads have priority, so a skid head waits while the drain reads its bank.
    assign skid_write[bank] = skid_valid[bank] && !bank_read[bank];

    shr_axi_queue #(
        .WIDTH($bits(skid_entry_t)),
        .DEPTH(SKID_DEPTH),
        .LANES(1)
    ) u_skid (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(skid_push[bank]),
        .push_lane (1'b1),
        .push_data (skid_entry_t'{word: r_word_s0, data: r_data_s0[DATA_BITS-1:0]}),
        .pop_valid (skid_valid[bank]),
        .pop_ready (!bank_read[bank]),
        .pop_data  (skid_head[bank]),
        .count     (skid_count[bank])
    );

    shr_ram_1p #(
        .WORDS(BANK_WORDS),
        .WIDTH(DATA_BITS)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_read[bank] || skid_write[bank]),
        .we   (skid_write[bank]),
        .addr (bank_read[bank] ? drain_word : skid_head[bank].word),
        .wdata(skid_head[bank].data),
        .rdata(bank_rdata[bank])
    );

    // Room for the beat in s0, the beat taken now and the one rready may take next.
    assign skid_room[bank] = SKID_COUNT_W'(skid_count[bank] + SKID_COUNT_W'(skid_push[bank]) +
        SKID_COUNT_W'(r_accept)) < SKID_COUNT_W'(SKID_DEPTH);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_rready <= 1'b0;
    else m_axi_rready <= &skid_room;
  end

  // BEATS WRITTEN PER SLOT
  logic [SLOTS-1:0][REMAIN_W-1:0] remaining;
  logic [SLOTS-1:0] complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (issue_rob_alloc_valid && issue_rob_alloc_slot == SLOT_BITS'(slot)) begin
          remaining[slot] <= issue_rob_alloc_beats;
        end else begin
          remaining[slot] <= remaining[slot] -
              REMAIN_W'(skid_write[0] && skid_head[0].word[WORD_W-1:WORD_W-SLOT_BITS] == SLOT_BITS'(slot)) -
              REMAIN_W'(skid_write[1] && skid_head[1].word[WORD_W-1:WORD_W-SLOT_BITS] == SLOT_BITS'(slot));
        end
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_complete
    assign complete[slot] = remaining[slot] == '0;
  end

  // DRAIN ISSUE
  // A read is issued only when the output queue has room for it and the beat still in d1,
  // because bank data cannot wait.
  logic [PTR_W-1:0] drain_pointer;
  logic [LEN_W-1:0] drain_beat;
  logic [SLOT_BITS-1:0] drain_slot;
  logic drain_marker;
  logic drain_slot_last;
  logic drain_bank;
  logic drain_issue;
  logic [OUT_COUNT_W-1:0] out_count;
  logic d1_valid;
  tag_t drain_tag;
  resp_t drain_resp;
  logic drain_error;
  status_t drain_status;
  logic [LANES-1:0] drain_lane;

  assign drain_slot = drain_pointer[SLOT_BITS-1:0];
  assign drain_marker = issue_rob_marker[drain_slot];
  assign drain_tag = issue_rob_tag[drain_slot];
  assign drain_slot_last = drain_marker || drain_beat == issue_rob_len[drain_slot];
  assign drain_bank = issue_rob_first_bank[drain_slot] ^ drain_beat[0];
  assign drain_word = {drain_slot, drain_beat[LEN_W-1:1]};
  assign drain_issue = drain_pointer != issue_rob_alloc_pointer && complete[drain_slot] &&
      (out_count + OUT_COUNT_W'(d1_valid)) < OUT_COUNT_W'(OUT_DEPTH);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_read
    assign bank_read[bank] = drain_issue && !drain_marker && drain_bank == 1'(bank);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_pointer <= '0;
      drain_beat <= '0;
    end else if (drain_issue) begin
      if (drain_slot_last) begin
        drain_pointer <= drain_pointer + PTR_W'(1);
        drain_beat <= '0;
      end else begin
        drain_beat <= drain_beat + 1'b1;
      end
    end
  end

  // ROUTE BY CLASS
  always_comb begin
    drain_lane = '0;
    unique case (drain_tag.cls)
      CLASS_DESC: drain_lane[LANE_FE] = 1'b1;
      CLASS_BT_PASS1, CLASS_BT_PASS2, CLASS_BT_APPEND, CLASS_APPEND_KEY, CLASS_APPEND_SUMMARY,
          CLASS_END_APPEND:
      drain_lane[LANE_WALKER] = 1'b1;
      default: drain_lane[LANE_MUL] = 1'b1;
    endcase
  end

  // JOB ERROR STATUS
  // The first error beat of a job in delivery order is kept until the job's end marker.
  logic [JOBS-1:0] job_error_valid;
  status_t [JOBS-1:0] job_error_status;

  assign drain_resp  = beat_resp[drain_slot][drain_beat];
  assign drain_error = !drain_marker && drain_resp[1];

  always_comb begin
    drain_status = STATUS_OK;
    if (drain_marker) begin
      drain_status = job_error_valid[drain_tag.job] ? job_error_status[drain_tag.job] :
          issue_rob_status[drain_slot];
    end else if (drain_error) begin
      drain_status = read_status(drain_tag.cls, drain_resp);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_error_valid <= '0;
    end else if (drain_issue) begin
      if (drain_marker) begin
        job_error_valid[drain_tag.job] <= 1'b0;
      end else if (drain_error && drain_tag.cls != CLASS_DESC) begin
        job_error_valid[drain_tag.job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_issue && drain_error && drain_tag.cls != CLASS_DESC &&
        !job_error_valid[drain_tag.job]) begin
      job_error_status[drain_tag.job] <= drain_status;
    end
  end

  // BANK DATA STAGE
  logic d1_bank;
  logic d1_marker;
  logic [LANES-1:0] d1_lane;
  out_entry_t d1_entry;
  out_entry_t d1_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) d1_valid <= 1'b0;
    else d1_valid <= drain_issue;
  end

  always_ff @(posedge clk) begin
    if (drain_issue) begin
      d1_bank <= drain_bank;
      d1_marker <= drain_marker;
      d1_lane <= drain_lane;
      d1_entry.slot_last <= drain_slot_last;
      d1_entry.beat.tag <= drain_tag;
      d1_entry.beat.beat <= drain_marker ? '0 : drain_beat;
      d1_entry.beat.error <= drain_error;
      d1_entry.beat.status <= drain_status;
    end
  end

  always_comb begin
    d1_push = d1_entry;
    d1_push.beat.data = d1_marker ? '0 : DATA_W'(bank_rdata[d1_bank]);
  end

  // OUTPUT QUEUE
  logic [LANES-1:0] out_valid;
  logic [LANES-1:0] out_ready;
  out_entry_t out_head;

  assign out_ready[LANE_FE] = fe_axi_beat_ready;
  assign out_ready[LANE_WALKER] = walker_axi_beat_ready;
  assign out_ready[LANE_MUL] = mul_axi_beat_ready;

  shr_axi_queue #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH),
      .LANES(LANES)
  ) u_out_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(d1_valid),
      .push_lane (d1_lane),
      .push_data (d1_push),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign axi_fe_beat_valid = out_valid[LANE_FE];
  assign axi_walker_beat_valid = out_valid[LANE_WALKER];
  assign axi_mul_beat_valid = out_valid[LANE_MUL];
  assign axi_fe_beat = out_head.beat;
  assign axi_walker_beat = out_head.beat;
  assign axi_mul_beat = out_head.beat;

  // A slot is freed as its last beat is taken.
  assign rob_issue_free = |(out_valid & out_ready) && out_head.slot_last;

endmodule
