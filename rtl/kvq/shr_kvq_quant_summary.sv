// Running minimum and maximum key codes of the 128 channels, and their trailer beats.
module shr_kvq_quant_summary
  import shr_kvq_pkg::*;
(
    input logic clk,

    // KEY WORD AT STAGE 3
    input logic                  update,
    input logic                  first_token,  // token 0 starts the page
    input logic [      1:0]      group,
    input logic [LANES-1:0]      counted,      // valid token and no NaN
    input logic [LANES-1:0][7:0] codes,

    // TRAILER READ
    input  logic    [1:0] read_group,
    input  format_e       read_format,
    output data_t         read_beat
);

  localparam int unsigned GROUPS = CHANNELS / LANES;
  localparam logic [7:0] ORDER_NONE_MIN = 8'hff;  // no number seen, since 0xFF is the order of +NaN
  localparam logic [7:0] ORDER_NONE_MAX = 8'h00;

  // Codes are kept as an order where larger means larger in value and -0 sits just below +0.
  function automatic logic [7:0] code_to_order(input logic [7:0] code);
    return code[7] ? {1'b0, ~code[6:0]} : {1'b1, code[6:0]};
  endfunction

  function automatic logic [7:0] order_to_code(input logic [7:0] order);
    return order[7] ? {1'b0, order[6:0]} : {1'b1, ~order[6:0]};
  endfunction

  logic [GROUPS-1:0][LANES-1:0][7:0] min_order;
  logic [GROUPS-1:0][LANES-1:0][7:0] max_order;

  // UPDATE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [7:0] order;
    logic [7:0] min_next;
    logic [7:0] max_next;
    logic [7:0] min_now;
    logic [7:0] max_now;

    assign order   = code_to_order(codes[lane]);
    assign min_now = min_order[group][lane];
    assign max_now = max_order[group][lane];

    always_comb begin
      if (first_token) begin
        min_next = counted[lane] ? order : ORDER_NONE_MIN;
        max_next = counted[lane] ? order : ORDER_NONE_MAX;
      end else begin
        min_next = counted[lane] && order < min_now ? order : min_now;
        max_next = counted[lane] && order > max_now ? order : max_now;
      end
    end

    for (genvar slice = 0; slice < GROUPS; slice++) begin : g_group
      always_ff @(posedge clk) begin
        if (update && group == 2'(slice)) begin
          min_order[slice][lane] <= min_next;
          max_order[slice][lane] <= max_next;
        end
      end
    end
  end

  // TRAILER BEAT
  logic [7:0] nan_code;

  assign nan_code = read_format == FMT_E5M2 ? 8'h7e : 8'h7f;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (min_order[read_group][lane] == ORDER_NONE_MIN) begin
        read_beat[8*lane+:8] = nan_code;
        read_beat[8*(LANES+lane)+:8] = nan_code;
      end else begin
        read_beat[8*lane+:8] = order_to_code(min_order[read_group][lane]);
        read_beat[8*(LANES+lane)+:8] = order_to_code(max_order[read_group][lane]);
      end
    end
  end

endmodule
