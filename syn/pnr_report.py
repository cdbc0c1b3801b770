#!/usr/bin/env python3
"""Layout summary of Fitzroy-PSN blocks from the reports of the stock flow."""

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FINAL_KEYS = {
    "cells": "finish__design__instance__count__stdcell",
    "area": "finish__design__instance__area__stdcell",
    "utilization": "finish__design__instance__utilization",
}
ROUTE_DRC_KEY = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def only_file(folder, pattern):
    found = sorted(folder.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"{folder}: {len(found)} files match {pattern}, expected one")
    return found[0]


def read_metrics(path, keys):
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {key: float(data[key]) for key in keys}


def read_corners(path):
    """Read the corner slacks, crossing faults and unrouted net count of the final report hook."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        try:
            if len(words) == 3 and words[0] in ("setup_slack", "hold_slack") and words[1] in CORNERS:
                values[f"{words[0]} {words[1]}"] = float(words[2])
            elif len(words) == 3 and words[0] == "crossing_faults" and words[1] in CORNERS:
                values[f"crossing_faults {words[1]}"] = int(words[2])
            elif len(words) == 2 and words[0] == "unrouted_nets":
                values["unrouted_nets"] = int(words[1])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: unparsed line: {line}") from None
    wanted = [f"{kind} {corner}" for corner in CORNERS for kind in ("setup_slack", "hold_slack", "crossing_faults")]
    missing = [key for key in wanted + ["unrouted_nets"] if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_block(item):
    """Collect the figures of one design from its flow folder (WORK, or WORK:NICKNAME where one flow holds several)."""
    work, _, nickname = item.partition(":")
    work = Path(work)
    if nickname:
        logs = work / "logs" / "asap7" / nickname / "base"
        if not (logs / "6_report.json").is_file():
            raise ReportError(f"{logs / '6_report.json'}: missing")
    else:
        logs = only_file(work / "logs" / "asap7", "*/base/6_report.json").parent
        nickname = logs.parent.name
    reports = work / "reports" / "asap7" / nickname / "base"
    final = read_metrics(logs / "6_report.json", FINAL_KEYS.values())
    route = read_metrics(logs / "5_2_route.json", [ROUTE_DRC_KEY])
    row = {label: final[key] for label, key in FINAL_KEYS.items()}
    row.update(read_corners(reports / "6_corners.rpt"))
    row["drc"] = int(route[ROUTE_DRC_KEY])
    row["block"] = nickname
    commit = work / "commit.txt"
    if not commit.is_file():
        raise ReportError(f"{commit}: missing")
    row["commit"] = commit.read_text().strip()[:7]
    equivalence = work / f"equivalence_{nickname}.txt"
    row["equivalence"] = equivalence.read_text().split()[0] if equivalence.is_file() else "not run"
    return row


def misses(row):
    found = [f"{key} {row[key]:.1f} ps" for key in row if key.endswith(CORNERS) and row[key] < 0]
    found += [f"{row[key]} {key.replace('_', ' ')}" for key in row if key.startswith("crossing_faults") and row[key]]
    if row["unrouted_nets"]:
        found.append(f"{row['unrouted_nets']} unrouted nets")
    if row["drc"]:
        found.append(f"{row['drc']} DRC violations")
    if row["equivalence"] != "pass":
        found.append(f"equivalence {row['equivalence']}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", nargs="+",
                        help="flow folder (WORK_HOME) of each block, as WORK:NICKNAME for each design of a flow with blocks")
    args = parser.parse_args()

    rows = []
    failed = False
    for work in args.work:
        print(f"pnr report: reading {work}")
        try:
            rows.append(read_block(work))
        except (ReportError, OSError, ValueError) as error:
            print(f"pnr report: {error}", file=sys.stderr)
            failed = True

    header = ["block", "commit", "cells", "area um2", "util %"]
    header += [f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")]
    header += ["crossing faults", "unrouted", "DRC", "equivalence"]
    print(" | ".join(header))
    for row in rows:
        fields = [row["block"], row["commit"], f"{row['cells']:.0f}", f"{row['area']:.1f}",
                  f"{100 * row['utilization']:.1f}"]
        fields += [f"{row[f'{kind}_slack {corner}']:.1f}" for corner in CORNERS for kind in ("setup", "hold")]
        fields += ["/".join(str(row[f"crossing_faults {corner}"]) for corner in CORNERS)]
        fields += [str(row["unrouted_nets"]), str(row["drc"]), row["equivalence"]]
        print(" | ".join(fields))
    print("Slacks in ps after detailed routing, with extracted wires and propagated clocks.")

    for row in rows:
        found = misses(row)
        if found:
            failed = True
            print(f"pnr report: {row['block']} misses: {', '.join(found)}")
    if failed:
        return 1
    print("pnr report: every block routed, clean and timed at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
