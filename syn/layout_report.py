#!/usr/bin/env python3
"""Prints the layout's sign-off figures as one table and fails unless every check is met."""
import argparse
import pathlib
import re
import sys

DESIGN = "asap7/ez_cabac/base"
CORNERS = ("WC", "BC")


FIGURES = ["cells", "hold_buffers", "cell_area_um2", "utilization_pct", "unrouted_nets"]
FIGURES += [f"{kind}_slack_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
DRC_LINE = re.compile(r"violation type: .+|\s+(srcs:.*|bbox = .+ on Layer \S+)")


def read_sign_off(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in FIGURES or words[0] in figures:
            raise ValueError(f"{path}:{number}: unreadable line '{line}'")
        try:
            figures[words[0]] = float(words[1])
        except ValueError:
            raise ValueError(f"{path}:{number}: unreadable line '{line}'") from None
        if figures[words[0]] != figures[words[0]]:
            raise ValueError(f"{path}:{number}: no figure in '{line}'")
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ValueError(f"{path.name} lacks {', '.join(missing)}")
    return figures


def count_drc(path):
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not DRC_LINE.fullmatch(line):
            raise ValueError(f"{path}:{number}: unreadable line '{line}'")
        count += line.startswith("violation type:")
    return count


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
    except (OSError, ValueError) as error:
        print(f"layout report: {error}", file=sys.stderr)
        drc = None
    try:
        figures = read_sign_off(reports / "6_sign_off.rpt")
    except (OSError, ValueError) as error:
        print(f"layout report: {error}", file=sys.stderr)
        if drc is not None:
            print(f"router DRC violations {drc}")
        return 1
    if drc is None:
        return 1

    row("cells", f"{figures['cells']:.0f}")
    share = 100.0 * figures["hold_buffers"] / figures["cells"] if figures["cells"] else 0.0
    row("hold buffers", f"{figures['hold_buffers']:.0f}")
    row("hold buffer share (%)", f"{share:.1f}")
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
