#!/usr/bin/env python3
"""Draw a block's mutant lines once: 15 control and 15 datapath lines across its units."""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

from operators import applicable

ROOT = pathlib.Path(__file__).resolve().parents[2]
# Per block: units, the folder or file prefix of each unit, the table, the test of each unit,
# the seed text, and the design read that every mutated copy must pass.
BLOCKS = {
    "attn": {
        "units": ["frontend", "walker", "axi", "mul_array", "topk", "softmax", "output"],
        "glob": lambda unit: sorted((ROOT / "rtl" / unit).glob("*.sv")),
        "table": "mutants.csv",
        "test": lambda unit: f"test-{unit}",
        "seed": "shrike-attn mutant draw",
        "files": "rtl/shr_attn.f",
        "top": "shr_attn",
    },
    "kvq": {
        "units": ["frontend", "reader", "buffer", "quant", "writer"],
        "glob": lambda unit: sorted((ROOT / "rtl" / "kvq").glob(f"shr_kvq_{unit}*.sv")),
        "table": "kvq_mutants.csv",
        "test": lambda unit: "test-kvq-quant" if unit == "quant" else "kvq-mutant-check",
        "seed": "shrike-kvq mutant draw",
        "files": "rtl/kvq/shr_kvq.f",
        "top": "shr_kvq",
    },
    "topp": {
        "units": ["frontend", "reader", "buffer", "lanes", "hist", "select"],
        # The lanes' files are shr_topp_lanes*.sv and shr_topp_lane.sv.
        "glob": lambda unit: sorted((ROOT / "rtl" / "topp").glob(f"shr_topp_{unit.rstrip('s')}*.sv")),
        "table": "topp_mutants.csv",
        "test": lambda unit: f"test-topp-{unit}" if unit in ("buffer", "hist") else "topp-mutant-check",
        "seed": "shrike-topp mutant draw",
        "files": "rtl/topp/shr_topp.f",
        "top": "shr_topp",
    },
}
CONTROL = re.compile(
    r"\b(if|case|valid|ready|state|last|error|full|empty|count|pointer|head|tail|"
    r"credit|busy|stall|enable|pending|done|first|flush|drop|slot)\b|_valid|_ready|_q\b.*\?")
PER_CLASS = 15


def candidates(block):
    rows = []
    for unit in block["units"]:
        for path in block["glob"](unit):
            if path.name.endswith("_pkg.sv"):
                continue
            for number, line in enumerate(path.read_text().splitlines(), 1):
                fault = applicable(line)
                if fault is None:
                    continue
                kind = "control" if CONTROL.search(line.split("//", 1)[0]) else "datapath"
                rows.append((kind, unit, path.relative_to(ROOT).as_posix(), number,
                             fault[0], line.strip(), fault[1].strip()))
    return rows


def shuf(lines, count, seed_text):
    source = subprocess.run(["bash", "-c", f"yes '{seed_text}' | head -c 65536"],
                            check=True, capture_output=True).stdout
    seed_path = ROOT / "build" / "mutants" / "seed"
    seed_path.parent.mkdir(parents=True, exist_ok=True)
    seed_path.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_path}"],
                         input="\n".join(lines) + "\n", check=True, capture_output=True,
                         text=True).stdout
    return out.splitlines()


def write(table, drawn, first, mode, test_of):
    with table.open(mode, newline="") as handle:
        writer = csv.writer(handle)
        if mode == "w":
            writer.writerow(["id", "kind", "unit", "file", "line", "operator", "old", "new", "test"])
        for index, row in enumerate(drawn, first):
            kind, unit, path, number, operator, old, new = row
            writer.writerow([f"M{index:02d}", kind, unit, path, number, operator, old, new,
                             test_of(unit)])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="attn")
    parser.add_argument("--add", type=int, default=0, help="add rows of --kind to the table")
    parser.add_argument("--kind", choices=["control", "datapath"], default="control")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    table = ROOT / "dv" / "mutants" / block["table"]
    rows = candidates(block)
    keyed = {f"{r[2]}:{r[3]}": r for r in rows}
    if args.add:
        # Later draws only add rows, never lines already drawn.
        with table.open() as handle:
            present = list(csv.DictReader(handle))
        taken = {f"{r['file']}:{r['line']}" for r in present}
        keys = [k for k, r in keyed.items() if r[0] == args.kind and k not in taken]
        drawn = [keyed[k] for k in shuf(keys, args.add, block["seed"])]
        first = max(int(r["id"][1:]) for r in present) + 1
        write(table, drawn, first, "a", block["test"])
        print(f"added {len(drawn)} rows to {table.relative_to(ROOT)}")
        return
    if table.exists():
        sys.exit(f"{table.relative_to(ROOT)} exists; the draw is made once")
    drawn = []
    for kind in ("control", "datapath"):
        keys = [k for k, r in keyed.items() if r[0] == kind]
        drawn += [keyed[k] for k in shuf(keys, PER_CLASS, block["seed"])]
    write(table, drawn, 1, "w", block["test"])
    print(f"drew {len(drawn)} lines from {len(rows)} candidates into {table.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
