// Order and occupancy of the flop queues against a shadow queue.
module shr_queue_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_BITS = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic [     WIDTH-1:0] push_data,
    input logic                  pop,
    input logic                  head_valid,
    input logic [     WIDTH-1:0] head_data,
    input logic [COUNT_BITS-1:0] count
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

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // SHADOW QUEUE
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [POINTER_BITS-1:0] shadow_write;
  logic [POINTER_BITS-1:0] shadow_read;
  logic [COUNT_BITS-1:0] shadow_count;

  function automatic logic [POINTER_BITS-1:0] next_pointer(input logic [POINTER_BITS-1:0] pointer);
    return pointer == POINTER_BITS'(DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write <= '0;
      shadow_read  <= '0;
      shadow_count <= '0;
    end else begin
      if (push) begin
        shadow[shadow_write] <= push_data;
        shadow_write <= next_pointer(shadow_write);
      end
      if (pop) shadow_read <= next_pointer(shadow_read);
      shadow_count <= shadow_count + COUNT_BITS'(push) - COUNT_BITS'(pop);
    end
  end

  // ORDER
  // Every entry leaves once, in the order it came, with the data it came with.
  queue_no_overflow :
  assert property (push |-> shadow_count != COUNT_BITS'(DEPTH) || pop)
  else $error("push into a full queue");

  queue_count :
  assert property (count == shadow_count)
  else $error("queue occupancy %0d differs from pushes minus pops", count);

  queue_head_when_filled :
  assert property (head_valid == (shadow_count != '0))
  else $error("queue head valid disagrees with its occupancy");

  // Case equality, so that unknown bits must leave exactly as they came.
  queue_pop_in_order :
  assert property (pop |-> head_data === shadow[shadow_read])
  else $error("queue popped an entry out of order");

endmodule

bind shr_fifo shr_queue_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_queue_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push_valid && push_ready),
    .push_data (push_data),
    .pop       (pop_valid && pop_ready),
    .head_valid(pop_valid),
    .head_data (pop_data),
    .count     (count)
);

bind shr_axi_queue shr_queue_checker #(
    .WIDTH(LANES + WIDTH),
    .DEPTH(DEPTH)
) u_queue_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push_valid),
    .push_data ({push_lane, push_data}),
    .pop       (|(pop_valid & pop_ready)),
    .head_valid(|pop_valid),
    .head_data ({pop_valid, pop_data}),
    .count     (count)
);

bind shr_mul_queue shr_queue_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_queue_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push_valid),
    .push_data (push_data),
    .pop       (out_valid && out_ready),
    .head_valid(out_valid),
    .head_data (out_data),
    .count     (count_q)
);
