// Descriptor decode and validation: two stages, rules in the specified order.
module shr_kvq_frontend_check
  import shr_kvq_pkg::*;
  import shr_kvq_frontend_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                beat_valid,
    input  data_t               beat_data,
    input  ring_index_t         beat_index,
    output logic                checked_valid,
    output desc_checked_t       checked,
    output logic          [1:0] check_count
);

  localparam int unsigned DESC_WORD_W = 32;
  localparam int unsigned END_W = ADDR_W + 1;

  typedef struct packed {
    desc_fields_t fields;
    ring_index_t  index;
  } stage1_t;

  // A table of n entries may end at exactly 2^40.
  function automatic logic table_past_limit(input addr_t table_addr, input page_t pages);
    logic [END_W-1:0] table_end;
    table_end = {1'b0, table_addr} + END_W'({pages, 2'b00});
    return table_end[ADDR_W] && (table_end[ADDR_W-1:0] != '0);
  endfunction

  // DECODE
  // Only words 0 to 2 and 4 to 11 carry fields; the rest are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_W/DESC_WORD_W-1:0][DESC_WORD_W-1:0] beat_words;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_fields_t beat_fields;

  assign beat_words = beat_data;

  always_comb begin
    beat_fields.opcode      = beat_words[0][3:0];
    beat_fields.irq         = beat_words[0][9];
    beat_fields.format      = beat_words[0][17:16];
    beat_fields.cookie      = beat_words[1];
    beat_fields.pages       = beat_words[2][PAGES_W-1:0];
    beat_fields.last_tokens = beat_words[2][16+:TOKENS_W];
    beat_fields.src_table   = {beat_words[5][ADDR_W-33:0], beat_words[4]};
    beat_fields.dst_table   = {beat_words[7][ADDR_W-33:0], beat_words[6]};
    beat_fields.src_pool    = {beat_words[9][ADDR_W-33:0], beat_words[8]};
    beat_fields.dst_pool    = {beat_words[11][ADDR_W-33:0], beat_words[10]};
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
  desc_checked_t next_checked;

  always_comb begin
    desc_fields_t fields;
    logic align_bad;
    logic range_bad;
    fields = stage_s1.fields;

    align_bad = fields.src_table[TABLE_ALIGN_W-1:0] != '0 ||
        fields.dst_table[TABLE_ALIGN_W-1:0] != '0 || fields.src_pool[POOL_ALIGN_W-1:0] != '0 ||
        fields.dst_pool[POOL_ALIGN_W-1:0] != '0;
    range_bad = table_past_limit(fields.src_table, fields.pages) ||
        table_past_limit(fields.dst_table, fields.pages);

    next_checked.fields = fields;
    next_checked.index = stage_s1.index;
    if (fields.opcode != OP_QUANTIZE) next_checked.status = STATUS_BAD_OPCODE;
    else if (fields.format > 2'(FMT_E5M2)) next_checked.status = STATUS_BAD_FORMAT;
    else if (fields.pages == '0) next_checked.status = STATUS_BAD_PAGES;
    else if (fields.last_tokens == '0 || fields.last_tokens > TOKENS_W'(TOKENS))
      next_checked.status = STATUS_BAD_TOKENS;
    else if (align_bad) next_checked.status = STATUS_BAD_ALIGN;
    else if (range_bad) next_checked.status = STATUS_BAD_ADDRESS;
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

  // The buffer credit keeps at most two descriptors in these stages.
  assign check_count = 2'(valid_s1) + 2'(checked_valid);

endmodule
