#!/usr/bin/env python3
"""Measure line, branch and cover point coverage from the runs of make test."""

import argparse
import json
import re
import resource
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

OUT = ROOT / "build" / "coverage"
RESULTS = ROOT / "build" / "tests" / run_tests.RESULTS
RTL = ROOT / "rtl"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
COVER_POINTS = ROOT / "dv" / "coverage" / "cover_points.txt"
COVER_LIST = ROOT / "dv" / "coverage" / "cover.f"
PARTS = run_tests.PARTS
DEFAULT_PARTS = "units mesh top_small"
TARGET = 90.0
TOOLS = ("verilator_coverage", "lcov")
CYCLES_LABEL = "coverage_cycles"
COUNT_BOUND = 8192

SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\)")
LCOV_LINES = re.compile(r"^\s*lines\.+:\s*([\d.]+)% \((\d+) of (\d+) lines?\)")


def set_output_folder(path):
    global OUT
    OUT = path


class Checks:
    def __init__(self):
        self.results = []

    def record(self, passed, name, detail=""):
        self.results.append((passed, name))
        state = "PASS " if passed else "FAIL "
        print(f"{state} {name}" + (f": {detail}" if detail else ""), flush=True)

    def close(self):
        passed = sum(1 for ok, _ in self.results if ok)
        failed = len(self.results) - passed
        print(f"{passed} passed, {failed} failed", flush=True)
        return 0 if failed == 0 and passed > 0 else 1


def select_manifests():
    """Return {part: {test name: manifest}} for every manifest."""
    parts = {part: {} for part in PARTS}
    for path in sorted((ROOT / "dv").rglob("*.test")):
        manifest = run_tests.parse_manifest(path)
        parts[run_tests.part_of(path.stem, manifest)][path.stem] = manifest
    return parts


def read_results(path, checks):
    """Load the runs that make test recorded, or fail when it has not run whole."""
    if not path.is_file():
        checks.record(False, "test_results", f"no {path.relative_to(ROOT)}; run make test first")
        return None
    results = json.loads(path.read_text())
    if results.get("patterns"):
        checks.record(False, "test_results",
                      "make test ran only the tests named " + " ".join(results["patterns"]))
        return None
    return results


def check_runs(parts, manifests, results, checks):
    """Judge each part by its runs in make test and return the coverage data to merge."""
    recorded = {(run["name"], run["seed"]): run for run in results["runs"]}
    covered = set(results.get("coverage_parts", [])) if results.get("coverage") else set()
    files = []
    for part in parts:
        counts = {"pass": 0, "known": 0, "fail": 0, "missing": 0, "default": 0, "no data": 0}
        for name, manifest in manifests[part].items():
            for seed in manifest["seeds"]:
                run = recorded.get((name, seed))
                if run is None:
                    counts["missing"] += 1
                    print(f"      {name}:{seed} has no result", flush=True)
                    continue
                if run["status"] != "pass":
                    counts["known" if run["known"] else "fail"] += 1
                    continue
                counts["pass"] += 1
                if run["simulator"] != "verilator":
                    counts["default"] += 1
                    continue
                data = Path(run["directory"]) / "coverage.dat"
                if run["coverage"] and data.is_file():
                    files.append((f"{name}:{seed}", data))
                else:
                    counts["no data"] += 1
                    print(f"      {name}:{seed} passed without coverage data", flush=True)
        expected = sum(len(manifest["seeds"]) for manifest in manifests[part].values())
        detail = (f"{counts['pass']} passed, {counts['fail']} failed, {counts['known']} known "
                  f"failures of {expected} runs")
        if counts["default"]:
            detail += f", {counts['default']} in the default simulator without coverage"
        if part not in covered:
            detail += ", make test built no coverage models for this part"
        if counts["missing"]:
            detail += f", {counts['missing']} runs missing"
        if counts["no data"]:
            detail += f", {counts['no data']} passing runs wrote no coverage data"
        ok = (part in covered and counts["fail"] == 0 and counts["missing"] == 0
              and counts["no data"] == 0 and expected > 0)
        checks.record(ok, f"runs_{part}", detail)
    return files


