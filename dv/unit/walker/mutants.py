#!/usr/bin/env python3
"""Deliberate test bugs for the page walker's unit test. Each one is applied to a copy of the walker
RTL under the build folder, never to the design itself, and the test must fail on every copy."""

import argparse
import os
import re
import shutil
import sys

RTL = 'rtl/walker'
FILES = ['shr_walker_skid.sv', 'shr_walker_frame_addr.sv', 'shr_walker_frame_queue.sv',
         'shr_walker_page_list.sv', 'shr_walker_merge.sv', 'shr_walker_pass1.sv',
         'shr_walker_hazard.sv', 'shr_walker_issue.sv', 'shr_walker.sv']

# name: (file, text in the design, text of the bug, what the bug breaks)
MUTANTS = {
    'hazard_append': ('shr_walker_issue.sv', 'if (append_summary_turn && !append_hazard)',
                      'if (append_summary_turn)', 'append summary read ignores the hazard table'),
    'hazard_attend': ('shr_walker.sv', '!addr_out_fault && !p1_sum_hazard;', '!addr_out_fault;',
                      'pass-1 summary read ignores the hazard table'),
    'no_trim': ('shr_walker_issue.sv',
                "group_beats_left >= BT_BEAT_BITS'(3) ? 3'd3 : group_beats_left[2:0]", "3'd3",
                'last pass-1 block-table burst not trimmed'),
    'no_list_wait': ('shr_walker.sv', 'ST_DRAIN: if (list_idle) state_next = ST_END;',
                     'ST_DRAIN: state_next = ST_END;',
                     'end marker does not wait for page-list B responses'),
    'kv_order': ('shr_walker.sv', "assign value_turn = fq_key_lead == PTR_BITS'(2)",
                 "assign value_turn = fq_key_lead == PTR_BITS'(1)", 'V(p) issued right after K(p)'),
    'merge_swap': ('shr_walker_merge.sv', 'summary[beat.beat] <= {new_max, new_min};',
                   'summary[beat.beat] <= {new_min, new_max};', 'merged min and max swapped'),
    'fault_edge': ('shr_walker_frame_addr.sv',
                   '(end_s1[FRAME_HI_BITS] && |end_s1[FRAME_HI_BITS-1:0])', 'end_s1[FRAME_HI_BITS]',
                   'a frame ending exactly at 2^40 faults'),
    'list_pad': ('shr_walker_page_list.sv', "assembly <= '1;\n        next_addr",
                 "assembly <= '0;\n        next_addr", 'page-list beat padded with 0'),
    'error_clear': ('shr_walker_merge.sv', 'clear_valid = b_valid || end_error;',
                    'clear_valid = b_valid;', 'failed append keeps its hazard entry'),
    'small_queue': ('shr_walker.sv', 'localparam int unsigned FRAME_SLOTS = 8;',
                    'localparam int unsigned FRAME_SLOTS = 4;', 'frame queue of four entries'),
    'no_error_abort': ('shr_walker.sv',
                       '(axi_walker_rd_error_valid && axi_walker_rd_error_job == job_q) ||\n'
                       '      (beat_valid && beat_head.error && beat_head.tag.job == job_q) ||',
                       '', 'read errors do not stop the job'),
}


def prepare(out):
    os.makedirs(out, exist_ok=True)
    for name, (target, text, bug, _) in MUTANTS.items():
        folder = os.path.join(out, name)
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        for file in FILES:
            shutil.copy(os.path.join(RTL, file), folder)
        path = os.path.join(folder, target)
        source = open(path).read()
        if source.count(text) != 1:
            sys.exit(f'mutant {name}: its text is not found once in {target}')
        open(path, 'w').write(source.replace(text, bug))
        with open(os.path.join(folder, 'tb.f'), 'w') as listing:
            listing.write('-f rtl/common/common.f\n')
            listing.writelines(os.path.join(folder, file) + '\n' for file in FILES)
            listing.write('rtl/mul_array/shr_mul_pkg.sv\ndv/checkers/shr_walker_checker.sv\n'
                          'dv/unit/walker/tb_walker.sv\n')
    with open(os.path.join(out, 'names.txt'), 'w') as names:
        names.write('\n'.join(MUTANTS) + '\n')


def judge(name, log):
    """A mutant is killed only by a finished run that reports failures, or by the cycle watchdog."""
    text = open(log).read()
    match = re.search(r'test-walker: (\d+) passed, (\d+) failed', text)
    if match is None:
        print(f'{name}: no result line, not killed ({MUTANTS[name][3]})')
        return 1
    if int(match.group(2)) == 0:
        print(f'{name}: survived ({MUTANTS[name][3]})')
        return 1
    print(f'{name}: killed, {match.group(2)} failed ({MUTANTS[name][3]})')
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    sub.add_parser('prepare').add_argument('--out', required=True)
    checker = sub.add_parser('judge')
    checker.add_argument('--name', required=True)
    checker.add_argument('--log', required=True)
    args = parser.parse_args()
    if args.command == 'prepare':
        prepare(args.out)
    else:
        sys.exit(judge(args.name, args.log))


if __name__ == '__main__':
    main()
