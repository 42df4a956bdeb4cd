// Formal harness of the AXI engine's head-register queue: free traffic and one tracked entry.
module shr_axi_queue_formal #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned LANES = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_BITS = COUNT_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic [     LANES-1:0] push_lane,
    input logic [     WIDTH-1:0] push_data,
    input logic [     LANES-1:0] pop_ready,
    input logic [INDEX_BITS-1:0] track_index
);

  logic [  LANES-1:0] pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  shr_axi_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .LANES(LANES)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_lane (push_lane),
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

  logic [INDEX_BITS-1:0] track_index_q;
  always_ff @(posedge clk) if (!started) track_index_q <= track_index;
  always_comb if (started) assume (track_index == track_index_q);

  logic push;
  logic pop;
  assign push = push_valid;
  assign pop  = |(pop_valid & pop_ready);

  // The caller pushes one lane at a time and only into room it has reserved.
  always_comb begin
    if (push_valid) assume (push_lane != '0 && (push_lane & (push_lane - 1'b1)) == '0);
    if (push_valid) assume (count - COUNT_W'(pop) < COUNT_W'(DEPTH));
  end

  // PUSH AND POP INDICES
  logic [INDEX_BITS-1:0] push_index;
  logic [INDEX_BITS-1:0] pop_index;
  logic                  track_held;
  logic [     WIDTH-1:0] track_data;
  logic [     LANES-1:0] track_lane;

  shr_queue_tracker #(
      .WIDTH     (LANES + WIDTH),
      .INDEX_BITS(INDEX_BITS)
  ) u_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_data  ({push_lane, push_data}),
      .pop        (pop),
      .track_index(track_index),
      .push_index (push_index),
      .pop_index  (pop_index),
      .track_held (track_held),
      .track_data ({track_lane, track_data})
  );

  // PROPERTIES
  localparam int unsigned BUFFER = DEPTH - 1;
  localparam int unsigned PTR_W = BUFFER > 1 ? $clog2(BUFFER) : 1;

  logic [INDEX_BITS-1:0] track_offset;
  logic [       PTR_W:0] track_slot;

  assign track_offset = track_index - pop_index;
  assign track_slot   = (PTR_W + 1)'((32'(u_queue.buffer_read) + 32'(track_offset) - 1) % BUFFER);

  always_comb begin
    if (started) begin
      assert (INDEX_BITS'(count) == INDEX_BITS'(push_index - pop_index));
      assert (count <= COUNT_W'(DEPTH));
      assert ((pop_valid != '0) == (count != '0));
      assert ((pop_valid & (pop_valid - 1'b1)) == '0);
      if (pop_valid != '0 && pop_index == track_index) begin
        assert (track_held);
        assert (pop_data == track_data);
        assert (pop_valid == track_lane);
      end

      // The buffer ring and the tracked entry's place in it, for the induction.
      assert (u_queue.buffer_read < PTR_W'(BUFFER) && u_queue.buffer_write < PTR_W'(BUFFER));
      assert (32'(u_queue.buffer_write) ==
              (32'(u_queue.buffer_read) + 32'(u_queue.buffer_count)) % BUFFER);
      assert (u_queue.buffer_count == '0 || pop_valid != '0);
      for (int position = 0; position < BUFFER; position++) begin
        if (COUNT_W'(position) < u_queue.buffer_count) begin
          assert ($countones(u_queue.buffer[(32'(u_queue.buffer_read)+position)%BUFFER].lane) == 1);
        end
      end
      assert (track_held == (track_offset < INDEX_BITS'(count)));
      if (track_held && track_offset != '0) begin
        assert (u_queue.buffer[track_slot[PTR_W-1:0]].data == track_data);
        assert (u_queue.buffer[track_slot[PTR_W-1:0]].lane == track_lane);
      end
    end
  end
`endif

endmodule
