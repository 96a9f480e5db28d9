#!/usr/bin/env python3

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_records(paths):
    records = defaultdict(int)
    for path in paths:
        text = Path(path).read_text(errors="replace").splitlines()
        if not text or not text[0].startswith("# SystemC::Coverage"):
            sys.exit(f"coverage: {path} is not a coverage data file")
        for number, line in enumerate(text[1:], start=2):
            match = RECORD.match(line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: unparsed line")
            records[match.group(1)] += int(match.group(2))
    if not records:
        sys.exit("coverage: no records")
    return records


def fields(key):
    result = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        result[name] = value
    return result


def line_span(value):
    lines = set()
    for part in value.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# each data file's run, its wall time and, for a known failure whose data counts, the note the
# coverage rule left beside it
def read_runs(paths):
    runs = []
    for path in paths:
        data = Path(path)
        time_file = data.with_suffix(".time")
        note_file = data.with_suffix(".known-fail")
        seconds = time_file.read_text().strip() if time_file.exists() else None
        note = note_file.read_text().strip() if note_file.exists() else None
        kind = "unit" if data.parent.name == "unit" else "top"
        runs.append((kind, data.stem, seconds, note))
    return runs


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        parts = [part for part in parts if part]
        if len(parts) != 3:
            sys.exit(f"coverage: {path}:{number}: want file, pattern and reason separated by tabs")
        exclusions.append({"file": parts[0], "pattern": re.compile(parts[1]), "reason": parts[2],
                           "points": 0, "line": number})
    return exclusions


def read_points(path):
    points = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        name, _, text = line.partition(" ")
        if name in points:
            sys.exit(f"coverage: {path}:{number}: {name} listed twice")
        points[name] = text.strip()
    return points


def read_known_misses(path, expected):
    known = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        name, _, reason = line.partition("\t")
        if name not in expected or not reason.strip():
            sys.exit(f"coverage: {path}:{number}: want a listed cover point and a reason")
        known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--known-misses", required=True)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    records = read_records(args.data)
    runs = read_runs(args.data)
    exclusions = read_exclusions(args.exclusions)
    expected = read_points(args.points)
    known = read_known_misses(args.known_misses, expected)
    sources = {}
    failed = []

    # line and branch points, summed over instances
    lines = defaultdict(int)
    branches = defaultdict(int)
    user = defaultdict(int)
    for key, count in records.items():
        info = fields(key)
        kind = info.get("t")
        if kind == "user":
            user[(info["f"], info["o"], info["h"])] += count
            continue
        if kind not in ("line", "branch"):
            continue
        name = info["f"]
        if not name.startswith(args.prefix):
            continue
        if name not in sources:
            try:
                sources[name] = Path(name).read_text().splitlines()
            except OSError:
                sys.exit(f"coverage: cannot read {name}")
        first = int(info["l"])
        text = sources[name][first - 1] if first <= len(sources[name]) else ""
        rule = next((rule for rule in exclusions
                     if Path(name).match(rule["file"]) and rule["pattern"].search(text)), None)
        if rule:
            rule["points"] += 1
            continue
        for line in line_span(info.get("S", info["l"])):
            lines[(name, line)] += count
        if kind == "branch" or info.get("o") != "block":
            branches[(name, first, info["n"], info["o"])] += count

    for rule in exclusions:
        if rule["points"] == 0:
            failed.append(f"exclusion on line {rule['line']} matches no point")

    # per file table
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        per_file[name][0] += count > 0
        per_file[name][1] += 1
    for (name, *_), count in branches.items():
        per_file[name][2] += count > 0
        per_file[name][3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':40} {'lines':>15} {'branches':>15}")
    for name in sorted(per_file):
        line_hit, line_total, branch_hit, branch_total = per_file[name]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        mark = "  below" if min(line_pct, branch_pct) < LIMIT else ""
        print(f"{name:40} {line_hit:5}/{line_total:<5} {line_pct:5.1f}% "
              f"{branch_hit:5}/{branch_total:<5} {branch_pct:5.1f}%{mark}")
    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))
    print(f"{'total':40} {line_hit:5}/{len(lines):<5} {line_pct:5.1f}% "
          f"{branch_hit:5}/{len(branches):<5} {branch_pct:5.1f}%")
    if not lines or not branches:
        failed.append("no line or branch points under " + args.prefix)
    if line_pct < LIMIT:
        failed.append(f"line coverage {line_pct:.1f}% below {LIMIT:.0f}%")
    if branch_pct < LIMIT:
        failed.append(f"branch coverage {branch_pct:.1f}% below {LIMIT:.0f}%")

    # every line and branch not taken, so that each can be given a reason
    print()
    print("missed lines and branches")
    missed_lines = defaultdict(list)
    missed_branches = defaultdict(list)
    for (name, line), count in lines.items():
        if count == 0:
            missed_lines[name].append(line)
    for (name, first, branch, _), count in branches.items():
        if count == 0:
            missed_branches[name].append(f"{first}:{branch}")
    for name in sorted(set(missed_lines) | set(missed_branches)):
        print(f"  {name}")
        if missed_lines[name]:
            print(f"    lines {' '.join(str(line) for line in sorted(missed_lines[name]))}")
        if missed_branches[name]:
            print(f"    branches {' '.join(sorted(missed_branches[name], key=lambda item: int(item.split(':')[0])))}")

    print()
    print("exclusions")
    for rule in exclusions:
        print(f"  {rule['file']} /{rule['pattern'].pattern}/ {rule['points']} points: {rule['reason']}")

    # test plan cover points from the bound module, every one listed and hit
    plan = defaultdict(int)
    design = defaultdict(int)
    for (name, label, hierarchy), count in user.items():
        if ".u_cover." in hierarchy:
            plan[label] += count
        elif name.startswith(args.prefix):
            design[(name, label)] += count
    print()
    print("test plan cover points")
    missed_known = []
    for name, text in expected.items():
        if name not in plan:
            status = "NOT FOUND"
            failed.append(f"cover point {name} not found")
        elif plan[name] == 0 and name in known:
            status = "MISSED known"
            missed_known.append(f"{name}: {known[name]}")
        elif plan[name] == 0:
            status = "MISSED"
            failed.append(f"cover point {name} missed")
        else:
            status = f"hit {plan[name]}"
        print(f"  {name:36} {status:12} {text}")
    for name in sorted(set(plan) - set(expected)):
        failed.append(f"cover point {name} is not in the list")
        print(f"  {name:36} UNLISTED")

    print()
    print("design cover points, reported only")
    for (name, label), count in sorted(design.items()):
        print(f"  {Path(name).stem + '.' + label:48} {'hit ' + str(count) if count else 'missed'}")

    print()
    top_runs = sum(kind == "top" for kind, *_ in runs)
    print(f"runs, {top_runs} top-level and {len(runs) - top_runs} unit, with their wall time")
    for kind, name, seconds, note in runs:
        time_text = f"{seconds} s" if seconds is not None else "not timed"
        print(f"  {kind:4} {name:28} {time_text:>10}{'  known failure, data counted' if note else ''}")

    print()
    for kind, name, _, note in runs:
        if note:
            print(f"COVERAGE KNOWN FAILURE: {name}: {note}")
    for entry in missed_known:
        print(f"COVERAGE KNOWN MISS: {entry}")
    if failed:
        for reason in failed:
            print(f"COVERAGE FAIL: {reason}")
        return 1
    print("COVERAGE PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
