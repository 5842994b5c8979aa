#!/usr/bin/env python3
"""Layout results of routed blocks as README table rows (make layout-table)."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"layout-table: {message}", file=sys.stderr)
    sys.exit(1)


def metric(path, key):
    if not path.is_file():
        fail(f"missing report {path}")
    data = json.loads(path.read_text())
    if key not in data:
        fail(f"no {key} in {path}")
    return data[key]


def row(work):
    unit = work.name
    logs = work / "logs" / "asap7" / unit / "base"
    final = logs / "6_report.json"
    cells = metric(final, "finish__design__instance__count__stdcell")
    area = metric(final, "finish__design__instance__area")
    macros = metric(final, "finish__design__instance__count__macros")
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")

    layout_log = logs / "layout.log"
    if not layout_log.is_file():
        fail(f"missing report {layout_log}")
    text = layout_log.read_text()
    figures = {}
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            found = re.search(rf"^layout {kind} {corner} (\S+) ps$", text, re.M)
            if not found:
                fail(f"no {kind} slack at {corner} in {layout_log}")
            figures[kind, corner] = float(found.group(1))
    for corner in CORNERS:
        found = re.search(rf"^layout insertion {corner} (\S+) (\S+) ps$", text, re.M)
        if not found:
            fail(f"no clock insertion at {corner} in {layout_log}")
        figures["insertion", corner] = (float(found.group(1)), float(found.group(2)))
        found = re.search(rf"^layout input hold {corner} (\S+) ps$", text, re.M)
        if not found:
            fail(f"no input hold slack at {corner} in {layout_log}")
        figures["input hold", corner] = float(found.group(1))

    # Slack of the same netlist before placement (make sta), for the change
    # that placement, clock-tree synthesis and routing make
    sta_log = logs / "sta.log"
    if not sta_log.is_file():
        fail(f"missing report {sta_log} (run make sta on the block)")
    found = re.search(r"^worst setup slack WC (\S+) ps$", sta_log.read_text(), re.M)
    if not found:
        fail(f"no setup slack at WC in {sta_log}")
    before = float(found.group(1))
    change = figures["setup", "WC"] - before

    def slack(kind, corner):
        return f"{figures[kind, corner]:+.1f} ps"

    def insertion(corner):
        low, high = figures["insertion", corner]
        return f"{low:.0f} to {high:.0f} ps"

    return (
        f"| {unit} | {cells:,} | {area:,.0f} | {macros} "
        f"| {before:+.0f} ps | {slack('setup', 'WC')} | {change:+.0f} ps | {slack('hold', 'WC')} "
        f"| {slack('setup', 'BC')} | {slack('hold', 'BC')} "
        f"| {drc} | {insertion('WC')} | {insertion('BC')} "
        f"| {slack('input hold', 'WC')} | {slack('input hold', 'BC')} |"
    )


def main():
    if len(sys.argv) < 2:
        fail("usage: layout_table.py BUILD/orfs/UNIT ...")
    print(
        "| Block | Cells | Area (um2) | RAM macros | Setup WC before placement "
        "| Setup WC | Change | Hold WC "
        "| Setup BC | Hold BC | DRC | Clock insertion WC | Clock insertion BC "
        "| Input hold WC | Input hold BC |"
    )
    print("| --- " * 15 + "|")
    for work in sys.argv[1:]:
        print(row(Path(work)))


if __name__ == "__main__":
    main()
