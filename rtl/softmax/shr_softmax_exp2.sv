// Pipelined base-2 exponential of an FP32 value by table and polynomial, twelve cycles deep.
module shr_softmax_exp2
  import shr_pkg::*;
  import shr_exp2_table_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,   // operands load only with this
    input  fp32_t in_x,
    output logic  out_valid,  // twelve cycles after in_valid
    output fp32_t out_result
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned BIAS = 127;
  localparam int unsigned FIXED_W = 32;  // X = floor(x * 2^23), signed
  localparam int unsigned MAG_W = FIXED_W - 1;
  localparam int unsigned WIDE_W = MAG_W + SIG_W;  // shifted significand with the bits below 2^-23
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned N_W = EXP_W + 1;  // signed integer part, -127 to 127
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned REM_W = 17;
  localparam int unsigned U_W = 24;
  localparam int unsigned U_HALF_W = U_W / 2;
  localparam int unsigned SQUARE_W = 2 * U_W;
  localparam int unsigned SQUARE_SHIFT = 31;
  localparam int unsigned W_W = 31;
  localparam int unsigned M_W = 32;
  localparam int unsigned M_SHIFT = 30;
  localparam int unsigned PART_W = 16;
  localparam int unsigned BIASED_W = EXP_W + 3;  // signed, holds underflow and overflow
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // round(ln 2 * 2^32), split for two 17 x 16 products
  localparam logic [31:0] LN2 = 32'd2977044472;
  localparam int unsigned LN2_SHIFT = 25;

  // Range limits: exponents of 128 and 64, and 127 = 1.984375 * 2^6
  localparam logic [EXP_W-1:0] EXP_OF_128 = EXP_W'(BIAS + 7);
  localparam logic [EXP_W-1:0] EXP_OF_64 = EXP_W'(BIAS + 6);
  localparam logic [FRAC_W-1:0] FRAC_OF_127 = 23'h7e_0000;  // 127 = 1.984375 * 2^6

  typedef enum logic [1:0] {
    SPECIAL_NONE,
    SPECIAL_NAN,
    SPECIAL_INF,
    SPECIAL_ZERO
  } special_e;

  // T x v PIECES
  localparam int unsigned V_W = 25;
  localparam int unsigned T_PIECES = 4;
  localparam int unsigned T_PIECE_W = 8;
  localparam int unsigned V_PIECES = 3;
  localparam int unsigned V_PIECE_W = 8;  // the top piece takes the ninth bit
  localparam int unsigned V_TOP_W = V_W - (V_PIECES - 1) * V_PIECE_W;
  localparam int unsigned PIECE_PRODUCT_W = T_PIECE_W + V_TOP_W;
  localparam int unsigned TOP_OFFSET = (V_PIECES - 1) * V_PIECE_W;
  localparam int unsigned LOW_ROW_W = EXP2_TABLE_W + TOP_OFFSET;
  localparam int unsigned ROW_W = EXP2_TABLE_W + W_W - TOP_OFFSET;
  localparam int unsigned PRODUCT_W = EXP2_TABLE_W + W_W;

  function automatic logic [T_PIECE_W-1:0] table_piece(input logic [EXP2_TABLE_W-1:0] table_value,
                                                       input int unsigned t_piece);
    logic [T_PIECES*T_PIECE_W-1:0] padded;
    padded = (T_PIECES * T_PIECE_W)'(table_value);
    return padded[t_piece*T_PIECE_W+:T_PIECE_W];
  endfunction

  function automatic logic [V_TOP_W-1:0] v_piece_of(input logic [V_W-1:0] v,
                                                    input int unsigned v_piece);
    if (v_piece == V_PIECES - 1) return v[V_W-1:(V_PIECES-1)*V_PIECE_W];
    return V_TOP_W'(v[v_piece*V_PIECE_W+:V_PIECE_W]);
  endfunction

  // VALID CHAIN
  localparam int unsigned STAGES = 12;
  logic [STAGES:1] valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid <= '0;
    else if (in_valid || valid != '0) valid <= {valid[STAGES-1:1], in_valid};
  end

  // STAGE 1: RANGE AND ALIGNMENT
  logic                     in_sign;
  logic        [ EXP_W-1:0] in_exponent;
  logic        [ SIG_W-1:0] in_significand;
  special_e                 in_special;
  logic signed [   EXP_W:0] in_scale;  // exponent of x * 2^23 applied to the 24-bit significand
  logic        [   EXP_W:0] in_left;
  logic        [WIDE_W-1:0] in_wide;

  assign in_sign = in_x[31];
  assign in_exponent = in_x[30:23];
  assign in_significand = {1'b1, in_x[FRAC_W-1:0]};
  assign in_scale = $signed({1'b0, in_exponent}) - (EXP_W + 1)'(BIAS);

  always_comb begin
    if (in_exponent == EXP_MAX && in_x[FRAC_W-1:0] != '0) in_special = SPECIAL_NAN;
    else if (!in_sign && in_exponent >= EXP_OF_128) in_special = SPECIAL_INF;
    else if (in_sign && (in_exponent > EXP_OF_64 ||
                         (in_exponent == EXP_OF_64 && in_x[FRAC_W-1:0] > FRAC_OF_127)))
      in_special = SPECIAL_ZERO;
    else in_special = SPECIAL_NONE;
  end

  // The significand lands with 2^0 of X at bit SIG_W, and bits below it feed the floor.
  always_comb begin
    in_left = in_scale + (EXP_W + 1)'(SIG_W);
    if (in_exponent == '0 || in_left[EXP_W]) in_wide = '0;
    else in_wide = WIDE_W'(in_significand) << in_left[SHIFT_W-1:0];
  end

  logic                 sign_s1;
  logic                 tiny_s1;  // nonzero, but below 2^-23 after scaling
  logic     [MAG_W-1:0] magnitude_s1;
  logic                 sticky_s1;
  special_e             special_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sign_s1 <= in_sign;
      tiny_s1 <= in_exponent != '0 && in_left[EXP_W];
      magnitude_s1 <= in_wide[WIDE_W-1:SIG_W];
      sticky_s1 <= in_wide[SIG_W-1:0] != '0;
      special_s1 <= in_special;
    end
  end

  // STAGE 2: FLOOR AND SPLIT
  logic [FIXED_W-1:0] fixed_s1;
  logic               round_down_s1;

  assign round_down_s1 = sticky_s1 || tiny_s1;
  assign fixed_s1 = sign_s1 ? ~{1'b0, magnitude_s1} + FIXED_W'(!round_down_s1) :
      {1'b0, magnitude_s1};

  logic signed [    N_W-1:0] n_s2;
  logic        [INDEX_W-1:0] index_s2;
  logic        [  REM_W-1:0] remainder_s2;
  special_e                  special_s2;

  always_ff @(posedge clk) begin
    if (valid[1]) begin
      n_s2 <= fixed_s1[FIXED_W-1-:N_W];
      index_s2 <= fixed_s1[FRAC_W-1-:INDEX_W];
      remainder_s2 <= fixed_s1[REM_W-1:0];
      special_s2 <= special_s1;
    end
  end

  // STAGE 3: REMAINDER TIMES LN 2, AND TABLE
  logic        [REM_W+PART_W-1:0] ln2_high_s3;
  logic        [REM_W+PART_W-1:0] ln2_low_s3;
  logic        [EXP2_TABLE_W-1:0] table_s3;
  logic signed [         N_W-1:0] n_s3;
  special_e                       special_s3;

  always_ff @(posedge clk) begin
    if (valid[2]) begin
      ln2_high_s3 <= remainder_s2 * LN2[31:PART_W];
      ln2_low_s3 <= remainder_s2 * LN2[PART_W-1:0];
      table_s3 <= EXP2_TABLE[index_s2];
      n_s3 <= n_s2;
      special_s3 <= special_s2;
    end
  end

  // STAGE 4: u
  // The bits below the shift only carry into the kept ones.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REM_W+2*PART_W-1:0] ln2_product_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ln2_product_s3 = {ln2_high_s3, PART_W'(0)} + (REM_W + 2 * PART_W)'(ln2_low_s3);

  logic        [         U_W-1:0] u_s4;
  logic        [EXP2_TABLE_W-1:0] table_s4;
  logic signed [         N_W-1:0] n_s4;
  special_e                       special_s4;

  always_ff @(posedge clk) begin
    if (valid[3]) begin
      u_s4 <= ln2_product_s3[LN2_SHIFT+:U_W];
      table_s4 <= table_s3;
      n_s4 <= n_s3;
      special_s4 <= special_s3;
    end
  end

  // STAGE 5: PARTIAL SQUARES
  logic        [  2*U_HALF_W-1:0] square_high_s5;
  logic        [  2*U_HALF_W-1:0] square_cross_s5;
  logic        [  2*U_HALF_W-1:0] square_low_s5;
  logic        [         U_W-1:0] u_s5;
  logic        [EXP2_TABLE_W-1:0] table_s5;
  logic signed [         N_W-1:0] n_s5;
  special_e                       special_s5;

  always_ff @(posedge clk) begin
    if (valid[4]) begin
      square_high_s5 <= u_s4[U_W-1:U_HALF_W] * u_s4[U_W-1:U_HALF_W];
      square_cross_s5 <= u_s4[U_W-1:U_HALF_W] * u_s4[U_HALF_W-1:0];
      square_low_s5 <= u_s4[U_HALF_W-1:0] * u_s4[U_HALF_W-1:0];
      u_s5 <= u_s4;
      table_s5 <= table_s4;
      n_s5 <= n_s4;
      special_s5 <= special_s4;
    end
  end

  // STAGE 6: SQUARE
  localparam int unsigned SQUARE_TOP_W = SQUARE_W - SQUARE_SHIFT;

  // The bits below the shift only carry into the kept ones.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SQUARE_W-1:0] square_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square_s5 = {square_high_s5, (2 * U_HALF_W)'(0)} +
      {(U_HALF_W - 1)'(0), square_cross_s5, (U_HALF_W + 1)'(0)} +
      SQUARE_W'(square_low_s5);

  logic        [SQUARE_TOP_W-1:0] square_top_s6;
  logic        [         U_W-1:0] u_s6;
  logic        [EXP2_TABLE_W-1:0] table_s6;
  logic signed [         N_W-1:0] n_s6;
  special_e                       special_s6;

  always_ff @(posedge clk) begin
    if (valid[5]) begin
      square_top_s6 <= square_s5[SQUARE_W-1:SQUARE_SHIFT];
      u_s6 <= u_s5;
      table_s6 <= table_s5;
      n_s6 <= n_s5;
      special_s6 <= special_s5;
    end
  end

  // STAGE 7: v = w - 2^30
  // u < 2^24 and the square's top < 2^17, so w = 2^30 + v with v below 2^25.
  logic        [         V_W-1:0] v_s7;
  logic        [EXP2_TABLE_W-1:0] table_s7;
  logic signed [         N_W-1:0] n_s7;
  special_e                       special_s7;

  always_ff @(posedge clk) begin
    if (valid[6]) begin
      v_s7 <= V_W'(u_s6) + V_W'(square_top_s6);
      table_s7 <= table_s6;
      n_s7 <= n_s6;
      special_s7 <= special_s6;
    end
  end

  // STAGE 8: PIECE PRODUCTS OF T x v
  // T is cut into four 8-bit pieces and v into three, and every piece product is registered.
  // Wider pieces missed the clock in synthesis, with the fan-out of the operand flops counted.
  logic        [    T_PIECES-1:0][V_PIECES-1:0][PIECE_PRODUCT_W-1:0] piece_product_s8;
  logic        [EXP2_TABLE_W-1:0]                                    table_s8;
  logic signed [         N_W-1:0]                                    n_s8;
  special_e                                                          special_s8;

  always_ff @(posedge clk) begin
    if (valid[7]) begin
      for (int t_piece = 0; t_piece < T_PIECES; t_piece++) begin
        for (int v_piece = 0; v_piece < V_PIECES; v_piece++) begin
          piece_product_s8[t_piece][v_piece] <= table_piece(table_s7, t_piece) *
              v_piece_of(v_s7, v_piece);
        end
      end
      table_s8 <= table_s7;
      n_s8 <= n_s7;
      special_s8 <= special_s7;
    end
  end

  // STAGE 9: ROWS
  // The low row is T times the low pieces of v. The top row is T times the top piece of w, so it
  // also takes T x 2^14 for the 2^30 of w.
  logic        [LOW_ROW_W-1:0] low_row_sum_s8;
  logic        [    ROW_W-1:0] top_row_sum_s8;
  logic        [LOW_ROW_W-1:0] low_row_s9;
  logic        [    ROW_W-1:0] top_row_s9;
  logic signed [      N_W-1:0] n_s9;
  special_e                    special_s9;

  always_comb begin
    low_row_sum_s8 = '0;
    for (int v_piece = 0; v_piece < V_PIECES - 1; v_piece++) begin
      for (int t_piece = 0; t_piece < T_PIECES; t_piece++) begin
        low_row_sum_s8 = low_row_sum_s8 + (LOW_ROW_W'(piece_product_s8[t_piece][v_piece]) <<
                                           (t_piece * T_PIECE_W + v_piece * V_PIECE_W));
      end
    end
    top_row_sum_s8 = ROW_W'(table_s8) << (W_W - 1 - TOP_OFFSET);
    for (int t_piece = 0; t_piece < T_PIECES; t_piece++) begin
      top_row_sum_s8 = top_row_sum_s8 +
          (ROW_W'(piece_product_s8[t_piece][V_PIECES-1]) << (t_piece * T_PIECE_W));
    end
  end

  always_ff @(posedge clk) begin
    if (valid[8]) begin
      low_row_s9 <= low_row_sum_s8;
      top_row_s9 <= top_row_sum_s8;
      n_s9 <= n_s8;
      special_s9 <= special_s8;
    end
  end

  // STAGE 10: M
  // The bits below the shift only carry into the kept ones.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product_s9 = PRODUCT_W'(low_row_s9) + (PRODUCT_W'(top_row_s9) << TOP_OFFSET);

  logic        [M_W-1:0] m_s10;
  logic signed [N_W-1:0] n_s10;
  special_e              special_s10;

  always_ff @(posedge clk) begin
    if (valid[9]) begin
      m_s10 <= product_s9[M_SHIFT+:M_W];
      n_s10 <= n_s9;
      special_s10 <= special_s9;
    end
  end

  // STAGE 11: ROUNDING DECISION
  // M lies in [2^30, 2^32), so its leading one is bit 31 or bit 30.
  localparam int unsigned LOW_W = M_W - SIG_W;

  logic             top_s10;
  logic [SIG_W-1:0] significand_s10;
  logic [LOW_W-1:0] low_s10;
  logic             guard_s10;
  logic             sticky_s10;

  always_comb begin
    top_s10 = m_s10[M_W-1];
    if (top_s10) begin
      significand_s10 = m_s10[M_W-1-:SIG_W];
      low_s10 = m_s10[LOW_W-1:0];
    end else begin
      significand_s10 = m_s10[M_W-2-:SIG_W];
      low_s10 = {m_s10[LOW_W-2:0], 1'b0};
    end
    guard_s10  = low_s10[LOW_W-1];
    sticky_s10 = low_s10[LOW_W-2:0] != '0;
  end

  logic        [   SIG_W-1:0] significand_s11;
  logic                       round_up_s11;
  logic signed [BIASED_W-1:0] biased_s11;  // before a carry out of the rounding
  special_e                   special_s11;

  always_ff @(posedge clk) begin
    if (valid[10]) begin
      significand_s11 <= significand_s10;
      round_up_s11 <= guard_s10 && (sticky_s10 || significand_s10[0]);
      biased_s11 <= BIASED_W'(n_s10) + BIASED_W'(BIAS) + BIASED_W'(top_s10);
      special_s11 <= special_s10;
    end
  end

  // STAGE 12: ROUND TO FP32
  logic        [     SIG_W:0] rounded_s11;
  logic signed [BIASED_W-1:0] rounded_biased_s11;
  fp32_t                      result_s11;

  always_comb begin
    rounded_s11 = {1'b0, significand_s11} + (SIG_W + 1)'(round_up_s11);
    rounded_biased_s11 = biased_s11 + BIASED_W'(rounded_s11[SIG_W]);
    case (special_s11)
      SPECIAL_NAN:  result_s11 = FP32_QNAN;
      SPECIAL_INF:  result_s11 = {1'b0, EXP_MAX, FRAC_W'(0)};
      SPECIAL_ZERO: result_s11 = '0;
      default: begin
        if (rounded_biased_s11 <= 0) result_s11 = '0;
        else if (rounded_biased_s11 >= $signed(BIASED_W'(EXP_MAX)))
          result_s11 = {1'b0, EXP_MAX, FRAC_W'(0)};
        // a carry out of the significand leaves it at zero, which is 1.0 at the new exponent
        else
          result_s11 = {1'b0, rounded_biased_s11[EXP_W-1:0], rounded_s11[FRAC_W-1:0]};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid[11]) begin
      out_result <= result_s11;
    end
  end

  assign out_valid = valid[STAGES];

endmodule
