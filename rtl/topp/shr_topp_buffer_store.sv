// Landing FIFO of the stream buffer: two one-port banks of even and odd beats, responses in flops.
module shr_topp_buffer_store
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LANDING
    input logic  write_valid,
    input data_t write_data,
    input resp_t write_resp,

    // DRAIN
    input  logic  take,          // the beat at the read pointer leaves, read or dropped
    input  logic  read,          // it is read out of its bank
    output logic  beat_landed,   // a landed beat waits at the read pointer
    output logic  read_blocked,  // the landing write holds the read pointer's bank
    output data_t read_data,     // the cycle after the read
    output resp_t read_resp
);

  localparam int unsigned BANKS = 2;  // even and odd beats
  localparam int unsigned BANK_WORDS = FIFO_BEATS / BANKS;
  localparam int unsigned POINTER_W = $clog2(FIFO_BEATS);

  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [FIFO_COUNT_W-1:0] landed_count;
  logic [FIFO_COUNT_W-1:0] landed_next;

  // POINTERS
  // take comes late in the cycle, so it only picks among counts formed ahead of it.
  always_comb begin
    unique case ({
      write_valid, take
    })
      2'b10:   landed_next = landed_count + 1'b1;
      2'b01:   landed_next = landed_count - 1'b1;
      default: landed_next = landed_count;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      landed_count  <= '0;
    end else begin
      if (write_valid) write_pointer <= write_pointer + 1'b1;
      if (take) read_pointer <= read_pointer + 1'b1;
      landed_count <= landed_next;
    end
  end

  assign beat_landed  = landed_count != '0;
  assign read_blocked = write_valid && write_pointer[0] == read_pointer[0];

  // BANKS
  // Beat n of the FIFO is word n / 2 of bank n mod 2.
  logic  [BANKS-1:0] bank_write;
  logic  [BANKS-1:0] bank_read;
  logic  [BANKS-1:0] bank_enable;
  data_t [BANKS-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_write[bank]  = write_valid && write_pointer[0] == 1'(bank);
    assign bank_read[bank]   = read && read_pointer[0] == 1'(bank);
    assign bank_enable[bank] = bank_write[bank] || bank_read[bank];

    shr_ram_1p #(
        .WORDS(BANK_WORDS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_enable[bank]),
        .we   (bank_write[bank]),
        .addr (bank_write[bank] ? write_pointer[POINTER_W-1:1] : read_pointer[POINTER_W-1:1]),
        .wdata(write_data),
        .rdata(bank_rdata[bank])
    );
  end

  // RESPONSES
  resp_t [FIFO_BEATS-1:0] responses;
  logic read_bank_s1;

  always_ff @(posedge clk) begin
    if (write_valid) responses[write_pointer] <= write_resp;
  end

  always_ff @(posedge clk) begin
    if (read) begin
      read_bank_s1 <= read_pointer[0];
      read_resp <= responses[read_pointer];
    end
  end

  assign read_data = bank_rdata[read_bank_s1];

  // The pointers wrap on their own, so the depth must be a power of two.
  if (FIFO_BEATS != 2 ** POINTER_W) begin : g_depth_check
    $error("shr_topp_buffer_store needs a power-of-two depth, not %0d", FIFO_BEATS);
  end

endmodule
