#!/usr/bin/env python3
"""Recompute the top-p model's cases with NumPy integer arrays and compare bit for bit."""

import argparse
import sys

import numpy as np

LANES = 16
LENGTH_MAX = 262144
ADDR_LIMIT = 1 << 40
KEYS = 16384
NO_KEY = -1

OK, BAD_OPCODE, BAD_LENGTH, BAD_SCALE, BAD_TOP_P, BAD_ALIGN, BAD_ADDRESS = 0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06
NONFINITE, NO_FINITE, CHANGED, READ_SLVERR, READ_DECERR = 0x09, 0x0A, 0x0B, 0x11, 0x21
STATUSES = (OK, BAD_OPCODE, BAD_LENGTH, BAD_SCALE, BAD_TOP_P, BAD_ALIGN, BAD_ADDRESS, NONFINITE, NO_FINITE,
            CHANGED, READ_SLVERR, READ_DECERR)
RANDOM_PROFILES = ("normal", "uniform", "wide", "tiny", "masked", "zeros")


# WEIGHT TABLE
def exact_table():
    """R[f] = round(2^(31 - f/512)), the t with (2t - 1)^512 <= 2^(16384 - f) < (2t + 1)^512."""
    table = []
    for f in range(512):
        limit = 1 << (16384 - f)
        t = int(round(2.0 ** (31 - f / 512)))
        while (2 * t - 1) ** 512 > limit:
            t -= 1
        while (2 * t + 1) ** 512 <= limit:
            t += 1
        table.append(t)
    return np.array(table, dtype=np.int64)


