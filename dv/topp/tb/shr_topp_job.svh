// Job items of the constrained-random stimulus, FP32 helpers and the jobs built from items.

// LOGITS OF A ROW
typedef enum int {
  PROFILE_SPREAD,  // uniform over a few units around a random centre
  PROFILE_PEAKED,  // a low plateau with a few high peaks
  PROFILE_NARROW,  // steps of 2^-12 below the maximum, so keys repeat
  PROFILE_WIDE,  // 50 units wide, so many tokens fall below the keyed range
  PROFILE_MASKED,  // spread values with most tokens masked by -inf
  PROFILE_INTEGERS,  // small integers, so values tie exactly
  PROFILE_EQUAL,  // one value everywhere
  PROFILE_ZERO_TIES,  // -0, +0 and subnormals of both signs at the maximum
  PROFILE_SPECIAL,  // zeros, subnormals, -inf and values near the FP32 limits
  PROFILE_ONE_FINITE  // -inf everywhere but one token
} topp_profile_e;

typedef enum int {
  KIND_SAMPLE,
  KIND_GREEDY
} topp_kind_e;

typedef enum int {
  SCALE_UNIT,  // log2(e), T = 1
  SCALE_RANDOM,  // T from 0.25 to 4
  SCALE_SMALLEST,  // near the smallest normal
  SCALE_LARGE  // near the largest normal
} topp_scale_e;

typedef enum int {
  DRAW_RANDOM,
  DRAW_ZERO,
  DRAW_MAX
} topp_draw_e;

// INJECTED FAULT
typedef enum int {
  FAULT_NONE,
  FAULT_VALIDATION,  // one descriptor field out of range
  FAULT_READ,  // SLVERR or DECERR on one beat of one sweep
  FAULT_NONFINITE,  // a NaN or +inf in a valid lane of the row
  FAULT_NO_FINITE,  // every logit -inf
  FAULT_CHANGED  // the logits of one later sweep differ
} topp_fault_e;

typedef enum int {
  CHANGE_ABOVE,  // a finite logit above m
  CHANGE_NAN,
  CHANGE_INFINITY,
  CHANGE_EMPTY  // every logit of the sweep -inf
} topp_change_e;

