#!/usr/bin/env python3
"""Writes the output-unit scenario: product beats, sums, B responses, and the expected writes
and done reports, all from the specification's rules for the output of an attend job."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), '..', 'common'))
import fp_ref as ref  # noqa: E402

HEADS = 4
GROUPS = 4
LANES = 32
TOKENS = 16
OKAY, SLVERR, DECERR = 0, 2, 3
FP32_TWO = 0x40000000


def write_status(resp):
    return (0x40 if resp == DECERR else 0x30) | 1


def recip_seed_table():
    table = []
    for i in range(128):
        # 2^32 / (257 + 2i) has an odd denominator, so it never ends in exactly one half.
        numerator, denominator = 1 << 32, 257 + 2 * i
        table.append((2 * numerator + denominator) // (2 * denominator))
    return table


SEED = recip_seed_table()


def reciprocal(total):
    sign, exponent, fraction = ref.fields(total, ref.FP32)
    if exponent == 0:
        return 0x7F800000
    if exponent == 255:
        return 0 if fraction == 0 else ref.FP32_QNAN
    seed_exponent = 253 - exponent
    if seed_exponent <= 0:
        seed = sign << 31
    else:
        seed = (sign << 31) | (seed_exponent << 23) | (SEED[fraction >> 16] & 0x7FFFFF)
    step = ref.add(FP32_TWO, ref.mul(total, seed) ^ 0x80000000)
    return ref.mul(seed, step)


def rand_product(rng, wild):
    roll = rng.random()
    if wild and roll < 0.02:
        return rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001, 0x80000000])
    if wild and roll < 0.05:
        return (rng.getrandbits(1) << 31) | (rng.randrange(240, 255) << 23) | rng.getrandbits(23)
    exponent = rng.randrange(110, 132)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def garbage(rng):
    return rng.choice([0x7FC00000, 0x7F800000, 0xFF800000, rng.getrandbits(32)])


class Scenario:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.jobs = 0
        self.sums = 0

    def job(self, heads, pages, last_tokens=TOKENS, error_status=0, error_beat=None,
            responses=None, sums=None, wild=False, shifts=None, late_sums=False,
            sums_after_done=False, pages_wait_for_sums=False):
        """late_sums holds the sums back until this job's marker has been taken, and
        sums_after_done until its done report has been seen. With pages_wait_for_sums the beats
        after the first page wait until every earlier job's sums have been taken, as the softmax
        unit cannot offer those pages before."""
        rng = self.rng
        tag = self.jobs % 4
        self.jobs += 1
        address = rng.randrange(0, 1 << 32) << 8
        self.lines.append(f'P {tag:x} {heads:x} {address:010x}')
        sums_before = self.sums
        acc = [[0] * (GROUPS * LANES) for _ in range(HEADS)]
        beats = 0
        for page in range(pages):
            if shifts is not None:
                page_shift = shifts[page % len(shifts)]
            else:
                page_shift = [0 if page == 0 else rng.choice([0, 0, 1, 2, 5, 30, 255])
                              for _ in range(HEADS)]
            valid = last_tokens if page == pages - 1 else TOKENS
            if pages_wait_for_sums and page == 1:
                self.lines.append(f'G {sums_before:x}')
            for token in range(TOKENS):
                for group in range(GROUPS):
                    if error_beat is not None and beats == error_beat:
                        break
                    skip = token >= valid
                    rescale = token == 0
                    shift = page_shift if rescale else [0] * HEADS
                    products = []
                    for head in range(HEADS):
                        for lane in range(LANES):
                            if skip or head >= heads:
                                products.append(garbage(rng))
                            else:
                                products.append(rand_product(rng, wild))
                    for head in range(heads):
                        for lane in range(LANES):
                            channel = group * LANES + lane
                            if rescale:
                                acc[head][channel] = ref.rescale(acc[head][channel], shift[head])
                            if not skip:
                                acc[head][channel] = ref.add(acc[head][channel],
                                                             products[head * LANES + lane])
                    packed_shift = sum(s << (8 * h) for h, s in enumerate(shift))
                    words = ' '.join(f'{p:08x}' for p in products)
                    self.lines.append(
                        f'B {tag:x} {group:x} {int(skip):x} {int(rescale):x} {packed_shift:08x} '
                        f'{words}')
                    beats += 1
        self.lines.append(f'E {tag:x} {error_status:02x}')
        if sums is None:
            sums = [(rng.randrange(127, 133) << 23) | rng.getrandbits(23) for _ in range(HEADS)]
        after = self.jobs if late_sums else 0
        after_done = self.jobs if sums_after_done else 0
        self.lines.append(f'S {after:x} {after_done:x} {tag:x} ' +
                          ' '.join(f'{s:08x}' for s in sums))
        self.sums += 1
        if error_status:
            self.lines.append(f'D {tag:x} {error_status:02x}')
            return
        if responses is None:
            responses = [OKAY] * heads
        status = 0
        for resp in responses:
            self.lines.append(f'R {resp:x}')
            if resp != OKAY and status == 0:
                status = write_status(resp)
        for head in range(heads):
            r = reciprocal(sums[head])
            for group in range(GROUPS):
                data = 0
                for lane in range(LANES):
                    value = ref.mul_bf16(acc[head][group * LANES + lane], r)
                    data |= value << (16 * lane)
                last = int(group == GROUPS - 1)
                self.lines.append(f'W {address + 256 * head:010x} 3 {last:x} {data:0128x}')
        self.lines.append(f'D {tag:x} {status:02x}')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    scenario = Scenario(rng)
    scenario.job(heads=4, pages=3)
    scenario.job(heads=1, pages=2, last_tokens=1)
    scenario.job(heads=4, pages=2, error_status=0x17, error_beat=70)
    scenario.job(heads=3, pages=2, last_tokens=9, responses=[OKAY, SLVERR, DECERR])
    scenario.job(heads=2, pages=1, last_tokens=5)
    scenario.job(heads=4, pages=1, error_status=0x08, error_beat=0, late_sums=True)
    scenario.job(heads=4, pages=2, responses=[DECERR, OKAY, OKAY, SLVERR])
    scenario.job(heads=4, pages=3, wild=True,
                 sums=[0x00000000, 0x7F800000, 0x7FC00000, 0x00812345])
    scenario.job(heads=4, pages=2, sums=[0x7E812345, 0x7F012345, 0x3F800000, 0x00800000],
                 shifts=[[0, 0, 0, 0], [255, 200, 1, 0]])
    scenario.job(heads=2, pages=4, last_tokens=16)
    scenario.job(heads=4, pages=2, error_status=0x37, error_beat=127, sums_after_done=True)
    scenario.job(heads=1, pages=1, error_status=0x26, error_beat=3, late_sums=True)
    scenario.job(heads=4, pages=1, last_tokens=7, late_sums=True)
    scenario.job(heads=2, pages=1, error_status=0x15, error_beat=9, late_sums=True)
    scenario.job(heads=2, pages=1, error_status=0x18, error_beat=20, late_sums=True)
    scenario.job(heads=4, pages=1, last_tokens=16)
    scenario.job(heads=4, pages=1, last_tokens=2)
    # Two failed jobs whose sums come only after their done reports, then a good job whose
    # second page waits for those sums.
    scenario.job(heads=2, pages=1, error_status=0x08, error_beat=0, sums_after_done=True)
    scenario.job(heads=4, pages=2, error_status=0x25, error_beat=10, sums_after_done=True)
    scenario.job(heads=3, pages=3, last_tokens=11, pages_wait_for_sums=True)
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(scenario.lines) + '\n')


if __name__ == '__main__':
    main()
