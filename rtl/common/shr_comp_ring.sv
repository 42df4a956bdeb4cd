// Completion ring registers, slot reservation and the write pointer of the next record.
module shr_comp_ring #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned INDEX_W = 16,
    parameter int unsigned ENTRY_LSB = 6  // 64-byte entries
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      write_base_lo,
    input  logic                      write_base_hi,
    input  logic                      write_size,
    input  logic                      write_head,
    input  logic [              31:0] write_data,
    input  logic                      reserve,
    input  logic                      issue,
    input  logic                      answer,
    output logic [ADDR_W-1:ENTRY_LSB] base,
    output logic [       INDEX_W-1:0] size,
    output logic [       INDEX_W-1:0] head,
    output logic [       INDEX_W-1:0] tail,
    output logic                      slot_free,
    output logic [        ADDR_W-1:0] write_addr
);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic index_t ring_next(input index_t index, input index_t ring_size);
    return (index == ring_size - 1'b1) ? '0 : index + 1'b1;
  endfunction

  index_t data_index;
  index_t reserve_after;  // one past the next slot to reserve
  index_t write_index;  // slot of the next record
  logic   head_in_range;

  assign data_index = write_data[INDEX_W-1:0];
  assign head_in_range = data_index < size;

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
        size <= data_index;
        head <= '0;
        tail <= '0;
      end else begin
        if (write_head && head_in_range) head <= data_index;
        if (answer) tail <= ring_next(tail, size);
      end
    end
  end

  // RESERVATION
  // Unread records and reserved slots never fill the ring, so one entry stays
  // free and a full ring is told apart from an empty one. The slot past the
  // next reservation is kept in its own flop, which keeps the ring wrap off the
  // path from the ring registers to the take.
  assign slot_free = size > INDEX_W'(1) && reserve_after != head;

  // The ring is resized only with no job in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_after <= INDEX_W'(1);
      write_index   <= '0;
    end else if (write_size) begin
      reserve_after <= INDEX_W'(1);
      write_index   <= '0;
    end else begin
      if (reserve) reserve_after <= ring_next(reserve_after, size);
      if (issue) write_index <= ring_next(write_index, size);
    end
  end

  assign write_addr = {base, {ENTRY_LSB{1'b0}}} + {{(ADDR_W - INDEX_W - ENTRY_LSB) {1'b0}},
                                                   write_index, {ENTRY_LSB{1'b0}}};

endmodule
