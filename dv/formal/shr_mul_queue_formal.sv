// Formal harness of the multiply array's output queue: free traffic and one tracked entry.
module shr_mul_queue_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_BITS = COUNT_BITS + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic [     WIDTH-1:0] push_data,
    input logic                  out_ready,
    input logic [INDEX_BITS-1:0] track_index
);

  logic             out_valid;
  logic [WIDTH-1:0] out_data;

  shr_mul_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data)
  );

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  logic [INDEX_BITS-1:0] track_index_q;
  always_ff @(posedge clk) if (!started) track_index_q <= track_index;
  always_comb if (started) assume (track_index == track_index_q);

  logic [INDEX_BITS-1:0] push_index;
  logic [INDEX_BITS-1:0] pop_index;
  logic                  track_held;
  logic [     WIDTH-1:0] track_data;
  logic                  push;
  logic                  pop;
  logic [COUNT_BITS-1:0] held;
  assign push = push_valid;
  assign pop  = out_valid && out_ready;
  assign held = COUNT_BITS'(push_index - pop_index);

  // Space is reserved by the caller, so a push never finds the queue full.
  always_comb if (push_valid) assume (held - COUNT_BITS'(pop) < COUNT_BITS'(DEPTH));


  // PUSH AND POP INDICES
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
  logic [INDEX_BITS-1:0] track_offset;
  assign track_offset = track_index - pop_index;

  always_comb begin
    if (started) begin
      assert (INDEX_BITS'(held) == INDEX_BITS'(push_index - pop_index));
      assert (held <= COUNT_BITS'(DEPTH));
      assert (out_valid == (held != '0));
      if (out_valid && pop_index == track_index) begin
        assert (track_held);
        assert (out_data == track_data);
      end

      // The count and the tracked entry's place in the shift register, for the induction.
      assert (u_queue.count_q == held);
      assert (track_held == (track_offset < INDEX_BITS'(held)));
      if (track_held) assert (u_queue.entry_q[track_offset] == track_data);
    end
  end
`endif

endmodule
