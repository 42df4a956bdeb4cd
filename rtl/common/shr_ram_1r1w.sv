// One-read one-write RAM wrapper: flops up to 4,096 bits, ASAP7 fakeregfile macros above.
module shr_ram_1r1w #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_BITS = $clog2(WORDS)
) (
    input  logic                 clk,
    input  logic                 read_enable,   // low while idle
    input  logic [ADDR_BITS-1:0] read_addr,
    output logic [    WIDTH-1:0] read_data,     // one cycle after a read
    input  logic                 write_enable,  // low while idle
    input  logic [ADDR_BITS-1:0] write_addr,
    input  logic [    WIDTH-1:0] write_data
);

  // A read of the word written on the same edge gives undefined data on the
  // macro, so the user must forward that word itself.
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned FILE_WORDS = 128;
  localparam int unsigned FILE_WIDTH = 64;
  localparam int unsigned FILE_ADDR_BITS = 7;
  localparam int unsigned FILE_COLUMNS = (WIDTH + FILE_WIDTH - 1) / FILE_WIDTH;

  if (WORDS * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] words[WORDS];

    always_ff @(posedge clk) begin
      if (write_enable) words[write_addr] <= write_data;
    end

    always_ff @(posedge clk) begin
      if (read_enable) read_data <= words[read_addr];
    end

  end else if (WORDS <= FILE_WORDS) begin : g_file_macros

    // Columns side by side cover the width; the spare bits of the last one are written as zero.
    logic [FILE_COLUMNS*FILE_WIDTH-1:0] macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FILE_COLUMNS*FILE_WIDTH-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_wdata = (FILE_COLUMNS * FILE_WIDTH)'(write_data);

    for (genvar column = 0; column < FILE_COLUMNS; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_enable),
          .wen_in   (write_enable),
          .raddr_in (FILE_ADDR_BITS'(read_addr)),
          .waddr_in (FILE_ADDR_BITS'(write_addr)),
          .wdata_in (macro_wdata[column*FILE_WIDTH+:FILE_WIDTH]),
          .wmask_in ({FILE_WIDTH{1'b1}}),
          .rdata_out(macro_rdata[column*FILE_WIDTH+:FILE_WIDTH])
      );
    end

    assign read_data = macro_rdata[WIDTH-1:0];

  end else begin : g_unsupported
    $error("shr_ram_1r1w has no mapping for %0d words of %0d bits", WORDS, WIDTH);
  end

endmodule
