// Random reads and writes on one shr_ram_1p mapping against an associative array.
module tb_ram_probe #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic        clk,
    input  logic        start,
    output int unsigned passed,
    output int unsigned failed,
    output logic        done
);

  localparam int unsigned ADDR_BITS = $clog2(WORDS);
  localparam int unsigned CYCLES = 3000;

  logic ce = 1'b0;
  logic we = 1'b0;
  logic [ADDR_BITS-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[int unsigned];

  shr_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom});
    end
    return word;
  endfunction

  initial begin
    logic [WIDTH-1:0] expected;
    bit expected_known;
    passed = 0;
    failed = 0;
    done = 1'b0;
    expected_known = 1'b0;
    wait (start);
    @(negedge clk);
    for (int unsigned step = 0; step < CYCLES; step++) begin
      ce = $urandom_range(99) < 75;
      we = step < WORDS / 2 ? 1'b1 : $urandom_range(99) < 40;
      addr = ADDR_BITS'($urandom_range(WORDS - 1));
      wdata = random_word();
      @(posedge clk);
      if (ce && we) begin
        model[addr] = wdata;
      end else if (ce) begin
        expected_known = model.exists(addr);
        if (expected_known) expected = model[addr];
      end
      @(negedge clk);
      // Read data follows a read and holds through writes and idle cycles.
      if (expected_known) begin
        if (rdata === expected) begin
          passed++;
        end else begin
          failed++;
          $error("ram %0dx%0d: read %h expected %h", WORDS, WIDTH, rdata, expected);
        end
      end
    end
    ce   = 1'b0;
    done = 1'b1;
  end

endmodule
