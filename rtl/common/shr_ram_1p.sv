// One-port RAM wrapper: flops up to 4,096 bits, ASAP7 fakeram macros above.
module shr_ram_1p #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_BITS = $clog2(WORDS)
) (
    input  logic                 clk,
    input  logic                 ce,     // low while idle
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata   // one cycle after a read
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned SMALL_WORDS = 128;
  localparam int unsigned SMALL_WIDTH = 64;
  localparam int unsigned SMALL_ADDR_BITS = 7;
  localparam int unsigned SHORT_WORDS = 64;
  localparam int unsigned SHORT_WIDTH = 256;
  localparam int unsigned SHORT_ADDR_BITS = 6;
  localparam int unsigned SHORT_COLUMNS = (WIDTH + SHORT_WIDTH - 1) / SHORT_WIDTH;
  localparam int unsigned LARGE_WORDS = 256;
  localparam int unsigned LARGE_WIDTH = 256;
  localparam int unsigned LARGE_ADDR_BITS = 8;
  localparam int unsigned LARGE_COLUMNS = (WIDTH + LARGE_WIDTH - 1) / LARGE_WIDTH;

  if (WORDS * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] words[WORDS];

    always_ff @(posedge clk) begin
      if (ce && we) words[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (ce && !we) rdata <= words[addr];
    end

  end else if (WORDS <= SMALL_WORDS && WIDTH <= SMALL_WIDTH) begin : g_small_macro

    // Bits above WIDTH are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SMALL_WIDTH-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(SMALL_ADDR_BITS'(addr)),
        .wd_in  (SMALL_WIDTH'(wdata)),
        .rd_out (macro_rdata)
    );

    assign rdata = macro_rdata[WIDTH-1:0];

  end else if (WORDS <= SHORT_WORDS) begin : g_short_macros

    // Columns side by side cover the width; the spare bits of the last one are tied low.
    logic [SHORT_COLUMNS*SHORT_WIDTH-1:0] macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SHORT_COLUMNS*SHORT_WIDTH-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_wdata = (SHORT_COLUMNS * SHORT_WIDTH)'(wdata);

    for (genvar column = 0; column < SHORT_COLUMNS; column++) begin : g_column
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(SHORT_ADDR_BITS'(addr)),
          .wd_in  (macro_wdata[column*SHORT_WIDTH+:SHORT_WIDTH]),
          .rd_out (macro_rdata[column*SHORT_WIDTH+:SHORT_WIDTH])
      );
    end

    assign rdata = macro_rdata[WIDTH-1:0];

  end else if (WORDS <= LARGE_WORDS) begin : g_large_macros

    // Columns side by side cover the width; the spare bits of the last one are tied low.
    logic [LARGE_COLUMNS*LARGE_WIDTH-1:0] macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LARGE_COLUMNS*LARGE_WIDTH-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_wdata = (LARGE_COLUMNS * LARGE_WIDTH)'(wdata);

    for (genvar column = 0; column < LARGE_COLUMNS; column++) begin : g_column
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(LARGE_ADDR_BITS'(addr)),
          .wd_in  (macro_wdata[column*LARGE_WIDTH+:LARGE_WIDTH]),
          .rd_out (macro_rdata[column*LARGE_WIDTH+:LARGE_WIDTH])
      );
    end

    assign rdata = macro_rdata[WIDTH-1:0];

  end else begin : g_unsupported
    $error("shr_ram_1p has no mapping for %0d words of %0d bits", WORDS, WIDTH);
  end

endmodule
