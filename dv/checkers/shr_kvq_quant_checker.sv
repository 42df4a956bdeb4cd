// Assertions on the quantizer's handshakes, ring order, drain reads, credits and operand loads.
module shr_kvq_quant_checker
  import shr_kvq_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH     = 12,
    parameter  int unsigned HEADER_DEPTH   = 4,
    localparam int unsigned BEAT_COUNT_W   = $clog2(BEAT_DEPTH + 1),
    localparam int unsigned HEADER_COUNT_W = $clog2(HEADER_DEPTH + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               buffer_quant_half_valid,
    input logic                               quant_buffer_half_ready,
    input half_ready_t                        buffer_quant_half,
    input logic                               quant_buffer_read_valid,
    input slot_t                              quant_buffer_read_slot,
    input word_t                              quant_buffer_read_word,
    input logic                               buffer_quant_read_valid,
    input logic                               quant_reader_free,
    input logic                               quant_writer_header_valid,
    input logic                               writer_quant_header_ready,
    input write_header_t                      quant_writer_header,
    input logic                               quant_writer_beat_valid,
    input logic                               writer_quant_beat_ready,
    input data_t                              quant_writer_beat,
    input logic                               quant_fe_idle,
    // internal state
    input logic                               operand_load_s1,
    input logic                               word_valid_s1,
    input logic                               arrive_valid,
    input logic                               arrive_word,
    input logic                               arrive_marker,
    input logic                               next_valid,
    input logic                               drain_active,
    input logic                               drain_load,
    input logic                               issue_word,
    input logic                               issue_single,
    input logic                               header_push,
    input logic                               header_push_ready,
    input logic                               trailer_start_s3,
    input logic                               trailer_active,
    input logic          [  BEAT_COUNT_W-1:0] beat_credit_used,
    input logic          [HEADER_COUNT_W-1:0] header_credit_used,
    input logic          [  BEAT_COUNT_W-1:0] beat_count,
    input logic          [HEADER_COUNT_W-1:0] header_count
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
      assert (!quant_buffer_half_ready && !quant_buffer_read_valid && !quant_reader_free &&
              !quant_writer_header_valid && !quant_writer_beat_valid)
      else $error("quantizer handshake output during reset");
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // RING ORDER
  // Halves are taken and freed in slot order, and a slot's words are read 0 to 63 in turn.
  // End markers hold no slot and leave as end headers in the order they were taken.
  localparam int unsigned MARKER_MODEL = 4 * JOBS;

  logic take;
  logic half_take;
  logic marker_take;
  logic end_header_pop;
  slot_t take_slot_expected;
  slot_t read_slot_last;
  word_t read_word_last;
  logic read_seen;
  int halves_taken;
  int slots_freed;
  int markers_taken;
  int ends_sent;
  job_t marker_job[MARKER_MODEL];

  assign take = buffer_quant_half_valid && quant_buffer_half_ready;
  assign marker_take = take && buffer_quant_half.entry.kind == HALF_END;
  assign half_take = take && !marker_take;
  assign end_header_pop = quant_writer_header_valid && writer_quant_header_ready &&
      quant_writer_header.kind == WHDR_END;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_slot_expected <= '0;
      read_seen <= 1'b0;
      read_slot_last <= '0;
      read_word_last <= '0;
      halves_taken <= 0;
      slots_freed <= 0;
      markers_taken <= 0;
      ends_sent <= 0;
    end else begin
      if (half_take) begin
        take_slot_expected <= buffer_quant_half.slot + 1'b1;
        halves_taken <= halves_taken + 1;
      end
      if (quant_buffer_read_valid) begin
        read_seen <= 1'b1;
        read_slot_last <= quant_buffer_read_slot;
        read_word_last <= quant_buffer_read_word;
      end
      if (quant_reader_free) slots_freed <= slots_freed + 1;
      if (marker_take) begin
        marker_job[markers_taken%MARKER_MODEL] <= buffer_quant_half.entry.job;
        markers_taken <= markers_taken + 1;
      end
      if (end_header_pop) ends_sent <= ends_sent + 1;
    end
  end

  halves_in_ring_order :
  assert property (half_take |-> buffer_quant_half.slot == take_slot_expected);

  words_in_order :
  assert property (quant_buffer_read_valid && read_seen && read_word_last != '1 |->
      quant_buffer_read_slot == read_slot_last && quant_buffer_read_word == read_word_last + 1'b1);

  half_starts_at_word_zero :
  assert property (quant_buffer_read_valid && (!read_seen || read_word_last == '1) |->
      quant_buffer_read_word == '0);

  frees_follow_takes :
  assert property (slots_freed <= halves_taken);

  at_most_eight_slots_held :
  assert property (halves_taken - slots_freed <= HALF_SLOTS);

  marker_frees_no_slot :
  assert property (arrive_marker |=> !quant_reader_free);

  ends_follow_markers :
  assert property (end_header_pop |-> ends_sent < markers_taken &&
      quant_writer_header.job == marker_job[ends_sent%MARKER_MODEL]);

  // HANDSHAKES
  half_stable :
  assert property (buffer_quant_half_valid && !quant_buffer_half_ready |=>
      buffer_quant_half_valid && $stable(
      buffer_quant_half
  ));

  header_stable :
  assert property (quant_writer_header_valid && !writer_quant_header_ready |=>
      quant_writer_header_valid && $stable(
      quant_writer_header
  ));

  beat_stable :
  assert property (quant_writer_beat_valid && !writer_quant_beat_ready |=>
      quant_writer_beat_valid && $stable(
      quant_writer_beat
  ));

  read_data_on_time :
  assert property (buffer_quant_read_valid == arrive_word);

  // OPERAND LOADS
  operand_load_only_with_word :
  assert property (operand_load_s1 |-> arrive_word && arrive_valid);

  word_valid_follows_load :
  assert property (word_valid_s1 == $past(operand_load_s1));

  // SEQUENCER
  one_item_a_cycle :
  assert property (!(issue_word && issue_single));

  drain_load_from_next :
  assert property (drain_load |-> next_valid);

  single_only_between_drains :
  assert property (issue_single |-> !drain_active);

  // CREDITS AND QUEUES
  beat_credit_bound :
  assert property (beat_credit_used <= BEAT_COUNT_W'(BEAT_DEPTH));

  header_credit_bound :
  assert property (header_credit_used <= HEADER_COUNT_W'(HEADER_DEPTH));

  beats_within_credit :
  assert property (beat_count <= beat_credit_used);

  headers_within_credit :
  assert property (header_count <= header_credit_used);

  header_push_has_room :
  assert property (header_push |-> header_push_ready);

  trailer_not_overlapped :
  assert property (trailer_start_s3 |-> !trailer_active);

  // IDLE
  idle_holds_nothing :
  assert property (quant_fe_idle |-> !quant_buffer_read_valid && !quant_writer_header_valid &&
      !quant_writer_beat_valid && !next_valid && !drain_active);

  // COVER
  trailer_seen :
  cover property (trailer_start_s3);

  credit_stall_seen :
  cover property (drain_active && !issue_word);

  // DRAIN WINDOW
  // Half i sits in slot i mod 8, so every drain read names a half taken and not yet released.
  drain_of_held_slot :
  assert property (quant_buffer_read_valid |-> halves_taken > slots_freed &&
      int'(slot_t'(quant_buffer_read_slot - slot_t'(slots_freed))) < halves_taken - slots_freed);

endmodule

bind shr_kvq_quant shr_kvq_quant_checker #(
    .BEAT_DEPTH  (BEAT_DEPTH),
    .HEADER_DEPTH(HEADER_DEPTH)
) u_quant_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .buffer_quant_half_valid  (buffer_quant_half_valid),
    .quant_buffer_half_ready  (quant_buffer_half_ready),
    .buffer_quant_half        (buffer_quant_half),
    .quant_buffer_read_valid  (quant_buffer_read_valid),
    .quant_buffer_read_slot   (quant_buffer_read_slot),
    .quant_buffer_read_word   (quant_buffer_read_word),
    .buffer_quant_read_valid  (buffer_quant_read_valid),
    .quant_reader_free        (quant_reader_free),
    .quant_writer_header_valid(quant_writer_header_valid),
    .writer_quant_header_ready(writer_quant_header_ready),
    .quant_writer_header      (quant_writer_header),
    .quant_writer_beat_valid  (quant_writer_beat_valid),
    .writer_quant_beat_ready  (writer_quant_beat_ready),
    .quant_writer_beat        (quant_writer_beat),
    .quant_fe_idle            (quant_fe_idle),
    .operand_load_s1          (operand_load_s1),
    .word_valid_s1            (word_valid_s1),
    .arrive_valid             (arrive_valid),
    .arrive_word              (arrive_word),
    .arrive_marker            (arrive_valid && arrive_item.kind == ITEM_END),
    .next_valid               (next_valid),
    .drain_active             (drain_active),
    .drain_load               (drain_load),
    .issue_word               (issue_word),
    .issue_single             (issue_single),
    .header_push              (header_push),
    .header_push_ready        (header_push_ready),
    .trailer_start_s3         (trailer_start_s3),
    .trailer_active           (trailer_active),
    .beat_credit_used         (beat_credit_used),
    .header_credit_used       (header_credit_used),
    .beat_count               (beat_count),
    .header_count             (header_count)
);