def split_key(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def join_key(fields):
    return "".join(f"\x01{name}\x02{value}" for name, value in fields.items())


def read_points(data):
    """Yield (fields, count) for every point of one coverage file."""
    for line in data.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if match:
            yield split_key(match.group(1)), int(match.group(2))


def merged_key(fields):
    """Key of a point in the merged data: RTL points under their module's name, so that
    every instance of a module in every testbench adds to one point, and user points
    as they are. Other points are dropped."""
    kind = fields.get("t", "")
    if kind == "user":
        return join_key(fields)
    if kind not in ("line", "branch") or not fields.get("f", "").startswith(str(RTL) + "/"):
        return None
    collapsed = dict(fields)
    prefix, _, module = collapsed.get("page", "").partition("/")
    module = module.split("__", 1)[0]
    collapsed["page"] = f"{prefix}/{module}"
    collapsed["h"] = module
    return join_key(collapsed)


def measured(fields):
    """Whether a point counts against the run's cycles: RTL lines and branches, and
    the cover points of this folder."""
    path = fields.get("f", "")
    if fields.get("t") == "user":
        return path.startswith(str(COVER_LIST.parent) + "/") and fields.get("o") != CYCLES_LABEL
    return fields.get("t") in ("line", "branch") and path.startswith(str(RTL) + "/")


def check_counts(parts_of_files, checks):
    """Hold every point of each run against the run's clock cycles, and merge the runs.

    The cycles of a run are the rising edges of its testbench's core clock, counted
    by the bound fz_coverage_cycles (the larger count where a testbench has two).
    Each instance's count of a point must stay within COUNT_BOUND times the cycles.
    """
    merged = {}
    worst = {}
    for part, files in parts_of_files.items():
        failures = []
        highest = (0.0, "")
        for label, data in files:
            points = list(read_points(data))
            cycles = max((count for fields, count in points
                          if fields.get("t") == "user" and fields.get("o") == CYCLES_LABEL),
                         default=0)
            if cycles == 0:
                failures.append(f"{label} counted no clock cycles")
            for fields, count in points:
                key = merged_key(fields)
                if key:
                    merged[key] = merged.get(key, 0) + count
                if not measured(fields) or cycles == 0:
                    continue
                ratio = count / cycles
                if ratio > highest[0]:
                    where = Path(fields.get("f", "?")).name
                    highest = (ratio, f"{label} {where}:{fields.get('l')} {fields.get('t')} "
                                      f"{count} in {cycles} cycles")
                if count > COUNT_BOUND * cycles:
                    failures.append(f"{label} {Path(fields.get('f', '?')).name}:{fields.get('l')} "
                                    f"{fields.get('h', '')} counted {count} in {cycles} cycles")
        detail = f"{len(files)} runs, highest {highest[0]:.2f} counts a cycle"
        if highest[1]:
            detail += f" ({highest[1]})"
        detail += f", bound {COUNT_BOUND}"
        if failures:
            detail += f"; {len(failures)} over it: " + "; ".join(failures[:5])
        checks.record(not failures and bool(files), f"counts_{part}", detail)
        worst[part] = highest
    return merged


def tool(command, log):
    """Run one coverage tool, append its output to the log and return the output."""
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL)
    with open(log, "a") as out:
        out.write("$ " + shlex.join(command) + "\n" + result.stdout + result.stderr + "\n")
    if result.returncode != 0:
        raise RuntimeError(f"{command[0]} exited {result.returncode}, see {log.relative_to(ROOT)}")
    return result.stdout + result.stderr


def read_exclusions():
    """Return {(file, line): reason} from the exclusion file, resolved in the current RTL."""
    entries = []
    current = {}
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        line = raw.rstrip()
        if line.startswith("#"):
            continue
        if not line.strip():
            if current:
                entries.append(current)
                current = {}
            continue
        key, _, value = line.partition(":")
        if key not in ("file", "after", "match", "reason"):
            raise ValueError(f"exclusions.txt:{number}: unknown key {key!r}")
        current[key] = value.strip()
        current.setdefault("number", number)
    if current:
        entries.append(current)

    excluded = {}
    for entry in entries:
        where = f"exclusions.txt:{entry['number']}"
        if not {"file", "match", "reason"} <= set(entry) or not entry["reason"]:
            raise ValueError(f"{where}: needs file, match and reason")

        # A match of * leaves out every file that the pattern names
        if entry["match"] == "*":
            sources = sorted(ROOT.glob(entry["file"]))
            if not sources:
                raise ValueError(f"{where}: no file matches {entry['file']}")
            for source in sources:
                excluded[(str(source), None)] = entry["reason"]
            continue

        source = ROOT / entry["file"]
        if not source.is_file():
            raise ValueError(f"{where}: no file {entry['file']}")
        text = [line.strip() for line in source.read_text().splitlines()]
        start = 0

        # Start the search below the one line that the optional after key names
        if "after" in entry:
            anchors = [index for index, line in enumerate(text) if line == entry["after"]]
            if len(anchors) != 1:
                raise ValueError(f"{where}: {entry['after']!r} matches {len(anchors)} lines of "
                                 f"{entry['file']}, not one")
            start = anchors[0] + 1
            following = [index for index in range(start, len(text)) if text[index] == entry["match"]]
            lines = following[:1]
        else:
            lines = [index for index, line in enumerate(text) if line == entry["match"]]
        if len(lines) != 1:
            raise ValueError(f"{where}: {entry['match']!r} matches {len(lines)} lines of "
                             f"{entry['file']}, not one")
        excluded[(str(source), lines[0] + 1)] = entry["reason"]
    return excluded


