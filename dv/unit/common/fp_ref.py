"""Bit-exact reference for the arithmetic rules of the interface specification.

Values are handled as exact integers scaled by powers of two, so no host
floating point takes part in any result.
"""

from fractions import Fraction
import math

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0


class Fmt:
    def __init__(self, exp_bits, frac_bits):
        self.exp_bits = exp_bits
        self.frac_bits = frac_bits
        self.width = 1 + exp_bits + frac_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.exp_max = (1 << exp_bits) - 1
        self.qnan = FP32_QNAN if frac_bits == 23 else BF16_QNAN


FP32 = Fmt(8, 23)
BF16 = Fmt(8, 7)


def fields(x, fmt):
    sign = (x >> (fmt.width - 1)) & 1
    exponent = (x >> fmt.frac_bits) & fmt.exp_max
    fraction = x & ((1 << fmt.frac_bits) - 1)
    return sign, exponent, fraction


def decode(x, fmt=FP32):
    """('nan',), ('inf', s), ('zero', s) or ('num', s, m, e) with value (-1)^s * m * 2^e."""
    sign, exponent, fraction = fields(x, fmt)
    if exponent == fmt.exp_max:
        return ('nan',) if fraction else ('inf', sign)
    if exponent == 0:
        return ('zero', sign)
    m = (1 << fmt.frac_bits) | fraction
    return ('num', sign, m, exponent - fmt.bias - fmt.frac_bits)


def zero(sign, fmt):
    return sign << (fmt.width - 1)


def inf(sign, fmt):
    return (sign << (fmt.width - 1)) | (fmt.exp_max << fmt.frac_bits)


def round_pack(sign, magnitude, scale, fmt):
    """Round magnitude * 2^scale (magnitude > 0) to the format with unbounded exponent, then apply
    the range rules: below 2^-126 is signed zero, 2^128 or more is infinity."""
    precision = fmt.frac_bits + 1
    length = magnitude.bit_length()
    if length <= precision:
        m = magnitude << (precision - length)
        e = scale - (precision - length)
    else:
        drop = length - precision
        m = magnitude >> drop
        rest = magnitude & ((1 << drop) - 1)
        half = 1 << (drop - 1)
        if rest > half or (rest == half and m & 1):
            m += 1
        e = scale + drop
        if m == 1 << precision:
            m >>= 1
            e += 1
    biased = e + fmt.frac_bits + fmt.bias
    if biased <= 0:
        return zero(sign, fmt)
    if biased >= fmt.exp_max:
        return inf(sign, fmt)
    return (sign << (fmt.width - 1)) | (biased << fmt.frac_bits) | (m - (1 << fmt.frac_bits))


def add(a, b):
    da, db = decode(a), decode(b)
    if da[0] == 'nan' or db[0] == 'nan':
        return FP32_QNAN
    if da[0] == 'inf' and db[0] == 'inf':
        return FP32_QNAN if da[1] != db[1] else inf(da[1], FP32)
    if da[0] == 'inf':
        return inf(da[1], FP32)
    if db[0] == 'inf':
        return inf(db[1], FP32)
    if da[0] == 'zero' and db[0] == 'zero':
        return zero(da[1] & db[1], FP32)
    terms = [d for d in (da, db) if d[0] == 'num']
    scale = min(d[3] for d in terms)
    total = sum((-1 if d[1] else 1) * (d[2] << (d[3] - scale)) for d in terms)
    if total == 0:
        return 0
    return round_pack(1 if total < 0 else 0, abs(total), scale, FP32)


def _mul(da, db, fmt):
    if da[0] == 'nan' or db[0] == 'nan':
        return fmt.qnan
    sign = da[1] ^ db[1]
    if (da[0] == 'inf' and db[0] == 'zero') or (da[0] == 'zero' and db[0] == 'inf'):
        return fmt.qnan
    if da[0] == 'inf' or db[0] == 'inf':
        return inf(sign, fmt)
    if da[0] == 'zero' or db[0] == 'zero':
        return zero(sign, fmt)
    return round_pack(sign, da[2] * db[2], da[3] + db[3], fmt)