// FP32 HELPERS
// Stimulus values only, so the conversion truncates the mantissa.
function automatic logic [31:0] fp32_of(real value);
  logic [63:0] bits;
  int exponent;
  bits = $realtobits(value);
  if (bits[62:0] == 0) return {bits[63], 31'd0};
  exponent = int'(bits[62:52]) - 1023 + 127;
  if (exponent >= 255) return {bits[63], 8'hfe, 23'h7f_ffff};
  if (exponent <= 0) return {bits[63], 31'd0};
  return {bits[63], 8'(exponent), bits[51:29]};
endfunction

function automatic real real_of(logic [31:0] value);
  logic [63:0] bits;
  if (value[30:23] == 8'd0) return value[31] ? -0.0 : 0.0;
  if (value[30:23] == 8'hff) return value[31] ? -1.0e300 : 1.0e300;
  bits = {value[31], 11'(int'(value[30:23]) - 127 + 1023), value[22:0], 29'd0};
  return $bitstoreal(bits);
endfunction

function automatic bit fp32_finite(logic [31:0] value);
  return value[30:23] != 8'hff;
endfunction

function automatic string fp32_text(logic [31:0] value);
  if (value == FP32_NEG_INF) return "-inf";
  if (value == FP32_POS_INF) return "+inf";
  if (value[30:23] == 8'hff) return "NaN";
  return $sformatf("%g", real_of(value));
endfunction

class shr_topp_job_item;

  rand topp_kind_e kind;
  rand int unsigned length;  // V
  rand topp_profile_e profile;
  rand topp_scale_e scale_class;
  rand int unsigned top_p;  // Q1.16
  rand topp_draw_e draw_class;
  rand bit irq;
  rand topp_fault_e fault;
  rand int unsigned fault_pass;  // 1 to 4, the pass of a read error or change
  rand bit decerr;
  rand int unsigned bad_rule;  // validation rule 1 to 6
  rand topp_change_e change;
  rand bit late_error;  // a read error placed where it is never judged

  constraint c_length_range {length inside {[1 : 262144]};}

  // Tests that set the length themselves turn this one off.
  constraint c_length {length inside {[1 : 4096]};}

  // The weights are turned off wherever a test constrains their field too,
  // because the other simulator takes a dist as a hard choice of one range.
  constraint c_length_dist {
    length dist {
      [  1 :   16] := 2,
      [ 17 :  512] := 4,
      [513 : 4096] := 3
    };
  }

  constraint c_kind_dist {
    kind dist {
      KIND_SAMPLE := 4,
      KIND_GREEDY := 1
    };
  }

  constraint c_profile_dist {
    profile dist {
      PROFILE_SPREAD := 4,
      PROFILE_PEAKED := 3,
      PROFILE_NARROW := 2,
      PROFILE_WIDE := 2,
      PROFILE_MASKED := 2,
      PROFILE_INTEGERS := 2,
      PROFILE_EQUAL := 1,
      PROFILE_ZERO_TIES := 1,
      PROFILE_SPECIAL := 1,
      PROFILE_ONE_FINITE := 1
    };
  }

  constraint c_scale_dist {
    scale_class dist {
      SCALE_UNIT := 3,
      SCALE_RANDOM := 6,
      SCALE_SMALLEST := 1,
      SCALE_LARGE := 1
    };
  }

  constraint c_top_p {top_p inside {[1 : 65536]};}

  constraint c_top_p_dist {
    top_p dist {
      1 := 1,
      [2 : 32767] := 2,
      [32768 : 65535] := 6,
      65536 := 1
    };
  }

  constraint c_draw_dist {
    draw_class dist {
      DRAW_RANDOM := 8,
      DRAW_ZERO := 1,
      DRAW_MAX := 1
    };
  }

  constraint c_fault {fault == FAULT_NONE;}

  constraint c_fault_pass {fault_pass inside {[1 : 4]};}

  constraint c_fault_kind {
    fault == FAULT_CHANGED -> fault_pass >= 2;
    kind == KIND_GREEDY && fault == FAULT_READ -> fault_pass == 1;
    kind == KIND_GREEDY -> fault != FAULT_CHANGED;
  }

  constraint c_rule {bad_rule inside {[1 : 6]};}

  // BAD_SCALE and BAD_TOP_P hold for top-p jobs only.
  constraint c_rule_kind {fault == FAULT_VALIDATION && bad_rule >= 5 -> kind == KIND_SAMPLE;}

  constraint c_late {late_error == 0;}

  // Only a top-p job has beats that are never judged.
  constraint c_late_kind {late_error -> kind == KIND_SAMPLE && fault == FAULT_READ;}

  function void free_distributions();
    c_length_dist.constraint_mode(0);
    c_kind_dist.constraint_mode(0);
    c_profile_dist.constraint_mode(0);
    c_scale_dist.constraint_mode(0);
    c_top_p_dist.constraint_mode(0);
    c_draw_dist.constraint_mode(0);
  endfunction

  function string describe();
    return $sformatf(
        "%s, V %0d, %s, %s, p %0d, draw %s, fault %s (pass %0d, %s, rule %0d, %s)",
        kind == KIND_GREEDY ? "greedy" : "top-p",
        length,
        profile.name(),
        scale_class.name(),
        top_p,
        draw_class.name(),
        fault.name(),
        fault_pass,
        decerr ? "DECERR" : "SLVERR",
        bad_rule,
        change.name()
    );
  endfunction

endclass

// A job as posted: its descriptor, row and the model's record, and what the
// ports showed of it.
class shr_topp_job;

  int number;  // order of posting in the test
  int take_index;  // order of posting since reset, in which jobs take tags
  int tag;
  string label;
  shr_topp_job_item item;  // null for a job a test built by hand
  topp_desc_t desc;
  logic [511:0] desc_beat;  // as written, reserved bits filled
  shr_topp_row row;
  topp_record_t expect_;
  int desc_index;
  longint unsigned desc_addr;

  // ROW
  longint unsigned row_addr;
  int row_beats;
  bit has_row;  // a row is placed in memory and mapped in the view
  int error_sweep;  // the sweep and beat of an injected read error, or -1
  int error_beat;
  logic [1:0] error_resp;

  // READS SEEN
  int sweeps;  // sweeps begun: ARs at the row's first beat
  int next_beat;  // beat the current sweep must read next
  int sweep_beats[5];  // beats issued by sweep, 1 to 4
  int reads_open;  // logits bursts with beats to come
  longint unsigned bytes_read;
  longint unsigned logits_beats;  // R beats received
  longint unsigned first_logits_beat;  // cycles of the first and last R beat
  longint unsigned last_logits_beat;
  longint unsigned sweep_first_beat[5];  // cycles of each sweep's first and last R beat
  longint unsigned sweep_last_beat[5];
  longint unsigned sweep_received[5];  // R beats received by sweep
  longint unsigned first_read_cycle;
  bit order_reported;

  // COMPLETION
  longint unsigned doorbell_cycle;
  longint unsigned record_issue_cycle;  // first cycle its record's AW is presented
  longint unsigned record_cycle;  // its record's B
  bit rung;
  bit issued;
  bit completed;
  bit write_failed;
  int comp_index;
  int errors_at_start;

  function new();
    error_sweep = -1;
    error_beat = -1;
    sweeps = 0;
    next_beat = 0;
    foreach (sweep_beats[i]) sweep_beats[i] = 0;
    reads_open = 0;
    bytes_read = 0;
    logits_beats = 0;
    first_logits_beat = 0;
    last_logits_beat = 0;
    foreach (sweep_first_beat[i]) begin
      sweep_first_beat[i] = 0;
      sweep_last_beat[i]  = 0;
      sweep_received[i]   = 0;
    end
    first_read_cycle = 0;
    order_reported = 0;
    rung = 0;
    issued = 0;
    completed = 0;
    write_failed = 0;
    comp_index = -1;
    record_issue_cycle = 0;
    record_cycle = 0;
  endfunction

  function bit greedy();
    return desc.opcode == TOPP_OP_GREEDY;
  endfunction

  function bit valid_job();
    return expect_.pass != 0;
  endfunction

  function int length();
    return int'(desc.length);
  endfunction

  // The sweep that pass 4 reads: the third after a skip.
  function int sample_sweep();
    return expect_.skipped ? 3 : 4;
  endfunction

  function string describe();
    if (item != null) return item.describe();
    return label;
  endfunction

endclass
