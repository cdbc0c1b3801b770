#!/usr/bin/env python3
"""Read the report of one eqcheck run and write the verdict for the layout report."""

import argparse
import json
import re
import sys
from pathlib import Path

# Exit codes of eqcheck
VERDICTS = {0: "pass", 1: "fail", 2: "undecided", 3: "refused", 4: "refused", 5: "error"}

# The first line of an instance in a gate netlist
CELL = re.compile(r"^\s+(?!module\b|input\b|output\b|wire\b|assign\b)\w+\s+(\\\S+|[\w$]+)\s*\(")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", type=Path, help="report_json of the run")
    parser.add_argument("status", type=int, help="exit code of eqcheck")
    parser.add_argument("verdict", type=Path, help="file that gets one word: pass, fail, undecided, ...")
    parser.add_argument("--objects", type=int, default=50, help="open or differing points listed per reason")
    parser.add_argument("--netlist", type=Path, help="candidate netlist, whose cells are counted")
    parser.add_argument("--summary", type=Path, help="file that gets one line: name, verdict, wall time, peak memory")
    parser.add_argument("--name", default="-", help="name of the run in the summary")
    args = parser.parse_args()

    verdict = VERDICTS.get(args.status, "error")
    wall = memory = "?"
    if args.netlist:
        cells = sum(1 for line in args.netlist.read_text().splitlines() if CELL.match(line))
        print(f"equiv: {args.netlist.name} holds {cells} instances")
    try:
        report = json.loads(args.report.read_text())
    except (OSError, ValueError) as error:
        print(f"equiv: no readable report ({error})")
        report = None
        verdict = "error" if verdict == "pass" else verdict

    # Only exit 0 with a report that says so passes
    if report is not None:
        print(f"equiv: exit {args.status}, verdict {report.get('verdict')}, {report.get('why', '')}")
        if verdict == "pass" and report.get("verdict") != "EQUIVALENT":
            verdict = "error"
        for reason in report.get("reasons", []):
            objects = reason.get("objects", [])
            print(f"equiv: {reason.get('code')}: {reason.get('detail')} ({reason.get('objects_count', 0)} points)")
            for item in objects[:args.objects]:
                print(f"equiv:   {item}")
        comparison = report.get("comparison", {})
        for difference in comparison.get("differences", [])[:args.objects]:
            print(f"equiv:   difference {difference}")
        claim = report.get("claim")
        if claim:
            print(f"equiv: claim: {claim}")
        resources = report.get("resources") or {}
        counted = report.get("counted") or {}
        stores = counted.get("stores") or ["?", "?"]
        print(f"equiv: {counted.get('outputs_compared', '?')} outputs and {counted.get('box_pins_compared', '?')} box pins "
              f"compared, registers {stores[0]} (golden) and {stores[1]} (candidate)")
        wall = f"{resources.get('wall_s', 0):.0f}"
        memory = f"{resources.get('peak_rss_mb', 0)}"
        print(f"equiv: wall {resources.get('wall_s', 0):.0f} s, peak memory {resources.get('peak_rss_mb', 0)} MB, "
              f"{resources.get('hardware_threads', '?')} threads, hints: {report.get('hints', '')}")
        for restart in report.get("restarts", []):
            print(f"equiv: restart: {restart}")

    args.verdict.write_text(f"{verdict}\n")
    if args.summary:
        with args.summary.open("a") as summary:
            summary.write(f"{args.name} {verdict} {wall}s {memory}MB\n")
    print(f"equiv: {verdict}")
    return 0 if verdict == "pass" else 1


if __name__ == "__main__":
    sys.exit(main())
