// Clock gate and reset synchronizer against their cycle rules.
module tb_control_probe (
    input  logic        clk,
    input  logic        start,
    output int unsigned passed,
    output int unsigned failed,
    output logic        done
);

  localparam int unsigned CYCLES = 500;

  logic enable = 1'b0;
  logic test_enable = 1'b0;
  logic clk_gated;
  logic rst_n_async = 1'b1;
  logic rst_n_sync;

  shr_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .clk_gated  (clk_gated)
  );

  shr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  task automatic expect_true(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("control: %s", what);
    end
  endtask

  // The gated clock follows the enable held at the rising edge, and an enable that changes
  // while the clock is high must not cut or start a pulse.
  initial begin
    bit enabled_at_edge;
    passed = 0;
    failed = 0;
    done   = 1'b0;
    wait (start);
    for (int unsigned step = 0; step < CYCLES; step++) begin
      @(negedge clk);
      enable = $urandom_range(99) < 50;
      test_enable = $urandom_range(99) < 10;
      enabled_at_edge = enable || test_enable;
      @(posedge clk);
      #1;
      expect_true(clk_gated == enabled_at_edge, "gated clock against the enable at the edge");
      enable = !enable;
      test_enable = 1'b0;
      #1;
      expect_true(clk_gated == enabled_at_edge, "enable change while the clock is high");
    end

    // Reset assertion is immediate, release takes two rising edges.
    @(negedge clk);
    #2 rst_n_async = 1'b0;
    #1 expect_true(rst_n_sync == 1'b0, "reset asserted without a clock edge");
    @(negedge clk);
    rst_n_async = 1'b1;
    @(posedge clk);
    #1 expect_true(rst_n_sync == 1'b0, "reset held after the first edge");
    @(posedge clk);
    #1 expect_true(rst_n_sync == 1'b1, "reset released on the second edge");
    done = 1'b1;
  end

endmodule
