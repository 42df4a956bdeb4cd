// One BF16 to FP8 conversion lane in two stages: decode and align, then round and encode.
module shr_kvq_quant_lane
  import shr_kvq_pkg::*;
(
    input logic clk,

    // STAGE 1 OPERAND
    input logic        [15:0] operand_s1,
    input logic signed [ 9:0] lane_offset_s1,
    input format_e            format_s1,
    input logic               masked_s1,
    input logic               word_valid_s1,
    input logic               word_valid_s2,

    // STAGE 2 AND 3 RESULTS
    output logic       nonfinite_s2,
    output logic [7:0] code_s3,
    output logic       nan_s3
);

  localparam logic [7:0] EXP_SPECIAL = 8'hff;
  localparam logic [3:0] SHIFT_FLUSH = 4'd9;  // shifts the whole significand below the guard bit

  // DECODE AND ALIGN
  logic sign_s1;
  logic [7:0] exp_s1;
  logic [6:0] fraction_s1;
  logic signed [9:0] fp8_exp_s1;
  logic signed [9:0] below_normal_s1;
  logic [3:0] shift_base_s1;
  logic [3:0] shift_s1;
  logic [4:0] exp_field_s1;

  assign sign_s1 = operand_s1[15];
  assign exp_s1 = operand_s1[14:7];
  assign fraction_s1 = operand_s1[6:0];

  always_comb begin
    fp8_exp_s1 = $signed({2'b00, exp_s1}) + lane_offset_s1;
    below_normal_s1 = 10'sd1 - fp8_exp_s1;
    shift_base_s1 = format_s1 == FMT_E5M2 ? 4'd5 : 4'd4;
    if (fp8_exp_s1 > 10'sd0) begin
      shift_s1 = shift_base_s1;
      exp_field_s1 = 5'(fp8_exp_s1);
    end else begin
      shift_s1 = below_normal_s1 >= $signed({6'd0, SHIFT_FLUSH - shift_base_s1}) ? SHIFT_FLUSH :
          shift_base_s1 + 4'(below_normal_s1);
      exp_field_s1 = '0;
    end
  end

  // STAGE 2
  logic sign_s2;
  logic zero_s2;
  logic nan_s2;
  logic inf_s2;
  logic masked_s2;
  format_e format_s2;
  logic [6:0] fraction_s2;
  logic [3:0] shift_s2;
  logic [4:0] exp_field_s2;

  always_ff @(posedge clk) begin
    if (word_valid_s1) begin
      sign_s2 <= sign_s1;
      zero_s2 <= exp_s1 == '0;
      nan_s2 <= exp_s1 == EXP_SPECIAL && fraction_s1 != '0;
      inf_s2 <= exp_s1 == EXP_SPECIAL && fraction_s1 == '0;
      masked_s2 <= masked_s1;
      format_s2 <= format_s1;
      fraction_s2 <= fraction_s1;
      shift_s2 <= shift_s1;
      exp_field_s2 <= exp_field_s1;
    end
  end

  assign nonfinite_s2 = (nan_s2 || inf_s2) && !masked_s2;

  // ROUND AND ENCODE
  logic [8:0] significand_s2;
  logic [2:0] kept_s2;
  logic [8:0] below_mask_s2;
  logic guard_s2;
  logic sticky_s2;
  logic round_up_s2;
  logic [6:0] truncated_s2;
  logic [6:0] magnitude_s2;
  logic [7:0] code_next_s2;

  always_comb begin
    significand_s2 = {2'b01, fraction_s2};
    kept_s2 = 3'(significand_s2 >> shift_s2);
    guard_s2 = 1'(significand_s2 >> (shift_s2 - 4'd1));
    below_mask_s2 = (9'd1 << (shift_s2 - 4'd1)) - 9'd1;
    sticky_s2 = (significand_s2 & below_mask_s2) != '0;
    round_up_s2 = guard_s2 && (sticky_s2 || kept_s2[0]);

    // The exponent field stands for the leading one of a normal result, so only the kept fraction is ORed in.
    if (format_s2 == FMT_E5M2) truncated_s2 = {exp_field_s2, 2'b00} | {5'd0, kept_s2[1:0]};
    else truncated_s2 = {exp_field_s2[3:0], 3'b000} | {4'd0, kept_s2[2:0]};
    magnitude_s2 = truncated_s2 + 7'(round_up_s2);

    if (masked_s2) code_next_s2 = 8'h00;
    else if (zero_s2) code_next_s2 = {sign_s2, 7'h00};
    else if (nan_s2) code_next_s2 = {sign_s2, format_s2 == FMT_E5M2 ? 7'h7e : 7'h7f};
    else if (inf_s2) code_next_s2 = {sign_s2, format_s2 == FMT_E5M2 ? 7'h7c : 7'h7e};
    else code_next_s2 = {sign_s2, magnitude_s2};
  end

  // STAGE 3
  always_ff @(posedge clk) begin
    if (word_valid_s2) begin
      code_s3 <= code_next_s2;
      nan_s3  <= nan_s2 && !masked_s2;
    end
  end

endmodule
