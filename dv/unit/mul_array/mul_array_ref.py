"""Bit-exact FP32 and BF16 arithmetic of the interface specification, in exact rationals."""

from fractions import Fraction

QNAN = 0x7FC00000


def _classify(bits):
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0xFF:
        return ("nan", 0, None) if fraction else ("inf", sign, None)
    if exponent == 0:
        return ("zero", sign, None)
    value = Fraction((1 << 23) | fraction) * Fraction(2) ** (exponent - 150)
    return ("num", sign, value)


def _round(sign, magnitude):
    """Round a positive exact magnitude to FP32 with an unbounded exponent, then apply the range rules."""
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    if Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    if whole == 1 << 24:
        whole >>= 1
        exponent += 1
    if exponent < -126:
        return sign << 31
    if exponent > 127:
        return (sign << 31) | 0x7F800000
    return (sign << 31) | ((exponent + 127) << 23) | (whole - (1 << 23))


def bf16_to_fp32(bits):
    return (bits & 0xFFFF) << 16


def add(a, b):
    kind_a, sign_a, value_a = _classify(a)
    kind_b, sign_b, value_b = _classify(b)
    if "nan" in (kind_a, kind_b):
        return QNAN
    if kind_a == "inf" and kind_b == "inf":
        return a if sign_a == sign_b else QNAN
    if kind_a == "inf":
        return (sign_a << 31) | 0x7F800000
    if kind_b == "inf":
        return (sign_b << 31) | 0x7F800000
    exact = (0 if kind_a == "zero" else (-value_a if sign_a else value_a)) + (
        0 if kind_b == "zero" else (-value_b if sign_b else value_b)
    )
    if exact == 0:
        if kind_a == "zero" and kind_b == "zero" and sign_a and sign_b:
            return 0x80000000
        return 0
    return _round(1 if exact < 0 else 0, abs(exact))


def mul(a, b):
    kind_a, sign_a, value_a = _classify(a)
    kind_b, sign_b, value_b = _classify(b)
    sign = sign_a ^ sign_b
    if "nan" in (kind_a, kind_b):
        return QNAN
    if (kind_a == "inf" and kind_b == "zero") or (kind_a == "zero" and kind_b == "inf"):
        return QNAN
    if "inf" in (kind_a, kind_b):
        return (sign << 31) | 0x7F800000
    if "zero" in (kind_a, kind_b):
        return sign << 31
    return _round(sign, value_a * value_b)


def maximum(a, b):
    kind_a, sign_a, value_a = _classify(a)
    kind_b, sign_b, value_b = _classify(b)
    if "nan" in (kind_a, kind_b):
        return QNAN

    def key(kind, sign, value):
        if kind == "inf":
            magnitude = Fraction(2) ** 200
        elif kind == "zero":
            return (0, 1 - sign)  # +0 above -0
        else:
            magnitude = value
        return (-magnitude if sign else magnitude, 0)

    key_a = key(kind_a, sign_a, value_a)
    key_b = key(kind_b, sign_b, value_b)
    if key_a >= key_b:
        return (a & 0x80000000) if kind_a == "zero" else a
    return (b & 0x80000000) if kind_b == "zero" else b


def balanced_sum(values):
    """Balanced tree in index order, pairs (0,1), (2,3) and so on at every level."""
    level = list(values)
    while len(level) > 1:
        level = [add(level[i], level[i + 1]) for i in range(0, len(level), 2)]
    return level[0]


def page_bound(query_head, summary_beats):
    """Pass-1 bound of one head over the eight summary beats of a page (beat j: 16 mins, 16 maxes)."""
    sums = []
    for j, (mins, maxes) in enumerate(summary_beats):
        values = []
        for i in range(16):
            q = bf16_to_fp32(query_head[16 * j + i])
            values.append(maximum(mul(q, bf16_to_fp32(mins[i])), mul(q, bf16_to_fp32(maxes[i]))))
        sums.append(balanced_sum(values))
    return balanced_sum(sums)


def score(bounds):
    result = bounds[0]
    for bound in bounds[1:]:
        result = maximum(result, bound)
    return result


def beat_partial(query_head, key_row, group):
    return balanced_sum(
        [mul(bf16_to_fp32(query_head[32 * group + i]), bf16_to_fp32(key_row[32 * group + i])) for i in range(32)]
    )


def logit(query_head, key_row):
    partials = [beat_partial(query_head, key_row, g) for g in range(4)]
    return add(add(partials[0], partials[1]), add(partials[2], partials[3]))
