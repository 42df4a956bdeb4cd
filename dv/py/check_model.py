#!/usr/bin/env python3
"""Recompute the reference model's cases with NumPy and compare bit for bit."""

import argparse
import math
import sys

import ml_dtypes
import numpy as np

F64 = np.float64
SCALE_C = 0x3E0293EE
FP32_NAN = 0x7FC00000
BF16_NAN = 0x7FC0
MIN_NORMAL = 2.0 ** -126
OVERFLOW = 2.0 ** 128


# FORMATS
def fp32_value(bits):
    bits = np.asarray(bits, dtype=np.uint32)
    with np.errstate(invalid="ignore"):
        value = bits.view(np.float32).astype(F64)
    return flush_input(value)


def bf16_value(bits):
    bits = np.asarray(bits, dtype=np.uint16)
    with np.errstate(invalid="ignore"):
        value = bits.view(ml_dtypes.bfloat16).astype(F64)
    return flush_input(value)


def flush_input(value):
    tiny = np.isfinite(value) & (np.abs(value) < MIN_NORMAL)
    return np.where(tiny, np.copysign(0.0, value), value)


def fp32_bits(value):
    value = np.asarray(value, dtype=F64)
    bits = value.astype(np.float32).view(np.uint32)
    return np.where(np.isnan(value), np.uint32(FP32_NAN), bits)


def bf16_bits(value):
    value = np.asarray(value, dtype=F64)
    bits = value.astype(ml_dtypes.bfloat16).view(np.uint16)
    return np.where(np.isnan(value), np.uint16(BF16_NAN), bits)


# ROUNDING
def round_to(value, precision):
    """Nearest even at the given significand width, unbounded exponent, then range rules."""
    value = np.array(value, dtype=F64, ndmin=1)
    drop = 53 - precision
    bits = value.view(np.uint64)
    lowest = (bits >> np.uint64(drop)) & np.uint64(1)
    half = np.uint64((1 << (drop - 1)) - 1)
    rounded = ((bits + half + lowest) >> np.uint64(drop)) << np.uint64(drop)
    finite = np.isfinite(value) & (value != 0)
    result = np.where(finite, rounded.view(F64), value)
    magnitude = np.abs(result)
    result = np.where(finite & (magnitude >= OVERFLOW), np.copysign(np.inf, result), result)
    result = np.where(finite & (magnitude < MIN_NORMAL), np.copysign(0.0, result), result)
    return result


def add(a, b):
    with np.errstate(invalid="ignore"):
        return round_to(np.asarray(a, F64) + np.asarray(b, F64), 24)


def mul(a, b):
    with np.errstate(invalid="ignore"):
        return round_to(np.asarray(a, F64) * np.asarray(b, F64), 24)


def mul_bf16(a, b):
    with np.errstate(invalid="ignore"):
        return round_to(np.asarray(a, F64) * np.asarray(b, F64), 8)


def fmax(a, b):
    a, b = np.broadcast_arrays(np.asarray(a, F64), np.asarray(b, F64))
    result = np.where(a > b, a, b)
    zeros = (a == 0) & (b == 0)
    both_negative = np.signbit(a) & np.signbit(b)
    result = np.where(zeros, np.where(both_negative, -0.0, 0.0), result)
    return np.where(np.isnan(a) | np.isnan(b), np.nan, result)


def rescale(x, shift):
    x = np.asarray(x, F64)
    normal = np.isfinite(x) & (x != 0)
    scaled = np.ldexp(x, -np.asarray(shift, dtype=np.int64))
    scaled = np.where(np.abs(scaled) < MIN_NORMAL, np.copysign(0.0, x), scaled)
    return np.where(normal, scaled, x)


def build_exp2_table():
    """round(2^(i/64) * 2^30): t with (t - 1/2)^64 <= 2^(1920 + i) < (t + 1/2)^64."""
    table = []
    for i in range(64):
        target = 1 << (1920 + i)
        low, high = 1 << 30, 1 << 31
        while high - low > 1:
            middle = (low + high) // 2
            if middle ** 64 <= target:
                low = middle
            else:
                high = middle
        table.append(low + 1 if (2 * low + 1) ** 64 <= target << 64 else low)
    return np.array(table, dtype=np.int64)


