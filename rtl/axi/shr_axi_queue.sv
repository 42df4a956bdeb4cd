// Flop queue whose head entry is a register, with one valid per output lane.
module shr_axi_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 3,  // head register included
    parameter int unsigned LANES = 1,
    localparam int unsigned BUFFER = DEPTH - 1,
    localparam int unsigned PTR_W = BUFFER > 1 ? $clog2(BUFFER) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  logic [  LANES-1:0] push_lane,   // one-hot
    input  logic [  WIDTH-1:0] push_data,
    output logic [  LANES-1:0] pop_valid,
    input  logic [  LANES-1:0] pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  typedef struct packed {
    logic [LANES-1:0] lane;
    logic [WIDTH-1:0] data;
  } entry_t;

  // STATE
  entry_t [BUFFER-1:0] buffer;
  entry_t buffer_head;
  logic [PTR_W-1:0] buffer_read;
  logic [PTR_W-1:0] buffer_write;
  logic [COUNT_W-1:0] buffer_count;
  logic [LANES-1:0] head_valid;
  logic [WIDTH-1:0] head_data;

  // HEAD AND BUFFER MOVES
  logic head_pop;
  logic head_free;
  logic head_from_buffer;
  logic head_from_push;
  logic buffer_push;

  assign head_pop = |(head_valid & pop_ready);
  assign head_free = !(|head_valid) || head_pop;
  assign head_from_buffer = head_free && buffer_count != '0;
  assign head_from_push = head_free && buffer_count == '0 && push_valid;
  assign buffer_push = push_valid && !head_from_push;

  // The entry is picked by comparison, so a pointer value past the last entry selects nothing.
  always_comb begin
    buffer_head = buffer[0];
    for (int entry = 1; entry < BUFFER; entry++) begin
      if (buffer_read == PTR_W'(entry)) buffer_head = buffer[entry];
    end
  end

  function automatic logic [PTR_W-1:0] next_pointer(input logic [PTR_W-1:0] pointer);
    return pointer == PTR_W'(BUFFER - 1) ? '0 : pointer + PTR_W'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= '0;
      buffer_read  <= '0;
      buffer_write <= '0;
      buffer_count <= '0;
    end else begin
      if (head_from_buffer) head_valid <= buffer_head.lane;
      else if (head_from_push) head_valid <= push_lane;
      else if (head_free) head_valid <= '0;

      if (head_from_buffer) buffer_read <= next_pointer(buffer_read);
      if (buffer_push) buffer_write <= next_pointer(buffer_write);
      buffer_count <= buffer_count + COUNT_W'(buffer_push) - COUNT_W'(head_from_buffer);
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (head_from_buffer) head_data <= buffer_head.data;
    else if (head_from_push) head_data <= push_data;
    for (int entry = 0; entry < BUFFER; entry++) begin
      if (buffer_push && buffer_write == PTR_W'(entry)) begin
        buffer[entry] <= '{lane: push_lane, data: push_data};
      end
    end
  end

  assign pop_valid = head_valid;
  assign pop_data = head_data;
  assign count = buffer_count + COUNT_W'(|head_valid);

endmodule
