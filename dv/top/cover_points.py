#!/usr/bin/env python3
"""Merge the functional cover hits of a top-level test run and print every point."""

import argparse
import json
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cover import EXCLUDED, HIT_FILE, POINTS  # noqa: E402


def merge(files):
    totals = Counter()
    tests = {}
    bad = []
    for path in files:
        try:
            body = json.loads(path.read_text())
            for name, hits in body["tests"].items():
                unknown = set(hits) - set(POINTS)
                if unknown:
                    raise ValueError(f"unknown points {sorted(unknown)}")
                totals.update(hits)
                for point, count in hits.items():
                    if count:
                        tests.setdefault(point, set()).add(name)
        except (OSError, ValueError, KeyError, TypeError, AttributeError) as err:
            bad.append(f"{path}: {err}")
    return totals, tests, bad


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", nargs="?", default="build",
                        help="folder searched for hit files (default build)")
    parser.add_argument("--tests", action="store_true", help="name the tests that hit each point")
    args = parser.parse_args()

    files = sorted(Path(args.folder).rglob(HIT_FILE))
    if not files:
        print(f"no {HIT_FILE} under {args.folder}", file=sys.stderr)
        return 1
    totals, tests, bad = merge(files)
    width = max(len(point) for point in POINTS)
    unhit = 0
    for point in POINTS:
        if point in EXCLUDED:
            status = f"excluded, {EXCLUDED[point]}"
        elif totals[point]:
            status = str(totals[point])
        else:
            status = "UNHIT"
            unhit += 1
        line = f"{point:<{width}}  {status}"
        if args.tests and point in tests:
            line += "  " + " ".join(sorted(tests[point]))
        print(line)
    counted = len(POINTS) - len(EXCLUDED)
    print(f"{counted - unhit} of {counted} points hit, {unhit} unhit, {len(EXCLUDED)} excluded, "
          f"from {len(files)} hit files")
    for line in bad:
        print(f"unreadable hit file {line}", file=sys.stderr)
    return 1 if bad or unhit else 0


if __name__ == "__main__":
    sys.exit(main())
