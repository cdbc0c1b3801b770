#!/usr/bin/env python3
"""Synthesis and timing summary of Fitzroy-PSN blocks."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SYNTH_KEYS = ("cells", "registers", "area", "setup_slack_layout", "setup_slack_synth")
TIMING_KEYS = tuple(f"{kind}_slack {corner}" for corner in CORNERS for kind in ("setup", "hold"))
CROSSING_KEYS = tuple(f"crossing_faults {corner}" for corner in CORNERS)
PATH_FILES = {"setup": "timing_paths", "hold": "timing_hold"}


class ReportError(Exception):
    pass


def read_pairs(path, keys, key_words):
    """Read 'key value' lines and require exactly the expected keys."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != key_words + 1:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        key = " ".join(words[:key_words])
        try:
            values[key] = float(words[-1])
        except ValueError as error:
            raise ReportError(f"{path}:{number}: unparsed value: {line}") from error
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_paths(path, count):
    """Pick the worst ends from a path report, with their start points."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    paths = []
    start = None
    for line in path.read_text().splitlines():
        found = re.match(r"Startpoint: (\S+)", line)
        if found:
            start = found.group(1)
            continue
        found = re.match(r"Endpoint: (\S+)", line)
        if found:
            end = found.group(1)
            continue
        found = re.match(r"\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", line)
        if found:
            if start is None:
                raise ReportError(f"{path}: slack without a start point")
            paths.append((float(found.group(1)), start, end))
            start = None
    if not paths:
        raise ReportError(f"{path}: no paths")
    return sorted(paths)[:count]


def read_block(block_dir):
    """Read a block's synthesis summary, with the cells of its net and hold repair added."""
    synth = read_pairs(block_dir / "synth_summary.txt", SYNTH_KEYS, 1)
    repair = read_pairs(block_dir / "hold_summary.txt", ("net_cells", "hold_cells"), 1)
    for key in ("net_cells", "hold_cells"):
        synth[key] = repair[key]
        synth["cells"] += repair[key]
    return synth


