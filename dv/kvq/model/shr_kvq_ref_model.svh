// Transaction-level model of quantize jobs, with the arithmetic as static functions.

// STATUS CODES
localparam logic [7:0] KVQ_OK = 8'h00;
localparam logic [7:0] KVQ_BAD_OPCODE = 8'h01;
localparam logic [7:0] KVQ_BAD_FORMAT = 8'h02;
localparam logic [7:0] KVQ_BAD_PAGES = 8'h03;
localparam logic [7:0] KVQ_BAD_TOKENS = 8'h04;
localparam logic [7:0] KVQ_BAD_ALIGN = 8'h05;
localparam logic [7:0] KVQ_BAD_ADDRESS = 8'h06;
localparam logic [7:0] KVQ_ADDRESS_FAULT = 8'h08;

// READ CLASSES AND WRITE POINTS
localparam int KVQ_CLASS_SRC_TABLE = 1;
localparam int KVQ_CLASS_DST_TABLE = 2;
localparam int KVQ_CLASS_KEY = 3;
localparam int KVQ_CLASS_VALUE = 4;
localparam int KVQ_POINT_KEY = 1;
localparam int KVQ_POINT_VALUE = 2;
localparam int KVQ_POINT_TRAILER = 3;
localparam int KVQ_POINT_COMPLETION = 4;

// LAYOUTS
localparam longint unsigned KVQ_ADDR_LIMIT = 64'd1 << 40;
localparam longint unsigned KVQ_SRC_FRAME = 8704;
localparam longint unsigned KVQ_SRC_V = 4096;
localparam longint unsigned KVQ_SRC_LAST = 8191;
localparam longint unsigned KVQ_DST_FRAME = 4608;
localparam longint unsigned KVQ_DST_V = 2048;
localparam longint unsigned KVQ_DST_TRAILER = 4096;
localparam longint unsigned KVQ_DST_LAST = 4415;
localparam longint unsigned KVQ_DST_WRITTEN = 4416;

