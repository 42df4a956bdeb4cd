// Flop-based FIFO with valid-ready on both sides.
module shr_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push_valid,
    output logic                  push_ready,
    input  logic [     WIDTH-1:0] push_data,
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [     WIDTH-1:0] pop_data,
    output logic [COUNT_BITS-1:0] count
);

  localparam int unsigned POINTER_BITS = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_BITS-1:0] LAST_ENTRY = POINTER_BITS'(DEPTH - 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("shr_fifo needs DEPTH of 2 or more");
  end

  logic [WIDTH-1:0] entries[DEPTH];
  logic [POINTER_BITS-1:0] write_pointer;
  logic [POINTER_BITS-1:0] read_pointer;
  logic push;
  logic pop;
  logic [COUNT_BITS-1:0] count_next;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) entries[write_pointer] <= push_data;
  end

  // With a depth that is no power of two the read is a choice among the
  // entries, so that no pointer value reads past the end of the array and the
  // netlist can be proved against the RTL.
  if (DEPTH == 2 ** POINTER_BITS) begin : g_read_direct
    assign pop_data = entries[read_pointer];
  end else begin : g_read_chosen
    always_comb begin
      pop_data = entries[0];
      for (int entry = 1; entry < DEPTH; entry++) begin
        if (read_pointer == POINTER_BITS'(entry)) pop_data = entries[entry];
      end
    end
  end

  // POINTERS AND FLAGS
  always_comb begin
    count_next = count;
    if (push && !pop) count_next = count + 1'b1;
    else if (pop && !push) count_next = count - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
      push_ready <= 1'b0;
      pop_valid <= 1'b0;
    end else begin
      if (push) write_pointer <= write_pointer == LAST_ENTRY ? '0 : write_pointer + 1'b1;
      if (pop) read_pointer <= read_pointer == LAST_ENTRY ? '0 : read_pointer + 1'b1;
      count <= count_next;
      push_ready <= count_next != COUNT_BITS'(DEPTH);
      pop_valid <= count_next != '0;
    end
  end

endmodule