def split_points(merged, rtl_data, user_data, excluded):
    """Write the RTL points merged over instances and the cover points of the checkers.

    Each RTL point keeps its file, line, column, type and arm. Its hierarchy is
    replaced by the module name and the parameter suffix is taken off its page,
    so that the coverage tool merges every instance of a module into one point.
    """
    rtl_lines = []
    user_lines = []
    used = set()
    for line in merged.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = split_key(match.group(1))
        kind = fields.get("t", "")
        if kind == "user":
            user_lines.append(line)
            continue
        path = fields.get("f", "")
        if kind not in ("line", "branch") or not path.startswith(str(RTL) + "/"):
            continue
        if (path, None) in excluded:
            used.add((path, None))
            continue
        where = (path, int(fields.get("l", "0")))
        if where in excluded:
            used.add(where)
            continue
        page = fields.get("page", "")
        prefix, _, module = page.partition("/")
        module = module.split("__", 1)[0]
        fields["page"] = f"{prefix}/{module}"
        fields["h"] = module
        rtl_lines.append(f"C '{join_key(fields)}' {match.group(2)}")
    header = "# SystemC::Coverage-3\n"
    rtl_data.write_text(header + "\n".join(rtl_lines) + "\n")
    user_data.write_text(header + "\n".join(user_lines) + "\n")
    return used