TABLE = exact_table()
KEY_WEIGHTS = TABLE[np.arange(KEYS) % 512] >> (np.arange(KEYS) // 512)


# FP32 ON INTEGERS
def split_fp32(bits):
    bits = np.asarray(bits, dtype=np.int64) & 0xFFFFFFFF
    return bits >> 31, (bits >> 23) & 0xFF, bits & 0x7FFFFF


def highest_bit(values):
    """Position of the leading one of positive int64 values below 2^62."""
    values = values.copy()
    position = np.zeros_like(values)
    for step in (32, 16, 8, 4, 2, 1):
        above = values >= (1 << step)
        values = np.where(above, values >> step, values)
        position += np.where(above, step, 0)
    return position


def round_nearest_even(values, shift):
    """values >> shift rounded to nearest even, for shift >= 1."""
    kept = values >> shift
    rest = values & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    return kept + ((rest > half) | ((rest == half) & (kept & 1 == 1)))


def pack(sign, biased, significand):
    """Range rules on a biased exponent taken as unbounded, then the FP32 bits."""
    bits = (sign << 31) | (np.clip(biased, 0, 255) << 23) | (significand & 0x7FFFFF)
    bits = np.where(biased >= 255, (sign << 31) | 0x7F800000, bits)
    return np.where(biased <= 0, sign << 31, bits)


def fp32_add(a, b):
    """a + b for finite operands, subnormal inputs taken as zero of their sign."""
    sign_a, exp_a, frac_a = split_fp32(a)
    sign_b, exp_b, frac_b = split_fp32(b)
    mag_a = np.where(exp_a == 0, 0, (exp_a << 23) | frac_a)
    mag_b = np.where(exp_b == 0, 0, (exp_b << 23) | frac_b)
    swap = mag_a < mag_b
    sign_l, sign_s = np.where(swap, sign_b, sign_a), np.where(swap, sign_a, sign_b)
    exp_l, exp_s = np.where(swap, exp_b, exp_a), np.where(swap, exp_a, exp_b)
    sig_l = np.where(exp_l == 0, 0, np.where(swap, frac_b, frac_a) | (1 << 23))
    sig_s = np.where(exp_s == 0, 0, np.where(swap, frac_a, frac_b) | (1 << 23))

    # 32 guard bits, and the bits shifted out kept as a sticky bit
    distance = np.minimum(exp_l - exp_s, 60)
    wide_s = sig_s << 32
    aligned = wide_s >> distance
    aligned |= ((aligned << distance) != wide_s).astype(np.int64)
    total = np.where(sign_l == sign_s, (sig_l << 32) + aligned, (sig_l << 32) - aligned)

    zero = total == 0
    safe = np.where(zero, 1, total)
    top = highest_bit(safe)
    significand = round_nearest_even(safe, np.maximum(top - 23, 1))
    significand = np.where(top - 23 >= 1, significand, safe << np.maximum(23 - top, 0))
    carry = significand >> 24
    significand >>= carry
    biased = top + carry + exp_l - 55
    result = pack(sign_l, biased, significand)
    return np.where(zero, (sign_a & sign_b) << 31, result)


def fp32_mul(a, b):
    """a × b for non-NaN operands without 0 × inf, subnormal inputs taken as zero."""
    sign_a, exp_a, frac_a = split_fp32(a)
    sign_b, exp_b, frac_b = split_fp32(b)
    sign = sign_a ^ sign_b
    product = ((frac_a | (1 << 23)) * (frac_b | (1 << 23)))
    top = highest_bit(product)
    significand = round_nearest_even(product, top - 23)
    carry = significand >> 24
    significand >>= carry
    biased = top + carry + exp_a + exp_b - 173
    result = pack(sign, biased, significand)
    result = np.where((exp_a == 0) | (exp_b == 0), sign << 31, result)
    return np.where((exp_a == 255) | (exp_b == 255), (sign << 31) | 0x7F800000, result)


def self_test():
    """The integer operators against NumPy's float32 where both rule sets agree:
    normal inputs and results clear of the flush and overflow boundaries."""
    rng = np.random.default_rng(7)
    count = 200000
    failures = 0
    compared = 0
    for centre, spread in ((127, 10), (127, 40), (20, 30), (230, 30), (127, 127)):
        exponents = np.clip(rng.integers(centre - spread, centre + spread + 1, (2, count)), 1, 254)
        bits = (rng.integers(0, 2, (2, count)) << 31) | (exponents << 23) | rng.integers(0, 1 << 23, (2, count))
        a, b = bits[0], bits[1]
        af, bf = a.astype(np.uint32).view(np.float32), b.astype(np.uint32).view(np.float32)
        with np.errstate(all="ignore"):
            for ours, theirs in ((fp32_add(a, b), (af + bf)), (fp32_mul(a, b), (af * bf))):
                theirs_bits = theirs.view(np.uint32).astype(np.int64)
                exponent = (theirs_bits >> 23) & 0xFF
                clear = (exponent >= 2) & (exponent <= 253) | ((theirs_bits & 0x7FFFFFFF) == 0)
                failures += int((ours[clear] != theirs_bits[clear]).sum())
                compared += int(clear.sum())
    print(f"integer FP32 add and multiply against NumPy float32: {compared} results compared, {failures} differ")
    return failures


# PASSES
def order_of(bits):
    """Signed order of finite logits after the flush, both zeros at 0."""
    sign, exponent, _ = split_fp32(bits)
    magnitude = np.asarray(bits, dtype=np.int64) & 0x7FFFFFFF
    return np.where(exponent == 0, 0, np.where(sign == 1, -magnitude, magnitude))


def keys_of(logits, m, scale):
    """floor(-x × 512) with x = (l - m) × c, or NO_KEY; the floor is taken on the exact float64 value."""
    _, exponent, _ = split_fp32(logits)
    finite = exponent != 255
    difference = fp32_add(np.where(finite, logits, 0), np.full(logits.shape, m ^ 0x80000000, dtype=np.int64))
    x = fp32_mul(difference, np.full(logits.shape, scale, dtype=np.int64))
    negative = -(x.astype(np.uint32).view(np.float32).astype(np.float64))
    keyed = finite & (negative < 32.0)
    keys = np.floor(np.where(keyed, negative, 0.0) * 512.0).astype(np.int64)
    return np.where(keyed, keys, NO_KEY), x


def beat_flags(mask, beats):
    padded = np.zeros(beats * LANES, dtype=bool)
    padded[:mask.size] = mask
    return padded.reshape(beats, LANES).any(axis=1)


def first_true(flags):
    where = np.flatnonzero(flags)
    return int(where[0]) if where.size else None


class Job:
    """Fields decoded from the descriptor beat by the specification's layout."""

    def __init__(self, beat):
        word = [(beat >> (32 * i)) & 0xFFFFFFFF for i in range(16)]
        self.opcode = word[0] & 0xF
        self.irq = (word[0] >> 9) & 1
        self.cookie = word[1]
        self.row = word[2] | (word[3] & 0xFF) << 32
        self.length = word[4] & 0x7FFFF
        self.scale = word[5]
        self.top_p = word[6] & 0x1FFFF
        self.draw = word[7]

    def validate(self):
        sample = self.opcode == 1
        exponent = (self.scale >> 23) & 0xFF
        rules = [
            (self.opcode not in (1, 2), BAD_OPCODE),
            (not 1 <= self.length <= LENGTH_MAX, BAD_LENGTH),
            (self.row % 64 != 0, BAD_ALIGN),
            (self.row + 4 * self.length > ADDR_LIMIT, BAD_ADDRESS),
            (sample and (self.scale >> 31 or exponent in (0, 255)), BAD_SCALE),
            (sample and not 1 <= self.top_p <= 65536, BAD_TOP_P),
        ]
        return next((code for failing, code in rules if failing), OK)


def sample_job(job, logits, overrides, errors, facts):
    """Every result of the job, with the steps it did not reach left at their reset values."""
    result = dict(status=OK, passes=0, skipped=0, m=0, argmax=0, total=0, target=0, b1=-1, key_limit=-1,
                  weight=0, count=0, r=0, token=0, keys=None)
    result["status"] = job.validate()
    if result["status"] != OK:
        return result
    length = job.length
    beats = (length + LANES - 1) // LANES

    def sweep(number):
        values = logits[:length].astype(np.int64).copy()
        for index, value in overrides.get(number, {}).items():
            if index < length:
                values[index] = value
        resps = np.zeros(beats, dtype=np.int64)
        for beat, resp in errors.get(number, {}).items():
            if beat < beats:
                resps[beat] = resp
        return values, resps

    def end(status, number):
        result["status"], result["passes"] = status, number
        return result

    def judge(resps, flagged, number, last_beat=None):
        """The first failing beat of a pass in stream order, a response before the data."""
        failing = (resps != 0) | beat_flags(flagged, beats)
        if last_beat is not None:
            failing[last_beat + 1:] = False
        beat = first_true(failing)
        if beat is None:
            return False
        end(READ_DECERR if resps[beat] == 3 else READ_SLVERR if resps[beat] else
            NONFINITE if number == 1 else CHANGED, number)
        return True

    def error_value(values):
        sign, exponent, fraction = split_fp32(values)
        return (exponent == 255) & ((fraction != 0) | (sign == 0))

    # PASS 1
    values, resps = sweep(1)
    if judge(resps, error_value(values), 1):
        return result
    finite = ((values >> 23) & 0xFF) != 255
    if not finite.any():
        return end(NO_FINITE, 1)
    order = np.where(finite, order_of(values), -(1 << 40))
    argmax = int(np.argmax(order))
    m = int(values[argmax])
    if ((m >> 23) & 0xFF) == 0:
        m &= 0x80000000
    result["m"], result["argmax"] = m, argmax
    facts.update(ties=int((order == order[argmax]).sum()), m=m, raw_max=int(values[argmax]))
    if job.opcode == 2:
        result["token"] = argmax
        return end(OK, 1)

    def changed(values):
        return error_value(values) | ((((values >> 23) & 0xFF) != 255) & (order_of(values) > order_of(m)))

    def weights(keys):
        return np.where(keys >= 0, KEY_WEIGHTS[np.maximum(keys, 0)], 0)

    # PASS 2
    values, resps = sweep(2)
    if judge(resps, changed(values), 2):
        return result
    keys2, x2 = keys_of(values, m, job.scale)
    weights2 = weights(keys2)
    result["keys"] = keys2
    total = int(weights2.sum())
    result["total"] = total
    finite2 = ((values >> 23) & 0xFF) != 255
    facts.update(zero_weight=bool(((keys2 >= 0) & (weights2 == 0)).any()),
                 overflow=bool((finite2 & ((x2 & 0x7FFFFFFF) == 0x7F800000)).any()),
                 underflow=bool((finite2 & (order_of(values) != order_of(m)) & ((x2 & 0x7FFFFFFF) == 0)).any()),
                 masked=bool((values == 0xFF800000).any()))
    if total == 0:
        return end(CHANGED, 2)
    target = -(-job.top_p * total // 65536)
    result["target"] = target
    histogram = np.zeros(KEYS, dtype=np.int64)
    np.add.at(histogram, keys2[keys2 >= 0], weights2[keys2 >= 0])
    definition_key = int(np.searchsorted(np.cumsum(histogram), target, side="left"))
    b1 = definition_key >> 7
    result["b1"] = b1
    keyed2 = keys2 >= 0
    below = keyed2 & (keys2 < 128 * b1)
    in_b1 = int((keyed2 & (keys2 >> 7 == b1)).sum())
    facts["definition_key"] = definition_key

    if in_b1 == 1:
        result["skipped"] = 1
        key_limit = 128 * b1 + 127
        nucleus = keyed2 & (keys2 <= key_limit)
        result.update(key_limit=key_limit, weight=int(weights2[nucleus].sum()), count=int(nucleus.sum()))
        shortest = keyed2 & (keys2 <= definition_key)
        facts["skip_same_nucleus"] = (int(weights2[shortest].sum()), int(shortest.sum())) == \
            (result["weight"], result["count"])
        sample_sweep = 3
    else:
        # PASS 3
        values, resps = sweep(3)
        if judge(resps, changed(values), 3):
            return result
        keys3, _ = keys_of(values, m, job.scale)
        fine = (keys3 >= 0) & (keys3 >> 7 == b1)
        fine_weight = np.zeros(128, dtype=np.int64)
        fine_count = np.zeros(128, dtype=np.int64)
        np.add.at(fine_weight, keys3[fine] & 127, weights(keys3)[fine])
        np.add.at(fine_count, keys3[fine] & 127, 1)
        running = int(weights2[below].sum()) + np.cumsum(fine_weight)
        reached = first_true(running >= target)
        if reached is None:
            return end(CHANGED, 3)
        result.update(key_limit=128 * b1 + reached, weight=int(running[reached]),
                      count=int(below.sum()) + int(fine_count[:reached + 1].sum()))
        sample_sweep = 4

    # PASS 4
    r = (job.draw * result["weight"]) >> 32
    result["r"] = r
    values, resps = sweep(sample_sweep)
    flagged = changed(values)
    keys4, _ = keys_of(values, m, job.scale)
    nucleus = (keys4 >= 0) & (keys4 <= result["key_limit"]) & ~flagged
    running = np.cumsum(np.where(nucleus, weights(keys4), 0))
    token = int(np.searchsorted(running, r, side="right"))
    found = token < length
    if judge(resps, flagged, 4, token // LANES if found else None):
        return result
    if not found:
        return end(CHANGED, 4)
    result["token"] = token
    return end(OK, 4)


def record_of(job, index, result):
    record = job.cookie | result["status"] << 32 | job.opcode << 40 | result["passes"] << 44
    record |= result["skipped"] << 47 | (index & 0xFFFF) << 48
    if result["status"] == OK:
        record |= result["token"] << 64 | result["argmax"] << 96 | result["m"] << 128
        record |= (result["count"] if job.opcode == 1 else 0) << 160
    return record


# DUMP
def read_dump(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    if not lines or not lines[0].startswith("table "):
        raise ValueError("the dump does not start with the weight table")
    table = np.array([int(lines[0][6 + 8 * i:14 + 8 * i], 16) for i in range(512)], dtype=np.int64)
    cases = []
    position = 1
    while position < len(lines):
        words = lines[position].split(" ")
        if words[0] != "case" or len(words) != 7:
            raise ValueError(f"unparsed dump line {position + 1}: {lines[position][:80]}")
        case = dict(name=words[1], profile=words[2], hand=words[3:], overrides={}, errors={})
        position += 1
        while lines[position] != "end":
            key, _, rest = lines[position].partition(" ")
            if key == "desc":
                case["desc"] = int(rest, 16)
            elif key == "index":
                case["index"] = int(rest)
            elif key == "logits":
                size, text = rest.split(" ")
                case["logits"] = np.frombuffer(bytes.fromhex(text), dtype=">u4").astype(np.int64)
                if case["logits"].size != int(size):
                    raise ValueError(f"{case['name']}: {case['logits'].size} logits for {size}")
            elif key == "override":
                sweep, index, value = rest.split(" ")
                case["overrides"].setdefault(int(sweep), {})[int(index)] = int(value, 16)
            elif key == "error":
                sweep, beat, resp = rest.split(" ")
                case["errors"].setdefault(int(sweep), {})[int(beat)] = int(resp)
            elif key == "result":
                case["result"] = rest.split(" ")
            elif key == "keys":
                keys = np.frombuffer(bytes.fromhex(rest), dtype=">u2").astype(np.int64)
                case["keys"] = np.where(keys == 0xFFFF, NO_KEY, keys)
            elif key == "record":
                case["record"] = int(rest, 16)
            else:
                raise ValueError(f"unparsed dump line {position + 1}: {lines[position][:80]}")
            position += 1
        position += 1
        cases.append(case)
    return table, cases


# CHECKS
class Report:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.printed = 0
        self.seen = set()

    def tally(self, mismatches):
        for line in mismatches:
            if self.printed < 60:
                print(f"MISMATCH {line}")
                self.printed += 1
        if mismatches:
            self.failed += 1
        else:
            self.passed += 1


FIELDS = ("status", "passes", "skipped", "m", "argmax", "total", "target", "b1", "key_limit", "weight",
          "count", "r", "token")


def check_case(report, case, fractions):
    name = case["name"]
    mismatches = []
    job = Job(case["desc"])
    expected_status = job.validate()
    logits = case.get("logits")
    if expected_status == OK and logits is None:
        report.tally([f"{name}: no logits dumped for a job that passes validation"])
        return
    if logits is None:
        logits = np.zeros(1, dtype=np.int64)
    elif logits.size < job.length:
        report.tally([f"{name}: row of {logits.size} for V = {job.length}"])
        return
    facts = {}
    result = sample_job(job, logits, case["overrides"], case["errors"], facts)

    model = case["result"]
    got = dict(zip(FIELDS, [int(model[0], 16), int(model[1]), int(model[2]), int(model[3], 16)]
                   + [int(value) for value in model[4:]]))
    for field in FIELDS:
        if got[field] != result[field]:
            mismatches.append(f"{name}: {field}: model {got[field]}, NumPy {result[field]}")
    if result["keys"] is None:
        if "keys" in case:
            mismatches.append(f"{name}: keys dumped for a job that ended before pass 2 finished")
    elif "keys" not in case or case["keys"].size != result["keys"].size:
        mismatches.append(f"{name}: keys missing or of the wrong count")
    else:
        wrong = np.flatnonzero(case["keys"] != result["keys"])
        for index in wrong[:4]:
            mismatches.append(f"{name}: key of token {index} (logit {logits[index]:08x}): model "
                              f"{case['keys'][index]}, NumPy {result['keys'][index]}")
        if wrong.size > 4:
            mismatches.append(f"{name}: {wrong.size - 4} more keys differ")
    record = record_of(job, case["index"], result)
    if case["record"] != record:
        mismatches.append(f"{name}: record: model {case['record']:0128x}, NumPy {record:0128x}")

    # The case's own expectation, from the specification's rules
    hand_status, hand_pass, hand_skip, hand_token = case["hand"]
    hand = [(int(hand_status, 16), result["status"]), (int(hand_pass), result["passes"])]
    if hand_skip != "-":
        hand.append((int(hand_skip), result["skipped"]))
    if hand_token != "-":
        hand.append((int(hand_token), result["token"]))
    if any(expected != computed for expected, computed in hand):
        mismatches.append(f"{name}: case file expects {' '.join(case['hand'])}, NumPy gives "
                          f"{result['status']:02x} {result['passes']} {result['skipped']} {result['token']}")
    if facts.get("skip_same_nucleus") is False:
        mismatches.append(f"{name}: the skip's nucleus differs from the one of the definition's k*")

    # Nucleus weight against p
    if result["status"] == OK and job.opcode == 1:
        fraction = result["weight"] / result["total"] - job.top_p / 65536
        if result["weight"] * 65536 < job.top_p * result["total"]:
            mismatches.append(f"{name}: S / Z = {result['weight'] / result['total']:.6f} below p")
        if case["profile"].split(":")[0] in RANDOM_PROFILES:
            fractions.append(fraction)
    record_content(report.seen, job, result, case, facts)
    report.tally(mismatches)


def record_content(seen, job, result, case, facts):
    status, passes = result["status"], result["passes"]
    seen.add(f"status {status:02x}")
    if status in (READ_SLVERR, READ_DECERR, CHANGED):
        seen.add(f"status {status:02x} in pass {passes}")
    if passes >= 1:
        seen.add(f"V = {job.length}")
    if status == OK and job.opcode == 1:
        seen.add("sample")
        if result["skipped"]:
            seen.add("skip")
        if job.top_p in (1, 65536):
            seen.add(f"p = {job.top_p}")
        if job.draw in (0, 0xFFFFFFFF):
            seen.add(f"u = {job.draw:08x}")
        if job.scale in (0x00800000, 0x7F7FFFFF):
            seen.add(f"c = {job.scale:08x}")
        if result["count"] == job.length:
            seen.add("whole row in the nucleus")
        if facts.get("zero_weight"):
            seen.add("keyed token of weight 0")
        if facts.get("overflow"):
            seen.add("x = -inf for a finite logit")
        if facts.get("underflow"):
            seen.add("x flushed to zero below m")
        if facts.get("masked"):
            seen.add("-inf among finite logits")
        if facts.get("definition_key", 0) >= 128:
            seen.add("k* past the first coarse bin")
    if status == OK and job.opcode == 2:
        seen.add("greedy")
    if result["skipped"] and status != OK:
        seen.add("skip then a failure")
    if facts.get("ties", 0) > 1:
        seen.add("ties at the maximum")
        if facts["m"] == 0x80000000:
            seen.add("m = -0 at a tie")
    if facts.get("raw_max", 0) & 0x7F800000 == 0 and facts.get("raw_max", 0) & 0x7FFFFF:
        seen.add("subnormal maximum")
    if case["desc"] & ~USED_BITS:
        seen.add("reserved descriptor bits set")


USED_BITS = (0xF | 1 << 9 | 0xFFFFFFFF << 32 | 0xFFFFFFFFFF << 64 | 0x7FFFF << 128 | 0xFFFFFFFF << 160
             | 0x1FFFF << 192 | 0xFFFFFFFF << 224)
REQUIRED = (
    [f"status {code:02x}" for code in STATUSES]
    + [f"status {CHANGED:02x} in pass {number}" for number in (2, 3, 4)]
    + [f"status {code:02x} in pass {number}" for code in (READ_SLVERR, READ_DECERR) for number in (1, 2, 3, 4)]
    + [f"V = {length}" for length in (1, 15, 16, 17, 1000, 32768, 262144)]
    + ["sample", "skip", "greedy", "skip then a failure", "p = 1", "p = 65536", "u = 00000000", "u = ffffffff",
       "c = 00800000", "c = 7f7fffff", "whole row in the nucleus", "keyed token of weight 0",
       "x = -inf for a finite logit", "x flushed to zero below m",
       "-inf among finite logits", "k* past the first coarse bin", "ties at the maximum", "m = -0 at a tie",
       "subnormal maximum", "reserved descriptor bits set"]
)


def check_table(report, table):
    mismatches = [f"weight table entry {f}: model {table[f]}, exact {TABLE[f]}"
                  for f in np.flatnonzero(table != TABLE)[:8]]
    report.tally(mismatches)

    # Every weight against float64 2^(31 - k/512): the table's half unit shifted down by n, and one
    # more unit for the floor when n > 0. 1e-6 covers float64's own error at 2^31.
    keys = np.arange(KEYS)
    error = np.abs(KEY_WEIGHTS - np.exp2(31.0 - keys / 512.0))
    allowed = np.where(keys >= 512, 1.0, 0.0) + 0.5 / np.exp2(keys // 512) + 1e-6
    print(f"weights against float64 2^(31 - k/512), in units of 2^-31: largest error {error[:512].max():.4f} "
          f"for k < 512 (at most 0.5), {error.max():.4f} for all keys (below 1 plus the table's rounding)")
    report.tally([f"weight of key {k}: {KEY_WEIGHTS[k]}, float64 {np.exp2(31.0 - k / 512.0):.3f}"
                  for k in np.flatnonzero(error > allowed)[:8]])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    parser.add_argument("--cases", help="case file whose every case must be in the dump")
    args = parser.parse_args()
    report = Report()

    wrong = self_test()
    report.tally([f"integer FP32 operators differ from NumPy float32 on {wrong} operations"] if wrong else [])

    try:
        table, cases = read_dump(args.dump)
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"MISMATCH dump: cannot read {args.dump}: {error!r}")
        print(f"check-topp-model: {report.passed} passed, {report.failed + 1} failed")
        return 1
    if args.cases:
        with open(args.cases) as handle:
            listed = sum(1 for line in handle if line.startswith("case "))
        report.tally([] if listed == len(cases) else [f"dump: {len(cases)} cases for {listed} in {args.cases}"])
    check_table(report, table)
    fractions = []
    for case in cases:
        try:
            check_case(report, case, fractions)
        except (KeyError, ValueError, IndexError) as error:
            report.tally([f"{case['name']}: cannot check: {error!r}"])

    missing = [kind for kind in REQUIRED if kind not in report.seen]
    report.tally([f"cases: no {kind} among the cases" for kind in missing])
    if fractions:
        fractions = np.array(fractions)
        print(f"S / Z - p on {fractions.size} random rows: smallest {fractions.min():.6f}, "
              f"median {np.median(fractions):.6f}, largest {fractions.max():.6f}")
    else:
        report.tally(["cases: no random row ended with a sample"])
    print(f"{len(cases)} cases compared")
    print(f"check-topp-model: {report.passed} passed, {report.failed} failed")
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())
