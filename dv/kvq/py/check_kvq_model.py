#!/usr/bin/env python3
"""Recompute the quantizer model's cases with NumPy and ml-dtypes and compare bit for bit."""

import argparse
import sys

import ml_dtypes
import numpy as np

FORMATS = {
    "e4m3": dict(dtype=ml_dtypes.float8_e4m3fn, largest=448.0, nan=0x7F, infinity=0x7E, number=0),
    "e5m2": dict(dtype=ml_dtypes.float8_e5m2, largest=57344.0, nan=0x7E, infinity=0x7C, number=1),
}
ADDR_LIMIT = 1 << 40
SRC_FRAME = 8704
DST_FRAME = 4608


# FORMATS
def bf16_fields(bits):
    bits = np.asarray(bits, dtype=np.uint16)
    return bits >> 15, (bits >> 7) & 0xFF, bits & 0x7F


def bf16_value(bits):
    with np.errstate(invalid="ignore"):
        return np.asarray(bits, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)


def fp8_value(codes, name):
    return np.asarray(codes, dtype=np.uint8).view(FORMATS[name]["dtype"]).astype(np.float64)


# SCALE
def scale_of(bits, valid, name):
    """Smallest s with every finite normal |x| of the valid tokens at most 2^s times the largest finite."""
    _, exponent, _ = bf16_fields(bits)
    normal = valid & (exponent != 0) & (exponent != 0xFF)
    if not normal.any():
        return 0, 0
    magnitude = np.abs(bf16_value(bits[normal])).max()
    largest = FORMATS[name]["largest"]
    scale = int(np.floor(np.log2(magnitude / largest))) - 2
    while magnitude > np.ldexp(largest, scale):
        scale += 1
    magnitude_bits = int(np.asarray(magnitude).astype(ml_dtypes.bfloat16).view(np.uint16))
    return max(scale, -126), magnitude_bits


def scale_bits(scale):
    return int(np.float32(np.ldexp(1.0, scale)).view(np.uint32))


# CONVERSION
def convert(bits, scale, name):
    """FP8 codes of BF16 values at scale 2^scale, with the specification's rules for
    subnormals, infinities and NaNs applied before and after the ml-dtypes cast."""
    fmt = FORMATS[name]
    bits = np.asarray(bits, dtype=np.uint16)
    sign, exponent, fraction = bf16_fields(bits)
    sign_bit = (sign << 7).astype(np.uint8)
    value = bf16_value(bits)
    value = np.where(exponent == 0, 0.0, value)  # subnormal inputs flushed
    value = np.where(exponent == 0xFF, 0.0, value)
    with np.errstate(over="ignore", invalid="ignore"):
        codes = np.ldexp(value, -scale).astype(fmt["dtype"]).view(np.uint8)
    codes = np.where((codes & 0x7F) == 0, sign_bit, codes)  # zero of the input's sign
    codes = np.where((exponent == 0xFF) & (fraction == 0), sign_bit | fmt["infinity"], codes)
    codes = np.where((exponent == 0xFF) & (fraction != 0), sign_bit | fmt["nan"], codes)
    return codes.astype(np.uint8)


def is_nan_code(codes, name):
    return np.isnan(fp8_value(codes, name))


# SUMMARY
def summary(codes, tokens, name):
    """Per-channel minimum and maximum codes over valid tokens, by value, -0 below +0."""
    nan = FORMATS[name]["nan"]
    minimum = np.full(128, nan, dtype=np.uint8)
    maximum = np.full(128, nan, dtype=np.uint8)
    for channel in range(128):
        column = codes[:tokens, channel]
        column = column[~is_nan_code(column, name)]
        if column.size == 0:
            continue
        values = fp8_value(column, name)
        # rank: value first, then -0 before +0
        order = np.lexsort((column < 0x80, values))
        minimum[channel] = column[order[0]]
        maximum[channel] = column[order[-1]]
    return minimum, maximum


