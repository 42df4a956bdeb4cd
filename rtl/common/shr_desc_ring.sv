// Descriptor ring registers with the fetch and arrival pointers that run ahead of the head.
module shr_desc_ring #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned INDEX_W = 16,
    parameter int unsigned ENTRY_LSB = 6  // 64-byte entries
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      write_base_lo,
    input  logic                      write_base_hi,
    input  logic                      write_size,
    input  logic                      write_tail,
    input  logic [              31:0] write_data,
    input  logic                      take,
    input  logic                      fetch_issue,
    input  logic                      beat_take,
    input  logic                      restart,
    output logic [ADDR_W-1:ENTRY_LSB] base,
    output logic [       INDEX_W-1:0] size,
    output logic [       INDEX_W-1:0] head,
    output logic [       INDEX_W-1:0] tail,
    output logic [       INDEX_W-1:0] arrive_index,
    output logic                      fetch_pending,
    output logic [        ADDR_W-1:0] fetch_addr
);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic index_t ring_next(input index_t index, input index_t ring_size);
    return (index == ring_size - 1'b1) ? '0 : index + 1'b1;
  endfunction

  index_t write_index;
  index_t fetch_index;
  logic   tail_in_range;

  assign write_index   = write_data[INDEX_W-1:0];
  assign tail_in_range = write_index < size;

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= '0;
      size <= '0;
      head <= '0;
      tail <= '0;
    end else begin
      if (write_base_lo) base[31:ENTRY_LSB] <= write_data[31:ENTRY_LSB];
      if (write_base_hi) base[ADDR_W-1:32] <= write_data[ADDR_W-33:0];

      if (write_size) begin
        size <= write_index;
        head <= '0;
        tail <= '0;
      end else begin
        if (take) head <= ring_next(head, size);
        if (write_tail && tail_in_range) tail <= write_index;
      end
    end
  end

  // FETCH AND ARRIVAL
  // A halt restarts both pointers at the head, so prefetched descriptors that
  // were dropped are read again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index  <= '0;
      arrive_index <= '0;
    end else if (write_size) begin
      fetch_index  <= '0;
      arrive_index <= '0;
    end else if (restart) begin
      fetch_index  <= head;
      arrive_index <= head;
    end else begin
      if (fetch_issue) fetch_index <= ring_next(fetch_index, size);
      if (beat_take) arrive_index <= ring_next(arrive_index, size);
    end
  end

  assign fetch_pending = fetch_index != tail;
  assign fetch_addr = {base, {ENTRY_LSB{1'b0}}} +
      {{(ADDR_W - INDEX_W - ENTRY_LSB) {1'b0}}, fetch_index, {ENTRY_LSB{1'b0}}};

endmodule
