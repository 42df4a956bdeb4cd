#!/usr/bin/env python3
"""Writes score streams for the top-k unit test and the pages each job must select.

The selection is made here by sorting, not by a heap: higher score first, NaN below
every number, subnormals and -0 equal to +0, and the lower page first among equals.
A job whose end marker comes before its last score, or with no scores at all, must get
one item with none and last instead, written as -1.
"""

import argparse
import random
import struct

MAX_PAGES = 8192
FORCED_PAGES = 5
TOPK_MAX = 256

END_AFTER_SCAN = 0
END_DURING_SCAN = 1

GAP_SPEC = 0  # at least 8 cycles from score to score
GAP_FAST = 1  # back to back, so the selector's ready throttles

# A reset cuts the job: after some scores, or once its scan has begun.
RESET_NONE = 0
RESET_IN_PASS1 = 1
RESET_IN_SCAN = 2

READY_ALWAYS = 0
READY_RANDOM = 1
READY_BURSTY = 2

SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
            0x7F800001, 0xFFFFFFFF, 0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0xFF7FFFFF]


def score_value(bits):
    """Sort key of one score: (class, value), larger ranks above."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0xFF and fraction != 0:
        return (0, 0.0)
    if exponent == 0:
        return (1, 0.0)
    return (1, struct.unpack("<f", struct.pack("<I", bits))[0])


def select(scores, topk):
    pages = range(1, len(scores) + 1)
    ranked = sorted(pages, key=lambda page: (-score_value(scores[page - 1])[0],
                                             -score_value(scores[page - 1])[1], page))
    return sorted(ranked[:topk])


def random_bits(rng):
    return rng.getrandbits(32)


def make_scores(rng, count, kind):
    if kind == "wide":
        out = []
        for _ in range(count):
            roll = rng.random()
            if roll < 0.05:
                out.append(rng.choice(SPECIALS))
            else:
                out.append(random_bits(rng))
        return out
    if kind == "ties":
        palette = [rng.choice(SPECIALS) if rng.random() < 0.3 else random_bits(rng)
                   for _ in range(rng.randint(2, 12))]
        return [rng.choice(palette) for _ in range(count)]
    if kind == "equal":
        value = rng.choice([0x3F800000, 0x00000000, 0x80000000, 0x7FC00000, 0xC2000000])
        return [value] * count
    if kind == "zeros":
        return [rng.choice([0x00000000, 0x80000000, 0x00000001, 0x80400000]) for _ in range(count)]
    if kind == "ascending":
        return [struct.unpack("<I", struct.pack("<f", float(page) - 1000.0))[0]
                for page in range(count)]
    if kind == "descending":
        return [struct.unpack("<I", struct.pack("<f", 1000.0 - float(page)))[0]
                for page in range(count)]
    if kind == "normal":
        return [struct.unpack("<I", struct.pack("<f", rng.gauss(0.0, 4.0)))[0]
                for _ in range(count)]
    raise ValueError(kind)


def job_line(job):
    return " ".join(str(job[name]) for name in
                    ("tag", "topk", "full_select", "abort", "end_mode", "gap_mode", "ready_mode",
                     "measure", "reset_mode", "reuse"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    plans = []
    # The standard job, measured with the walker always ready.
    plans.append(dict(topk=TOPK_MAX, scored=MAX_PAGES - FORCED_PAGES, kind="normal",
                      gap_mode=GAP_SPEC, ready_mode=READY_ALWAYS, measure=1))
    plans.append(dict(topk=TOPK_MAX, scored=MAX_PAGES - FORCED_PAGES, kind="ties",
                      gap_mode=GAP_SPEC, ready_mode=READY_RANDOM))
    plans.append(dict(topk=1, scored=2, kind="wide", gap_mode=GAP_FAST))
    plans.append(dict(topk=1, scored=700, kind="wide"))
    plans.append(dict(topk=2, scored=3, kind="equal", gap_mode=GAP_FAST))
    plans.append(dict(topk=255, scored=256, kind="ascending", gap_mode=GAP_FAST))
    plans.append(dict(topk=256, scored=257, kind="descending"))
    plans.append(dict(topk=256, scored=3000, kind="ascending", ready_mode=READY_BURSTY))
    plans.append(dict(topk=200, scored=4000, kind="equal", end_mode=END_DURING_SCAN))
    plans.append(dict(topk=128, scored=2000, kind="zeros", gap_mode=GAP_FAST))
    plans.append(dict(topk=37, scored=500, kind="wide", abort=123))
    plans.append(dict(topk=64, scored=64 + 1, kind="ties", abort=0))
    plans.append(dict(full_select=1, topk=100, scored=0, kind="wide"))
    plans.append(dict(topk=256, scored=MAX_PAGES - FORCED_PAGES, kind="wide", gap_mode=GAP_FAST,
                      ready_mode=READY_BURSTY, end_mode=END_DURING_SCAN))
    plans.append(dict(topk=256, scored=1000, kind="ties", abort=999))
    plans.append(dict(topk=50, scored=600, kind="wide", reset_mode=RESET_IN_PASS1, abort=300))
    plans.append(dict(topk=20, scored=40, kind="ties", gap_mode=GAP_FAST))
    plans.append(dict(topk=256, scored=2000, kind="wide", reset_mode=RESET_IN_SCAN,
                      ready_mode=READY_RANDOM))
    plans.append(dict(topk=5, scored=30, kind="wide", gap_mode=GAP_FAST))
    for _ in range(14):
        topk = rng.choice([1, 2, 3, 7, 16, 63, 64, 65, 127, 128, 129, 200, 255, 256,
                           rng.randint(1, TOPK_MAX)])
        scored = rng.choice([topk + 1, topk + 2, rng.randint(topk + 1, MAX_PAGES - FORCED_PAGES),
                             rng.randint(topk + 1, min(MAX_PAGES - FORCED_PAGES, 4 * topk + 8))])
        plans.append(dict(topk=topk, scored=scored,
                          kind=rng.choice(["wide", "ties", "ties", "zeros", "normal", "equal"]),
                          gap_mode=rng.choice([GAP_SPEC, GAP_FAST]),
                          ready_mode=rng.choice([READY_ALWAYS, READY_RANDOM, READY_BURSTY]),
                          end_mode=rng.choice([END_AFTER_SCAN, END_DURING_SCAN]),
                          abort=rng.choice([-1, -1, -1, -1, rng.randint(0, scored - 1)]),
                          full_select=1 if rng.random() < 0.1 else 0))
        if plans[-1]["full_select"]:
            plans[-1]["abort"] = -1
    # The tag passes to a job with the other full_select flag and another k before the end
    # marker arrives, as when the marker waits behind a long scan.
    plans.append(dict(full_select=1, topk=30, scored=0, kind="wide", reuse=1))
    plans.append(dict(topk=64, scored=65, kind="wide", abort=0, reuse=1))
    plans.append(dict(topk=16, scored=100, kind="wide", abort=40, reuse=1))
    plans.append(dict(topk=10, scored=50, kind="ties", end_mode=END_DURING_SCAN, reuse=1))
    plans.append(dict(topk=3, scored=4, kind="wide", gap_mode=GAP_FAST, reuse=1))
    # k of 0 or above the heap, as a failed job can read from a tag given to an append or an
    # invalid descriptor; the selector holds it to 1 to 256.
    plans.append(dict(topk=0, scored=20, kind="wide", gap_mode=GAP_FAST))
    plans.append(dict(topk=300, scored=400, kind="wide"))

    lines = [str(len(plans))]
    for index, plan in enumerate(plans):
        job = dict(tag=index % 4, topk=plan["topk"], full_select=plan.get("full_select", 0),
                   abort=plan.get("abort", -1), end_mode=plan.get("end_mode", END_AFTER_SCAN),
                   gap_mode=plan.get("gap_mode", GAP_SPEC),
                   ready_mode=plan.get("ready_mode", READY_RANDOM),
                   measure=plan.get("measure", 0),
                   reset_mode=plan.get("reset_mode", RESET_NONE),
                   reuse=plan.get("reuse", 0))
        scores = [] if job["full_select"] else make_scores(rng, plan["scored"], plan["kind"])
        if job["reset_mode"] != RESET_NONE:
            if job["abort"] >= 0:
                scores = scores[:job["abort"]]
            expected = None
        elif job["abort"] >= 0:
            scores = scores[:job["abort"]]
            expected = None
        elif job["full_select"]:
            # No scores, so the end marker meets no open job.
            expected = None
        else:
            expected = select(scores, min(max(job["topk"], 1), TOPK_MAX))
        lines.append(job_line(job) + f" {len(scores)}")
        lines.extend(f"{bits:08x}" for bits in scores)
        if expected is None:
            lines.append("-1")
        else:
            lines.append(str(len(expected)))
            lines.extend(str(page) for page in expected)

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
