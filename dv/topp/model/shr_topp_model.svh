// Transaction-level model of one top-p or greedy job, pass by pass.
class shr_topp_model;

  localparam int BINS = 128;
  localparam int TABLE_SIZE = 512;
  localparam int TABLE_FRACTION = 120;  // fraction bits of the fixed-point roots
  localparam int TABLE_SLACK = 4096;  // bound on their error, in units of 2^-120

  // RESULTS OF THE LAST PREDICT
  // A value is left at zero, or -1 for b1 and k*, when the job ended before
  // the step that forms it.
  logic [7:0] status;
  int unsigned pass;
  bit skipped;
  logic [31:0] m;
  int unsigned argmax;
  longint unsigned total;  // Z
  longint unsigned target;  // T
  int b1;
  int key_limit;  // k*, the last key of b1 after a skip
  longint unsigned nucleus_weight;  // S
  int unsigned count;
  longint unsigned r;
  int unsigned token;
  int keys[];  // keys of the pass-2 sweep, -1 for a token without one

  static longint unsigned weight_table[TABLE_SIZE];
  static bit table_ready = 0;

  function new();
    build_table();
  endfunction

  // WEIGHT TABLE
  // R[f] = round(2^(31 - f/512)) = round(2^30 * 2^(g/512)) with g = 512 - f.
  // The roots 2^(1/2^j) are floors of integer square roots, so the product is
  // a lower bound within TABLE_SLACK units. An entry is taken only when both
  // ends of that interval round alike.
  static function logic [255:0] isqrt(logic [255:0] value);
    logic [255:0] result;
    logic [255:0] place;
    result = '0;
    place  = 256'd1 << 254;
    while (place > value) place = place >> 2;
    while (place != 0) begin
      if (value >= result + place) begin
        value  = value - (result + place);
        result = (result >> 1) + place;
      end else begin
        result = result >> 1;
      end
      place = place >> 2;
    end
    return result;
  endfunction

  static function void build_table();
    logic [255:0] roots[10];
    logic [255:0] product;
    logic [255:0] half;
    int g;
    if (table_ready) return;
    roots[0] = 256'd2 << TABLE_FRACTION;
    for (int j = 1; j < 10; j++) roots[j] = isqrt(roots[j-1] << TABLE_FRACTION);
    half = 256'd1 << (TABLE_FRACTION - 31);
    weight_table[0] = 64'd1 << 31;
    for (int f = 1; f < TABLE_SIZE; f++) begin
      g = TABLE_SIZE - f;
      product = 256'd1 << TABLE_FRACTION;
      for (int bit_index = 0; bit_index < 9; bit_index++) begin
        if (g[bit_index]) product = (product * roots[9-bit_index]) >> TABLE_FRACTION;
      end
      if (((product + half) >> (TABLE_FRACTION - 30)) !=
          ((product + TABLE_SLACK + half) >> (TABLE_FRACTION - 30)))
        $fatal(1, "shr_topp_model: weight table entry %0d too close to a rounding tie", f);
      weight_table[f] = 64'((product + half) >> (TABLE_FRACTION - 30));
    end
    table_ready = 1;
  endfunction

  static function longint unsigned weight_of(int key);
    build_table();
    return weight_table[key%TABLE_SIZE] >> (key / TABLE_SIZE);
  endfunction

  // LOGITS
  static function bit is_error_value(logic [31:0] value);  // NaN or +inf
    return value[30:23] == 8'hff && (value[22:0] != 0 || !value[31]);
  endfunction

  static function bit is_finite(logic [31:0] value);
    return value[30:23] != 8'hff;
  endfunction

  // Signed order of a finite logit after the flush, with both zeros at 0
  static function longint order_of(logic [31:0] value);
    if (value[30:23] == 8'h00) return 0;
    return value[31] ? -longint'(value[30:0]) : longint'(value[30:0]);
  endfunction

  static function logic [31:0] flush(logic [31:0] value);
    return value[30:23] == 8'h00 ? {value[31], 31'd0} : value;
  endfunction

  // A logit that a pass after pass 1 must not see
  static function bit is_changed(logic [31:0] value, logic [31:0] m);
    if (is_error_value(value)) return 1;
    return is_finite(value) && order_of(value) > order_of(m);
  endfunction

  // Key of a finite logit at or below m, or -1 when it has none.
  static function int key_of(logic [31:0] logit, logic [31:0] m, logic [31:0] scale);
    logic [31:0] difference;
    logic [31:0] x;
    int exponent;
    if (!is_finite(logit)) return -1;
    difference = shr_ref_fp::add(logit, shr_ref_fp::negate(m));
    x = shr_ref_fp::mul(difference, scale);
    exponent = int'(x[30:23]);

    // -x >= 32, or -inf
    if (exponent >= 132) return -1;
    if (exponent == 0) return 0;
    return int'({1'b1, x[22:0]} >> (141 - exponent));
  endfunction

  // JOB
  local logic [31:0] sweep_logits[];  // logits of the pass-2 sweep, for reusing keys

  local function void finish(logic [7:0] code, int unsigned pass_number);
    status = code;
    pass   = pass_number;
  endfunction

  // Key of token index in a later sweep, from pass 2 where the logit is the same
  local function int later_key(logic [31:0] logit, int unsigned index, logic [31:0] scale);
    if (logit == sweep_logits[index]) return keys[index];
    return key_of(logit, m, scale);
  endfunction

  local static function int unsigned beat_end(int unsigned beat, int unsigned length);
    return (beat + 1) * TOPP_LANES < length ? (beat + 1) * TOPP_LANES : length;
  endfunction

  local function logic [7:0] validate(topp_desc_t desc);
    bit sample;
    sample = desc.opcode == TOPP_OP_SAMPLE;
    if (desc.opcode != TOPP_OP_SAMPLE && desc.opcode != TOPP_OP_GREEDY)
      return TOPP_STATUS_BAD_OPCODE;
    if (desc.length < 1 || desc.length > TOPP_LENGTH_MAX) return TOPP_STATUS_BAD_LENGTH;
    if (desc.row[5:0] != 0) return TOPP_STATUS_BAD_ALIGN;
    if (longint'(desc.row) + 4 * longint'(desc.length) > TOPP_ADDR_LIMIT)
      return TOPP_STATUS_BAD_ADDRESS;
    if (sample && (desc.scale[31] || desc.scale[30:23] == 8'h00 || desc.scale[30:23] == 8'hff))
      return TOPP_STATUS_BAD_SCALE;
    if (sample && (desc.top_p < 1 || desc.top_p > TOPP_TOP_P_ONE)) return TOPP_STATUS_BAD_TOP_P;
    return TOPP_STATUS_OK;
  endfunction

  // The record the block must write for this descriptor. Pass p reads sweep p,
  // except that after a skip pass 4 reads sweep 3.
  function topp_record_t predict(topp_desc_t desc, int unsigned desc_index, shr_topp_row row);
    topp_record_t record;
    status = TOPP_STATUS_OK;
    pass = 0;
    skipped = 0;
    m = '0;
    argmax = 0;
    total = 0;
    target = 0;
    b1 = -1;
    key_limit = -1;
    nucleus_weight = 0;
    count = 0;
    r = 0;
    token = 0;
    keys.delete();

    status = validate(desc);
    if (status == TOPP_STATUS_OK) begin
      if (desc.length > row.logits.size())
        $error("shr_topp_model: descriptor V = %0d, row holds %0d", desc.length, row.logits.size());
      run(desc, row);
    end

    record = '0;
    record.cookie = desc.cookie;
    record.status = status;
    record.opcode = desc.opcode;
    record.pass = 3'(pass);
    record.skipped = skipped;
    record.desc_index = 16'(desc_index);
    if (status == TOPP_STATUS_OK) begin
      record.token = 18'(token);
      record.argmax = 18'(argmax);
      record.max = m;
      record.nucleus = 19'(desc.opcode == TOPP_OP_GREEDY ? 0 : count);
    end
    return record;
  endfunction

  local function void run(topp_desc_t desc, shr_topp_row row);
    int unsigned length;
    int unsigned beats;
    logic [1:0] resp;
    logic [31:0] logit;
    logic [81:0] product;
    longint unsigned bin_weight[BINS];
    int unsigned bin_count[BINS];
    longint unsigned running;
    int unsigned running_count;
    int sweep_keys[];
    int key;
    int sample_sweep;
    logic [31:0] maximum;
    int unsigned maximum_index;
    bit found;

    length = desc.length;
    beats  = (length + TOPP_LANES - 1) / TOPP_LANES;

    // PASS 1: MAXIMUM
    found  = 0;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      resp = row.resp(1, beat);
      if (resp != TOPP_RESP_OKAY) begin
        finish(topp_read_status(resp), 1);
        return;
      end
      for (int unsigned i = beat * TOPP_LANES; i < beat_end(beat, length); i++) begin
        logit = row.logit(1, i);
        if (is_error_value(logit)) begin
          finish(TOPP_STATUS_NONFINITE, 1);
          return;
        end
        if (is_finite(logit) && (!found || order_of(logit) > order_of(maximum))) begin
          maximum = flush(logit);
          maximum_index = i;
          found = 1;
        end
      end
    end
    if (!found) begin
      finish(TOPP_STATUS_NO_FINITE, 1);
      return;
    end
    m = maximum;
    argmax = maximum_index;
    if (desc.opcode == TOPP_OP_GREEDY) begin
      token = argmax;
      finish(TOPP_STATUS_OK, 1);
      return;
    end

    // PASS 2: KEYS, Z, TARGET AND COARSE BIN
    sweep_keys   = new[length];
    sweep_logits = new[length];
    foreach (bin_weight[bin]) begin
      bin_weight[bin] = 0;
      bin_count[bin]  = 0;
    end
    running = 0;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      resp = row.resp(2, beat);
      if (resp != TOPP_RESP_OKAY) begin
        finish(topp_read_status(resp), 2);
        return;
      end
      for (int unsigned i = beat * TOPP_LANES; i < beat_end(beat, length); i++) begin
        logit = row.logit(2, i);
        if (is_changed(logit, m)) begin
          finish(TOPP_STATUS_CHANGED, 2);
          return;
        end
        key = key_of(logit, m, desc.scale);
        sweep_keys[i] = key;
        sweep_logits[i] = logit;
        if (key >= 0) begin
          bin_weight[key/BINS] += weight_of(key);
          bin_count[key/BINS]++;
          running += weight_of(key);
        end
      end
    end
    keys  = sweep_keys;
    total = running;
    if (total == 0) begin
      finish(TOPP_STATUS_CHANGED, 2);
      return;
    end

    product = 82'(desc.top_p) * 82'(total);
    target = longint'((product + 82'(65535)) >> 16);
    running = 0;
    running_count = 0;
    for (int bin = 0; bin < BINS; bin++) begin
      if (running + bin_weight[bin] >= target) begin
        b1 = bin;
        break;
      end
      running += bin_weight[bin];
      running_count += bin_count[bin];
    end

    // Bin b1 holds one token: pass 3 is skipped and the pass-3 sweep is used as pass 4.
    if (bin_count[b1] == 1) begin
      skipped = 1;
      key_limit = b1 * BINS + BINS - 1;
      nucleus_weight = running + bin_weight[b1];
      count = running_count + 1;
    end else begin

      // PASS 3: FINE BIN WITHIN b1
      foreach (bin_weight[bin]) begin
        bin_weight[bin] = 0;
        bin_count[bin]  = 0;
      end
      for (int unsigned beat = 0; beat < beats; beat++) begin
        resp = row.resp(3, beat);
        if (resp != TOPP_RESP_OKAY) begin
          finish(topp_read_status(resp), 3);
          return;
        end
        for (int unsigned i = beat * TOPP_LANES; i < beat_end(beat, length); i++) begin
          logit = row.logit(3, i);
          if (is_changed(logit, m)) begin
            finish(TOPP_STATUS_CHANGED, 3);
            return;
          end
          key = later_key(logit, i, desc.scale);
          if (key >= 0 && key / BINS == b1) begin
            bin_weight[key%BINS] += weight_of(key);
            bin_count[key%BINS]++;
          end
        end
      end
      for (int bin = 0; bin < BINS; bin++) begin
        running += bin_weight[bin];
        running_count += bin_count[bin];
        if (running >= target) begin
          key_limit = b1 * BINS + bin;
          nucleus_weight = running;
          count = running_count;
          break;
        end
      end
      if (key_limit < 0) begin
        finish(TOPP_STATUS_CHANGED, 3);
        return;
      end
    end

    // PASS 4: SAMPLE
    // Every lane of a beat is judged before the token is looked for in it.
    product = 82'(desc.draw) * 82'(nucleus_weight);
    r = longint'(product >> 32);
    sample_sweep = skipped ? 3 : 4;
    running = 0;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      resp = row.resp(sample_sweep, beat);
      if (resp != TOPP_RESP_OKAY) begin
        finish(topp_read_status(resp), 4);
        return;
      end
      for (int unsigned i = beat * TOPP_LANES; i < beat_end(beat, length); i++) begin
        if (is_changed(row.logit(sample_sweep, i), m)) begin
          finish(TOPP_STATUS_CHANGED, 4);
          return;
        end
      end
      for (int unsigned i = beat * TOPP_LANES; i < beat_end(beat, length); i++) begin
        key = later_key(row.logit(sample_sweep, i), i, desc.scale);
        if (key >= 0 && key <= key_limit) begin
          running += weight_of(key);
          if (running > r) begin
            token = i;
            finish(TOPP_STATUS_OK, 4);
            return;
          end
        end
      end
    end
    finish(TOPP_STATUS_CHANGED, 4);
  endfunction

  // One line of the last predict, for messages
  function string describe();
    return $sformatf(
        "status %02h pass %0d skipped %0d m %08h argmax %0d Z %0d T %0d b1 %0d k* %0d S %0d count %0d r %0d token %0d",
        status,
        pass,
        skipped,
        m,
        argmax,
        total,
        target,
        b1,
        key_limit,
        nucleus_weight,
        count,
        r,
        token
    );
  endfunction

endclass
