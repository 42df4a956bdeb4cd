#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test there."""

import argparse
import concurrent.futures
import os
import csv
import pathlib
import re
import shutil
import signal
import subprocess
import sys

from draw import BLOCKS

ROOT = pathlib.Path(__file__).resolve().parents[2]
COPY = ["rtl", "dv", "sw", "tools", "lint", "syn", "Makefile"]
TIMEOUT_S = 900
# A kill is a run-time error or fatal from the simulator (assertions and the cycle watchdog
# among them) or a test's closing line with failures.
VERDICT = re.compile(r"^(ERROR|FATAL): |^[\w.-]+: \d+ passed, [1-9]\d* failed$", re.M)


def build_ok(tree, block):
    """The mutated design must still read cleanly, or the row does not build."""
    result = subprocess.run(
        ["slang", "-q", "-f", block["files"], "-f", "rtl/macros/macros.f", "--top", block["top"]],
        cwd=tree, capture_output=True, text=True)
    return result.returncode == 0


def source_files(tree, list_file):
    """The absolute paths of a file list's sources, nested lists included."""
    files = []
    for line in (tree / list_file).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            files += source_files(tree, line[3:].strip())
        elif line and not line.startswith(("+", "-")):
            files.append(str(tree / line))
    return files


def defines_module(path, names):
    """Whether the file declares any of the named modules."""
    text = path.read_text()
    return any(re.search(rf"^\s*module\s+{re.escape(name)}\b", text, re.M) for name in names)


def prove_equivalent(tree, block, top, work, blackboxes=(), mutated=None):
    """eqy proves the mutated copy's module equal to the design's, register by register."""
    # Black boxes are read from the same source in both copies, so their instances agree
    # wherever eqy proves their inputs equal. That holds only while the mutated line is in the
    # top module's own file and no black box is declared there.
    if blackboxes and (mutated is None or not defines_module(mutated, [top]) or
                       defines_module(mutated, blackboxes)):
        (work / "equivalence.log").write_text(
            f"black boxes refused: the mutated file must declare {top} and none of them\n")
        return False
    boxes = "".join(f" --blackboxed-module {name}" for name in blackboxes)
    sections = []
    for name, root in (("gold", ROOT), ("gate", tree)):
        files = " ".join(source_files(root, block["files"]) + source_files(root, "rtl/macros/macros.f"))
        sections.append(f"[{name}]\nread_slang --top {top}{boxes} {files}\nprep -top {top}\n"
                        "memory_map\n")
    config = work / "equivalence.eqy"
    config.write_text("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 5\n")
    result = subprocess.run(["eqy", "-f", config.name, "-j", str(os.cpu_count() or 2), "-d",
                             "equivalence"], cwd=work, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    (work / "equivalence.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def run_test(tree, test):
    """The row's make target, with its whole process group ended on a time-out."""
    process = subprocess.Popen(["make", "-s", test, "BUILD=build"], cwd=tree, text=True,
                               stdout=subprocess.PIPE, stderr=subprocess.PIPE,
                               start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        # Killing make alone leaves the simulator running.
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, stdout + stderr


def run_row(row, work, block, equivalent=None):
    tree = work / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name)
        else:
            shutil.copy2(source, tree / name)

    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it; it is the same line while its text is unique.
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))

    if not build_ok(tree, block):
        return "does not build"
    returncode, log = run_test(tree, row["test"])
    if returncode is None:
        return "time-out"
    (work / f"{row['id']}.log").write_text(log)
    if returncode == 0:
        outcome = "survived"
    elif VERDICT.search(log):
        outcome = "killed"
    else:
        # A failing make with no failed check in its log is a build or tool error.
        outcome = "no verdict"
    if outcome == "survived" and equivalent:
        proof = work / f"{row['id']}-eqy"
        if proof.exists():
            shutil.rmtree(proof)
        proof.mkdir()
        top, blackboxes = equivalent
        outcome = "equivalent (eqy)" \
            if prove_equivalent(tree, block, top, proof, blackboxes, path) \
            else "survived (eqy found a difference)"
    shutil.rmtree(tree)
    return outcome


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="attn")
    parser.add_argument("--units", default="", help="comma-separated units whose rows run")
    parser.add_argument("--ids", default="", help="comma-separated row ids")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    block = BLOCKS[args.block]
    table = ROOT / "dv" / "mutants" / block["table"]
    waivers = {}
    waiver_file = ROOT / "dv" / "mutants" / f"{args.block}_waivers.csv"
    if waiver_file.exists():
        with waiver_file.open() as handle:
            waivers = {row["id"]: row["reason"] for row in csv.DictReader(handle)}
    # Survivors named here are proved equal to the design by eqy on the module given, with the
    # optional blackbox column's modules read as black boxes.
    equivalents = {}
    equivalent_file = ROOT / "dv" / "mutants" / f"{args.block}_equivalent.csv"
    if equivalent_file.exists():
        with equivalent_file.open() as handle:
            equivalents = {row["id"]: (row["top"], (row.get("blackbox") or "").split())
                           for row in csv.DictReader(handle)}
    with table.open() as handle:
        rows = list(csv.DictReader(handle))
    units = set(filter(None, args.units.split(",")))
    ids = set(filter(None, args.ids.split(",")))
    rows = [r for r in rows if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    if not rows:
        sys.exit("no mutant rows selected")

    work = ROOT / "build" / "mutants" / args.block
    work.mkdir(parents=True, exist_ok=True)
    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, work, block, equivalents.get(row["id"])),
                                 rows))
    for row, outcome in zip(rows, outcomes):
        waived = row["id"] in waivers and outcome == "survived"
        note = f" (waived: {waivers[row['id']]})" if waived else ""
        print(f"{row['id']} {row['unit']:9} {row['file']}:{row['line']} {row['operator']:16} "
              f"{outcome}{note}")
        if outcome in ("killed", "equivalent (eqy)"):
            killed += 1
        elif not waived:
            failed += 1
    print(f"mutants-{args.block}: {killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
