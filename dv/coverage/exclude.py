#!/usr/bin/env python3
"""Drops the excluded lines and branches from an lcov trace file.

Each exclusion names a source file and a piece of text. Every line of that file
holding the text loses its line and branch records. An exclusion whose text is
gone from its file, or that matches no measured line of a file the trace
measures, fails the run, so that none outlives the code it was written for. The
blocks are merged apart, so an exclusion for a file that this trace does not
measure at all belongs to another block's trace and is checked there.
"""

import argparse
import sys


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not all(fields):
                raise ValueError(f"{path}:{number}: want 'file | text | reason'")
            exclusions.append((fields[0], fields[1], number))
    return exclusions


def excluded_lines(exclusions, source_root):
    """Line numbers to drop per source file, and each exclusion's matches."""
    lines = {}
    matches = {}
    for source, text, number in exclusions:
        with open(f"{source_root}/{source}", encoding="utf-8") as handle:
            found = [index for index, code in enumerate(handle, 1) if text in code]
        lines.setdefault(source, set()).update(found)
        matches[number] = (source, text, set(found))
    return lines, matches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", required=True)
    parser.add_argument("trace")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    drop, matches = excluded_lines(exclusions, args.root)
    measured = {}
    dropped = {"lines": 0, "branches": 0}

    output = []
    source = None
    with open(args.trace, encoding="utf-8") as handle:
        for line in handle:
            record = line.rstrip("\n")
            if record.startswith("SF:"):
                source = record[3:]
                for name in drop:
                    if source.endswith(name):
                        source = name
            kind, _, value = record.partition(":")
            if kind in ("DA", "BRDA") and source in drop:
                number = int(value.split(",")[0])
                measured.setdefault(source, set()).add(number)
                if number in drop[source]:
                    dropped["lines" if kind == "DA" else "branches"] += 1
                    continue
            output.append(line)

    # Drop the totals too; lcov recounts them from the records.
    output = [line for line in output if line.split(":")[0] not in ("LF", "LH", "BRF", "BRH")]
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.writelines(output)

    stale = 0
    elsewhere = 0
    for number, (source, text, found) in matches.items():
        if not found:
            print(f"exclusion at line {number} ({source}: {text}) matches no line of its file")
            stale += 1
        elif source not in measured:
            elsewhere += 1
        elif not found & measured[source]:
            print(f"exclusion at line {number} ({source}: {text}) matches no measured line")
            stale += 1
    print(f"exclusions: {len(exclusions)} entries, {elsewhere} for files outside this trace, "
          f"{dropped['lines']} line and {dropped['branches']} branch records dropped")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
