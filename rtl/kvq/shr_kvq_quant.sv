// Quantizer: drains complete halves in ring order, converts them to FP8 and builds the write stream.
module shr_kvq_quant
  import shr_kvq_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH   = 12,
    parameter int unsigned HEADER_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // HALVES FROM THE PAGE BUFFER
    input  logic        buffer_quant_half_valid,
    output logic        quant_buffer_half_ready,
    input  half_ready_t buffer_quant_half,

    // DRAIN READS
    output logic  quant_buffer_read_valid,
    output slot_t quant_buffer_read_slot,
    output word_t quant_buffer_read_word,
    input  logic  buffer_quant_read_valid,
    input  data_t buffer_quant_read_data,

    // SLOT RELEASE
    output logic quant_reader_free,

    // WRITE STREAM
    output logic          quant_writer_header_valid,
    input  logic          writer_quant_header_ready,
    output write_header_t quant_writer_header,
    output logic          quant_writer_beat_valid,
    input  logic          writer_quant_beat_ready,
    output data_t         quant_writer_beat,

    output logic quant_fe_idle
);

  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned HEADER_COUNT_W = $clog2(HEADER_DEPTH + 1);
  localparam int unsigned BEAT_POINTER_W = $clog2(BEAT_DEPTH);
  localparam word_t LAST_WORD = WORD_W'(HALF_WORDS - 1);
  localparam int unsigned TRAILER_INDEX_W = 3;
  localparam logic [TRAILER_INDEX_W-1:0] TRAILER_LAST = TRAILER_INDEX_W'(TRAILER_BEATS - 1);

  typedef enum logic [1:0] {
    ITEM_WORD = 2'd0,  // one drain read
    ITEM_FREE = 2'd1,  // a half that is not written
    ITEM_END  = 2'd2   // end marker of a job
  } item_kind_e;

  typedef struct packed {
    item_kind_e kind;
    word_t word;
    logic masked;
    logic [7:0] scale_exp;
    logic signed [9:0] lane_offset;
    tokens_t tokens;
    format_e format;
    write_header_t header;
  } item_t;

  typedef struct packed {
    half_ready_t half;
    logic [7:0] scale_exp;
    logic signed [9:0] lane_offset;
  } next_half_t;

  // HALF INTAKE
  // One half waits here while the one before it drains, so the ring head moves without a gap.
  logic take_half;
  logic next_valid;
  logic next_valid_next;
  logic next_pop;
  next_half_t next_half;
  logic [7:0] intake_scale_exp;
  logic signed [9:0] intake_lane_offset;

  assign take_half = buffer_quant_half_valid && quant_buffer_half_ready;
  assign next_valid_next = take_half || (next_valid && !next_pop);

  shr_kvq_quant_scale u_scale (
      .max_magnitude(buffer_quant_half.max_magnitude),
      .format       (buffer_quant_half.entry.format),
      .scale_exp    (intake_scale_exp),
      .lane_offset  (intake_lane_offset)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      quant_buffer_half_ready <= 1'b0;
    end else begin
      next_valid <= next_valid_next;
      quant_buffer_half_ready <= !next_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (take_half) begin
      next_half <= '{
          half: buffer_quant_half,
          scale_exp: intake_scale_exp,
          lane_offset: intake_lane_offset
      };
    end
  end

  // JOB STATE
  // The first failed half, or an end marker with a status, fixes the job's read status.
  logic job_failed;
  status_t job_status;
  page_t job_fail_page;
  page_t job_pages_seen;
  logic next_is_end;
  logic next_drains;
  logic next_fails;
  slot_entry_t next_entry;

  assign next_entry  = next_half.half.entry;
  assign next_is_end = next_entry.kind == HALF_END;
  assign next_drains = !next_is_end && !job_failed && !next_half.half.error;
  assign next_fails  = !next_is_end && !job_failed && next_half.half.error;

  // CREDITS
  // Every beat and header is counted from the read that makes it until the writer takes it,
  // so the pipeline behind the reads never stalls.
  logic [BEAT_COUNT_W-1:0] beat_credit_used;
  logic [HEADER_COUNT_W-1:0] header_credit_used;
  logic [BEAT_COUNT_W-1:0] beat_need;
  logic [HEADER_COUNT_W-1:0] header_need;
  logic beat_pop;
  logic header_pop;

  assign beat_pop   = quant_writer_beat_valid && writer_quant_beat_ready;
  assign header_pop = quant_writer_header_valid && writer_quant_header_ready;

  // DRAIN SEQUENCER
  logic drain_active;
  word_t drain_word;
  slot_t drain_slot;
  logic [7:0] drain_scale_exp;
  logic signed [9:0] drain_lane_offset;
  tokens_t drain_tokens;
  format_e drain_format;
  write_header_t drain_header;
  logic drain_value;
  logic drain_last_word;
  logic issue_word;
  logic issue_single;
  logic end_room;
  item_t issue_item;
  logic drain_load;

  assign drain_value = drain_header.kind == WHDR_VALUE;
  assign drain_last_word = drain_word == LAST_WORD;

  always_comb begin
    beat_need   = '0;
    header_need = '0;
    if (drain_word[0]) beat_need = BEAT_COUNT_W'(1);
    if (drain_last_word && drain_value) beat_need = BEAT_COUNT_W'(1 + TRAILER_BEATS);
    if (drain_word == '0) header_need = HEADER_COUNT_W'(1);
    if (drain_last_word && drain_value) header_need = HEADER_COUNT_W'(1);
  end

  assign issue_word = drain_active &&
      ({1'b0, beat_credit_used} + {1'b0, beat_need}) <= (BEAT_COUNT_W + 1)'(BEAT_DEPTH) &&
      ({1'b0, header_credit_used} + {1'b0, header_need}) <= (HEADER_COUNT_W + 1)'(HEADER_DEPTH);

  // A half that is not written and an end marker each take one item slot.
  assign end_room = header_credit_used < HEADER_COUNT_W'(HEADER_DEPTH);
  assign issue_single = next_valid && !drain_active && !next_drains && (!next_is_end || end_room);
  assign drain_load = next_valid && next_drains && (!drain_active || (issue_word && drain_last_word));
  assign next_pop = issue_single || drain_load;

  always_comb begin
    issue_item = '{
        kind: ITEM_WORD,
        word: drain_word,
        masked: 5'(drain_word[WORD_W-1:2]) >= drain_tokens,
        scale_exp: drain_scale_exp,
        lane_offset: drain_lane_offset,
        tokens: drain_tokens,
        format: drain_format,
        header: drain_header
    };
    if (!drain_active) begin
      issue_item.kind = next_is_end ? ITEM_END : ITEM_FREE;
      issue_item.format = next_entry.format;
      issue_item.header = '{
          kind: WHDR_END,
          job: next_entry.job,
          page:
          job_failed
          ?
          job_fail_page
          :
          next_entry.status
          !=
          STATUS_OK
          ?
          next_entry.page
          :
          job_pages_seen,
          last_page: 1'b0,
          dst_frame: next_entry.dst_frame,
          nonfinite: 1'b0,
          status: job_failed ? job_status : next_entry.status
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_word <= '0;
      job_failed <= 1'b0;
      job_status <= STATUS_OK;
      job_fail_page <= '0;
      job_pages_seen <= '0;
    end else begin
      if (drain_load) begin
        drain_active <= 1'b1;
        drain_word   <= '0;
      end else if (issue_word) begin
        drain_word <= drain_word + 1'b1;
        if (drain_last_word) drain_active <= 1'b0;
      end

      if (next_pop && next_is_end) begin
        job_failed <= 1'b0;
        job_status <= STATUS_OK;
        job_pages_seen <= '0;
      end else if (next_pop && next_fails) begin
        job_failed <= 1'b1;
        job_status <= next_half.half.status;
        job_fail_page <= next_entry.page;
      end else if (next_pop && next_drains) begin
        job_pages_seen <= next_entry.page + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_load) begin
      drain_slot <= next_half.half.slot;
      drain_scale_exp <= next_half.scale_exp;
      drain_lane_offset <= next_half.lane_offset;
      drain_tokens <= next_entry.tokens;
      drain_format <= next_entry.format;
      drain_header <= '{
          kind: next_entry.kind == HALF_KEY ? WHDR_KEY : WHDR_VALUE,
          job: next_entry.job,
          page: next_entry.page,
          last_page: next_entry.last_page,
          dst_frame: next_entry.dst_frame,
          nonfinite: 1'b0,
          status: STATUS_OK
      };
    end
  end

  // STAGE 0: DRAIN READ
  logic  item_valid_s0;
  item_t item_s0;
  logic  item_push;

  assign item_push = issue_word || issue_single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s0 <= 1'b0;
      quant_buffer_read_valid <= 1'b0;
    end else begin
      item_valid_s0 <= item_push;
      quant_buffer_read_valid <= issue_word;
    end
  end

  always_ff @(posedge clk) begin
    if (item_push) item_s0 <= issue_item;
    if (issue_word) begin
      quant_buffer_read_slot <= drain_slot;
      quant_buffer_read_word <= drain_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_credit_used   <= '0;
      header_credit_used <= '0;
    end else begin
      beat_credit_used <= beat_credit_used + (issue_word ? beat_need : '0) - BEAT_COUNT_W'(beat_pop);
      header_credit_used <= header_credit_used + (issue_word ? header_need : '0) +
          HEADER_COUNT_W'(issue_single && next_is_end) - HEADER_COUNT_W'(header_pop);
    end
  end

  // READ LATENCY
  logic  arrive_valid;
  item_t arrive_item;
  logic  arrive_busy;

  shr_delay_line #(
      .WIDTH ($bits(item_t)),
      .STAGES(BUFFER_READ_LATENCY)
  ) u_read_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid_s0),
      .in_data  (item_s0),
      .out_valid(arrive_valid),
      .out_data (arrive_item),
      .busy     (arrive_busy)
  );

  // STAGE 1: LANE OPERANDS
  logic operand_load_s1;
  logic word_valid_s1;
  logic item_valid_s1;
  item_t item_s1;
  logic [LANES-1:0][15:0] operand_s1;
  logic slot_done;
  logic arrive_word;

  // The sideband of a drain read arrives with its data. An end marker holds no slot, so it
  // frees none.
  assign arrive_word = arrive_valid && arrive_item.kind == ITEM_WORD;
  assign operand_load_s1 = buffer_quant_read_valid;
  assign slot_done = arrive_valid && (arrive_item.kind == ITEM_FREE ||
      (arrive_word && arrive_item.word == LAST_WORD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s1 <= 1'b0;
      word_valid_s1 <= 1'b0;
      quant_reader_free <= 1'b0;
    end else begin
      item_valid_s1 <= arrive_valid;
      word_valid_s1 <= operand_load_s1;
      quant_reader_free <= slot_done;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_valid) item_s1 <= arrive_item;
    if (operand_load_s1) operand_s1 <= buffer_quant_read_data;
  end

  // STAGES 2 AND 3: CONVERSION LANES
  logic item_valid_s2;
  logic word_valid_s2;
  item_t item_s2;
  logic item_valid_s3;
  logic word_valid_s3;
  item_t item_s3;
  logic [LANES-1:0] nonfinite_s2;
  logic [LANES-1:0][7:0] code_s3;
  logic [LANES-1:0] nan_s3;
  logic nonfinite_s3;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    shr_kvq_quant_lane u_lane (
        .clk           (clk),
        .operand_s1    (operand_s1[lane]),
        .lane_offset_s1(item_s1.lane_offset),
        .format_s1     (item_s1.format),
        .masked_s1     (item_s1.masked),
        .word_valid_s1 (word_valid_s1),
        .word_valid_s2 (word_valid_s2),
        .nonfinite_s2  (nonfinite_s2[lane]),
        .code_s3       (code_s3[lane]),
        .nan_s3        (nan_s3[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s2 <= 1'b0;
      word_valid_s2 <= 1'b0;
      item_valid_s3 <= 1'b0;
      word_valid_s3 <= 1'b0;
    end else begin
      item_valid_s2 <= item_valid_s1;
      word_valid_s2 <= word_valid_s1;
      item_valid_s3 <= item_valid_s2;
      word_valid_s3 <= word_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s1) item_s2 <= item_s1;
    if (item_valid_s2) item_s3 <= item_s2;
    if (word_valid_s2) nonfinite_s3 <= |nonfinite_s2;
  end

  // STAGE 3: PACKING, SUMMARY AND HEADERS
  logic key_word_s3;
  logic value_word_s3;
  logic odd_word_s3;
  logic trailer_start_s3;
  logic page_nonfinite;
  logic [LANES-1:0][7:0] even_codes;
  logic [7:0] key_scale_exp;
  logic header_push;
  write_header_t header_push_data;
  logic [LANES-1:0] summary_include;

  assign key_word_s3 = word_valid_s3 && item_s3.header.kind == WHDR_KEY;
  assign value_word_s3 = word_valid_s3 && item_s3.header.kind == WHDR_VALUE;
  assign odd_word_s3 = word_valid_s3 && item_s3.word[0];
  assign trailer_start_s3 = value_word_s3 && item_s3.word == LAST_WORD;
  assign summary_include = item_s3.masked ? '0 : ~nan_s3;

  always_ff @(posedge clk) begin
    if (word_valid_s3 && !item_s3.word[0]) even_codes <= code_s3;
    if (key_word_s3 && item_s3.word == '0) key_scale_exp <= item_s3.scale_exp;
    if (word_valid_s3) begin
      page_nonfinite <= (key_word_s3 && item_s3.word == '0 ? 1'b0 : page_nonfinite) || nonfinite_s3;
    end
  end

  always_comb begin
    header_push = 1'b0;
    header_push_data = item_s3.header;
    if (word_valid_s3 && item_s3.word == '0) header_push = 1'b1;
    if (item_valid_s3 && item_s3.kind == ITEM_END) header_push = 1'b1;
    if (trailer_start_s3) begin
      header_push = 1'b1;
      header_push_data.kind = WHDR_TRAILER;
      header_push_data.nonfinite = page_nonfinite || nonfinite_s3;
    end
  end

  // TRAILER
  // The five trailer slots are left empty behind V's last beat and filled over the next five
  // cycles. Beat j reads summary group j before the next key half's word j can reach it.
  logic trailer_active;
  logic [TRAILER_INDEX_W-1:0] trailer_index;
  logic [7:0] trailer_key_exp;
  logic [7:0] trailer_value_exp;
  tokens_t trailer_tokens;
  format_e trailer_format;
  data_t trailer_summary_beat;
  data_t trailer_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_active <= 1'b0;
      trailer_index  <= '0;
    end else begin
      if (trailer_start_s3) begin
        trailer_active <= 1'b1;
        trailer_index  <= '0;
      end else if (trailer_active) begin
        trailer_index <= trailer_index + 1'b1;
        if (trailer_index == TRAILER_LAST) trailer_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trailer_start_s3) begin
      trailer_key_exp <= key_scale_exp;
      trailer_value_exp <= item_s3.scale_exp;
      trailer_tokens <= item_s3.tokens;
      trailer_format <= item_s3.format;
    end
  end

  shr_kvq_quant_summary u_summary (
      .clk        (clk),
      .update     (key_word_s3),
      .first_token(item_s3.word[WORD_W-1:2] == '0),
      .group      (item_s3.word[1:0]),
      .counted    (summary_include),
      .codes      (code_s3),
      .read_group (trailer_index[1:0]),
      .read_format(trailer_format),
      .read_beat  (trailer_summary_beat)
  );

  always_comb begin
    trailer_beat = '0;
    trailer_beat[31:0] = {1'b0, trailer_key_exp, 23'd0};
    trailer_beat[63:32] = {1'b0, trailer_value_exp, 23'd0};
    trailer_beat[71:64] = 8'(trailer_tokens);
    trailer_beat[79:72] = 8'(trailer_format);
    if (trailer_index != TRAILER_LAST) trailer_beat = trailer_summary_beat;
  end

  // WRITE QUEUES
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic header_push_ready;
  logic [HEADER_COUNT_W-1:0] header_count;

  shr_kvq_quant_beats #(
      .DEPTH(BEAT_DEPTH),
      .SKIP (TRAILER_BEATS)
  ) u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (odd_word_s3),
      .push_data  ({code_s3, even_codes}),
      .push_skip  (trailer_start_s3),
      .fill_valid (trailer_active),
      .fill_offset(BEAT_POINTER_W'(trailer_index)),
      .fill_data  (trailer_beat),
      .pop_valid  (quant_writer_beat_valid),
      .pop_ready  (writer_quant_beat_ready),
      .pop_data   (quant_writer_beat),
      .count      (beat_count)
  );

  shr_fifo #(
      .WIDTH($bits(write_header_t)),
      .DEPTH(HEADER_DEPTH)
  ) u_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(header_push),
      .push_ready(header_push_ready),
      .push_data (header_push_data),
      .pop_valid (quant_writer_header_valid),
      .pop_ready (writer_quant_header_ready),
      .pop_data  (quant_writer_header),
      .count     (header_count)
  );

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_fe_idle <= 1'b1;
    end else begin
      quant_fe_idle <= !next_valid && !drain_active && !item_valid_s0 && !arrive_busy &&
          !item_valid_s1 && !item_valid_s2 && !item_valid_s3 && !trailer_active &&
          !quant_reader_free && beat_credit_used == '0 && header_credit_used == '0 &&
          !buffer_quant_half_valid;
    end
  end

  // Fields the quantizer has no use for: source addresses and the slot's own copy of the queue counts.
  logic unused_quant_inputs;
  assign unused_quant_inputs = ^{
    next_entry.src_addr, header_push_ready, header_count, beat_count, item_s3.lane_offset
  };

endmodule