def mul(a, b):
    return _mul(decode(a), decode(b), FP32)


def mul_bf16(a, b):
    return _mul(decode(a), decode(b), BF16)


def lane_mul(stream_bf16, coeff):
    return _mul(decode(stream_bf16, BF16), decode(coeff), FP32)


def value(x, fmt=FP32):
    """Exact value after the input rules; None for NaN, +-inf as strings."""
    d = decode(x, fmt)
    if d[0] == 'nan':
        return None
    if d[0] == 'inf':
        return '-inf' if d[1] else '+inf'
    if d[0] == 'zero':
        return Fraction(0)
    return Fraction(-d[2] if d[1] else d[2]) * Fraction(2) ** d[3]


def _order(x, fmt):
    """Total order used by max and min: -inf < numbers < +inf, -0 just below +0."""
    d = decode(x, fmt)
    if d[0] == 'inf':
        return (-1 if d[1] else 1, 0, 0)
    if d[0] == 'zero':
        return (0, value(x, fmt), -1 if d[1] else 0)
    return (0, value(x, fmt), 0)


def _flush(x, fmt):
    d = decode(x, fmt)
    if d[0] == 'nan':
        return fmt.qnan
    if d[0] == 'zero':
        return zero(d[1], fmt)
    return x


def _max(a, b, fmt):
    if decode(a, fmt)[0] == 'nan' or decode(b, fmt)[0] == 'nan':
        return fmt.qnan
    a, b = _flush(a, fmt), _flush(b, fmt)
    return a if _order(a, fmt) >= _order(b, fmt) else b


def _min(a, b, fmt):
    if decode(a, fmt)[0] == 'nan' or decode(b, fmt)[0] == 'nan':
        return fmt.qnan
    a, b = _flush(a, fmt), _flush(b, fmt)
    return a if _order(a, fmt) <= _order(b, fmt) else b


def fp32_max(a, b):
    return _max(a, b, FP32)


def bf16_max(a, b):
    return _max(a, b, BF16)


def bf16_min(a, b):
    return _min(a, b, BF16)


def ranks_above(a, b):
    """Selector order: higher wins, NaN below every number, +0 equal to -0."""
    na, nb = decode(a)[0] == 'nan', decode(b)[0] == 'nan'
    if na:
        return 0
    if nb:
        return 1
    ka, kb = _order(a, FP32), _order(b, FP32)
    return int(ka[:2] > kb[:2])


def bf16_to_fp32(x):
    d = decode(x, BF16)
    if d[0] == 'nan':
        return FP32_QNAN
    if d[0] == 'zero':
        return zero(d[1], FP32)
    return x << 16


def fp32_to_bf16(x):
    d = decode(x)
    if d[0] == 'nan':
        return BF16_QNAN
    if d[0] == 'inf':
        return inf(d[1], BF16)
    if d[0] == 'zero':
        return zero(d[1], BF16)
    return round_pack(d[1], d[2], d[3], BF16)


def rescale(x, shift):
    d = decode(x)
    if d[0] in ('nan', 'inf'):
        return x
    if d[0] == 'zero':
        return zero(d[1], FP32)
    sign, exponent, fraction = fields(x, FP32)
    if exponent - shift <= 0:
        return zero(sign, FP32)
    return (sign << 31) | ((exponent - shift) << 23) | fraction


def ceil_clamp(x):
    """Signed ceiling clamped to [-512, 511]; NaN is taken as -Inf."""
    v = value(x)
    if v is None or v == '-inf':
        return -512
    if v == '+inf':
        return 511
    return max(-512, min(511, math.ceil(v)))


def int_to_fp32(n):
    if n == 0:
        return 0
    return round_pack(1 if n < 0 else 0, abs(n), 0, FP32)
