#!/usr/bin/env python3
"""Writes the page-walker test cases and the reads, writes and reports the interface specification
expects of them, one record a line with fields in hex."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), '..', 'common'))
import fp_ref as ref  # noqa: E402

FRAME_BYTES = 8704
V_OFFSET = 4096
SUMMARY_OFFSET = 8192
ADDR_LIMIT = 1 << 40

OP_ATTEND = 1
OP_APPEND = 2

CLASS = {
    'BT_PASS1': 1, 'BT_PASS2': 2, 'BT_APPEND': 3, 'QUERY': 4, 'SUMMARY': 5, 'KEY': 6,
    'VALUE': 7, 'APPEND_KEY': 8, 'APPEND_SUMMARY': 9,
}
STATUS_OK = 0x00
STATUS_ADDRESS_FAULT = 0x08
RESP_SLVERR = 2
RESP_DECERR = 3


def read_status(cls, resp):
    return (0x20 if resp == RESP_DECERR else 0x10) | CLASS[cls]


def write_status(point, resp):
    return (0x40 if resp == RESP_DECERR else 0x30) | point


WRITE_SUMMARY = 2
WRITE_PAGE_LIST = 3

BF16_SPECIALS = [0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFFF, 0x0001, 0x807F,
                 0x0080, 0x8080, 0x7F7F, 0xFF7F, 0x3F80, 0xBF80]


class Case:
    def __init__(self):
        self.lines = []
        self.memory = {}  # beat address -> 512-bit integer
        self.jobs = 0

    def put(self, *fields):
        self.lines.append(' '.join(f if isinstance(f, str) else format(f, 'x') for f in fields))

    def store(self, addr, data):
        assert addr % 64 == 0
        self.memory[addr] = data
        self.put('mem', addr, format(data, '0128x'))

    def word(self, addr):
        beat = self.memory[addr & ~63]
        return (beat >> (8 * (addr & 63))) & 0xFFFFFFFF

    def block_table(self, base, frames):
        for beat in range((len(frames) + 15) // 16):
            data = 0
            for i, frame in enumerate(frames[16 * beat:16 * beat + 16]):
                data |= frame << (32 * i)
            self.store(base + 64 * beat, data)


def faults(pool, frame):
    return pool + FRAME_BYTES * (frame + 1) > ADDR_LIMIT


def read(case, job, bt, cls, addr, length, page=0, part=0, tokens=0, last=0):
    case.put('read', job, 1 if bt else 0, addr, length - 1, CLASS[cls], page, part, tokens, last)


def attend(case, rng, heads, topk, length, frames, pool, page_list=False, scan=None,
           read_error=None, list_error=None, list_late=None, lookahead=False, slow_scan=False):
    """Adds an attend job. read_error is (class, address, resp) of a burst that fails. With
    slow_scan the selector offers the job's items at a quarter of the usual rate."""
    job = case.jobs
    case.jobs += 1
    n = (length + 15) // 16
    last_tokens = length - 16 * (n - 1)
    full = n <= topk + 5
    base = 0x1000_0000 + 0x10_0000 * job
    bt_addr, query, output, list_addr = base, base + 0x4_0000, base + 0x5_0000, base + 0x6_0000
    assert len(frames) == n
    case.block_table(bt_addr, frames)
    case.put('job', job, OP_ATTEND, int(page_list), heads, topk, length, n, last_tokens,
             int(full), 0, 0, bt_addr, pool, query, output, list_addr)

    def frame_addr(page):
        return pool + FRAME_BYTES * frames[page]

    status = STATUS_OK
    stop = False
    for h in range(heads):
        read(case, job, False, 'QUERY', query + 256 * h, 4, page=h, part=h)
    if not full:
        last_beat = (n - 5) // 16
        for group in range(last_beat // 4 + 1):
            beats = min(4, last_beat - 4 * group + 1)
            read(case, job, True, 'BT_PASS1', bt_addr + 256 * group, beats, page=64 * group,
                 part=group % 8)
        for page in range(1, n - 4):
            if faults(pool, frames[page]):
                status, stop = STATUS_ADDRESS_FAULT, True
                break
            read(case, job, False, 'SUMMARY', frame_addr(page) + SUMMARY_OFFSET, 8, page=page,
                 tokens=16, last=int(page == n - 5))
        if scan is None:
            scan = sorted(rng.sample(range(1, n - 4), topk))
        assert len(scan) == topk and scan == sorted(scan)
        for page in scan:
            case.put('scan', job, page)
        selected = [0] + scan + list(range(n - 4, n))
    else:
        selected = list(range(n))
    if not stop:
        line = None
        for page in selected:
            if page // 16 != line:
                read(case, job, True, 'BT_PASS2', bt_addr + 64 * (page // 16), 1, page=page)
                line = page // 16

        def burst(kind, index, part):
            page = selected[index]
            tokens = last_tokens if page == n - 1 else 16
            offset = V_OFFSET if kind == 'VALUE' else 0
            last = int(kind == 'VALUE' and page == n - 1 and part == 7)
            read(case, job, False, kind, frame_addr(page) + offset + 512 * part, 8, page=page,
                 part=part, tokens=tokens, last=last)

        order = [('KEY', 0)]
        for index in range(1, len(selected)):
            order += [('KEY', index), ('VALUE', index - 1)]
        order.append(('VALUE', len(selected) - 1))
        for kind, index in order:
            if kind == 'KEY' and faults(pool, frames[selected[index]]):
                status = STATUS_ADDRESS_FAULT
                break
            for part in range(8):
                burst(kind, index, part)
    if page_list and status == STATUS_OK:
        for beat in range((len(selected) + 31) // 32):
            entries = selected[32 * beat:32 * beat + 32]
            entries += [0xFFFF] * (32 - len(entries))
            data = sum(page << (16 * i) for i, page in enumerate(entries))
            case.put('list', job, list_addr + 64 * beat, format(data, '0128x'))
    prefix = 0
    if read_error is not None:
        cls, addr, resp = read_error
        case.put('rerr', job, addr, resp)
        prefix = 1
    if list_error is not None:
        beat, resp, delay = list_error
        case.put('werr', job, list_addr + 64 * beat, resp, delay)
        status = write_status(WRITE_PAGE_LIST, resp)
        prefix = 1
    if list_late is not None:
        beat, delay = list_late
        case.put('werr', job, list_addr + 64 * beat, 0, delay)
    case.put('end', job, status, prefix)
    if lookahead:
        case.put('lookahead', job)
    if slow_scan:
        case.put('slow', job)
    return job, bt_addr


def rand_bf16(rng):
    if rng.random() < 0.2:
        return rng.choice(BF16_SPECIALS)
    return (rng.getrandbits(1) << 15) | (rng.randrange(100, 160) << 7) | rng.getrandbits(7)


def rand_beat(rng, lanes=32):
    return sum(rand_bf16(rng) << (16 * i) for i in range(lanes))


def append(case, rng, bt_addr, pool, page, slot, key_error=None, summary_error=None,
           write_error=None, bt_error=None, b_delay=None):
    job = case.jobs
    case.jobs += 1
    frame = case.word(bt_addr + 4 * page)
    case.put('job', job, OP_APPEND, 0, 0, 0, 0, 0, 0, 0, page, slot, bt_addr, pool, 0, 0, 0)
    read(case, job, True, 'BT_APPEND', bt_addr + 64 * (page // 16), 1, page=page)
    if bt_error is not None:
        case.put('rerr', job, bt_addr + 64 * (page // 16), bt_error)
        case.put('end', job, STATUS_OK, 1)
        case.put('done', job, read_status('BT_APPEND', bt_error))
        return job
    if faults(pool, frame):
        case.put('end', job, STATUS_ADDRESS_FAULT, 0)
        case.put('done', job, STATUS_ADDRESS_FAULT)
        return job
    fa = pool + FRAME_BYTES * frame
    key_addr = fa + 256 * slot
    read(case, job, False, 'APPEND_KEY', key_addr, 4, page=page)
    summary_addr = fa + SUMMARY_OFFSET
    if slot:
        read(case, job, False, 'APPEND_SUMMARY', summary_addr, 8, page=page)
    key = [rand_beat(rng) for _ in range(4)]
    for g in range(4):
        case.store(key_addr + 64 * g, key[g])
    channels = [(key[c // 32] >> (16 * (c % 32))) & 0xFFFF for c in range(128)]
    case.put('end', job, STATUS_OK, int(key_error is not None or summary_error is not None))
    if key_error is not None or (summary_error is not None and slot):
        cls, resp = ('APPEND_KEY', key_error) if key_error is not None else \
            ('APPEND_SUMMARY', summary_error)
        case.put('rerr', job, key_addr if cls == 'APPEND_KEY' else summary_addr, resp)
        case.put('done', job, read_status(cls, resp))
        return job
    new = []
    for j in range(8):
        old = case.memory.get(summary_addr + 64 * j, 0) if slot else None
        data = 0
        for i in range(16):
            key_value = channels[16 * j + i]
            if slot:
                low = ref.bf16_min((old >> (16 * i)) & 0xFFFF, key_value)
                high = ref.bf16_max((old >> (256 + 16 * i)) & 0xFFFF, key_value)
            else:
                low = high = ref.bf16_min(key_value, key_value)
            data |= (low << (16 * i)) | (high << (256 + 16 * i))
        new.append(data)
    for j in range(8):
        case.put('sum', job, summary_addr, j, format(new[j], '0128x'))
    if write_error is not None:
        case.put('werr', job, summary_addr, write_error, 40)
        case.put('done', job, write_status(WRITE_SUMMARY, write_error))
    else:
        for j in range(8):
            case.memory[summary_addr + 64 * j] = new[j]
        if b_delay is not None:
            case.put('werr', job, summary_addr, 0, b_delay)
        case.put('done', job, STATUS_OK)
    return job


def build(seed):
    rng = random.Random(seed)
    case = Case()
    pool = 0x20_0000_0000
    high_pool = ADDR_LIMIT - FRAME_BYTES * 100  # frame 99 ends at 2^40 exactly, frame 100 faults

    def frames(count, limit=5000):
        return rng.sample(range(1, limit), count)

    # Attend: full selection, the k + 5 boundary and the first pass-1 size
    attend(case, rng, 2, 4, 40, frames(3), pool, page_list=True, lookahead=True)
    attend(case, rng, 4, 4, 16 * 9, frames(9), pool, lookahead=True)
    attend(case, rng, 1, 3, 16 * 8 + 3, frames(9), pool, page_list=True)
    attend(case, rng, 3, 1, 5, frames(1), pool, page_list=True)

    # Pass 1 over three block-table groups, the last trimmed, every selected page on a new line
    attend(case, rng, 3, 9, 16 * 150 - 7, frames(150), pool, page_list=True,
           scan=[16 * i + 1 + (i % 3) for i in range(1, 10)])
    # Full selection of 40 pages, each on a new line, and two page-list beats
    attend(case, rng, 1, 40, 16 * 40, frames(40), pool, page_list=True, lookahead=True)
    attend(case, rng, 2, 40, 16 * 300 - 15, frames(300), pool, page_list=True)

    # Append chain on one frame, then an attend reading that frame's summary
    append_table = 0x3000_0000
    append_frames = frames(48)
    case.block_table(append_table, append_frames)
    for frame in append_frames:
        for j in range(8):
            case.store(pool + FRAME_BYTES * frame + SUMMARY_OFFSET + 64 * j, rand_beat(rng))
    # The B responses of slots 0 and 3 come 1,500 cycles late, so the next summary read of the
    # frame, by slot 1 and by the attend, must wait for them.
    for slot in range(4):
        append(case, rng, append_table, pool, 5, slot, b_delay=1500 if slot in (0, 3) else None)
    chain_frames = frames(40)
    chain_frames[5] = append_frames[5]
    attend(case, rng, 1, 2, 16 * 40, chain_frames, pool)
    append(case, rng, append_table, pool, 5, 4)
    append(case, rng, append_table, pool, 5, 5, key_error=RESP_SLVERR)
    attend(case, rng, 1, 2, 16 * 40, chain_frames, pool)
    append(case, rng, append_table, pool, 5, 5)
    append(case, rng, append_table, pool, 5, 6, summary_error=RESP_DECERR)
    append(case, rng, append_table, pool, 5, 6)

    # A slot-0 append and at once an attend that scores the same frame
    append(case, rng, append_table, pool, 7, 0, b_delay=1500)
    slot0_frames = frames(30)
    slot0_frames[3] = append_frames[7]
    attend(case, rng, 2, 2, 16 * 30, slot0_frames, pool)

    # Independent appends back to back, for their spacing
    for page in range(16, 32):
        append(case, rng, append_table, pool, page, rng.randrange(16))
    append(case, rng, append_table, pool, 33, 3, write_error=RESP_SLVERR)

    # Address faults: pass 1, pass 2 and an append; frame 99 sits on the limit and is no fault
    fault_table = 0x3100_0000
    fault_frames = [99] * 48
    fault_frames[40] = 100
    case.block_table(fault_table, fault_frames)
    for j in range(8):
        case.store(high_pool + FRAME_BYTES * 99 + SUMMARY_OFFSET + 64 * j, rand_beat(rng))
    append(case, rng, fault_table, high_pool, 40, 2)
    append(case, rng, fault_table, high_pool, 39, 2)
    f1 = [99] * 30
    f1[12] = 100
    attend(case, rng, 2, 3, 16 * 30, f1, high_pool)
    f2 = [99] * 12
    f2[10] = 101
    attend(case, rng, 2, 20, 16 * 12, f2, high_pool)
    # Page 0 faults, so the fault meets the first K burst with the issue register free
    f4 = [99] * 6
    f4[0] = 100
    attend(case, rng, 1, 4, 16 * 6, f4, high_pool)

    # Read errors: a pass-1 summary, a pass-2 block-table beat, a V burst
    f3 = frames(30)
    attend(case, rng, 1, 4, 16 * 30, f3, pool,
           read_error=('SUMMARY', pool + FRAME_BYTES * f3[9] + SUMMARY_OFFSET, RESP_SLVERR))
    attend(case, rng, 2, 6, 16 * 60, frames(60), pool, page_list=True,
           scan=[3, 17, 20, 33, 40, 50])
    f5 = frames(60)
    attend(case, rng, 2, 6, 16 * 60, f5, pool, scan=[3, 17, 20, 33, 40, 50],
           read_error=('BT_PASS2', 0x1000_0000 + 0x10_0000 * case.jobs + 64 * 2, RESP_DECERR))
    f6 = frames(8)
    attend(case, rng, 1, 8, 16 * 8, f6, pool,
           read_error=('VALUE', pool + FRAME_BYTES * f6[4] + V_OFFSET + 512 * 3, RESP_SLVERR))

    # Read errors on a pass-1 block-table group and on an append's block-table beat
    attend(case, rng, 1, 4, 16 * 150, frames(150), pool,
           read_error=('BT_PASS1', 0x1000_0000 + 0x10_0000 * case.jobs + 256, RESP_DECERR))
    append(case, rng, append_table, pool, 9, 4, bt_error=RESP_SLVERR)
    append(case, rng, append_table, pool, 9, 4)

    # Page-list write error with a B that returns 1,000 cycles late
    attend(case, rng, 1, 40, 16 * 36 + 1, frames(37), pool, page_list=True,
           list_error=(0, RESP_SLVERR, 1000))
    # One page with its only page-list B 1,000 cycles late, answered SLVERR and then OKAY
    attend(case, rng, 2, 8, 16, frames(1), pool, page_list=True, list_error=(0, RESP_SLVERR, 1000))
    attend(case, rng, 2, 8, 16, frames(1), pool, page_list=True, list_late=(0, 1000))
    # An attend after everything, to show the walker is still running
    attend(case, rng, 4, 4, 16 * 20, frames(20), pool, page_list=True)

    # Random attends and appends mixed, each append on a key row not used before, since key rows
    # are loaded before the run
    free_rows = [(page, slot) for page in range(34, 48) for slot in range(16)]
    rng.shuffle(free_rows)
    for _ in range(16):
        if rng.random() < 0.5:
            length = rng.randrange(1, 16 * 200)
            n = (length + 15) // 16
            topk = rng.randrange(1, 40)
            attend(case, rng, rng.randrange(1, 5), topk, length, frames(n), pool,
                   page_list=rng.random() < 0.5)
        else:
            page, slot = free_rows.pop()
            append(case, rng, append_table, pool, page, slot)

    # An attend fails at its first K burst while the selector still has most of its 256 pages
    # to send. Its tag is free once its end marker is delivered, and the fourth job after it
    # takes the same tag while those pages are still coming.
    reuse_frames = [99] * 300
    reuse_frames[0] = 100
    attend(case, rng, 1, 256, 16 * 300, reuse_frames, high_pool, slow_scan=True)
    attend(case, rng, 1, 4, 40, frames(3), pool)
    page, slot = free_rows.pop()
    append(case, rng, append_table, pool, page, slot)
    attend(case, rng, 2, 4, 16 * 2, frames(2), pool, page_list=True)
    attend(case, rng, 2, 3, 16 * 12, frames(12), pool, page_list=True)
    attend(case, rng, 1, 5, 16 * 30, frames(30), pool)
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    case = build(args.seed)
    with open(args.out, 'w') as out:
        out.write('jobs %x\n' % case.jobs)
        out.write('\n'.join(case.lines) + '\n')


if __name__ == '__main__':
    main()
