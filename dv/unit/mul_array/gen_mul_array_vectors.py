#!/usr/bin/env python3
"""Stimulus and expected results for the multiply-array unit test, from the specification's arithmetic."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mul_array_ref as ref  # noqa: E402

HEADS = 4
CLASS_QUERY, CLASS_SUMMARY, CLASS_KEY, CLASS_VALUE, CLASS_END_ATTEND = 4, 5, 6, 7, 10


# PACKING
# Field lists are MSB first, as in the packed structs of the shared package.
def pack(fields):
    value = 0
    for width, field in fields:
        assert 0 <= field < (1 << width), (width, field)
        value = (value << width) | field
    return value


def pack_words(words, width):
    value = 0
    for word in reversed(words):  # element 0 in the low bits
        value = (value << width) | word
    return value


def stream_beat(job, cls, page, part, tokens, last, beat, error, status, data):
    tag = pack([(2, job), (4, cls), (13, page), (3, part), (5, tokens), (1, last)])
    return pack([(28, tag), (3, beat), (1, error), (8, status), (512, data)])


def score_item(job, page, score, last, end_marker, status):
    return pack([(2, job), (13, page), (32, score), (1, last), (1, end_marker), (8, status)])


def logit_item(job, page, token, masked, last_token, last_page, end_marker, status, logits):
    return pack(
        [(2, job), (13, page), (4, token), (1, masked), (1, last_token), (1, last_page), (1, end_marker), (8, status)]
        + [(128, pack_words(logits, 32))]
    )


def product_item(job, group, skip, rescale, shifts, end_marker, status, products):
    heads = [pack_words(products[h], 32) for h in range(HEADS)]
    return pack(
        [(2, job), (2, group), (1, skip), (1, rescale), (32, pack_words(shifts, 8)), (1, end_marker), (8, status)]
        + [(4096, pack_words(heads, 1024))]
    )


def prob_page(job, page, shifts, probs):
    rows = [pack_words(probs[t], 32) for t in range(16)]
    return pack([(2, job), (13, page), (32, pack_words(shifts, 8)), (2048, pack_words(rows, 128))])


# VALUES
def random_bf16(rng, benign=0.02, poison=0.0002):
    """Mostly normal values; zeros and subnormals often, infinities, NaNs and huge values rarely."""
    roll = rng.random()
    sign = rng.getrandbits(1) << 15
    if roll < poison:
        return sign | rng.choice([0x7F80, 0x7FC1, 0x7F7F])
    if roll < poison + benign:
        return sign | rng.choice([0x0000, 0x0001, 0x0040, 0x0080])
    return sign | ((127 + rng.randint(-6, 6)) << 7) | rng.getrandbits(7)


def random_prob(rng):
    roll = rng.random()
    if roll < 0.03:
        return 0
    if roll < 0.06:
        return 0x3F800000
    if roll < 0.08:
        return rng.getrandbits(23)  # subnormal, taken as zero
    return ((127 - rng.randint(0, 24)) << 23) | rng.getrandbits(23)


def poison_bf16(rng):
    return rng.choice([0x7F80, 0xFF80, 0x7FC0, 0x7FA5])


class Job:
    def __init__(self, tag, heads, pages, last_tokens):
        self.tag = tag
        self.heads = heads
        self.pages = pages
        self.last_tokens = last_tokens


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    beats = []  # (word, ctl)
    probs = []
    prob_ctl = []  # cycles before the offer, 0xFFFF for the testbench's own choice
    scores = []
    logits = []
    products = []
    counts = {"lane_loads": 0}
    section = {"beats": 0, "scores": 0, "logits": 0, "products": 0}
    reset_section = {"beats": 0, "probs": 0, "scores": 0, "logits": 0, "products": 0}

    def ctl(job, section_a):
        return pack([(1, section_a), (3, job.heads), (14, job.pages)])

    def run_job(job, pass1_pages, pass2_pages, error_at=None, end_status=0, stop_after=None,
                offered=None, section_a=False, pokes=(), prob_delays=None):
        """error_at: (kind, page, beat) where the error beat lands; stop_after: beats kept before the end marker;
        pokes: (kind, page, row, channel, bf16) values placed after generation; prob_delays: page -> cycles
        before the testbench offers that page."""
        rng_job = random.Random(rng.getrandbits(32))
        query = [[random_bf16(rng_job) for _ in range(128)] for _ in range(HEADS)]
        for kind, page, row, channel, bits in pokes:
            if kind == "query":
                query[row][channel] = bits
        stream = []  # (kind, page, beat, word, meta)

        for head in range(job.heads):
            for group in range(4):
                data = pack_words(query[head][32 * group:32 * group + 32], 16)
                stream.append(("query", head, group, (head, group, data)))

        summaries = {}
        for index, page in enumerate(pass1_pages):
            mins = [random_bf16(rng_job) for _ in range(128)]
            maxes = [random_bf16(rng_job) for _ in range(128)]
            summaries[page] = (mins, maxes)
            for kind, poke_page, row, channel, bits in pokes:
                if kind == "summary" and poke_page == page:
                    (mins if row == 0 else maxes)[channel] = bits
            for j in range(8):
                data = pack_words(mins[16 * j:16 * j + 16] + maxes[16 * j:16 * j + 16], 16)
                stream.append(("summary", page, j, (index == len(pass1_pages) - 1, data)))

        keys, values, page_probs = {}, {}, {}
        for position, page in enumerate(pass2_pages):
            valid = job.last_tokens if page == job.pages - 1 else 16
            keys[page] = [[random_bf16(rng_job) if t < valid else poison_bf16(rng_job) for _ in range(128)]
                          for t in range(16)]
            values[page] = [[random_bf16(rng_job) if t < valid else poison_bf16(rng_job) for _ in range(128)]
                            for t in range(16)]
            for kind, poke_page, row, channel, bits in pokes:
                if kind in ("key", "value") and poke_page == page:
                    (keys if kind == "key" else values)[page][row][channel] = bits
            page_probs[page] = ([rng_job.randint(0, 40) if position else rng_job.randint(0, 255)
                                 for _ in range(HEADS)],
                                [[random_prob(rng_job) for _ in range(HEADS)] for _ in range(16)])
        order = []
        for position, page in enumerate(pass2_pages):
            order.append(("key", page))
            if position >= 1:
                order.append(("value", pass2_pages[position - 1]))
        if pass2_pages:
            order.append(("value", pass2_pages[-1]))
        for kind, page in order:
            rows = keys[page] if kind == "key" else values[page]
            for beat_index in range(64):
                part, beat = beat_index // 8, beat_index % 8
                token, group = 2 * part + beat // 4, beat % 4
                data = pack_words(rows[token][32 * group:32 * group + 32], 16)
                stream.append((kind, page, beat_index, data))

        if stop_after is not None:
            stream = stream[:stop_after]

        # Emit beats and the expected results of whatever is taken before an error.
        dropping = False
        key_beats = {}
        summary_beats = {}
        for item in stream:
            kind, page = item[0], item[1]
            error = False
            if error_at and (kind, page, item[2]) == error_at:
                error = True
            if kind == "query":
                head, group, data = item[3]
                word = stream_beat(job.tag, CLASS_QUERY, head, head, 16, 0, group, 0, 0, data)
            elif kind == "summary":
                last, data = item[3]
                word = stream_beat(job.tag, CLASS_SUMMARY, page, 0, 16, int(last), item[2], 0, 0, data)
            else:
                beat_index = item[2]
                part, beat = beat_index // 8, beat_index % 8
                valid = job.last_tokens if page == job.pages - 1 else 16
                last = int(kind == "value" and page == pass2_pages[-1] and part == 7)
                cls = CLASS_KEY if kind == "key" else CLASS_VALUE
                word = stream_beat(job.tag, cls, page, part, valid, last, beat, 0, 0, item[3])
            if error:
                status = 0x10 | {"query": 4, "summary": 5, "key": 6, "value": 7}[kind]
                word = stream_beat(job.tag, {"query": 4, "summary": 5, "key": 6, "value": 7}[kind], page, 0, 16,
                                   0, item[2] % 8, 1, status, rng_job.getrandbits(512))
                end_status = status
                dropping = True
            beats.append((word, ctl(job, section_a)))
            if dropping:
                continue
            if kind == "summary":
                counts["lane_loads"] += 1
                summary_beats.setdefault(page, []).append(item[2])
                if item[2] == 7 and summary_beats[page] == list(range(8)):
                    mins, maxes = summaries[page]
                    beat_pairs = [(mins[16 * j:16 * j + 16], maxes[16 * j:16 * j + 16]) for j in range(8)]
                    bounds = [ref.page_bound(query[h], beat_pairs) for h in range(job.heads)]
                    scores.append(score_item(job.tag, page, ref.score(bounds), item[3][0], 0, 0))
            elif kind in ("key", "value"):
                beat_index = item[2]
                part, beat = beat_index // 8, beat_index % 8
                token, group = 2 * part + beat // 4, beat % 4
                valid = job.last_tokens if page == job.pages - 1 else 16
                masked = token >= valid
                if not masked:
                    counts["lane_loads"] += 1
                if kind == "key":
                    key_beats.setdefault((page, token), []).append(group)
                    if group == 3 and key_beats[(page, token)] == [0, 1, 2, 3]:
                        row = keys[page][token]
                        values_out = [0] * HEADS
                        if not masked:
                            for h in range(job.heads):
                                values_out[h] = ref.logit(query[h], row)
                        logits.append(logit_item(job.tag, page, token, int(masked), int(token == 15),
                                                 int(page == job.pages - 1), 0, 0, values_out))
                else:
                    shifts, prob_rows = page_probs[page]
                    out = [[0] * 32 for _ in range(HEADS)]
                    if not masked:
                        for h in range(job.heads):
                            for k in range(32):
                                out[h][k] = ref.mul(ref.bf16_to_fp32(values[page][token][32 * group + k]),
                                                    prob_rows[token][h])
                    products.append(product_item(job.tag, group, int(masked), int(token == 0),
                                                 shifts if token == 0 else [0] * HEADS, 0, 0, out))

        beats.append((stream_beat(job.tag, CLASS_END_ATTEND, 0, 0, 16, 0, 0, 0, end_status, 0), ctl(job, section_a)))
        scores.append(score_item(job.tag, 0, 0, 0, 1, end_status))
        logits.append(logit_item(job.tag, 0, 0, 0, 0, 0, 1, end_status, [0] * HEADS))
        products.append(product_item(job.tag, 0, 0, 0, [0] * HEADS, 1, end_status, [[0] * 32] * HEADS))
        for page in (offered if offered is not None else pass2_pages):
            shifts, prob_rows = page_probs[page]
            probs.append(prob_page(job.tag, page, shifts, prob_rows))
            prob_ctl.append((prob_delays or {}).get(page, 0xFFFF))

    # Section A runs without gaps or backpressure and measures the beat rate.
    run_job(Job(0, 4, 30, 5), list(range(1, 25)), [0, 7, 13, 29], section_a=True,
            pokes=[("summary", 5, 0, 3, 0x7F80), ("summary", 9, 1, 70, 0x7FC0), ("query", 0, 2, 17, 0x8000),
                   ("key", 7, 4, 9, 0xFF80), ("value", 13, 6, 40, 0x7F80)])
    section.update(beats=len(beats), scores=len(scores), logits=len(logits), products=len(products))
    run_job(Job(1, 1, 3, 1), [], [0, 1, 2])
    run_job(Job(2, 3, 40, 16), list(range(1, 7)), [], error_at=("summary", 4, 3))
    run_job(Job(3, 2, 12, 16), [1, 2, 3], [0, 5, 11], error_at=("value", 5, 20),
            stop_after=8 + 24 + 64 * 5 + 16)
    # The page whose V never comes is offered late, while the next job's V beats already wait.
    run_job(Job(0, 2, 6, 16), [1], [0, 1], end_status=0x08, stop_after=8 + 8 + 64 * 3, prob_delays={1: 400})
    run_job(Job(1, 4, 2, 4), [], [0, 1], prob_delays={0: 0})
    reset_section.update(beats=len(beats), probs=len(probs), scores=len(scores), logits=len(logits),
                         products=len(products), lane_loads=counts["lane_loads"])
    # Replayed from its first beat after a reset in mid-traffic.
    run_job(Job(2, 3, 9, 16), [1, 2, 3], [0, 8])

    def write(name, words, width):
        digits = (width + 3) // 4
        with open(os.path.join(args.out, name), "w") as handle:
            for word in words:
                handle.write(format(word, "0%dx" % digits) + "\n")

    write("beats.hex", [word for word, _ in beats], 552)
    write("beat_ctl.hex", [control for _, control in beats], 18)
    write("probs.hex", probs, 2095)
    write("prob_ctl.hex", prob_ctl, 16)
    write("scores.hex", scores, 57)
    write("logits.hex", logits, 159)
    write("products.hex", products, 4143)
    with open(os.path.join(args.out, "counts.hex"), "w") as handle:
        for value in (len(beats), len(probs), len(scores), len(logits), len(products), section["beats"],
                      section["scores"], section["logits"], section["products"], reset_section["lane_loads"],
                      reset_section["beats"], reset_section["probs"], reset_section["scores"],
                      reset_section["logits"], reset_section["products"]):
            handle.write(format(value, "08x") + "\n")
    print("vectors: %d beats, %d probability pages, %d scores, %d logits, %d products, %d lane loads before the reset"
          % (len(beats), len(probs), len(scores), len(logits), len(products), reset_section["lane_loads"]))


if __name__ == "__main__":
    main()
