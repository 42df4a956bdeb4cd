// Random push and pop traffic on shr_fifo against a queue, with a reset in mid-traffic.
module tb_fifo_probe #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 3
) (
    input  logic        clk,
    input  logic        start,
    output int unsigned passed,
    output int unsigned failed,
    output logic        done
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 4000;
  localparam int unsigned RESET_CYCLE = 1500;

  logic rst_n = 1'b0;
  logic push_valid = 1'b0;
  logic push_ready;
  logic [WIDTH-1:0] push_data = '0;
  logic pop_valid;
  logic pop_ready = 1'b0;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_BITS-1:0] count;
  logic [WIDTH-1:0] model[$];

  shr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  task automatic expect_true(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("fifo: %s (model holds %0d)", what, model.size());
    end
  endtask

  initial begin
    int unsigned push_bias;
    passed = 0;
    failed = 0;
    done   = 1'b0;
    wait (start);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int unsigned step = 0; step < CYCLES; step++) begin
      // Phases that favour filling, draining and mixed traffic
      push_bias = (step / 200) % 3 == 0 ? 90 : (step / 200) % 3 == 1 ? 20 : 55;
      expect_true(pop_valid == (model.size() != 0), "pop_valid against occupancy");
      expect_true(push_ready == (model.size() != DEPTH), "push_ready against occupancy");
      expect_true(count == COUNT_BITS'(model.size()), "count against occupancy");
      if (pop_valid && model.size() != 0) expect_true(pop_data == model[0], "pop_data order");
      push_valid = $urandom_range(99) < push_bias;
      pop_ready  = $urandom_range(99) >= push_bias - 10;
      push_data  = WIDTH'($urandom);
      @(posedge clk);
      if (pop_valid && pop_ready && model.size() != 0) void'(model.pop_front());
      if (push_valid && push_ready) model.push_back(push_data);
      @(negedge clk);
      if (step == RESET_CYCLE) begin
        rst_n = 1'b0;
        model.delete();
        @(negedge clk);
        expect_true(!pop_valid && !push_ready, "no handshake while in reset");
        rst_n = 1'b1;
        @(negedge clk);
      end
    end
    done = 1'b1;
  end

endmodule
