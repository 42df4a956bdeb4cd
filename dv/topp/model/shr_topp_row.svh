// One row of logits as each of the four sweeps of a job reads it.
class shr_topp_row;

  int unsigned length;  // V
  logic [31:0] logits[];  // the row in memory before the job

  local logic [31:0] overrides[longint unsigned];  // by sweep and index
  local logic [1:0] errors[longint unsigned];  // by sweep and beat

  function new(int unsigned length = 0);
    this.length = length;
    logits = new[length];
    foreach (logits[i]) logits[i] = 32'd0;
  endfunction

  local static function longint unsigned slot(int unsigned sweep, int unsigned position);
    return (longint'(sweep) << 32) | longint'(position);
  endfunction

  local function bit check_sweep(int unsigned sweep);
    if (sweep >= 1 && sweep <= 4) return 1;
    $error("shr_topp_row: sweep %0d is not 1 to 4", sweep);
    return 0;
  endfunction

  function void set_logit(int unsigned index, logic [31:0] value);
    if (index >= logits.size()) begin
      $error("shr_topp_row: logit %0d is outside a row of %0d", index, logits.size());
      return;
    end
    logits[index] = value;
  endfunction

  // Sweep s (1 to 4) reads value for logit index instead of the row's own.
  function void override(int unsigned sweep, int unsigned index, logic [31:0] value);
    if (!check_sweep(sweep)) return;
    overrides[slot(sweep, index)] = value;
  endfunction

  function void set_error(int unsigned sweep, int unsigned beat, logic [1:0] resp);
    if (!check_sweep(sweep)) return;
    if (resp != 2'b10 && resp != 2'b11) begin
      $error("shr_topp_row: response %0b is not SLVERR or DECERR", resp);
      return;
    end
    errors[slot(sweep, beat)] = resp;
  endfunction

  function logic [31:0] logit(int unsigned sweep, int unsigned index);
    longint unsigned key;
    key = slot(sweep, index);
    if (overrides.exists(key)) return overrides[key];
    if (index >= logits.size()) begin
      $error("shr_topp_row: logit %0d is outside a row of %0d", index, logits.size());
      return 32'd0;
    end
    return logits[index];
  endfunction

  function logic [1:0] resp(int unsigned sweep, int unsigned beat);
    longint unsigned key;
    key = slot(sweep, beat);
    if (errors.exists(key)) return errors[key];
    return 2'b00;
  endfunction

  // Every override and error, one line each, for dumps and messages
  function void changes(ref string lines[$]);
    lines.delete();
    foreach (overrides[key])
    lines.push_back($sformatf("override %0d %0d %08h", key >> 32, key[31:0], overrides[key]));
    foreach (errors[key])
    lines.push_back($sformatf("error %0d %0d %0d", key >> 32, key[31:0], errors[key]));
  endfunction

endclass
