// Landing beats, side entries and logits reads reserved by the stream reader.
module shr_topp_reader_credit
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RESERVATIONS AT ISSUE
    input logic                   burst_taken,
    input logic [BURST_LEN_W-1:0] burst_beats,  // beats of the offered burst, from a flop
    input logic                   entry_taken,  // a burst or an end marker

    // RETURNS FROM THE BUFFER
    input logic buffer_reader_beat_free,
    input logic buffer_reader_entry_free,
    input logic buffer_reader_read_done,

    // ROOM FOR THE NEXT ISSUE
    output logic beat_room,
    output logic entry_room,
    output logic read_room,
    output logic home  // every credit returned
);

  localparam int unsigned READ_COUNT_W = $clog2(READS_MAX + 1);

  typedef logic [FIFO_COUNT_W-1:0] beat_count_t;
  typedef logic [SIDE_COUNT_W-1:0] entry_count_t;
  typedef logic [READ_COUNT_W-1:0] read_count_t;

  // COUNTS AFTER THIS CYCLE
  // Each count and room flag is formed from flops both with and without this cycle's issue,
  // and the issue picks one late, so arready drives a select here and no adder. A burst waits
  // for a whole burst's worth of free beats whatever its length, which keeps the beat compare
  // to a reduction of the upper bits.
  beat_count_t  beats_free;
  beat_count_t  beats_kept;
  beat_count_t  beats_spent;
  entry_count_t entries_free;
  entry_count_t entries_kept;
  entry_count_t entries_spent;
  read_count_t  reads_out;
  read_count_t  reads_kept;
  read_count_t  reads_spent;

  assign beats_kept = beats_free + beat_count_t'(buffer_reader_beat_free);
  assign beats_spent = beats_kept - beat_count_t'(burst_beats);
  assign entries_kept = entries_free + entry_count_t'(buffer_reader_entry_free);
  assign entries_spent = entries_kept - entry_count_t'(1);
  assign reads_kept = reads_out - read_count_t'(buffer_reader_read_done);
  assign reads_spent = reads_kept + read_count_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_free <= beat_count_t'(FIFO_BEATS);
      entries_free <= entry_count_t'(SIDE_ENTRIES);
      reads_out <= '0;
      beat_room <= 1'b1;
      entry_room <= 1'b1;
      read_room <= 1'b1;
    end else begin
      beats_free <= burst_taken ? beats_spent : beats_kept;
      entries_free <= entry_taken ? entries_spent : entries_kept;
      reads_out <= burst_taken ? reads_spent : reads_kept;
      beat_room <= burst_taken ? beats_spent >= beat_count_t'(BURST_BEATS) :
          beats_kept >= beat_count_t'(BURST_BEATS);
      entry_room <= entry_taken ? entries_spent != '0 : entries_kept != '0;
      read_room <= burst_taken ? reads_spent < read_count_t'(READS_MAX) :
          reads_kept < read_count_t'(READS_MAX);
    end
  end

  // No return can come while every credit is home, so the flops alone tell.
  assign home = beats_free == beat_count_t'(FIFO_BEATS) &&
      entries_free == entry_count_t'(SIDE_ENTRIES) && reads_out == '0;

endmodule
