#!/usr/bin/env python3
"""Lists the lines and branches of an lcov trace file that no run reached.

Each line of the list names the source line and quotes it, so that the list
can be read without the report. Only sources whose path holds one of the given
prefixes are listed.
"""

import argparse
import sys


def source_line(path, number, cache):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--prefix", action="append", required=True,
                        help="source path prefix to list, repeatable")
    parser.add_argument("trace")
    args = parser.parse_args()

    cache = {}
    source = None
    listed = []
    with open(args.trace, encoding="utf-8") as handle:
        for record in handle:
            record = record.rstrip("\n")
            if record.startswith("SF:"):
                path = record[3:]
                source = next((path[path.index(prefix):] for prefix in args.prefix
                               if prefix in path), None)
                continue
            if source is None:
                continue
            kind, _, value = record.partition(":")
            if kind == "DA":
                number, hits = value.split(",")[:2]
                if int(hits) == 0:
                    listed.append((source, int(number), "line"))
            elif kind == "BRDA":
                number, block, branch, taken = value.split(",")[:4]
                if taken in ("0", "-"):
                    listed.append((source, int(number), f"branch {block}.{branch}"))

    for path, number, what in sorted(listed):
        print(f"{path}:{number}: {what}: {source_line(path, number, cache)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