def half_result(bits, tokens, name, seen=None):
    bits = bits.reshape(16, 128)
    valid = np.zeros((16, 128), dtype=bool)
    valid[:tokens] = True
    scale, magnitude = scale_of(bits, valid, name)
    codes = convert(bits, scale, name)
    if seen is not None:
        content(seen, bits, codes, scale, name, valid)
    codes[~valid] = 0
    _, exponent, _ = bf16_fields(bits)
    nonfinite = bool(((exponent == 0xFF) & valid).any())
    return scale, magnitude, codes, nonfinite


# CONTENT OF THE SEEDS
MANTISSA_BITS = {"e4m3": 3, "e5m2": 2}
MIN_EXPONENT = {"e4m3": -6, "e5m2": -14}
REQUIRED = (
    [f"{kind} {fmt}" for fmt in FORMATS for kind in (
        "+infinity", "-infinity", "+NaN", "-NaN", "+subnormal input", "-subnormal input",
        "+zero input", "-zero input", "FP8 subnormal result", "zero result of a normal input",
        "largest BF16 input", "largest FP8 result", "half of subnormals only", "special among normals",
        "masked half", "clamped scale")]
    + [f"tie dropping {drop} bits e4m3" for drop in range(4, 9)]
    + [f"tie dropping {drop} bits e5m2" for drop in range(5, 9)]
)


def content(seen, bits, codes, scale, name, half_of=None):
    """Records which kinds of input and result a set of conversions holds."""
    sign, exponent, fraction = bf16_fields(bits)
    normal = (exponent != 0) & (exponent != 0xFF)
    marks = {
        "+infinity": (exponent == 0xFF) & (fraction == 0) & (sign == 0),
        "-infinity": (exponent == 0xFF) & (fraction == 0) & (sign == 1),
        "+NaN": (exponent == 0xFF) & (fraction != 0) & (sign == 0),
        "-NaN": (exponent == 0xFF) & (fraction != 0) & (sign == 1),
        "+subnormal input": (exponent == 0) & (fraction != 0) & (sign == 0),
        "-subnormal input": (exponent == 0) & (fraction != 0) & (sign == 1),
        "+zero input": (bits == 0),
        "-zero input": (bits == 0x8000),
        "FP8 subnormal result": normal & ((codes & 0x7F) != 0) & ((codes & 0x7F) < (1 << MANTISSA_BITS[name])),
        "zero result of a normal input": normal & ((codes & 0x7F) == 0),
        "largest BF16 input": (bits & 0x7FFF) == 0x7F7F,
        "largest FP8 result": normal & (fp8_value(codes & 0x7F, name) == FORMATS[name]["largest"]),
    }
    for kind, mask in marks.items():
        if mask.any():
            seen.add(f"{kind} {name}")
    if normal.any():
        value = np.abs(np.ldexp(bf16_value(bits[normal]), -scale))
        exponent_of = np.maximum(np.floor(np.log2(value)), MIN_EXPONENT[name])
        quantum = np.ldexp(1.0, (exponent_of - MANTISSA_BITS[name]).astype(int))
        ratio = value / quantum
        ties = ratio - np.floor(ratio) == 0.5
        drops = (np.log2(quantum) - (np.floor(np.log2(value)) - 7)).astype(int)
        for drop in np.unique(drops[ties]):
            seen.add(f"tie dropping {drop} bits {name}")
    if half_of is not None:
        valid = half_of
        if not (normal & valid).any() and ((exponent == 0) & (fraction != 0) & valid).any() and scale == 0:
            seen.add(f"half of subnormals only {name}")
        if (normal & valid).any() and ((~normal) & (bits & 0x7FFF != 0) & valid).any():
            seen.add(f"special among normals {name}")
        if not valid.all():
            seen.add(f"masked half {name}")
        if scale == -126:
            seen.add(f"clamped scale {name}")


# PARSING
def hex_array(text, width, dtype):
    return np.array([int(text[i:i + width], 16) for i in range(0, len(text), width)], dtype=dtype)


