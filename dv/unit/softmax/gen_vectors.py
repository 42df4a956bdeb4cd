#!/usr/bin/env python3
"""Stimulus and expected values for the softmax unit testbenches."""

import argparse
import random
import struct

import softmax_ref as ref

QNAN_PAYLOAD = 0x7FA00001  # a NaN that is not the canonical one
NEG_INF = ref.FP32_NEG_INF
POS_INF = ref.FP32_POS_INF

# Token pacing of a job: none, K rate with pages taken at once, K rate in stream order
PACE_NONE = 0
PACE_FREE = 1
PACE_STREAM = 2


def bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


# EXP2 VECTORS
def exp2_inputs(seed):
    rng = random.Random(seed)
    inputs = []
    # every step of 2^-10 across the range and a little past both ends
    inputs += [bits(j / 1024) for j in range(-130 * 1024, 130 * 1024)]
    # every table index and the top of every remainder, in [0, 1) and [-1, 0)
    inputs += [bits(j / (1 << 17)) for j in range(0, 1 << 17)]
    inputs += [bits(-j / (1 << 17)) for j in range(1, 1 << 17, 3)]
    # random patterns of every exponent
    inputs += [rng.getrandbits(32) for _ in range(20000)]
    # random values inside the range
    inputs += [bits(rng.uniform(-127.0, 128.0)) for _ in range(20000)]
    edges = [
        0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
        0x00800000, 0x80800000, 0x33800000, 0xB3800000, 0x34000000, 0xB4000000,
        bits(127.99999), bits(128.0), bits(-127.0), bits(-127.00001), bits(-126.0),
        bits(-126.5), bits(-125.99999), bits(127.0), bits(126.99999), bits(-1e-30),
        POS_INF, NEG_INF, ref.FP32_QNAN, QNAN_PAYLOAD, 0xFFC00000, 0x7F7FFFFF, 0xFF7FFFFF,
    ]
    return edges + inputs


def write_exp2(path, seed):
    with open(path, "w") as out:
        for x in exp2_inputs(seed):
            out.write(f"{x:08x} {ref.exp2(x):08x}\n")


# UNIT VECTORS
def random_logit(rng):
    kind = rng.random()
    if kind < 0.70:
        return bits(rng.gauss(0.0, rng.choice([1.0, 10.0, 40.0, 150.0])))
    if kind < 0.80:
        return bits(rng.uniform(-4000.0, 4000.0))
    if kind < 0.85:
        return bits(rng.choice([1.0, -1.0]) * rng.choice([1e4, 3e5, 1e30, 3e38]))
    if kind < 0.90:
        return NEG_INF
    if kind < 0.93:
        return rng.choice([0x00000000, 0x80000000, 0x00000005, 0x80400000])
    if kind < 0.94:
        return POS_INF
    if kind < 0.95:
        return rng.choice([ref.FP32_QNAN, QNAN_PAYLOAD])
    return bits(rng.uniform(-1e-3, 1e-3))


def garbage(rng):
    return rng.choice([rng.getrandbits(32), ref.FP32_QNAN, QNAN_PAYLOAD, POS_INF, NEG_INF])


def page_logits(rng, heads, offset, masked, special):
    logits = []
    for token in range(ref.TOKENS):
        row = []
        for head in range(ref.HEADS):
            if head >= heads:
                row.append(garbage(rng))
            elif masked[token]:
                # masked rows carry what unwritten memory may hold
                row.append(rng.choice([QNAN_PAYLOAD, ref.FP32_QNAN, POS_INF, NEG_INF,
                                       bits(1e30), rng.getrandbits(32)]))
            elif special:
                row.append(random_logit(rng))
            else:
                row.append(bits(rng.gauss(offset, 30.0)))
        logits.append(row)
    return logits


