"""Reference of the softmax arithmetic, written from the interface specification.

Every FP32 result is formed from the exact value in integers and rounded once,
so no host floating point decides a bit.
"""

from decimal import Decimal, getcontext
from fractions import Fraction
import math

FP32_QNAN = 0x7FC00000
FP32_POS_INF = 0x7F800000
FP32_NEG_INF = 0xFF800000
SCALE_C = 0x3E0293EE
MAX_LOW = -512
MAX_HIGH = 511
TOKENS = 16
HEADS = 4

getcontext().prec = 60
EXP2_TABLE = [int((Decimal(2) ** (Decimal(i) / 64) * (1 << 30)).to_integral_value()) for i in range(64)]
LN2_FIXED = 2977044472


# FP32 FIELDS
def is_nan(x):
    return (x >> 23) & 0xFF == 0xFF and x & 0x7FFFFF != 0


def is_inf(x):
    return (x >> 23) & 0xFF == 0xFF and x & 0x7FFFFF == 0


def is_zero(x):
    """Zero or subnormal, which counts as zero."""
    return (x >> 23) & 0xFF == 0


def sign_of(x):
    return (x >> 31) & 1


def finite_parts(x):
    """Magnitude and scale of a finite value, value = magnitude * 2^scale; zero for subnormals."""
    exponent = (x >> 23) & 0xFF
    if exponent == 0:
        return 0, 0
    return (1 << 23) | (x & 0x7FFFFF), exponent - 150


def to_fraction(x):
    magnitude, scale = finite_parts(x)
    value = Fraction(magnitude) * Fraction(2) ** scale
    return -value if sign_of(x) else value


def pack(sign, magnitude, scale):
    """Round magnitude * 2^scale to FP32 once, exponent unbounded, then apply the range rules."""
    if magnitude == 0:
        return sign << 31
    shift = magnitude.bit_length() - 24
    if shift > 0:
        kept = magnitude >> shift
        rest = magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
            if kept == 1 << 24:
                kept >>= 1
                shift += 1
    else:
        kept = magnitude << -shift
    biased = shift + scale + 23 + 127
    if biased <= 0:
        return sign << 31
    if biased >= 255:
        return (sign << 31) | FP32_POS_INF
    return (sign << 31) | (biased << 23) | (kept & 0x7FFFFF)


# OPERATORS
def fp32_mul(a, b):
    if is_nan(a) or is_nan(b):
        return FP32_QNAN
    sign = sign_of(a) ^ sign_of(b)
    if is_inf(a) or is_inf(b):
        if is_zero(a) or is_zero(b):
            return FP32_QNAN
        return (sign << 31) | FP32_POS_INF
    if is_zero(a) or is_zero(b):
        return sign << 31
    magnitude_a, scale_a = finite_parts(a)
    magnitude_b, scale_b = finite_parts(b)
    return pack(sign, magnitude_a * magnitude_b, scale_a + scale_b)


def fp32_add(a, b):
    if is_nan(a) or is_nan(b):
        return FP32_QNAN
    if is_inf(a) and is_inf(b):
        return a if sign_of(a) == sign_of(b) else FP32_QNAN
    if is_inf(a):
        return a
    if is_inf(b):
        return b
    magnitude_a, scale_a = finite_parts(a)
    magnitude_b, scale_b = finite_parts(b)
    base = min(scale_a, scale_b)
    total = (-1 if sign_of(a) else 1) * (magnitude_a << (scale_a - base)) + (
        -1 if sign_of(b) else 1
    ) * (magnitude_b << (scale_b - base))
    if total == 0:
        both_negative = sign_of(a) and sign_of(b) and is_zero(a) and is_zero(b)
        return 0x80000000 if both_negative else 0
    return pack(1 if total < 0 else 0, abs(total), base)


def rescale(x, shift):
    exponent = (x >> 23) & 0xFF
    if exponent == 0xFF or exponent == 0:
        return x if exponent == 0xFF else x & 0x80000000
    if exponent - shift <= 0:
        return x & 0x80000000
    return (x & 0x807FFFFF) | ((exponent - shift) << 23)


def ceil_clamp(x):
    """clamp(ceil(x), -512, 511) for a value that is not NaN."""
    if is_inf(x):
        return MAX_LOW if sign_of(x) else MAX_HIGH
    return max(MAX_LOW, min(MAX_HIGH, math.ceil(to_fraction(x))))


def integer_to_fp32(value):
    if value == 0:
        return 0
    return pack(1 if value < 0 else 0, abs(value), 0)


def exp2(x):
    if is_nan(x):
        return FP32_QNAN
    value = to_fraction(x)
    if value >= 128:
        return FP32_POS_INF
    if value < -127:
        return 0
    fixed = math.floor(value * (1 << 23))
    n = fixed >> 23
    fraction = fixed - (n << 23)
    index = fraction >> 17
    remainder = fraction & ((1 << 17) - 1)
    u = (remainder * LN2_FIXED) >> 25
    w = (1 << 30) + u + ((u * u) >> 31)
    m = (EXP2_TABLE[index] * w) >> 30
    return pack(0, m, n - 30)


def fp32_value(x):
    """Host float of an FP32 pattern, for error measurement only."""
    if is_nan(x):
        return float("nan")
    if is_inf(x):
        return float("-inf") if sign_of(x) else float("inf")
    return float(to_fraction(x))


# SOFTMAX OF ONE JOB
class JobState:
    """Running maximum and sums of one job, per head."""

    def __init__(self, heads):
        self.heads = heads
        self.maximum = [MAX_LOW] * HEADS
        self.sums = [0] * HEADS

    def page(self, logits, masked):
        """logits[t][h] and masked[t] of one whole page; returns the shifts and probabilities."""
        shifts = [0] * HEADS
        probs = [[0] * HEADS for _ in range(TOKENS)]
        for head in range(self.heads):
            scaled = [fp32_mul(logits[t][head], SCALE_C) for t in range(TOKENS)]
            # M is the largest unmasked s that is not NaN, -Inf when there is none
            page_max = FP32_NEG_INF
            for t in range(TOKENS):
                if masked[t] or is_nan(scaled[t]):
                    continue
                if fp32_value(scaled[t]) > fp32_value(page_max):
                    page_max = scaled[t]
            page_max = ceil_clamp(page_max)
            new_max = max(self.maximum[head], page_max)
            shift = new_max - self.maximum[head]
            self.maximum[head] = new_max
            shifts[head] = min(shift, 255)
            offset = integer_to_fp32(-new_max)
            total = rescale(self.sums[head], shift)
            for t in range(TOKENS):
                if masked[t]:
                    continue
                probs[t][head] = exp2(fp32_add(scaled[t], offset))
                total = fp32_add(total, probs[t][head])
            self.sums[head] = total
        return shifts, probs