def read_cases(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    position = 0
    while position < len(lines):
        words = lines[position].split()
        position += 1
        if not words:
            continue
        if words[0] == "half":
            body = {}
            for _ in range(5):
                key, _, rest = lines[position].partition(" ")
                body[key] = rest
                position += 1
            yield "half", words[1:], body
        elif words[0] == "conversion":
            yield "conversion", words[1:], lines[position]
            position += 1
        elif words[0] == "job":
            body = []
            while lines[position] != "end":
                body.append(lines[position].split(" "))
                position += 1
            position += 1
            yield "job", words[1:], body
        else:
            raise ValueError(f"unparsed dump line {position}: {lines[position - 1][:80]}")


# CHECKS
class Report:
    def __init__(self):
        self.failures = 0
        self.seen = set()
        self.compared = {"halves": 0, "codes": 0, "conversions": 0, "jobs": 0, "lines": 0}

    def mismatch(self, case, what, got, expected):
        self.failures += 1
        if self.failures <= 40:
            print(f"MISMATCH {case}: {what}: model {got}, NumPy {expected}")


def check_half(report, header, body):
    name, fmt, tokens = header[0], header[1], int(header[2])
    bits = hex_array(body["values"], 4, np.uint16)
    scale, magnitude, codes, nonfinite = half_result(bits, tokens, fmt, report.seen)
    model_scale, model_bits, model_magnitude, model_nonfinite = body["scale"].split()
    if int(model_scale) != scale or int(model_bits, 16) != scale_bits(scale):
        report.mismatch(name, "scale", f"{model_scale} {model_bits}", f"{scale} {scale_bits(scale):08x}")
    if int(model_magnitude, 16) != magnitude:
        report.mismatch(name, "largest magnitude", model_magnitude, f"{magnitude:04x}")
    if bool(int(model_nonfinite)) != nonfinite:
        report.mismatch(name, "non-finite", model_nonfinite, int(nonfinite))
    model_codes = hex_array(body["codes"], 2, np.uint8).reshape(16, 128)
    for index in np.flatnonzero(model_codes != codes)[:4]:
        token, channel = divmod(int(index), 128)
        report.mismatch(name, f"code of token {token} channel {channel} (x {bits[index]:04x}, s {scale})",
                        f"{model_codes[token, channel]:02x}", f"{codes[token, channel]:02x}")
    report.failures += max(0, int((model_codes != codes).sum()) - 4)
    minimum, maximum = summary(codes, tokens, fmt)
    for key, expected in (("minimum", minimum), ("maximum", maximum)):
        got = hex_array(body[key], 2, np.uint8)
        for channel in np.flatnonzero(got != expected)[:4]:
            report.mismatch(name, f"{key} of channel {channel}", f"{got[channel]:02x}",
                            f"{expected[channel]:02x}")
    report.compared["halves"] += 1
    report.compared["codes"] += 2048


def check_conversion(report, header, text):
    fmt, scale = header[0], int(header[1])
    bits = np.arange(65536, dtype=np.uint32).astype(np.uint16)
    _, exponent, _ = bf16_fields(bits)
    magnitude = np.abs(bf16_value(bits))
    normal = (exponent != 0) & (exponent != 0xFF)
    with np.errstate(invalid="ignore"):
        in_range = ~normal | (magnitude <= np.ldexp(FORMATS[fmt]["largest"], scale))
    fields = [text[i:i + 2] for i in range(0, len(text), 2)]
    if len(fields) != 65536:
        report.mismatch(f"conversion {fmt} {scale}", "value count", len(fields), 65536)
        return
    skipped = np.array([field == "--" for field in fields])
    if (skipped != ~in_range).any():
        report.mismatch(f"conversion {fmt} {scale}", "values left out", int(skipped.sum()),
                        int((~in_range).sum()))
    expected = convert(bits, scale, fmt)
    content(report.seen, bits[in_range], expected[in_range], scale, fmt)
    got = np.array([0 if field == "--" else int(field, 16) for field in fields], dtype=np.uint8)
    wrong = np.flatnonzero((got != expected) & in_range)
    for index in wrong[:6]:
        report.mismatch(f"conversion {fmt} {scale}", f"x {index:04x}", f"{got[index]:02x}",
                        f"{expected[index]:02x}")
    report.failures += max(0, len(wrong) - 6)
    report.compared["conversions"] += int(in_range.sum())


def field(line, low, width):
    return (line >> low) & ((1 << width) - 1)


def table_resp(resps, beat):
    return resps.get(beat, 0)


def check_job(report, header, body):
    name, hand = header[0], (int(header[1]), int(header[2]), int(header[3]))
    rows = {}
    pages_in = []
    for words in body:
        if words[0] == "page":
            pages_in.append({"src_frame": int(words[2]), "dst_frame": int(words[3]),
                             "src_table": int(words[4]), "dst_table": int(words[5])})
        elif words[0] in ("reads", "writes", "source"):
            pages_in[-1][words[0]] = words[1]
        else:
            rows.setdefault(words[0], []).append(words[1:])
    desc = int(rows["desc"][0][0], 16)
    index = int(rows["index"][0][0])
    opcode, fmt_number = field(desc, 0, 4), field(desc, 16, 2)
    cookie, pages, last_tokens = field(desc, 32, 32), field(desc, 64, 16), field(desc, 80, 5)
    src_table, dst_table = field(desc, 128, 40), field(desc, 192, 40)
    src_pool, dst_pool = field(desc, 256, 40), field(desc, 320, 40)

    # validation
    status = 0
    if opcode != 1:
        status = 0x01
    elif fmt_number > 1:
        status = 0x02
    elif pages == 0:
        status = 0x03
    elif not 1 <= last_tokens <= 16:
        status = 0x04
    elif src_table % 64 or dst_table % 64 or src_pool % 512 or dst_pool % 512:
        status = 0x05
    elif src_table + 4 * pages > ADDR_LIMIT or dst_table + 4 * pages > ADDR_LIMIT:
        status = 0x06

    lines, optional, undefined = [], [], []
    counted = 0
    nonfinite = False
    if status == 0:
        if pages > len(pages_in):
            report.mismatch(name, "pages dumped", len(pages_in), pages)
            return
        fmt = "e5m2" if fmt_number else "e4m3"
        read_page, read_status = pages, 0
        page_lines, page_nonfinite, frames = [], [], []
        for page in range(pages):
            info = pages_in[page]
            src = src_pool + SRC_FRAME * info["src_frame"]
            dst = dst_pool + DST_FRAME * info["dst_frame"]
            reads = [int(c) for c in info.get("reads", "0" * 128)]
            key_resps, value_resps = reads[:64], reads[64:]

            def read_code(resps, read_class):
                if any(r >= 2 for r in resps):
                    return (0x20 if 3 in resps else 0x10) + read_class
                return 0

            rules = [
                read_code([info["src_table"]], 1),
                read_code([info["dst_table"]], 2),
                0x08 if src + 8191 >= ADDR_LIMIT else 0,
                0x08 if dst + 4415 >= ADDR_LIMIT else 0,
                read_code(key_resps, 3),
                read_code(value_resps, 4),
            ]
            failing = [code for code in rules if code]
            if failing:
                read_page, read_status = page, failing[0]
                if (failing[0] & 0x0F) == 4 and failing[0] >= 0x10:
                    frames.append((dst, True))
                    tokens = last_tokens if page == pages - 1 else 16
                    source = hex_array(info["source"], 128, object)
                    key = source_half(source[:64])
                    scale, _, codes, _ = half_result(key, tokens, fmt)
                    optional = code_lines(codes, dst)
                break
            tokens = last_tokens if page == pages - 1 else 16
            source = hex_array(info["source"], 128, object)
            key, value = source_half(source[:64]), source_half(source[64:])
            key_scale, _, key_codes, key_nonfinite = half_result(key, tokens, fmt)
            value_scale, _, value_codes, value_nonfinite = half_result(value, tokens, fmt)
            minimum, maximum = summary(key_codes, tokens, fmt)
            trailer = [0] * 5
            for beat in range(4):
                for channel in range(32):
                    trailer[beat] |= int(minimum[32 * beat + channel]) << (8 * channel)
                    trailer[beat] |= int(maximum[32 * beat + channel]) << (8 * (32 + channel))
            trailer[4] = (scale_bits(key_scale) | scale_bits(value_scale) << 32 | tokens << 64
                          | fmt_number << 72)
            page_lines.append(code_lines(key_codes, dst) + code_lines(value_codes, dst + 2048)
                              + [(dst + 4096 + 64 * beat, trailer[beat]) for beat in range(5)])
            page_nonfinite.append(key_nonfinite or value_nonfinite)
            frames.append((dst, False))

        write_page, write_status = pages, 0
        for page, (dst, key_only) in enumerate(frames):
            info = pages_in[page]
            resps = [int(c) for c in info["writes"]]
            points = [1] * 4 + ([] if key_only else [2] * 4 + [3])
            failing = [(0x40 if r == 3 else 0x30) + point for r, point in zip(resps, points) if r >= 2]
            if failing:
                write_page, write_status = page, failing[0]
                break
        if write_page < read_page:
            status, counted = write_status, write_page
        else:
            status, counted = read_status, read_page
        nonfinite = any(page_nonfinite[:counted])
        for page in range(counted, len(frames)):
            dst, key_only = frames[page]
            undefined.append((dst, 2048 if key_only else 4416))
        for page in range(counted):
            for addr, data in page_lines[page]:
                if not any(first <= addr < first + size for first, size in undefined):
                    lines.append((addr, data))

    record = cookie | status << 32 | opcode << 40 | index << 48 | counted << 64 | int(nonfinite) << 80
    model_status, model_pages, model_nonfinite = rows["outcome"][0]
    if (int(model_status, 16), int(model_pages), int(model_nonfinite)) != (status, counted, int(nonfinite)):
        report.mismatch(name, "status, pages, non-finite",
                        f"{model_status} {model_pages} {model_nonfinite}",
                        f"{status:02x} {counted} {int(nonfinite)}")
    if (status, counted, int(nonfinite)) != hand:
        report.mismatch(name, "status, pages and non-finite of the case file",
                        f"{hand[0]:02x} {hand[1]} {hand[2]}", f"{status:02x} {counted} {int(nonfinite)}")
    if int(rows["record"][0][0], 16) != record:
        report.mismatch(name, "record", rows["record"][0][0], f"{record:0128x}")
    for key, expected in (("line", lines), ("optional", optional)):
        got = [(int(a, 16), int(d, 16)) for a, d in rows.get(key, [])]
        if got != expected:
            first = next((i for i, (g, e) in enumerate(zip(got, expected)) if g != e),
                         min(len(got), len(expected)))
            report.mismatch(name, f"{key}s ({len(got)} against {len(expected)}), first difference at {first}",
                            f"{got[first][0]:010x}" if first < len(got) else "none",
                            f"{expected[first][0]:010x}" if first < len(expected) else "none")
        report.compared["lines"] += len(expected)
    got = [(int(a, 16), int(b)) for a, b in rows.get("undefined", [])]
    if got != undefined:
        report.mismatch(name, "undefined ranges", got, undefined)
    report.compared["jobs"] += 1


def source_half(lines):
    """BF16 values of a half, token by channel, from its 64 source lines."""
    values = np.zeros(2048, dtype=np.uint16)
    for word, line in enumerate(lines):
        for lane in range(32):
            values[32 * word + lane] = (line >> (16 * lane)) & 0xFFFF
    return values


def code_lines(codes, first):
    flat = codes.reshape(-1)
    result = []
    for beat in range(32):
        data = 0
        for channel in range(64):
            data |= int(flat[64 * beat + channel]) << (8 * channel)
        result.append((first + 64 * beat, data))
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()
    report = Report()
    checks = {"half": check_half, "conversion": check_conversion, "job": check_job}
    try:
        for kind, header, body in read_cases(args.dump):
            checks[kind](report, header, body)
    except (ValueError, KeyError, IndexError) as error:
        print(f"MISMATCH dump: cannot read {args.dump}: {error!r}")
        return 1
    counts = report.compared
    for kind in REQUIRED:
        if kind not in report.seen:
            print(f"MISMATCH cases: no {kind} among the cases")
            report.failures += 1
    if counts["halves"] == 0 or counts["conversions"] == 0 or counts["jobs"] == 0:
        print("MISMATCH dump: a kind of case is missing")
        report.failures += 1
    print(f"check-kvq-model: {counts['halves']} halves, {counts['conversions']} single conversions, "
          f"{counts['jobs']} jobs with {counts['lines']} lines compared, {report.failures} mismatches")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
