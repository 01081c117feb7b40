#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

FIGURES = ["nets_routed", "nets_open", "cells", "hold_buffers", "macros", "cell_area", "macro_area", "die_area"]
CORNERS = ["WC", "BC"]
DRC_LINE = re.compile(r"^(violation type: .+|\s*srcs: .*|\s*bbox = .*|\s*congestion information: .*)$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


class LayoutError(Exception):
    pass


def read_figures(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line)
        if not match or match.group(1) not in FIGURES:
            raise LayoutError(f"{path}:{number}: unparsed line '{line}'")
        figures[match.group(1)] = float(match.group(2))
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise LayoutError(f"{path}: no {', '.join(missing)}")
    return figures


def worst_path(path):
    checks = json.loads(path.read_text()).get("checks")
    if not checks:
        raise LayoutError(f"{path}: no timing paths")
    worst = min(checks, key=lambda check: check["slack"])
    return {"slack_ps": round(worst["slack"] * 1e12, 1), "group": worst["path_group"],
            "start": worst["startpoint"], "end": worst["endpoint"]}


def count_drc(report, route_log):
    violations = 0
    for number, line in enumerate(report.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise LayoutError(f"{report}:{number}: unparsed line '{line}'")
        violations += line.startswith("violation type:")
    counts = ROUTE_VIOLATIONS.findall(route_log.read_text())
    if not counts:
        raise LayoutError(f"{route_log}: no violation count from the router")
    if int(counts[-1]) != violations:
        raise LayoutError(f"{report}: {violations} violations listed, the router's last count is {counts[-1]}")
    return violations


def read_gaps(path):
    # each gap is a warning line, followed by the indented names behind it
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if lines and lines[0].startswith(" "):
        raise LayoutError(f"{path}:1: unparsed line '{lines[0]}'")
    return [line for line in lines if not line.startswith(" ")]


def check(flow, top):
    reports = flow / "reports" / "asap7" / top / "base"
    logs = flow / "logs" / "asap7" / top / "base"
    result = read_figures(reports / "6_signoff.rpt")
    for corner in CORNERS:
        result[f"setup_{corner}"] = worst_path(reports / f"6_signoff_setup_{corner}.json")
        result[f"hold_{corner}"] = worst_path(reports / f"6_signoff_hold_{corner}.json")
    result["drc"] = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    result["constraint_gaps"] = read_gaps(reports / "6_signoff_constraints.rpt")
    start, end = (int((flow / name).read_text()) for name in ("start", "end"))
    result["minutes"] = round((end - start) / 60, 1)

    failures = [f"constraints: {gap}" for gap in result["constraint_gaps"]]
    if result["nets_open"]:
        failures.append(f"{int(result['nets_open'])} nets without a wire")
    if result["drc"]:
        failures.append(f"{result['drc']} router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            path = result[f"{kind}_{corner}"]
            if path["slack_ps"] < 0:
                failures.append(f"{kind} at {corner}: {path['slack_ps']} ps from {path['start']} to {path['end']}")
    return result, failures


def main():
    parser = argparse.ArgumentParser(description="check a routed layout against the sign-off conditions")
    parser.add_argument("flow", type=Path)
    parser.add_argument("top")
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()
    try:
        result, failures = check(args.flow, args.top)
    except (LayoutError, OSError, ValueError, KeyError) as error:
        print(f"layout {args.top}: cannot be checked: {error}")
        # the router's own count still tells how far a failed run got
        base = Path("asap7") / args.top / "base"
        try:
            drc = count_drc(args.flow / "reports" / base / "5_route_drc.rpt",
                            args.flow / "logs" / base / "5_2_route.log")
            print(f"layout {args.top}: {drc} router DRC violations")
        except (LayoutError, OSError) as drc_error:
            print(f"layout {args.top}: no router DRC count: {drc_error}")
        return 1
    if args.out:
        args.out.write_text(json.dumps(result, indent=1) + "\n")
    timing = ", ".join(f"{kind} {corner} {result[f'{kind}_{corner}']['slack_ps']} ps"
                       for corner in CORNERS for kind in ("setup", "hold"))
    print(f"layout {args.top}: {int(result['cells'])} cells, {int(result['hold_buffers'])} hold buffers "
          f"({100 * result['hold_buffers'] / result['cells']:.1f}%), {int(result['macros'])} macros, "
          f"die {result['die_area']} um2, {int(result['nets_routed'])} nets routed, "
          f"{int(result['nets_open'])} open, {result['drc']} DRC, {timing}, {result['minutes']} min")
    for failure in failures:
        print(f"layout {args.top}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
