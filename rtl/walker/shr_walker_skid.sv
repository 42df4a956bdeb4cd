// Two-entry input buffer whose ready leaves a flop.
module shr_walker_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  logic [1:0][WIDTH-1:0] entries;
  logic [1:0] count;
  logic [1:0] count_next;
  logic read_index;
  logic write_index;
  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign pop_valid = count != 2'd0;
  assign pop_data = entries[read_index];
  assign count_next = count + {1'b0, push} - {1'b0, pop};

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= 2'd0;
      read_index <= 1'b0;
      write_index <= 1'b0;
      push_ready <= 1'b0;
    end else begin
      count <= count_next;
      if (push) write_index <= !write_index;
      if (pop) read_index <= !read_index;
      push_ready <= count_next != 2'd2;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (push) entries[write_index] <= push_data;
  end

endmodule
