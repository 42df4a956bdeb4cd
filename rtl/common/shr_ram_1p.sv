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
    input  logic [WIDTH-1:0]     wdata,
    output logic [WIDTH-1:0]     rdata   // one cycle after a read
);

endmodule
