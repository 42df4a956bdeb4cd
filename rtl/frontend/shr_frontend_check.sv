// Descriptor decode and validation pipeline.
module shr_frontend_check
  import shr_pkg::*;
  import shr_frontend_pkg::*;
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

  localparam int unsigned WORD_W = 32;
  localparam logic [TOPK_W:0] FORCED = (TOPK_W + 1)'(FORCED_PAGES);

  typedef struct packed {
    desc_fields_t fields;
    ring_index_t  index;
  } stage1_t;

  typedef struct packed {
    desc_fields_t fields;
    ring_index_t index;
    count_t pages;
    logic [4:0] last_tokens;
    logic [TOPK_W:0] topk_forced;
    status_t field_status;  // opcode, heads, topk and length rules
    logic align_bad;
    logic rows_bad;  // query and output, or the append's block table
  } stage2_t;

  typedef struct packed {
    desc_fields_t fields;
    ring_index_t index;
    count_t pages;
    logic [4:0] last_tokens;
    logic full_select;
    count_t selected;
    logic [LIST_BEATS_W-1:0] list_beats;
    status_t field_status;
    logic align_bad;
    logic range_bad;  // every region but the page list
  } stage3_t;

  // An end at exactly 2^40 is allowed.
  function automatic logic ends_past_limit(input addr_t base, input logic [ADDR_W:0] size);
    logic [ADDR_W:0] region_end;
    region_end = {1'b0, base} + size;
    return region_end[ADDR_W] && (region_end[ADDR_W-1:0] != '0);
  endfunction

  // DECODE
  // Word 15 of a descriptor is reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_W/WORD_W-1:0][WORD_W-1:0] beat_words;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_fields_t beat_fields;

  assign beat_words = beat_data;

  always_comb begin
    beat_fields.opcode         = beat_words[0][3:0];
    beat_fields.page_list      = beat_words[0][8];
    beat_fields.irq            = beat_words[0][9];
    beat_fields.cookie         = beat_words[1];
    beat_fields.heads          = beat_words[2][2:0];
    beat_fields.topk           = beat_words[2][16+:TOPK_W];
    beat_fields.length         = beat_words[3][LENGTH_W-1:0];
    beat_fields.block_table    = {beat_words[5][7:0], beat_words[4]};
    beat_fields.pool           = {beat_words[7][7:0], beat_words[6]};
    beat_fields.query          = {beat_words[9][7:0], beat_words[8]};
    beat_fields.output_addr    = {beat_words[11][7:0], beat_words[10]};
    beat_fields.page_list_addr = {beat_words[13][7:0], beat_words[12]};
    beat_fields.append_page    = beat_words[14][PAGE_W-1:0];
    beat_fields.append_slot    = beat_words[14][19:16];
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

  // STAGE 2
  logic valid_s2;
  stage2_t stage_s2;
  stage2_t next_s2;
  logic is_attend_s1;
  logic is_append_s1;
  // Only the quotient bits of the rounded sums are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LENGTH_W:0] length_round_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    desc_fields_t fields;
    fields = stage_s1.fields;
    is_attend_s1 = fields.opcode == OP_ATTEND;
    is_append_s1 = fields.opcode == OP_APPEND;
    length_round_s1 = {1'b0, fields.length} + (LENGTH_W + 1)'(TOKENS - 1);

    next_s2.fields = fields;
    next_s2.index = stage_s1.index;
    next_s2.pages = length_round_s1[4+:COUNT_W];
    next_s2.last_tokens = (fields.length[3:0] == 4'd0) ? 5'd16 : {1'b0, fields.length[3:0]};
    next_s2.topk_forced = {1'b0, fields.topk} + FORCED;

    // rules 1 and 2 in order
    if (!is_attend_s1 && !is_append_s1) next_s2.field_status = STATUS_BAD_OPCODE;
    else if (is_attend_s1 && (fields.heads == 3'd0 || fields.heads > 3'(HEADS)))
      next_s2.field_status = STATUS_BAD_HEADS;
    else if (is_attend_s1 && (fields.topk == '0 || fields.topk > TOPK_W'(TOPK_MAX)))
      next_s2.field_status = STATUS_BAD_TOPK;
    else if (is_attend_s1 && (fields.length == '0 || fields.length > LENGTH_W'(MAX_LENGTH)))
      next_s2.field_status = STATUS_BAD_LENGTH;
    else next_s2.field_status = STATUS_OK;

    // rule 3
    next_s2.align_bad = (fields.block_table[BLOCK_TABLE_ALIGN_W-1:0] != '0) ||
        (fields.pool[POOL_ALIGN_W-1:0] != '0);
    if (is_attend_s1) begin
      next_s2.align_bad = next_s2.align_bad || (fields.query[ROW_ALIGN_W-1:0] != '0) ||
          (fields.output_addr[ROW_ALIGN_W-1:0] != '0) ||
          (fields.page_list && (fields.page_list_addr[PAGE_LIST_ALIGN_W-1:0] != '0));
    end

    // rule 4, fixed-size regions
    if (is_attend_s1) begin
      next_s2.rows_bad = ends_past_limit(fields.query, (ADDR_W + 1)'({fields.heads, 8'd0})) ||
          ends_past_limit(fields.output_addr, (ADDR_W + 1)'({fields.heads, 8'd0}));
    end else begin
      next_s2.rows_bad = ends_past_limit(fields.block_table,
                                         (ADDR_W + 1)'({{1'b0, fields.append_page} + 14'd1, 2'd0}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1 && !flush;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) stage_s2 <= next_s2;
  end

  // STAGE 3
  logic valid_s3;
  stage3_t stage_s3;
  stage3_t next_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W:0] selected_round_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic is_attend;
    is_attend = stage_s2.fields.opcode == OP_ATTEND;

    next_s3.fields = stage_s2.fields;
    next_s3.index = stage_s2.index;
    next_s3.pages = stage_s2.pages;
    next_s3.last_tokens = stage_s2.last_tokens;
    next_s3.full_select = {1'b0, stage_s2.pages} <= (COUNT_W + 1)'(stage_s2.topk_forced);
    next_s3.selected = next_s3.full_select ? stage_s2.pages : COUNT_W'(stage_s2.topk_forced);
    selected_round_s2 = {1'b0, next_s3.selected} + (COUNT_W + 1)'(GROUP_CHANNELS - 1);
    next_s3.list_beats = selected_round_s2[PAGE_LIST_PER_BEAT_W+:LIST_BEATS_W];
    next_s3.field_status = stage_s2.field_status;
    next_s3.align_bad = stage_s2.align_bad;
    next_s3.range_bad = stage_s2.rows_bad;
    if (is_attend) begin
      next_s3.range_bad = stage_s2.rows_bad ||
          ends_past_limit(stage_s2.fields.block_table, (ADDR_W + 1)'({stage_s2.pages, 2'd0}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2 && !flush;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) stage_s3 <= next_s3;
  end

  // STAGE 4
  desc_checked_t next_checked;
  logic list_bad_s3;

  always_comb begin
    list_bad_s3 = (stage_s3.fields.opcode == OP_ATTEND) && stage_s3.fields.page_list &&
        ends_past_limit(stage_s3.fields.page_list_addr, (ADDR_W + 1)'({stage_s3.list_beats, 6'd0}));

    next_checked.fields = stage_s3.fields;
    next_checked.index = stage_s3.index;
    next_checked.pages = stage_s3.pages;
    next_checked.last_tokens = stage_s3.last_tokens;
    next_checked.full_select = stage_s3.full_select;
    next_checked.selected = stage_s3.selected;
    if (stage_s3.field_status != STATUS_OK) next_checked.status = stage_s3.field_status;
    else if (stage_s3.align_bad) next_checked.status = STATUS_BAD_ALIGN;
    else if (stage_s3.range_bad || list_bad_s3) next_checked.status = STATUS_BAD_ADDRESS;
    else next_checked.status = STATUS_OK;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checked_valid <= 1'b0;
    else checked_valid <= valid_s3 && !flush;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) checked <= next_checked;
  end

  // The buffer credit keeps at most two descriptors in these stages.
  assign check_count = 2'(valid_s1) + 2'(valid_s2) + 2'(valid_s3) + 2'(checked_valid);

endmodule
