// Reset synchronizer: asynchronous assertion, release on the clock.
module shr_reset_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic release_first;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      release_first <= 1'b0;
      rst_n_sync <= 1'b0;
    end else begin
      release_first <= 1'b1;
      rst_n_sync <= release_first;
    end
  end

endmodule
