#!/usr/bin/env python3
"""Run the SymbiYosys proofs, or the deliberate test faults against copies of the RTL."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

FORMAL_DIR = Path(__file__).resolve().parent
ROOT = FORMAL_DIR.parent.parent
# The bounded checks run longest, so they start first.
PROOFS = ["topk_heap", "axi_rob", "topk_heap_cover", "axi_rob_cover", "axi_rd_issue",
          "frontend_jobs", "axi_queue", "fifo", "mul_queue", "walker_hazard"]
# The quantizer's proofs, longest first
KVQ_PROOFS = ["kvq_buffer", "kvq_frontend_jobs", "kvq_writer_retire", "kvq_writer_jobs",
              "kvq_reader_table", "kvq_reader_table_cover", "kvq_reader_ring",
              "kvq_quant_ring"]
# A proof that fails on a known design fault stays in the run. Its counterexample is printed as
# a known issue and does not fail the run; any other result of it still does.
KNOWN_ISSUES = {}
# The quantizer's job table at eight tags needs depth 14, for the ninth take of its fault, and
# takes about four minutes, so it gets twice the usual time.
LIMIT_SCALE = {"kvq_frontend_jobs": 2}
STATUS = re.compile(r"DONE \((\w+), rc=\d+\)")


def read_options(sby_text):
    mode = re.search(r"^mode\s+(\w+)", sby_text, re.M).group(1)
    depth = re.search(r"^depth\s+(\d+)", sby_text, re.M)
    engine = re.search(r"^\[engines\]\s*\n(.+)$", sby_text, re.M).group(1).strip()
    if mode == "cover":
        kind = f"cover, depth {depth.group(1) if depth else 20}"
    elif mode == "prove" and engine.startswith("smtbmc"):
        kind = f"k-induction, depth {depth.group(1) if depth else 20}"
    elif mode == "prove":
        kind = "unbounded"
    else:
        kind = f"bounded, depth {depth.group(1) if depth else 20}"
    return mode, kind, engine


def run_sby(name, sby_file, work_dir, limit):
    log_file = work_dir.with_suffix(".log")
    start = time.monotonic()
    with open(log_file, "w") as log:
        try:
            subprocess.run(["sby", "-f", "-d", str(work_dir), str(sby_file)], cwd=ROOT,
                           stdout=log, stderr=subprocess.STDOUT, timeout=limit, check=False)
            status = None
        except subprocess.TimeoutExpired:
            status = "TIMEOUT"
    seconds = time.monotonic() - start
    if status is None:
        found = STATUS.findall(log_file.read_text())
        status = found[-1] if found else "ERROR"
    return name, status, seconds


def apply_fault(fault, out_dir):
    """Copy the faulted file, change exactly one occurrence and point a copy of the .sby at it."""
    source = ROOT / fault["file"]
    text = source.read_text()
    if text.count(fault["old"]) != 1:
        raise SystemExit(f"fault {fault['proof']}: text to replace found "
                         f"{text.count(fault['old'])} times in {fault['file']}")
    out_dir.mkdir(parents=True, exist_ok=True)
    copy = out_dir / source.name
    copy.write_text(text.replace(fault["old"], fault["new"]))
    sby_text = (FORMAL_DIR / f"{fault['proof']}.sby").read_text()
    sby_text = sby_text.replace(fault["file"], str(copy.relative_to(ROOT)))
    sby_copy = out_dir / f"{fault['proof']}.sby"
    sby_copy.write_text(sby_text)
    return sby_copy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--limit", type=int, default=300, help="seconds allowed per proof")
    parser.add_argument("--faults", action="store_true",
                        help="run each deliberate test fault and expect its proof to fail")
    parser.add_argument("proofs", nargs="*", default=PROOFS + KVQ_PROOFS)
    args = parser.parse_args()

    build = ROOT / args.build
    if shutil.which("sby") is None:
        print("missing tool: sby", file=sys.stderr)
        return 1
    build.mkdir(parents=True, exist_ok=True)

    runs = []
    if args.faults:
        with open(FORMAL_DIR / "faults.csv", newline="") as table:
            for number, fault in enumerate(csv.DictReader(table)):
                if fault["proof"] in args.proofs:
                    # A proof can have several faults, so each gets its own folder.
                    fault_dir = build / "faults" / f"{fault['proof']}_{number}"
                    runs.append((fault["proof"], apply_fault(fault, fault_dir),
                                 fault_dir / "run"))
        expected = "FAIL"
    else:
        for name in args.proofs:
            runs.append((name, FORMAL_DIR / f"{name}.sby", build / name))
        expected = "PASS"

    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(
            lambda run: run_sby(*run, args.limit * LIMIT_SCALE.get(run[0], 1)), runs))
    total = time.monotonic() - started

    failed = 0
    print(f"{'proof':<24}{'engine':<16}{'mode':<26}{'seconds':>8}  result")
    for (name, sby_file, _), (_, status, seconds) in zip(runs, results):
        _, kind, engine = read_options(Path(sby_file).read_text())
        verdict = "ok" if status == expected else "FAILED"
        if not args.faults and name in KNOWN_ISSUES and status == "FAIL":
            verdict = f"known issue: {KNOWN_ISSUES[name]}"
        elif status != expected:
            failed += 1
        print(f"{name:<24}{engine:<16}{kind:<26}{seconds:8.1f}  {status} ({verdict})")
    print(f"total {total:.1f} s wall clock, {len(runs) - failed} of {len(runs)} as expected")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
