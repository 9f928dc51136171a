#!/usr/bin/env python3
"""Prints the layout's sign-off figures as one table and fails unless every check is met."""
import argparse
import pathlib
import re
import sys

DESIGN = "asap7/ez_cabac/base"
CORNERS = ("WC", "BC")


def read_sign_off(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ValueError(f"{path}: unreadable line '{line}'")
        figures[words[0]] = float(words[1])
    return figures


def count_drc(path):
    text = path.read_text()
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", help="WORK_HOME of the layout run")
    args = parser.parse_args()
    reports = pathlib.Path(args.work) / "reports" / DESIGN

    rows = []
    failures = []

    def row(name, value, check=None):
        verdict = ""
        if check is not None:
            verdict = "met" if check else "FAILED"
            if not check:
                failures.append(name)
        rows.append((name, value, verdict))

    # The router's own count stands even when the flow stopped before sign-off.
    try:
        drc = count_drc(reports / "5_route_drc.rpt")
    except OSError as error:
        print(f"layout report: {error}", file=sys.stderr)
        drc = None
    try:
        figures = read_sign_off(reports / "6_sign_off.rpt")
        needed = ["cells", "cell_area_um2", "utilization_pct", "unrouted_nets"]
        needed += [f"{kind}_slack_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
        missing = [name for name in needed if name not in figures]
        if missing:
            raise ValueError(f"6_sign_off.rpt lacks {', '.join(missing)}")
    except (OSError, ValueError) as error:
        print(f"layout report: {error}", file=sys.stderr)
        if drc is not None:
            print(f"router DRC violations {drc}")
        return 1
    if drc is None:
        return 1

    row("cells", f"{figures['cells']:.0f}")
    row("cell area (um2)", f"{figures['cell_area_um2']:.1f}")
    row("utilization (%)", f"{figures['utilization_pct']:.1f}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures[f"{kind}_slack_{corner}"]
            row(f"worst {kind} slack {corner} (ps)", f"{slack:.1f}", slack >= 0)
    row("unrouted nets", f"{figures['unrouted_nets']:.0f}", figures["unrouted_nets"] == 0)
    row("router DRC violations", f"{drc}", drc == 0)

    width = max(len(name) for name, _, _ in rows)
    print(f"{'figure':<{width}}  {'value':>12}  check")
    for name, value, verdict in rows:
        print(f"{name:<{width}}  {value:>12}  {verdict}")
    if failures:
        print(f"layout checks failed: {', '.join(failures)}")
        return 1
    print("layout checks met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
