// Scale exponent of one half from its largest finite normal magnitude.
module shr_kvq_quant_scale
  import shr_kvq_pkg::*;
(
    input  logic        [14:0] max_magnitude,
    input  format_e            format,
    output logic        [ 7:0] scale_exp,      // s + 127, the FP32 exponent field of 2^s
    output logic signed [ 9:0] lane_offset     // FP8 bias - 127 - s
);

  localparam logic [6:0] FRACTION_LIMIT = 7'h60;  // 1.75

  logic [7:0] max_exp;
  logic [6:0] max_fraction;
  logic signed [9:0] emax;
  logic signed [9:0] fp8_bias;
  logic signed [9:0] scale;
  logic signed [9:0] scale_raw;

  assign max_exp = max_magnitude[14:7];
  assign max_fraction = max_magnitude[6:0];

  always_comb begin
    emax = format == FMT_E5M2 ? 10'sd15 : 10'sd8;
    fp8_bias = format == FMT_E5M2 ? 10'sd15 : 10'sd7;

    // s = E - 127 - emax, one more when the fraction passes 1.75
    scale_raw = $signed({2'b00, max_exp}) - 10'sd127 - emax +
        (max_fraction > FRACTION_LIMIT ? 10'sd1 : 10'sd0);
    if (max_magnitude == '0) scale = 10'sd0;
    else if (scale_raw < -10'sd126) scale = -10'sd126;
    else scale = scale_raw;

    scale_exp   = 8'(scale + 10'sd127);
    lane_offset = fp8_bias - 10'sd127 - scale;
  end

endmodule
