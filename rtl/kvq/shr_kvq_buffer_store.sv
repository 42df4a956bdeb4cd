// Eight half-slots, each a 64 x 512 one-port RAM, with landing writes and drain reads.
module shr_kvq_buffer_store
  import shr_kvq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LANDING
    input logic  write_valid,
    input slot_t write_slot,
    input word_t write_word,
    input data_t write_data,

    // DRAIN
    input  logic  read_valid,
    input  slot_t read_slot,
    input  word_t read_word,
    output logic  read_data_valid,  // BUFFER_READ_LATENCY cycles after read_valid
    output data_t read_data,

    output logic [HALF_SLOTS-1:0] slot_enable,  // chip enables, for the checker
    output logic                  busy
);

  // Landing only fills slots that are not complete and the drain only reads complete ones,
  // so the two never address one slot in the same cycle.
  logic  [HALF_SLOTS-1:0] slot_write;
  logic  [HALF_SLOTS-1:0] slot_read;
  data_t [HALF_SLOTS-1:0] slot_rdata;

  for (genvar slot = 0; slot < HALF_SLOTS; slot++) begin : g_slot
    assign slot_write[slot]  = write_valid && write_slot == slot_t'(slot);
    assign slot_read[slot]   = read_valid && read_slot == slot_t'(slot);
    assign slot_enable[slot] = slot_write[slot] || slot_read[slot];

    shr_ram_1p #(
        .WORDS(HALF_WORDS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .ce   (slot_enable[slot]),
        .we   (slot_write[slot]),
        .addr (slot_write[slot] ? write_word : read_word),
        .wdata(write_data),
        .rdata(slot_rdata[slot])
    );
  end

  // READ DATA
  logic  read_valid_s1;
  slot_t read_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1   <= 1'b0;
      read_data_valid <= 1'b0;
    end else begin
      read_valid_s1   <= read_valid;
      read_data_valid <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) read_slot_s1 <= read_slot;
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) read_data <= slot_rdata[read_slot_s1];
  end

  assign busy = read_valid_s1 || read_data_valid;

endmodule