class shr_kvq_ref_model;

  shr_kvq_mem_view mem;

  function new(shr_kvq_mem_view mem);
    this.mem = mem;
  endfunction

  // SCALE
  // Largest magnitude of the finite normal values of the valid tokens.
  static function logic [14:0] max_magnitude(const ref shr_kvq_half_t values, input int tokens);
    logic [14:0] largest;
    logic [14:0] magnitude;
    largest = '0;
    for (int token = 0; token < tokens; token++) begin
      for (int channel = 0; channel < 128; channel++) begin
        magnitude = values[token][channel][14:0];
        if (magnitude[14:7] != 8'h00 && magnitude[14:7] != 8'hff && magnitude > largest)
          largest = magnitude;
      end
    end
    return largest;
  endfunction

  static function int scale_from_magnitude(logic [14:0] magnitude, shr_kvq_format_e format);
    int emax;
    int scale;
    if (magnitude == '0) return 0;
    emax  = format == KVQ_E5M2 ? 15 : 8;
    scale = int'(magnitude[14:7]) - 127 - emax;
    if (magnitude[6:0] > 7'h60) scale++;
    if (scale < -126) scale = -126;
    return scale;
  endfunction

  // Scale exponent s of a half from its values and its valid token count.
  static function int scale_exponent(const ref shr_kvq_half_t values, input int tokens,
                                     input shr_kvq_format_e format);
    return scale_from_magnitude(max_magnitude(values, tokens), format);
  endfunction

  static function logic [31:0] scale_bits(int scale);
    return 32'(scale + 127) << 23;
  endfunction

  // CONVERSION
  // One BF16 value of a valid token to an FP8 code at scale 2^scale.
  static function logic [7:0] to_fp8(logic [15:0] value, int scale, shr_kvq_format_e format);
    bit sign;
    int exponent;
    int mantissa_bits;
    int bias;
    int min_exponent;
    int drop;
    int significand;
    int quotient;
    int remainder;
    int code;
    sign = value[15];
    mantissa_bits = format == KVQ_E5M2 ? 2 : 3;
    bias = format == KVQ_E5M2 ? 15 : 7;
    min_exponent = 1 - bias;

    if (value[14:7] == 8'h00) return {sign, 7'h00};
    if (value[14:7] == 8'hff) begin
      if (value[6:0] != 7'h00) return {sign, format == KVQ_E5M2 ? 7'h7e : 7'h7f};
      return {sign, format == KVQ_E5M2 ? 7'h7c : 7'h7e};
    end

    // value x 2^-scale = significand x 2^(exponent - 7)
    exponent = int'(value[14:7]) - 127 - scale;
    significand = 128 + int'(value[6:0]);
    drop = 7 - mantissa_bits;
    if (exponent < min_exponent) drop += min_exponent - exponent;
    if (drop > 12) drop = 12;  // beyond the significand, it all rounds to zero

    quotient  = significand >> drop;
    remainder = significand - (quotient << drop);
    if (remainder > (1 << (drop - 1)) || (remainder == (1 << (drop - 1)) && quotient[0]))
      quotient++;

    // A carry out of the significand moves into the exponent field by itself.
    if (exponent >= min_exponent)
      code = ((exponent + bias) << mantissa_bits) + quotient - (1 << mantissa_bits);
    else code = quotient;
    return {sign, 7'(code)};
  endfunction

  static function bit is_nonfinite(logic [15:0] value);
    return value[14:7] == 8'hff;
  endfunction

  // Codes of a half, with masked tokens as 0x00.
  static function void quantize_half(const ref shr_kvq_half_t values, input int tokens,
                                     input shr_kvq_format_e format, output shr_kvq_codes_t codes,
                                     output int scale, output bit nonfinite);
    scale = scale_exponent(values, tokens, format);
    nonfinite = 1'b0;
    for (int token = 0; token < 16; token++) begin
      for (int channel = 0; channel < 128; channel++) begin
        if (token < tokens) begin
          codes[token][channel] = to_fp8(values[token][channel], scale, format);
          if (is_nonfinite(values[token][channel])) nonfinite = 1'b1;
        end else codes[token][channel] = 8'h00;
      end
    end
  endfunction

  // SUMMARY
  static function bit code_is_nan(logic [7:0] code, shr_kvq_format_e format);
    if (format == KVQ_E5M2) return code[6:0] > 7'h7c;
    return code[6:0] == 7'h7f;
  endfunction

  // Order of the values that codes stand for, with -0 below +0. Meaningless for NaN codes.
  static function int code_rank(logic [7:0] code);
    return code[7] ? -1 - int'(code[6:0]) : int'(code[6:0]);
  endfunction

  static function void key_summary(const ref shr_kvq_codes_t codes, input int tokens,
                                   input shr_kvq_format_e format, output logic [7:0] minimum[128],
                                   output logic [7:0] maximum[128]);
    bit found;
    logic [7:0] code;
    for (int channel = 0; channel < 128; channel++) begin
      found = 1'b0;
      minimum[channel] = format == KVQ_E5M2 ? 8'h7e : 8'h7f;
      maximum[channel] = minimum[channel];
      for (int token = 0; token < tokens; token++) begin
        code = codes[token][channel];
        if (code_is_nan(code, format)) continue;
        if (!found || code_rank(code) < code_rank(minimum[channel])) minimum[channel] = code;
        if (!found || code_rank(code) > code_rank(maximum[channel])) maximum[channel] = code;
        found = 1'b1;
      end
    end
  endfunction

  // BEATS
  // The 32 write beats of one half's codes, in address order.
  static function void code_beats(const ref shr_kvq_codes_t codes, output shr_kvq_line_t beats[32]);
    for (int beat = 0; beat < 32; beat++) begin
      for (int channel = 0; channel < 64; channel++)
      beats[beat][8*channel+:8] = codes[beat/2][64*(beat%2)+channel];
    end
  endfunction

  static function void trailer_beats(logic [7:0] minimum[128], logic [7:0] maximum[128],
                                     int key_scale, int value_scale, int tokens,
                                     shr_kvq_format_e format, output shr_kvq_line_t beats[5]);
    for (int beat = 0; beat < 4; beat++) begin
      beats[beat] = '0;
      for (int channel = 0; channel < 32; channel++) begin
        beats[beat][8*channel+:8] = minimum[32*beat+channel];
        beats[beat][8*(32+channel)+:8] = maximum[32*beat+channel];
      end
    end
    beats[4] = '0;
    beats[4][31:0] = scale_bits(key_scale);
    beats[4][63:32] = scale_bits(value_scale);
    beats[4][71:64] = 8'(tokens);
    beats[4][79:72] = 8'(format);
  endfunction

  // VALIDATION
  static function logic [7:0] validate(shr_kvq_desc desc);
    if (desc.opcode != 4'd1) return KVQ_BAD_OPCODE;
    if (desc.format > 2'd1) return KVQ_BAD_FORMAT;
    if (desc.pages == 16'd0) return KVQ_BAD_PAGES;
    if (desc.last_tokens == 5'd0 || desc.last_tokens > 5'd16) return KVQ_BAD_TOKENS;
    if (desc.src_table[5:0] != 0 || desc.dst_table[5:0] != 0 || desc.src_pool[8:0] != 0 ||
        desc.dst_pool[8:0] != 0)
      return KVQ_BAD_ALIGN;
    if (desc.src_table + 4 * longint'(desc.pages) > KVQ_ADDR_LIMIT ||
        desc.dst_table + 4 * longint'(desc.pages) > KVQ_ADDR_LIMIT)
      return KVQ_BAD_ADDRESS;
    return KVQ_OK;
  endfunction

  static function logic [7:0] read_status(int read_class, bit decerr);
    return 8'(decerr ? 8'h20 + read_class : 8'h10 + read_class);
  endfunction

  static function logic [7:0] write_status(int point, bit decerr);
    return 8'(decerr ? 8'h40 + point : 8'h30 + point);
  endfunction

  // PAGE READS
  // Response of a half: DECERR when any beat answered DECERR, else SLVERR when any
  // answered SLVERR, else OKAY.
  function logic [1:0] half_resp(longint unsigned first);
    logic [1:0] worst;
    logic [1:0] resp;
    worst = 2'b00;
    for (int beat = 0; beat < 64; beat++) begin
      resp = mem.read_resp(first + 64 * beat);
      if (resp == 2'b11) worst = 2'b11;
      else if (resp == 2'b10 && worst != 2'b11) worst = 2'b10;
    end
    return worst;
  endfunction

  // Reads the frame numbers of page i and returns the read status of the page.
  function logic [7:0] page_read_status(shr_kvq_desc desc, int page, output longint unsigned src,
                                        output longint unsigned dst);
    longint unsigned src_beat;
    longint unsigned dst_beat;
    logic [1:0] resp;
    shr_kvq_line_t line;
    src = 0;
    dst = 0;
    src_beat = (desc.src_table + 4 * page) & ~longint'(63);
    dst_beat = (desc.dst_table + 4 * page) & ~longint'(63);

    resp = mem.read_resp(src_beat);
    if (resp[1]) return read_status(KVQ_CLASS_SRC_TABLE, resp[0]);
    resp = mem.read_resp(dst_beat);
    if (resp[1]) return read_status(KVQ_CLASS_DST_TABLE, resp[0]);

    line = mem.read_line(src_beat);
    src  = desc.src_pool + KVQ_SRC_FRAME * longint'(line[32*(page%16)+:32]);
    line = mem.read_line(dst_beat);
    dst  = desc.dst_pool + KVQ_DST_FRAME * longint'(line[32*(page%16)+:32]);
    if (src + KVQ_SRC_LAST >= KVQ_ADDR_LIMIT) return KVQ_ADDRESS_FAULT;
    if (dst + KVQ_DST_LAST >= KVQ_ADDR_LIMIT) return KVQ_ADDRESS_FAULT;

    resp = half_resp(src);
    if (resp[1]) return read_status(KVQ_CLASS_KEY, resp[0]);
    resp = half_resp(src + KVQ_SRC_V);
    if (resp[1]) return read_status(KVQ_CLASS_VALUE, resp[0]);
    return KVQ_OK;
  endfunction

  function void read_half(longint unsigned first, output shr_kvq_half_t values);
    shr_kvq_line_t line;
    for (int word = 0; word < 64; word++) begin
      line = mem.read_line(first + 64 * word);
      for (int lane = 0; lane < 32; lane++) values[word/4][32*(word%4)+lane] = line[16*lane+:16];
    end
  endfunction

  // Status of the first failing write burst of a page, OKAY when none fails.
  function logic [7:0] page_write_status(longint unsigned dst, bit key_only);
    logic [1:0] resp;
    for (int burst = 0; burst < 4; burst++) begin
      resp = mem.write_resp(dst + 512 * burst);
      if (resp[1]) return write_status(KVQ_POINT_KEY, resp[0]);
    end
    if (key_only) return KVQ_OK;
    for (int burst = 0; burst < 4; burst++) begin
      resp = mem.write_resp(dst + KVQ_DST_V + 512 * burst);
      if (resp[1]) return write_status(KVQ_POINT_VALUE, resp[0]);
    end
    resp = mem.write_resp(dst + KVQ_DST_TRAILER);
    if (resp[1]) return write_status(KVQ_POINT_TRAILER, resp[0]);
    return KVQ_OK;
  endfunction

  // JOB
  function shr_kvq_expect run(shr_kvq_desc desc, int unsigned desc_index);
    shr_kvq_expect expect_;
    shr_kvq_format_e format;
    int pages;
    int tokens;
    logic [7:0] status;
    longint unsigned src;
    longint unsigned dst;
    longint unsigned frames[$];
    bit page_nonfinite[$];
    shr_kvq_write_t page_lines[$];
    shr_kvq_write_t line;
    int lines_of_page[$];  // first index in page_lines of each page

    expect_ = new();
    expect_.cookie = desc.cookie;
    expect_.opcode = desc.opcode;
    expect_.desc_index = desc_index;
    expect_.irq = desc.irq;
    expect_.status = validate(desc);
    if (expect_.status != KVQ_OK) return expect_;

    pages = int'(desc.pages);
    format = shr_kvq_format_e'(desc.format[0]);
    expect_.page_count = pages;
    expect_.read_fail_page = pages;
    expect_.write_fail_page = pages;

    // Pages in order up to the first read failure
    for (int page = 0; page < pages; page++) begin
      status = page_read_status(desc, page, src, dst);
      if (status != KVQ_OK) begin
        expect_.read_fail_page   = page;
        expect_.read_fail_status = status;
        if (status == read_status(
                KVQ_CLASS_VALUE, 1'b0
            ) || status == read_status(
                KVQ_CLASS_VALUE, 1'b1
            ))
          frames.push_back(dst);
        break;
      end
      tokens = page == pages - 1 ? int'(desc.last_tokens) : 16;
      frames.push_back(dst);
      lines_of_page.push_back(page_lines.size());
      page_nonfinite.push_back(page_lines_of(src, dst, tokens, format, page_lines));
    end

    // A V failure leaves the K codes of its page optional
    if (frames.size() > expect_.read_fail_page) begin
      shr_kvq_half_t values;
      shr_kvq_codes_t codes;
      shr_kvq_line_t beats[32];
      int scale;
      bit nonfinite;
      void'(page_read_status(desc, expect_.read_fail_page, src, dst));
      read_half(src, values);
      tokens = expect_.read_fail_page == pages - 1 ? int'(desc.last_tokens) : 16;
      quantize_half(values, tokens, format, codes, scale, nonfinite);
      code_beats(codes, beats);
      for (int beat = 0; beat < 32; beat++) begin
        line.addr = dst + 64 * beat;
        line.data = beats[beat];
        expect_.optional_lines.push_back(line);
      end
    end

    // First failing write burst, in write order
    for (int page = 0; page < frames.size(); page++) begin
      status = page_write_status(frames[page], page == expect_.read_fail_page);
      if (status != KVQ_OK) begin
        expect_.write_fail_page   = page;
        expect_.write_fail_status = status;
        break;
      end
    end

    // The lower failing page decides, the read failure on a tie
    if (expect_.write_fail_page < expect_.read_fail_page) begin
      expect_.status = expect_.write_fail_status;
      expect_.pages  = expect_.write_fail_page;
    end else begin
      expect_.status = expect_.read_fail_status;
      expect_.pages  = expect_.read_fail_page;
    end
    for (int page = 0; page < expect_.pages; page++)
    if (page_nonfinite[page]) expect_.nonfinite = 1'b1;

    // Undefined frames, then the lines of the counted pages outside them
    for (int page = expect_.pages; page < frames.size(); page++) begin
      shr_kvq_range_t range;
      range.first = frames[page];
      range.bytes = page == expect_.read_fail_page ? KVQ_DST_V : KVQ_DST_WRITTEN;
      expect_.undefined.push_back(range);
    end
    for (int page = 0; page < expect_.pages; page++) begin
      for (int index = lines_of_page[page]; index < lines_of_page[page] + 69; index++) begin
        if (!expect_.is_undefined(page_lines[index].addr))
          expect_.lines.push_back(page_lines[index]);
      end
    end
    return expect_;
  endfunction

  // Appends the 69 lines of one page and returns its non-finite flag.
  function bit page_lines_of(longint unsigned src, longint unsigned dst, int tokens,
                             shr_kvq_format_e format, ref shr_kvq_write_t lines[$]);
    shr_kvq_half_t key_values;
    shr_kvq_half_t value_values;
    shr_kvq_codes_t key_codes;
    shr_kvq_codes_t value_codes;
    shr_kvq_line_t beats[32];
    shr_kvq_line_t trailer[5];
    logic [7:0] minimum[128];
    logic [7:0] maximum[128];
    shr_kvq_write_t line;
    int key_scale;
    int value_scale;
    bit key_nonfinite;
    bit value_nonfinite;

    read_half(src, key_values);
    read_half(src + KVQ_SRC_V, value_values);
    quantize_half(key_values, tokens, format, key_codes, key_scale, key_nonfinite);
    quantize_half(value_values, tokens, format, value_codes, value_scale, value_nonfinite);
    key_summary(key_codes, tokens, format, minimum, maximum);

    code_beats(key_codes, beats);
    for (int beat = 0; beat < 32; beat++) begin
      line.addr = dst + 64 * beat;
      line.data = beats[beat];
      lines.push_back(line);
    end
    code_beats(value_codes, beats);
    for (int beat = 0; beat < 32; beat++) begin
      line.addr = dst + KVQ_DST_V + 64 * beat;
      line.data = beats[beat];
      lines.push_back(line);
    end
    trailer_beats(minimum, maximum, key_scale, value_scale, tokens, format, trailer);
    for (int beat = 0; beat < 5; beat++) begin
      line.addr = dst + KVQ_DST_TRAILER + 64 * beat;
      line.data = trailer[beat];
      lines.push_back(line);
    end
    return key_nonfinite || value_nonfinite;
  endfunction

endclass
