// Assertions on the FIFO handshakes and occupancy.
module shr_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic [     WIDTH-1:0] push_data,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     WIDTH-1:0] pop_data,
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

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // push_ready rises on the first edge after reset.
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // OCCUPANCY
  count_in_range :
  assert property (count <= COUNT_BITS'(DEPTH));

  pop_valid_when_filled :
  assert property (pop_valid == (count != '0));

  push_ready_only_with_room :
  assert property (push_ready |-> count != COUNT_BITS'(DEPTH));

  push_ready_when_room :
  assert property (settled |-> push_ready == (count != COUNT_BITS'(DEPTH)));

  count_follows_traffic :
  assert property (##1 count == $past(count) + COUNT_BITS'($past(push)) - COUNT_BITS'($past(pop)));

  // HANDSHAKES
  head_held_until_taken :
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));

  no_push_data_unknown :
  assert property (push |-> !$isunknown(push_data));

endmodule

bind shr_fifo shr_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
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
