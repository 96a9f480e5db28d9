#!/usr/bin/env python3

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_KEYS = ("setup", "hold", "slew", "slew_violations")
SIGNOFF_KEYS = ["nets", "unrouted", "cells", "macros", "hold_buffers", "area", "core", "utilization"]
DRC_KEY = "detailedroute__route__drc_errors"


class Missing(Exception):
    pass


def stage_dir(layout, kind):
    return layout / kind / "asap7" / layout.name / "base"


def read_signoff(layout):
    path = stage_dir(layout, "reports") / "6_signoff.rpt"
    if not path.is_file():
        raise Missing(f"{path} not found")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in CORNER_KEYS:
            figures[(words[0], words[1])] = float(words[2])
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        elif words:
            raise Missing(f"{path}: unparsed line '{line}'")
    needed = SIGNOFF_KEYS + [(check, corner) for check in CORNER_KEYS for corner in CORNERS]
    for key in needed:
        if key not in figures:
            raise Missing(f"{path}: no figure for {key}")
    return figures


def read_drc(layout):
    path = stage_dir(layout, "logs") / "5_2_route.json"
    if not path.is_file():
        raise Missing(f"{path} not found")
    metrics = json.loads(path.read_text())
    if DRC_KEY not in metrics:
        raise Missing(f"{path}: no {DRC_KEY}")
    return int(metrics[DRC_KEY])


def read_markers(layout, report):
    path = stage_dir(layout, "reports") / report
    if not path.is_file():
        raise Missing(f"{path} not found")
    markers = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            markers += 1
        elif line and not line.startswith("\t"):
            raise Missing(f"{path}: unparsed line '{line}'")
    return markers


def read_equivalence(layout):
    path = layout / "equiv" / "equiv.rc"
    if not path.is_file():
        return "not run"
    return "equal" if path.read_text().strip() == "0" else f"failed (exit {path.read_text().strip()})"


def check(layout):
    figures = read_signoff(layout)
    figures["drc"] = read_drc(layout)
    figures["route_markers"] = read_markers(layout, "5_route_markers.rpt")
    figures["final_markers"] = read_markers(layout, "6_drc.rpt")
    faults = []
    if figures["unrouted"] > 0:
        faults.append(f"{int(figures['unrouted'])} nets unrouted")
    if figures["drc"] > 0:
        faults.append(f"{figures['drc']} DRC violations")
    if figures["route_markers"] > 0:
        faults.append(f"{figures['route_markers']} DRC markers on the routed design")
    if figures["final_markers"] > 0:
        faults.append(f"{figures['final_markers']} DRC markers on the final layout")
    for check_kind in ("setup", "hold"):
        for corner in CORNERS:
            if figures[(check_kind, corner)] < 0:
                faults.append(f"{check_kind} slack {figures[(check_kind, corner)]:.1f} ps at {corner}")
    for corner in CORNERS:
        if figures[("slew_violations", corner)] > 0 or figures[("slew", corner)] < 0:
            faults.append(
                f"{int(figures[('slew_violations', corner)])} pins over their transition limit at {corner}"
                f" (worst slack {figures[('slew', corner)]:.1f} ps)"
            )
    return figures, faults


def line(layout, figures):
    slacks = " ".join(
        f"{check_kind}_{corner.lower()}={figures[(check_kind, corner)]:.1f}"
        for check_kind in ("setup", "hold", "slew")
        for corner in CORNERS
    )
    return (
        f"{layout.name}: cells={int(figures['cells'])} macros={int(figures['macros'])} "
        f"hold_buffers={int(figures['hold_buffers'])} "
        f"area={figures['area']:.0f}um2 utilization={figures['utilization']:.1f}% {slacks} "
        f"nets={int(figures['nets'])} unrouted={int(figures['unrouted'])} drc={figures['drc']} "
        f"markers={figures['route_markers']}/{figures['final_markers']} "
        f"equivalence={read_equivalence(layout)}"
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("layouts", nargs="+", type=Path)
    parser.add_argument("--summary", action="store_true", help="one line a layout, failing on any fault")
    args = parser.parse_args()

    failed = False
    for layout in args.layouts:
        try:
            figures, faults = check(layout)
        except Missing as error:
            print(f"{layout.name}: FAIL, cannot check: {error}")
            failed = True
            continue
        text = line(layout, figures)
        (layout / "layout.txt").write_text(text + "\n")
        print(text)
        if faults:
            print(f"{layout.name}: FAIL, " + ", ".join(faults))
            failed = True
        if args.summary and read_equivalence(layout) != "equal":
            print(f"{layout.name}: FAIL, equivalence {read_equivalence(layout)}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