def read_build(build_dir):
    """Sum a whole build from its top and the blocks that stand in it as macros."""
    listing = build_dir / "blocks.txt"
    if not listing.is_file():
        raise ReportError(f"{listing}: missing")
    netlists = sorted(build_dir.glob("*.v"))
    if len(netlists) != 1:
        raise ReportError(f"{build_dir}: {len(netlists)} netlists, expected one")
    text = netlists[0].read_text()
    top = read_pairs(build_dir / "synth_summary.txt", SYNTH_KEYS, 1)
    totals = {key: top[key] for key in ("cells", "registers", "area")}
    blocks = []
    for number, line in enumerate(listing.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{listing}:{number}: unparsed line: {line}")
        module, block_dir = words[0], Path(words[1])
        count = len(re.findall(rf"^\s*{re.escape(module)}\s+(?:#\(.*?\)\s*)?(?:\\\S+|\w+)\s*\(", text, re.M))
        if count == 0:
            raise ReportError(f"{netlists[0]}: no instance of {module}")
        block = read_block(block_dir)
        for key in totals:
            totals[key] += count * block[key]
        blocks.append(f"{count} {module}")
    timing = read_pairs(build_dir / "timing_summary.txt", TIMING_KEYS + CROSSING_KEYS, 2)
    commit_file = build_dir / "commit.txt"
    commit = commit_file.read_text().strip()[:7] if commit_file.is_file() else "unknown"
    row = {"block": build_dir.name, "commit": commit, "blocks": ", ".join(blocks), **totals, **timing}
    for corner in CORNERS:
        for kind, stem in PATH_FILES.items():
            row[f"{kind}_path {corner}"] = read_paths(build_dir / f"{stem}_{corner.lower()}.txt", 1)[0]
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("blocks", nargs="+", type=Path, help="build folder of each block")
    parser.add_argument("--build", type=Path, action="append", default=[],
                        help="build folder of a whole build timed with its blocks' models")
    parser.add_argument("--paths", type=int, default=10, help="worst paths listed for a block that misses")
    args = parser.parse_args()

    rows = []
    failing = []
    try:
        for block_dir in args.blocks:
            print(f"report: reading {block_dir}")
            synth = read_block(block_dir)
            timing = read_pairs(block_dir / "timing_summary.txt", TIMING_KEYS + CROSSING_KEYS, 2)
            commit_file = block_dir / "commit.txt"
            commit = commit_file.read_text().strip()[:7] if commit_file.is_file() else "unknown"
            row = {"block": block_dir.name, "commit": commit, **synth, **timing}
            for corner in CORNERS:
                for kind, stem in PATH_FILES.items():
                    row[f"{kind}_path {corner}"] = read_paths(block_dir / f"{stem}_{corner.lower()}.txt", 1)[0]
            rows.append(row)
            if min(timing["setup_slack WC"], synth["setup_slack_synth"], synth["setup_slack_layout"]) < 0:
                failing.append((block_dir.name, read_paths(block_dir / "timing_paths_wc.txt", args.paths)))
        builds = []
        for build_dir in args.build:
            print(f"report: reading {build_dir}")
            builds.append(read_build(build_dir))
            if builds[-1]["setup_slack WC"] < 0:
                failing.append((build_dir.name, read_paths(build_dir / "timing_paths_wc.txt", args.paths)))
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    header = ("block", "commit", "cells", "net cells", "hold cells", "area (um2)", "setup layout", "setup synth",
              "setup WC", "setup BC", "hold WC", "hold BC")
    print(" | ".join(header))
    for row in rows:
        print(" | ".join([
            row["block"],
            row["commit"],
            f"{row['cells']:.0f}",
            f"{row['net_cells']:.0f}",
            f"{row['hold_cells']:.0f}",
            f"{row['area']:.1f}",
            f"{row['setup_slack_layout']:.1f}",
            f"{row['setup_slack_synth']:.1f}",
            f"{row['setup_slack WC']:.1f}",
            f"{row['setup_slack BC']:.1f}",
            f"{row['hold_slack WC']:.1f}",
            f"{row['hold_slack BC']:.1f}",
        ]))
    print("Slacks in ps with ideal clocks. Setup layout is the synthesis tool's own layout estimate and setup synth")
    print("has wires by fan-out at the slow corner, both before the repair that follows synthesis. The corner")
    print("columns time the netlist after that repair, without wires. Cells include the buffers that the repair")
    print("adds on wide nets (net cells) and for hold (hold cells), while the area is that of synthesis alone.")

    if builds:
        header = ("build", "commit", "cells", "registers", "area (um2)", "setup WC", "setup BC", "hold WC", "hold BC",
                  "blocks")
        print()
        print(" | ".join(header))
        for row in builds:
            print(" | ".join([
                row["block"],
                row["commit"],
                f"{row['cells']:.0f}",
                f"{row['registers']:.0f}",
                f"{row['area']:.1f}",
                f"{row['setup_slack WC']:.1f}",
                f"{row['setup_slack BC']:.1f}",
                f"{row['hold_slack WC']:.1f}",
                f"{row['hold_slack BC']:.1f}",
                row["blocks"],
            ]))
        print("Whole builds: cells, registers and area summed over the top and its blocks. Slacks of the top level")
        print("with the blocks' timing models and ideal clocks, data pins only, so of the paths that cross a block's")
        print("border. The paths inside a block are in the block's row.")

    for row in rows + builds:
        print(f"\n{row['block']}: worst path of each corner")
        for corner in CORNERS:
            for kind in PATH_FILES:
                slack, start, end = row[f"{kind}_path {corner}"]
                print(f"  {kind} {corner} {slack:8.1f}  {start} -> {end}")

    for name, paths in failing:
        print(f"\n{name}: worst setup paths at WC")
        for slack, start, end in paths:
            print(f"  {slack:8.1f}  {start} -> {end}")

    estimates = ("setup_slack_synth", "setup_slack_layout")
    misses = [row["block"] for row in rows if min(row[key] for key in TIMING_KEYS + estimates) < 0]
    misses += [row["block"] for row in builds if min(row[key] for key in TIMING_KEYS) < 0]
    crossings = [f"{row['block']} ({row[key]:.0f} at {key.split()[1]})" for row in rows + builds
                 for key in CROSSING_KEYS if row[key] > 0]
    if crossings:
        print(f"report: clock crossing faults in {', '.join(crossings)}, see timing_crossings_*.txt")
    if misses:
        print(f"report: negative slack in {', '.join(misses)}")
    if misses or crossings:
        return 1
    print("report: every block and build meets setup and hold, and bounds every clock crossing")
    return 0


if __name__ == "__main__":
    sys.exit(main())