class Writer:
    def __init__(self, stimulus, expected):
        self.stimulus = stimulus
        self.expected = expected

    def job(self, number, tag, heads, refuse, paced):
        self.stimulus.write(f"J {number:x} {tag:x} {heads:x} {refuse:x} {paced:x}\n")

    def token(self, tag, page, token, masked, last_page, logits):
        values = " ".join(f"{v:08x}" for v in logits)
        self.stimulus.write(
            f"L {tag:x} {page:x} {token:x} {int(masked):x} {int(token == ref.TOKENS - 1):x} "
            f"{int(last_page):x} {values}\n"
        )

    def marker(self, tag, status):
        self.stimulus.write(f"E {tag:x} {status:x}\n")

    def page(self, number, index, tag, page, shifts, probs):
        flat = " ".join(f"{probs[t][h]:08x}" for t in range(ref.TOKENS) for h in range(ref.HEADS))
        shift_text = " ".join(f"{s:x}" for s in shifts)
        self.expected.write(f"P {number:x} {index:x} {tag:x} {page:x} {shift_text} {flat}\n")

    def sums(self, tag, sums):
        self.expected.write(f"S {tag:x} " + " ".join(f"{v:08x}" for v in sums) + "\n")


def run_job(writer, rng, number, heads, pages, valid_last, error, paced):
    """One job: whole pages, then a partial page and an error marker when error is set."""
    tag = number % 4
    state = ref.JobState(heads)
    first_page = rng.randrange(0, 8000)
    if error:
        complete = rng.randrange(0, pages + 1)
        partial = rng.randrange(0, ref.TOKENS)
        refuse = max(0, complete - rng.randrange(0, 2))
    else:
        complete = pages
        partial = 0
        refuse = 0xFFFF
    writer.job(number, tag, heads, refuse, paced)
    offset = rng.uniform(-300.0, 300.0)
    special = rng.random() < 0.3
    for index in range(complete):
        last_page = not error and index == pages - 1
        valid = valid_last if last_page else ref.TOKENS
        masked = [token >= valid for token in range(ref.TOKENS)]
        offset += rng.choice([0.0, 5.0, 40.0, -40.0, 300.0, -300.0, 2500.0, -2500.0])
        offset = max(-3500.0, min(3500.0, offset))
        logits = page_logits(rng, heads, offset, masked, special)
        for token in range(ref.TOKENS):
            writer.token(tag, first_page + index, token, masked[token], last_page, logits[token])
        shifts, probs = state.page(logits, masked)
        writer.page(number, index, tag, first_page + index, shifts, probs)
    if error:
        logits = page_logits(rng, heads, offset, [False] * ref.TOKENS, special)
        for token in range(partial):
            writer.token(tag, first_page + complete, token, False, False, logits[token])
        writer.marker(tag, rng.choice([0x16, 0x17, 0x26, 0x32]))
    else:
        writer.marker(tag, 0)
    writer.sums(tag, [state.sums[h] if h < heads else 0 for h in range(ref.HEADS)])


def write_unit(stimulus_path, expected_path, seed, jobs):
    rng = random.Random(seed)
    with open(stimulus_path, "w") as stimulus, open(expected_path, "w") as expected:
        writer = Writer(stimulus, expected)
        number = 0
        # paced jobs first: the four-beat token rate of K, all heads
        for _ in range(3):
            run_job(writer, rng, number, 4, 6, 16, False, PACE_FREE)
            number += 1
        # and in stream order, V of a page taking 64 cycles after K of the next
        for _ in range(2):
            run_job(writer, rng, number, 4, 6, rng.randrange(1, 17), False, PACE_STREAM)
            number += 1
        for _ in range(jobs):
            heads = rng.randrange(1, 5)
            pages = rng.randrange(1, 7)
            valid_last = rng.choice([1, 16, rng.randrange(1, 17)])
            error = rng.random() < 0.2
            run_job(writer, rng, number, heads, pages, valid_last, error, PACE_NONE)
            number += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("what", choices=["exp2", "unit"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=60)
    parser.add_argument("--out", required=True)
    parser.add_argument("--expected")
    arguments = parser.parse_args()
    if arguments.what == "exp2":
        write_exp2(arguments.out, arguments.seed)
    else:
        write_unit(arguments.out, arguments.expected, arguments.seed, arguments.jobs)


if __name__ == "__main__":
    main()
