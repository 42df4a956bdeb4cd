// Formal harness of the flop FIFO: free traffic and one tracked entry.
module shr_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_BITS = COUNT_BITS + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic [     WIDTH-1:0] push_data,
    input logic                  pop_ready,
    input logic [INDEX_BITS-1:0] track_index
);

  logic                  push_ready;
  logic                  pop_valid;
  logic [     WIDTH-1:0] pop_data;
  logic [COUNT_BITS-1:0] count;

  shr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // The tracked index is chosen once and held.
  logic [INDEX_BITS-1:0] track_index_q;
  always_ff @(posedge clk) if (!started) track_index_q <= track_index;
  always_comb if (started) assume (track_index == track_index_q);

  logic push;
  logic pop;
  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // PUSH AND POP INDICES
  logic [INDEX_BITS-1:0] push_index;
  logic [INDEX_BITS-1:0] pop_index;
  logic                  track_held;
  logic [     WIDTH-1:0] track_data;

  shr_queue_tracker #(
      .WIDTH     (WIDTH),
      .INDEX_BITS(INDEX_BITS)
  ) u_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_data  (push_data),
      .pop        (pop),
      .track_index(track_index),
      .push_index (push_index),
      .pop_index  (pop_index),
      .track_held (track_held),
      .track_data (track_data)
  );

  // PROPERTIES
  // push_ready rises on the first edge after reset.
  logic settled;
  logic [INDEX_BITS-1:0] track_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  assign track_offset = track_index - pop_index;

  always_comb begin
    if (started) begin
      assert (INDEX_BITS'(count) == INDEX_BITS'(push_index - pop_index));
      assert (count <= COUNT_BITS'(DEPTH));
      assert (pop_valid == (count != '0));
      assert (push_ready == (settled && count != COUNT_BITS'(DEPTH)));
      if (pop && pop_index == track_index) begin
        assert (track_held);
        assert (pop_data == track_data);
      end

      // The ring and the tracked entry's place in it, for the induction.
      assert (32'(u_fifo.read_pointer) < DEPTH);
      assert (32'(u_fifo.write_pointer) == (32'(u_fifo.read_pointer) + 32'(count)) % DEPTH);
      assert (track_held == (track_offset < INDEX_BITS'(count)));
      if (track_held) begin
        assert (u_fifo.entries[(32'(u_fifo.read_pointer)+32'(track_offset))%DEPTH] == track_data);
      end
    end
  end
`endif

endmodule