def read_cover_points():
    """Return [(group, [labels])] from the cover point list."""
    groups = []
    for number, raw in enumerate(COVER_POINTS.read_text().splitlines(), start=1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 2:
            raise ValueError(f"cover_points.txt:{number}: a group needs at least one label")
        groups.append((words[0], words[1:]))
    return groups


def check_cover_points(user_data, checks, report):
    hits = {}
    for line in user_data.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if match:
            label = split_key(match.group(1)).get("o", "")
            hits[label] = hits.get(label, 0) + int(match.group(2))
    report.append("")
    report.append("cover point                                    hits")
    for group, labels in read_cover_points():
        missing = []
        for label in labels:
            count = hits.get(label)
            report.append(f"{group + '.' + label:46} {'not built' if count is None else count}")
            if not count:
                missing.append(label + (" (not built)" if count is None else ""))
        detail = f"{len(labels) - len(missing)} of {len(labels)} hit"
        if missing:
            detail += ", missed " + ", ".join(missing)
        checks.record(not missing, f"cover_{group}", detail)


def measure(points, checks, options):
    log = OUT / "tools.log"
    log.unlink(missing_ok=True)
    merged = OUT / "merged.dat"
    rtl_data = OUT / "rtl_points.dat"
    rtl_merged = OUT / "rtl.dat"
    user_data = OUT / "cover_points.dat"
    info = OUT / "rtl.info"
    report = []

    # Write the merged runs
    merged.write_text("# SystemC::Coverage-3\n"
                      + "".join(f"C '{key}' {count}\n" for key, count in sorted(points.items())))

    # Keep the RTL points and merge instances
    try:
        excluded = read_exclusions()
    except (OSError, ValueError) as error:
        checks.record(False, "exclusions", str(error))
        excluded = {}
    else:
        lines = sum(1 for _, number in excluded if number is not None)
        files = len(excluded) - lines
        checks.record(True, "exclusions", f"{lines} lines and {files} files excluded, each with its reason")
    used = split_points(merged, rtl_data, user_data, excluded)
    for (path, number) in sorted(set(excluded) - used, key=str):
        if number is not None:
            print(f"note  exclusion of {Path(path).relative_to(ROOT)}:{number} held no point",
                  flush=True)
    tool(["verilator_coverage", "--write", str(rtl_merged), str(rtl_data)], log)
    tool(["verilator_coverage", "--write-info", str(info), str(rtl_merged)], log)

    # Lines from lcov, branches from the coverage tool's summary
    summary = tool(["lcov", "--summary", str(info)], log)
    lines = [LCOV_LINES.match(text) for text in summary.splitlines()]
    lines = [match for match in lines if match]
    figures = tool(["verilator_coverage", "--report", "summary", str(rtl_merged)], log)
    branches = [SUMMARY.match(text) for text in figures.splitlines()]
    branches = [match for match in branches if match and match.group(1) == "branch"]
    if not lines:
        checks.record(False, "line_coverage", "no line figure in the lcov summary")
    else:
        percent, hit, total = lines[0].groups()
        checks.record(float(percent) >= TARGET, "line_coverage",
                      f"{percent}% ({hit} of {total} lines), target {TARGET:.0f}%")
    if not branches:
        checks.record(False, "branch_coverage", "no branch figure in the coverage summary")
    else:
        _, percent, hit, total = branches[0].groups()
        checks.record(float(percent) >= TARGET, "branch_coverage",
                      f"{percent}% ({hit} of {total} branch arms), target {TARGET:.0f}%")

    # Figures per file
    listing = tool(["lcov", "--list", str(info)], log)
    hierarchy = tool(["verilator_coverage", "--report", "hier", str(rtl_merged)], log)
    report.append("file                                   lines                branches")
    per_branch = {}
    module = None
    for text in hierarchy.splitlines():
        if text.startswith("  ") and not text.startswith("    "):
            module = text.strip()
        match = SUMMARY.match(text)
        if match and module and match.group(1) == "branch":
            per_branch[module] = f"{match.group(2)}% ({match.group(3)}/{match.group(4)})"
    for text in listing.splitlines():
        match = re.match(r"^(\S+\.s?v)\s*\|\s*([\d.]+%)\s+(\d+)\|", text)
        if match:
            name = Path(match.group(1)).stem
            report.append(f"{match.group(1):38} {match.group(2):>6} of {match.group(3):>5}    "
                          f"{per_branch.get(name, 'none')}")

    # Name the RTL files that hold no point
    measured = {text[3:].strip() for text in info.read_text().splitlines() if text.startswith("SF:")}
    silent = [path.relative_to(ROOT).as_posix() for path in sorted(RTL.rglob("*.sv"))
              if str(path) not in measured and (str(path), None) not in excluded]
    report.append("")
    report.append("files without a point (no procedural code, or in no model): "
                  + (", ".join(silent) if silent else "none"))

    # List every point that no run reached
    missed = []
    for text in rtl_merged.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if match and match.group(2) == "0":
            fields = split_key(match.group(1))
            source = Path(fields.get("f", "?"))
            where = source.relative_to(ROOT).as_posix() if source.is_absolute() else str(source)
            missed.append((where, int(fields.get("l", "0")), fields.get("t", ""), fields.get("o", "")))
    missed.sort()
    (OUT / "missed.txt").write_text("".join(f"{where}:{line} {kind} {comment}\n"
                                            for where, line, kind, comment in missed))
    report.append("")
    report.append(f"points never reached: {len(missed)}, listed in "
                  f"{(OUT / 'missed.txt').relative_to(ROOT)}")

    # Cover points and annotated sources
    try:
        check_cover_points(user_data, checks, report)
    except (OSError, ValueError) as error:
        checks.record(False, "cover_points", str(error))
    annotate = OUT / "annotate"
    shutil.rmtree(annotate, ignore_errors=True)
    tool(["verilator_coverage", "--annotate-all", "--annotate-min", "1", "--annotate",
          str(annotate), str(rtl_merged)], log)
    (OUT / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report), flush=True)
    print(f"report: {(OUT / 'report.txt').relative_to(ROOT)}, "
          f"annotated sources: {annotate.relative_to(ROOT)}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--parts", default=DEFAULT_PARTS,
                        help=f"parts to measure, of {', '.join(PARTS)} (default {DEFAULT_PARTS})")
    parser.add_argument("--results", default=str(RESULTS),
                        help="results of make test (default build/tests/results.json)")
    parser.add_argument("--out", default=str(OUT), help="output folder (default build/coverage)")
    options = parser.parse_args()
    set_output_folder(Path(options.out).resolve())
    start = time.monotonic()
    checks = Checks()

    parts = options.parts.split()
    unknown = [part for part in parts if part not in PARTS]
    if unknown or not parts:
        print(f"error: unknown parts {unknown}, choose from {', '.join(PARTS)}")
        print("0 passed, 1 failed")
        return 1
    missing = [name for name in TOOLS if shutil.which(name) is None]
    for name in missing:
        checks.record(False, f"tool_{name}", "not on PATH (lcov is the Debian package lcov)")
    if missing:
        return checks.close()

    OUT.mkdir(parents=True, exist_ok=True)
    results = read_results(Path(options.results).resolve(), checks)
    if results is None:
        return checks.close()
    manifests = select_manifests()
    files = {}
    for part in parts:
        print(f"part {part}: {len(manifests[part])} manifests", flush=True)
        files[part] = check_runs([part], manifests, results, checks)

    # Check the counts of each run and merge them
    points = check_counts(files, checks)
    if not points:
        checks.record(False, "coverage_data", "no run wrote coverage")
    else:
        try:
            measure(points, checks, options)
        except RuntimeError as error:
            checks.record(False, "measure", str(error))

    used = sum(run_tests.processor_seconds(resource.getrusage(who))
               for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN))
    print(f"time: coverage step wall {time.monotonic() - start:.0f} s, processor {used:.0f} s")
    return checks.close()


if __name__ == "__main__":
    sys.exit(main())