EXP2_TABLE = build_exp2_table()
RECIP_TABLE = np.array([(2 ** 32 * 2 + (257 + 2 * i)) // (2 * (257 + 2 * i)) for i in range(128)],
                       dtype=np.int64)


def exp2(x):
    x = np.array(x, dtype=F64, ndmin=1)
    finite = np.isfinite(x) & (x < 128) & (x >= -127)
    safe = np.where(finite, x, 0.0)
    fixed = np.floor(safe * 2.0 ** 23).astype(np.int64)
    whole = fixed >> 23
    fraction = fixed & ((1 << 23) - 1)
    index = fraction >> 17
    remainder = fraction & ((1 << 17) - 1)
    u = (remainder * 2977044472) >> 25
    w = (1 << 30) + u + ((u * u) >> 31)
    mantissa = (EXP2_TABLE[index] * w) >> 30
    result = round_to(np.ldexp(mantissa.astype(F64), whole - 30), 24)
    result = np.where(finite, result, 0.0)
    result = np.where(x >= 128, np.inf, result)
    return np.where(np.isnan(x), np.nan, result)


def reciprocal(l):
    l = np.array(l, dtype=F64, ndmin=1)
    bits = fp32_bits(l).astype(np.int64)
    exponent = (bits >> 23) & 0xFF
    index = (bits >> 16) & 0x7F
    sign = bits >> 31
    seed_exponent = 253 - exponent
    seed_bits = (sign << 31) | (np.clip(seed_exponent, 0, 255) << 23) | (RECIP_TABLE[index] & 0x7FFFFF)
    seed = fp32_value(seed_bits.astype(np.uint32))
    seed = np.where(seed_exponent <= 0, np.copysign(0.0, l), seed)
    result = mul(seed, add(2.0, -mul(l, seed)))
    result = np.where(l == 0, np.inf, result)
    result = np.where(np.isinf(l), 0.0, result)
    return np.where(np.isnan(l), np.nan, result)


def ceil_clamped(x):
    if math.isnan(x):
        raise ValueError("NaN has no ceiling")
    if math.isinf(x):
        return 511 if x > 0 else -512
    return max(-512, min(511, math.ceil(x)))


def bf16_order_key(value):
    return (value, 0 if math.copysign(1.0, value) < 0 else 1)


def min_bf16(a, b):
    if math.isnan(a) or math.isnan(b):
        return math.nan
    return a if bf16_order_key(a) <= bf16_order_key(b) else b


def max_bf16(a, b):
    if math.isnan(a) or math.isnan(b):
        return math.nan
    return a if bf16_order_key(a) >= bf16_order_key(b) else b


# REDUCTIONS
def pairwise(values):
    """Balanced tree over the last axis in index order."""
    while values.shape[-1] > 1:
        values = add(values[..., 0::2], values[..., 1::2])
    return values[..., 0]


def line_halves(hex_line):
    """A 64-byte line printed most significant byte first, as 32 BF16 bit patterns."""
    raw = bytes.fromhex(hex_line)[::-1]
    return np.frombuffer(raw, dtype="<u2").copy()


# ATTEND
def scores_of(summaries, query, heads):
    pages = sorted(summaries)
    lines = np.array([[line_halves(h) for h in summaries[p]] for p in pages])
    lows = bf16_value(lines[:, :, 0:16].reshape(len(pages), 128))
    highs = bf16_value(lines[:, :, 16:32].reshape(len(pages), 128))
    q = bf16_value(query)[:heads][None, :, :]
    lanes = fmax(mul(q, lows[:, None, :]), mul(q, highs[:, None, :]))
    beat_sums = pairwise(lanes.reshape(len(pages), heads, 8, 16))
    bounds = pairwise(beat_sums)
    score = bounds[:, 0]
    for head in range(1, heads):
        score = fmax(score, bounds[:, head])
    return {p: score[i] for i, p in enumerate(pages)}


def select(scores, pages, topk):
    if pages <= topk + 5:
        return list(range(pages))

    def rank(page):
        score = scores[page]
        if math.isnan(score):
            return (1, 0.0, page)
        return (0, -(score + 0.0), page)

    best = sorted(scores, key=rank)[:topk]
    return sorted([0] + best) + list(range(pages - 4, pages))


def attend(case):
    heads, topk, length = case["heads"], case["topk"], case["length"]
    pages = (length + 15) // 16
    last_tokens = length - 16 * (pages - 1)
    query = np.array(case["query"], dtype=np.uint16)
    scores = scores_of(case["summary"], query, heads) if pages > topk + 5 else {}
    selected = select(scores, pages, topk)
    q = bf16_value(query)[:heads]
    running_max = np.full(heads, -512, dtype=np.int64)
    total = np.zeros(heads)
    accumulator = np.zeros((heads, 128))
    scale = fp32_value(SCALE_C)
    for page in selected:
        if page not in case["page"]:
            return scores, selected, None, None
        halves = np.concatenate([line_halves(h) for h in case["page"][page]])
        keys = bf16_value(halves[:2048].reshape(16, 128))
        values = bf16_value(halves[2048:].reshape(16, 128))
        valid = last_tokens if page == pages - 1 else 16
        products = mul(q[None, :, :], keys[:valid, None, :])
        partial = pairwise(products.reshape(valid, heads, 4, 32))
        logits = add(add(partial[..., 0], partial[..., 1]), add(partial[..., 2], partial[..., 3]))
        scaled = mul(logits, scale)
        for head in range(heads):
            column = scaled[:, head]
            usable = column[~np.isnan(column)]
            page_max = usable.max() if usable.size else -np.inf
            new_max = max(int(running_max[head]), ceil_clamped(page_max))
            shift = new_max - int(running_max[head])
            running_max[head] = new_max
            prob = exp2(add(column, float(-new_max)))
            total[head] = rescale(total[head], shift)
            accumulator[head] = rescale(accumulator[head], shift)
            for token in range(valid):
                total[head] = add(total[head], prob[token])[0]
                accumulator[head] = add(accumulator[head], mul(values[token], prob[token]))
    inverse = reciprocal(total)
    output = mul_bf16(accumulator, inverse[:, None])
    return scores, selected, total, output


# OPERATORS
def check_operator(fields):
    name = fields[0]
    if name in ("add", "mul", "max", "mul_bf16"):
        a, b = fp32_value(int(fields[1], 16)), fp32_value(int(fields[2], 16))
        function = {"add": add, "mul": mul, "max": fmax, "mul_bf16": mul_bf16}[name]
        result = function(a, b)
        got = bf16_bits(result) if name == "mul_bf16" else fp32_bits(result)
        return int(np.ravel(got)[0]) == int(fields[3], 16)
    if name == "rescale":
        got = fp32_bits(rescale(fp32_value(int(fields[1], 16)), int(fields[2])))
        return int(np.ravel(got)[0]) == int(fields[3], 16)
    if name in ("exp2", "reciprocal"):
        function = exp2 if name == "exp2" else reciprocal
        got = fp32_bits(function(fp32_value(int(fields[1], 16))))
        return int(np.ravel(got)[0]) == int(fields[2], 16)
    if name == "ceil":
        x = float(fp32_value(int(fields[1], 16)))
        if math.isnan(x):
            return True
        return ceil_clamped(x) == int(fields[2])
    if name in ("min_bf16", "max_bf16"):
        a, b = float(bf16_value(int(fields[1], 16))), float(bf16_value(int(fields[2], 16)))
        result = (min_bf16 if name == "min_bf16" else max_bf16)(a, b)
        return int(np.ravel(bf16_bits(result))[0]) == int(fields[3], 16)
    raise ValueError("unknown operator " + name)


def check_merge(fields):
    slot = int(fields[0])
    lines = fields[1:]
    old = np.concatenate([line_halves(h) for h in lines[0:8]])
    key = np.concatenate([line_halves(h) for h in lines[8:12]])
    new = np.concatenate([line_halves(h) for h in lines[12:20]])
    expected = np.zeros(256, dtype=np.uint16)
    for beat in range(8):
        for i in range(16):
            channel = 16 * beat + i
            k = float(bf16_value(key[channel]))
            low, high = float(bf16_value(old[32 * beat + i])), float(bf16_value(old[32 * beat + 16 + i]))
            if slot == 0:
                low = high = k
            else:
                low, high = min_bf16(low, k), max_bf16(high, k)
            expected[32 * beat + i] = np.ravel(bf16_bits(low))[0]
            expected[32 * beat + 16 + i] = np.ravel(bf16_bits(high))[0]
    return np.array_equal(expected, new)


# CASE FILE
def read_cases(path):
    operators, merges, cases = [], [], []
    case = None
    name = None
    with open(path) as stream:
        for number, text in enumerate(stream, 1):
            fields = text.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "op":
                operators.append((number, fields[1:]))
            elif kind == "name":
                name = fields[1]
            elif kind == "case":
                case = {"name": name, "heads": int(fields[2]), "topk": int(fields[4]),
                        "length": int(fields[6]), "query": [], "summary": {}, "score": {},
                        "page": {}, "sum": {}, "output": {}, "select": []}
            elif kind == "merge":
                merges.append((name, fields[1:]))
            elif kind == "query":
                case["query"].append([int(v, 16) for v in fields[2:]])
            elif kind == "summary":
                case["summary"][int(fields[1])] = fields[2:]
            elif kind == "score":
                case["score"][int(fields[1])] = int(fields[2], 16)
            elif kind == "page":
                case["page"][int(fields[1])] = fields[2:]
            elif kind == "select":
                case["select"] = [int(v) for v in fields[1:]]
            elif kind == "sum":
                case["sum"][int(fields[1])] = int(fields[2], 16)
            elif kind == "output":
                case["output"][int(fields[1])] = [int(v, 16) for v in fields[2:]]
            elif kind == "status":
                if case is not None:
                    case["status"] = int(fields[1], 16)
            elif kind == "end":
                if case is not None:
                    cases.append(case)
                case = None
            else:
                raise ValueError(f"{path}:{number}: unparsed line")
    return operators, merges, cases


def compare_case(case):
    mismatches = []
    scores, selected, total, output = attend(case)
    for page, bits in case["score"].items():
        got = int(np.ravel(fp32_bits(scores.get(page, np.nan)))[0])
        if got != bits:
            mismatches.append(f"score of page {page}: model {bits:08x}, check {got:08x}")
    if selected != case["select"]:
        mismatches.append(f"selection differs: model {case['select'][:12]}..., check {selected[:12]}...")
        return mismatches
    for head in range(case["heads"]):
        got = int(np.ravel(fp32_bits(total[head]))[0])
        if got != case["sum"][head]:
            mismatches.append(f"sum of head {head}: model {case['sum'][head]:08x}, check {got:08x}")
        bits = bf16_bits(output[head])
        for channel in range(128):
            if int(bits[channel]) != case["output"][head][channel]:
                mismatches.append(f"output head {head} channel {channel}: "
                                  f"model {case['output'][head][channel]:04x}, check {int(bits[channel]):04x}")
    return mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases")
    arguments = parser.parse_args()
    operators, merges, cases = read_cases(arguments.cases)
    passed = failed = 0

    operator_failures = {}
    for number, fields in operators:
        if check_operator(fields):
            passed += 1
        else:
            failed += 1
            operator_failures.setdefault(fields[0], []).append((number, fields))
    for name, failures in operator_failures.items():
        print(f"operator {name}: {len(failures)} mismatches")
        for number, fields in failures[:5]:
            print(f"  line {number}: {' '.join(fields)}")

    for name, fields in merges:
        if check_merge(fields):
            passed += 1
        else:
            failed += 1
            print(f"{name}: append merge of slot {fields[0]} differs")

    for case in cases:
        if case.get("status", 0) != 0:
            failed += 1
            print(f"{case['name']}: model ended with status {case['status']:02x}")
            continue
        mismatches = compare_case(case)
        if mismatches:
            failed += 1
            print(f"{case['name']}: {len(mismatches)} mismatches")
            for text in mismatches[:10]:
                print("  " + text)
        else:
            passed += 1
            print(f"{case['name']}: {len(case['select'])} pages, bit exact")

    if not operators or not cases or not merges:
        print("case file holds no operators, attend cases or merges")
        failed += 1
    print(f"check-model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
