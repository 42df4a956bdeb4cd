// Write-beat queue whose tail can skip slots that the trailer fills later, in any order.
module shr_kvq_quant_beats
  import shr_kvq_pkg::*;
#(
    parameter  int unsigned DEPTH     = 12,
    parameter  int unsigned SKIP      = 5,
    localparam int unsigned POINTER_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // TAIL
    input logic  push_valid,
    input data_t push_data,
    input logic  push_skip,   // leave SKIP empty slots after this beat

    // SKIPPED SLOTS
    input logic                  fill_valid,
    input logic  [POINTER_W-1:0] fill_offset,  // 0 to SKIP - 1 from the first skipped slot
    input data_t                 fill_data,

    // HEAD
    output logic                pop_valid,
    input  logic                pop_ready,
    output data_t               pop_data,
    output logic  [COUNT_W-1:0] count
);

  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(DEPTH - 1);

  function automatic logic [POINTER_W-1:0] advance(input logic [POINTER_W-1:0] pointer,
                                                   input logic [POINTER_W-1:0] step);
    logic [POINTER_W:0] sum;
    sum = {1'b0, pointer} + {1'b0, step};
    return sum > {1'b0, LAST_ENTRY} ? POINTER_W'(sum - (POINTER_W + 1)'(DEPTH)) : POINTER_W'(sum);
  endfunction

  // Two write ports and a read a cycle, so the entries are registers and no RAM.
  logic [DEPTH-1:0][DATA_W-1:0] entries;
  logic [DEPTH-1:0] filled;
  logic [POINTER_W-1:0] head;
  logic [POINTER_W-1:0] tail;
  logic [POINTER_W-1:0] skip_base;
  logic [POINTER_W-1:0] fill_pointer;
  logic pop;
  logic head_filled;
  data_t head_data;
  logic [COUNT_W-1:0] taken;
  logic leave;

  assign leave = pop_valid && pop_ready;
  assign fill_pointer = advance(skip_base, fill_offset);
  assign taken = COUNT_W'(push_valid) + (push_skip ? COUNT_W'(SKIP) : '0);

  // STORAGE
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push_valid && tail == POINTER_W'(entry)) entries[entry] <= push_data;
      else if (fill_valid && fill_pointer == POINTER_W'(entry)) entries[entry] <= fill_data;
    end
  end

  always_comb begin
    head_filled = 1'b0;
    head_data   = entries[0];
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (head == POINTER_W'(entry)) begin
        head_filled = filled[entry];
        head_data   = entries[entry];
      end
    end
  end

  // OUTPUT REGISTER
  // The head is registered so that the port leaves a flop and not the entry mux.
  assign pop = head_filled && (!pop_valid || pop_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_valid <= 1'b0;
    else if (pop || pop_ready) pop_valid <= pop;
  end

  always_ff @(posedge clk) begin
    if (pop) pop_data <= head_data;
  end

  // POINTERS AND FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      skip_base <= '0;
      filled <= '0;
      count <= '0;
    end else begin
      if (pop) head <= head == LAST_ENTRY ? '0 : head + 1'b1;
      if (push_valid || push_skip) tail <= advance(tail, POINTER_W'(taken));
      if (push_skip) skip_base <= advance(tail, POINTER_W'(push_valid));
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (pop && head == POINTER_W'(entry)) filled[entry] <= 1'b0;
        if (push_valid && tail == POINTER_W'(entry)) filled[entry] <= 1'b1;
        if (fill_valid && fill_pointer == POINTER_W'(entry)) filled[entry] <= 1'b1;
      end
      count <= count + taken - COUNT_W'(leave);
    end
  end

endmodule
