// Descriptor decode and validation: two stages, rules in the specified order.
module shr_topp_frontend_check
  import shr_topp_pkg::*;
  import shr_topp_frontend_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          flush,
    input  logic          beat_valid,
    input  data_t         beat_data,
    input  ring_index_t   beat_index,
    output logic          checked_valid,
    output desc_checked_t checked
);

  localparam int unsigned DESC_WORD_W = 32;
  localparam int unsigned END_W = ADDR_W + 1;
  localparam logic [FP32_EXP_W-1:0] EXP_MAX = '1;

  typedef struct packed {
    desc_fields_t fields;
    ring_index_t  index;
  } stage1_t;

  // A row of V logits may end at exactly 2^40.
  function automatic logic row_past_limit(input addr_t row, input length_t length);
    logic [END_W-1:0] row_end;
    row_end = {1'b0, row} + END_W'({length, 2'b00});
    return row_end[ADDR_W] && (row_end[ADDR_W-1:0] != '0);
  endfunction

  // DECODE
  // Only words 0 to 7 carry fields; the rest are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_W/DESC_WORD_W-1:0][DESC_WORD_W-1:0] beat_words;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_fields_t beat_fields;

  assign beat_words = beat_data;

  always_comb begin
    beat_fields.opcode = beat_words[0][OPCODE_W-1:0];
    beat_fields.irq    = beat_words[0][DESC_IRQ_BIT];
    beat_fields.cookie = beat_words[1];
    beat_fields.row    = {beat_words[3][ADDR_W-33:0], beat_words[2]};
    beat_fields.length = beat_words[4][LENGTH_W-1:0];
    beat_fields.scale  = beat_words[5];
    beat_fields.top_p  = beat_words[6][P_W-1:0];
    beat_fields.draw   = beat_words[7];
  end

  // STAGE 1
  logic    valid_s1;
  stage1_t stage_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= beat_valid && !flush;
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      stage_s1.fields <= beat_fields;
      stage_s1.index  <= beat_index;
    end
  end

  // RULES
  // A greedy job skips the scale and top-p rules.
  desc_checked_t next_checked;

  always_comb begin
    desc_fields_t fields;
    logic [FP32_EXP_W-1:0] scale_exp;
    logic sample;
    logic scale_bad;
    logic top_p_bad;
    fields = stage_s1.fields;

    scale_exp = fields.scale[FP32_EXP_LSB+:FP32_EXP_W];
    sample = fields.opcode == OP_SAMPLE;
    scale_bad = fields.scale[31] || scale_exp == '0 || scale_exp == EXP_MAX;
    top_p_bad = fields.top_p == '0 || fields.top_p > TOP_P_ONE;

    next_checked.fields = fields;
    next_checked.index = stage_s1.index;
    if (fields.opcode != OP_SAMPLE && fields.opcode != OP_GREEDY)
      next_checked.status = STATUS_BAD_OPCODE;
    else if (fields.length == '0 || fields.length > LENGTH_W'(V_MAX))
      next_checked.status = STATUS_BAD_LENGTH;
    else if (fields.row[ROW_ALIGN_W-1:0] != '0) next_checked.status = STATUS_BAD_ALIGN;
    else if (row_past_limit(fields.row, fields.length)) next_checked.status = STATUS_BAD_ADDRESS;
    else if (sample && scale_bad) next_checked.status = STATUS_BAD_SCALE;
    else if (sample && top_p_bad) next_checked.status = STATUS_BAD_TOP_P;
    else next_checked.status = STATUS_OK;
  end

  // STAGE 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checked_valid <= 1'b0;
    else checked_valid <= valid_s1 && !flush;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) checked <= next_checked;
  end

endmodule
