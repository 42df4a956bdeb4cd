// Reset synchronizer: asynchronous assertion, release on the clock.
module shr_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

endmodule
