#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path


def read_table(path, columns):
    rows = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part for part in line.split("\t") if part]
        if len(parts) != columns:
            sys.exit(f"coverage: {path}:{number}: want {columns} fields separated by tabs")
        rows[parts[0]] = parts[1:]
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--status", type=int, required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--regression-known", required=True)
    parser.add_argument("--note", required=True)
    args = parser.parse_args()

    text = Path(args.log).read_text(errors="replace")
    lines = text.splitlines()
    if args.status == 0 and f"TEST PASSED {args.test}" in lines:
        return 0

    known = read_table(args.known, 3)
    regression = read_table(args.regression_known, 2)
    if args.test not in known:
        print(f"coverage: {args.test} failed (exit status {args.status})")
        return 1
    if f"top-{args.test}" not in regression:
        print(f"coverage: {args.test} is in {args.known} but not a known failure of {args.regression_known}")
        return 1

    # every failure of the run must be the listed one, and the run must have ended at its own $fatal
    pattern = re.compile(known[args.test][0])
    reason = known[args.test][1]
    failures = [line.partition(": ")[2] for line in lines if line.startswith("TB_FAIL ")]
    others = [message for message in failures if not pattern.search(message)]
    errors = [line for line in lines if "%Error" in line or "%Fatal" in line]
    own_fatal = [line for line in errors if f"test {args.test} failed" in line]
    stray = [line for line in errors if line not in own_fatal and not line.endswith("Verilog $stop")]
    summary = re.search(rf"^TEST FAILED {re.escape(args.test)}: (\d+) failures", text, re.M)
    problems = []
    if args.status != 1:
        problems.append(f"exit status {args.status}")
    if not failures:
        problems.append("no TB_FAIL line")
    if others:
        problems.append(f"{len(others)} failures besides the listed one, first: {others[0]}")
    if stray or len(own_fatal) != 1:
        problems.append(f"simulator errors other than the test's own $fatal: {(stray or errors or ['none'])[0]}")
    if not summary or int(summary.group(1)) != len(failures):
        problems.append("no TEST FAILED line counting the TB_FAIL lines")
    if problems:
        print(f"coverage: {args.test} failed other than as its known failure: " + "; ".join(problems))
        return 1
    Path(args.note).write_text(f"{len(failures)} failures, all matching /{pattern.pattern}/: {reason}\n")
    print(f"coverage: {args.test} failed as its known failure, data counted: {reason}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
