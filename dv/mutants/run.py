#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import prove  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import jobserver  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
KNOWN_PREFIX = "mutant:"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "seed", "simulator",
          "waiver"]
SIMULATORS = ("default", "verilator")
MAX_WAIVERS = 2
EQUIVALENT = "equivalent:"
STEPS = ("copy", "elaborate", "test", "proof")

# Files of dv/ that every test run reads besides its own file list
RUNNER_FILES = ["dv/run_tests.py", "dv/jobserver.py", "dv/known_failures.txt", "dv/checkers.f",
                "dv/verilator_libraries.vlt"]

# Allowance for a Verilator model build on top of the manifest's run time-out
VERILATOR_BUILD_SECONDS = 900


def read_table():
    comments = []
    body = []
    with TABLE.open() as handle:
        for line in handle:
            (comments if line.startswith("#") else body).append(line)
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        missing = [field for field in FIELDS if row.get(field) is None]
        if missing:
            raise SystemExit(f"error: row {row.get('id')} has no {', '.join(missing)}")
        if row["simulator"] not in SIMULATORS:
            raise SystemExit(f"error: row {row['id']} names simulator {row['simulator']!r}")
    return comments, rows


def write_table(comments, rows):
    with TABLE.open("w") as handle:
        handle.writelines(comments)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, escapechar="\\")
        writer.writeheader()
        writer.writerows(rows)


def read_known():
    """Return {row: reason} for the survivors listed in dv/known_failures.txt."""
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), start=1):
        stripped = line.strip()
        if not stripped.startswith(KNOWN_PREFIX):
            continue
        parts = stripped.split(None, 1)
        if len(parts) < 2:
            raise SystemExit(f"error: known_failures.txt:{number}: no reason given")
        known[parts[0][len(KNOWN_PREFIX):]] = parts[1]
    return known


class Source:
    """The committed rtl/ and dv/ trees, extracted once per run and shared by every row."""

    def __init__(self, folder):
        self.folder = folder
        self.lock = threading.RLock()
        self.tests = {}
        self.references = {}

    def extract(self):
        if self.folder.exists():
            shutil.rmtree(self.folder)
        self.folder.mkdir(parents=True)
        archive = subprocess.run(["git", "archive", "--format=tar", "HEAD", "rtl", "dv"],
                                 cwd=ROOT, capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(self.folder)], input=archive.stdout, check=True)

    def test(self, name):
        """Return the manifest, its fields and the files that a run of the test reads."""
        with self.lock:
            if name not in self.tests:
                self.tests[name] = self.read_test(name)
            return self.tests[name]

    def read_test(self, name):
        found = [path for path in (self.folder / "dv").rglob("*.test") if path.stem == name]
        if len(found) != 1:
            raise RuntimeError(f"{len(found)} manifests named {name}")
        manifest = found[0]
        fields = {}
        for line in manifest.read_text().splitlines():
            if ":" in line and not line.lstrip().startswith("#"):
                key, value = line.split(":", 1)
                fields[key.strip()] = value.strip()
        for key in ("top", "files", "seeds"):
            if not fields.get(key):
                raise RuntimeError(f"{manifest.name} has no {key}")
        sources, defines = self.file_list(fields["files"])
        needed = {path for path in RUNNER_FILES if (self.folder / path).is_file()}
        needed.add(str(manifest.relative_to(self.folder)))

        # Copy whole folders of dv/ that the test reads, so that a Verilator library
        # build finds its own files, but only the named files of the shared cases
        for path in sources:
            if path.startswith("dv/tests/"):
                needed.add(path)
            elif path.startswith("dv/") and path.count("/") > 1:
                folder = self.folder / path.rsplit("/", 1)[0]
                needed |= {str(item.relative_to(self.folder)) for item in folder.rglob("*")
                           if item.is_file() and item.suffix != ".test"}
        for word in shlex.split(fields.get("args", "")):
            match = re.match(r"^\+[^=]+=(.+)$", word)
            if match and (self.folder / match.group(1)).is_file():
                needed.add(match.group(1))
        needed |= {str(path.relative_to(self.folder)) for path in (self.folder / "rtl").rglob("*")
                   if path.is_file()}
        fields["seeds"] = fields["seeds"].split()
        fields["build"] = fields.get("build") or "large"
        fields["timeout"] = int(fields.get("timeout") or 300)
        return {"name": name, "manifest": manifest, "fields": fields, "needed": sorted(needed),
                "sources": sources, "defines": defines}

    def file_list(self, relative, seen=None):
        """Return the sources and defines of a .f list, with the lists it includes."""
        seen = set() if seen is None else seen
        if relative in seen:
            raise RuntimeError(f"file list {relative} includes itself")
        seen.add(relative)
        path = self.folder / relative
        if not path.is_file():
            raise RuntimeError(f"missing file list {relative}")
        sources = [relative]
        defines = []
        for raw in path.read_text().splitlines():
            words = shlex.split(raw.split("//", 1)[0])
            index = 0
            while index < len(words):
                word = words[index]
                if word in ("-f", "-F") and index + 1 < len(words):
                    more, more_defines = self.file_list(words[index + 1], seen)
                    sources += more
                    defines += more_defines
                    index += 1
                elif word.startswith("+define+"):
                    defines += [item for item in word[len("+define+"):].split("+") if item]
                elif word.startswith("+incdir+"):
                    for folder in word[len("+incdir+"):].split("+"):
                        if folder:
                            sources += [str(item.relative_to(self.folder))
                                        for item in (self.folder / folder).rglob("*")
                                        if item.is_file()]
                elif not word.startswith(("+", "-")):
                    sources.append(word)
                index += 1
        seen.discard(relative)
        return sources, defines

    def reference(self, name, mode):
        """Elaborate the unmutated copy of a test once, to tell a refused file from a fault."""
        with self.lock:
            key = (name, mode)
            if key not in self.references:
                self.references[key] = elaborate(self.folder, self.test(name), mode)[0]
            return self.references[key]


def prepare(row, source, seeds):
    """Copy the files of the catching test, apply the fault and keep the chosen seeds."""
    copy = BUILD / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    test = source.test(row["test"])
    for relative in test["needed"]:
        target = copy / relative
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copyfile(source.folder / relative, target)

    # Follow a line that moved when its old text stands once in the file, else refuse it
    target = copy / row["file"]
    if not target.is_file():
        return None, f"{row['file']} does not exist"
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        elsewhere = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(elsewhere) != 1:
            where = f" (found on line {', '.join(map(str, elsewhere))})" if elsewhere else ""
            return None, f"old text not on line {number}{where}"
        print(f"{row['id']}: old text moved from line {number} to {elsewhere[0]}", flush=True)
        number = elsewhere[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    if row["file"] not in test["sources"]:
        return None, f"{row['file']} is not in the file list of {row['test']}"

    # Keep the catching test alone, on the chosen seeds
    manifest = copy / test["manifest"].relative_to(source.folder)
    text = re.sub(r"(?m)^seeds:.*$", "seeds: " + " ".join(seeds), manifest.read_text())
    manifest.write_text(text)
    return copy, test


def assertion_labels(copy):
    labels = set()
    for path in list((copy / "rtl").rglob("*.sv")) + list((copy / "dv").rglob("*.sv")):
        labels.update(re.findall(r"(\w+)\s*:\s*assert\s+property", path.read_text()))
    return labels


def elaborate(folder, test, mode):
    """Elaborate a test's files with slang and return (error or None, processor seconds).

    The testbench files are read as the simulators read them, with one time unit for
    every file and names used before their declaration. In "rtl" mode only the files
    under rtl/ are read, and slang elaborates every module that nothing instantiates.
    """
    fields = test["fields"]
    command = ["slang", "--quiet", "--timescale", "1ns/1ps", "--allow-use-before-declare"]
    command += [f"-D{define}" for define in test["defines"]]
    if fields["build"] == "small" and "FZ_SMALL" not in test["defines"]:
        command.append("-DFZ_SMALL")
    if mode == "testbench":
        command += ["-f", fields["files"], "--top", fields["top"]]
    else:
        command += [path for path in test["sources"]
                    if path.startswith("rtl/") and path.endswith((".sv", ".v"))]
    log = folder / f"slang_{test['name']}_{mode}.log"
    before = prove.processor_time()
    code, output = prove.run_tool(command, folder, log, 600)
    seconds = prove.processor_time() - before
    if code is None:
        return "slang timed out", seconds
    if code != 0:
        message = next((line for line in output.splitlines() if "error" in line), "slang failed")
        return message.replace(str(folder) + "/", ""), seconds
    return None, seconds


def check_build(row, copy, test, source):
    """Return (error or None, processor seconds) of the mutated copy's elaboration.

    Where slang refuses the unmutated testbench too, the check falls back to the
    test's RTL files, and a copy whose RTL files slang refuses unmutated fails.
    """
    spent = 0.0
    for mode in ("testbench", "rtl"):
        problem, seconds = elaborate(copy, test, mode)
        spent += seconds
        if problem is None:
            return None, spent
        before = prove.processor_time()
        reference = source.reference(row["test"], mode)
        spent += prove.processor_time() - before
        if reference is None:
            return problem, spent
        print(f"{row['id']}: slang refuses the unmutated {mode} files of {row['test']} "
              f"({reference})", flush=True)
    raise RuntimeError(f"slang refuses the unmutated files of {row['test']}")


def judge(row, copy, seeds):
    """Read the run logs: (status, detail, killing seeds)."""
    labels = assertion_labels(copy)
    killed = {}
    for seed in seeds:
        sim_log = copy / "build" / "tests" / f"{row['test']}_{seed}" / "sim.log"
        if not sim_log.exists():
            continue
        lines = sim_log.read_text(errors="replace").splitlines()
        verdict = next((line for line in lines if line.startswith("RESULT: FAIL")), None)
        if verdict:
            killed[seed] = verdict
            continue

        # A failed assertion of the sources counts as a kill too
        named = [label for line in lines for label in re.findall(r"\.(\w+)\b", line)
                 if label in labels]
        if named:
            killed[seed] = f"assertion {named[0]} failed"
    return killed


def run_test(row, copy, test, seeds, simulator, budget):
    """Run the catching test in the copy and return (status, detail, killing seeds)."""
    log = copy / "runner.log"
    wall = test["fields"]["timeout"] * len(seeds) + 120
    if simulator == "verilator":
        wall += VERILATOR_BUILD_SECONDS
    wall = min(budget, wall)
    command = [sys.executable, "dv/run_tests.py", "-j", "1", "--no-model", "--exact",
               "--sim", simulator, "--out", str(copy / "build" / "tests"), row["test"]]

    # Build a Verilator model on one core where no job server shares the cores, as the
    # rows already run side by side
    if simulator == "verilator":
        command[4:4] = ["--build-jobs", "1"]
    code, text = prove.run_tool(command, copy, log, wall)
    if code is None:
        return "timeout", f"no result within {wall} s", {}
    totals = re.search(r"^(\d+) passed, (\d+) failed$", text, re.MULTILINE)
    if not totals:
        return "unclassified", "the test runner gave no totals", {}
    passed, failed = int(totals.group(1)), int(totals.group(2))
    if failed == 0 and passed > 0 and code == 0:
        return "survived", f"{passed} run{'s' if passed > 1 else ''} passed", {}
    if re.search(r"^FAIL\s+\S+: timed out after", text, re.MULTILINE):
        return "timeout", "a run hit its wall-clock limit", {}

    # A kill needs a failed check, a failed assertion or the cycle watchdog in a run log
    killed = judge(row, copy, seeds)
    if killed:
        first = next(seed for seed in seeds if seed in killed)
        return "killed", killed[first], killed
    return "unclassified", "the test failed without a check, assertion or watchdog report", {}


def provable(row):
    return row["waiver"].startswith(EQUIVALENT) or row["id"] in prove.RESET_LEVELS


def classify(row, source, options):
    """Classify one row and return its result with the processor time of each step.

    A provable row is proved first, and its test runs only when the proof does not
    pass, because an equivalent fault cannot fail a test.
    """
    start = time.monotonic()
    times = dict.fromkeys(STEPS, 0.0)
    result = {"status": None, "detail": "", "proof": None, "killed": {}, "times": times}

    def finish(status, detail):
        result.update(status=status, detail=detail, seconds=time.monotonic() - start)
        return result

    # Prove an equivalent row
    if provable(row):
        before = prove.processor_time()
        try:
            result["proof"] = prove.prove_row(row)
        except (OSError, RuntimeError, subprocess.SubprocessError) as error:
            result["proof"] = (False, f"the proof did not run: {error}")
        times["proof"] = prove.processor_time() - before
        if result["proof"][0]:
            return finish("proved", result["proof"][1])

    # Copy the catching test's files and apply the fault
    try:
        manifest = source.test(row["test"])
    except (OSError, RuntimeError) as error:
        return finish("unclassified", str(error))
    seeds = seed_choice(row, manifest, options)
    if isinstance(seeds, str):
        return finish("unclassified", seeds)
    began = time.thread_time()
    try:
        copy, test = prepare(row, source, seeds)
    except (OSError, RuntimeError) as error:
        return finish("unclassified", str(error))
    finally:
        times["copy"] = time.thread_time() - began
    if copy is None:
        return finish("line gone", test)

    # Check that the mutated files build, so a build error is never read as a kill
    try:
        problem, times["elaborate"] = check_build(row, copy, test, source)
    except (OSError, RuntimeError) as error:
        return finish("unclassified", str(error))
    if problem:
        return finish("no build", problem)

    # Run the catching test through the test runner of the copy
    simulator = options.simulator or row["simulator"]
    before = prove.processor_time()
    status, detail, killed = run_test(row, copy, test, seeds, simulator, options.budget)
    times["test"] = prove.processor_time() - before
    result["killed"] = killed
    result["seeds"] = seeds
    return finish(status, detail)


def seed_choice(row, test, options):
    """Return the seeds to run, or the reason why none can be run."""
    seeds = test["fields"]["seeds"]
    if options.seeds == "all":
        return seeds
    if options.seeds:
        return seeds[:int(options.seeds)]
    if row["seed"] not in seeds:
        return f"seed {row['seed']} is not a seed of {row['test']} ({' '.join(seeds)})"
    return [row["seed"]]


def report_line(row, result):
    times = result["times"]
    spent = " ".join(f"{step} {times[step]:.1f}" for step in STEPS if times[step])
    seeds = ",".join(result.get("seeds", [])) or "-"
    return (f"{row['id']:4} {result['status']:12} {row['unit']:12} {row['kind']:8} "
            f"{row['test'] + ':' + seeds:26} {result['detail']} "
            f"({result['seconds']:.0f} s, processor {sum(times.values()):.1f} s: {spent})")


def expected_seconds(row, source, options):
    """Rough length of a row: its test's time-out, and a model build under Verilator."""
    try:
        seconds = source.test(row["test"])["fields"]["timeout"]
    except (OSError, RuntimeError, ValueError):
        return 0
    if (options.simulator or row["simulator"]) == "verilator":
        seconds += VERILATOR_BUILD_SECONDS
    return seconds


def report(row, result, results, options):
    results[row["id"]] = result
    print(report_line(row, result), flush=True)
    if result["proof"] is not None and result["status"] != "proved":
        print(f"{row['id']:4} not proved: {result['proof'][1]}", flush=True)
    if len(result["killed"]) > 1 or options.seeds:
        listed = ", ".join(result["killed"]) or "none"
        print(f"{row['id']:4} killing seeds: {listed}", flush=True)


def main():
    global BUILD
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test")
    parser.add_argument("ids", nargs="*", help="run only these rows (default: all)")
    parser.add_argument("--seeds", help="run the first N seeds of each test, or 'all', instead "
                        "of the row's seed")
    parser.add_argument("--simulator", choices=SIMULATORS,
                        help="run every row on this simulator instead of the row's own")
    parser.add_argument("--record-seeds", action="store_true",
                        help="write the first killing seed of each killed row into the table")
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--budget", type=int, default=1200, help="wall-clock seconds per mutant")
    parser.add_argument("--prune", action="store_true",
                        help="remove rows that do not build or whose line is gone")
    parser.add_argument("--out", default=str(BUILD),
                        help="folder of the mutated copies (default build/mutants)")
    options = parser.parse_args()
    if options.seeds and options.seeds != "all" and not options.seeds.isdigit():
        parser.error("--seeds takes a number or 'all'")
    BUILD = Path(options.out).resolve()
    prove.BUILD = BUILD / "proofs"

    if not os.environ.get("FZ_SIM_CMD", "").strip():
        print("error: FZ_SIM_CMD is not set; run through make mutants")
        print("0 passed, 1 failed")
        return 1
    comments, rows = read_table()
    known = read_known()
    selected = [row for row in rows if not options.ids or row["id"] in options.ids]
    unknown = set(options.ids) - {row["id"] for row in rows}
    if unknown or not selected:
        print(f"error: no such rows: {', '.join(sorted(unknown)) or 'none selected'}")
        print("0 passed, 1 failed")
        return 1
    tools = {"slang"} | {"verilator" for row in selected
                         if (options.simulator or row["simulator"]) == "verilator"}
    for tool in sorted(tools):
        if shutil.which(tool) is None:
            print(f"error: {tool} is not on PATH")
            print("0 passed, 1 failed")
            return 1
    waivers = [row for row in rows if row["waiver"] and not row["waiver"].startswith(EQUIVALENT)]
    revision = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                              capture_output=True, text=True).stdout.strip() or "unknown"
    seeds = {None: "the row's seed", "all": "every seed"}.get(
        options.seeds, f"the first {options.seeds} seeds")
    print(f"{len(selected)} mutants at commit {revision}, {seeds}, {options.jobs} jobs",
          flush=True)

    # Extract the sources once for every row
    BUILD.mkdir(parents=True, exist_ok=True)
    source = Source(BUILD / "source")
    began = time.process_time()
    source.extract()
    prove.prepare_proofs(source.folder / "rtl")
    shared = time.process_time() - began

    # Start the longest rows first and each row when a slot is free
    slots = jobserver.JobSlots(options.jobs)
    print(f"slots: {slots.describe()}", flush=True)
    waiting = sorted(selected, key=lambda row: expected_seconds(row, source, options), reverse=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots.limit) as pool:
        futures = {}
        while waiting or futures:
            while waiting and slots.take():
                row = waiting.pop(0)
                futures[pool.submit(classify, row, source, options)] = row
            timeout = 0.5 if waiting and slots.shared else None
            done, _ = concurrent.futures.wait(futures, timeout=timeout,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                slots.give()
                row = futures.pop(future)
                report(row, future.result(), results, options)

    # Count kills, accepted survivors and failures
    passed = 0
    failed = 0
    accepted = []
    known_survivors = []
    known_killed = []
    for row in selected:
        result = results[row["id"]]
        status = result["status"]
        if status == "killed":
            passed += 1
            if row["id"] in known:
                known_killed.append(f"{row['id']} ({known[row['id']]})")
        elif status == "proved":
            accepted.append(f"{row['id']} (equivalent)")
            if row["id"] in known:
                known_killed.append(f"{row['id']} ({known[row['id']]})")
        elif status == "survived" and row["waiver"] and not provable(row):
            accepted.append(f"{row['id']} (waived: {row['waiver']})")
        elif status == "survived" and row["id"] in known:
            known_survivors.append(row["id"])
            print(f"KNOWN {row['id']}: survived (listed: {known[row['id']]})", flush=True)
        else:
            failed += 1
    if len(waivers) > MAX_WAIVERS:
        print(f"error: {len(waivers)} rows are waived, at most {MAX_WAIVERS} may be")
        failed += 1
    for row in selected:
        if results[row["id"]]["status"] in ("killed", "proved"):
            continue
        print(f"not killed: {row['id']} {results[row['id']]['status']}: "
              f"{row['file']}:{row['line']}: {row['new']}")
    if accepted:
        print(f"{len(accepted)} survivors waived or proved equivalent: " + ", ".join(accepted))
    for entry in known_killed:
        print(f"listed as a known survivor but killed or proved: {entry}")
    print(f"{len(known_survivors)} known survivors"
          + (": " + ", ".join(known_survivors) if known_survivors else ""))

    # Sum the processor time of every step
    totals = {step: sum(result["times"][step] for result in results.values()) for step in STEPS}
    print(f"processor time: shared {shared:.1f} s, "
          + ", ".join(f"{step} {seconds:.1f} s" for step, seconds in totals.items())
          + f", total {shared + sum(totals.values()):.1f} s")

    # Record the first killing seed of each killed row
    changed = False
    if options.record_seeds:
        for row in selected:
            result = results[row["id"]]
            if result["status"] == "killed":
                first = next(iter(result["killed"]))
                if row["seed"] != first:
                    print(f"{row['id']}: seed {row['seed']} -> {first}")
                    row["seed"] = first
                    changed = True

    # Remove rows that do not build or whose line is gone, with the reason
    if options.prune:
        gone = [row for row in selected if results[row["id"]]["status"] in ("no build", "line gone")]
        for row in gone:
            comments.append(f"# Removed {row['id']} ({row['file']}:{row['line']}) at commit "
                            f"{revision}: {results[row['id']]['status']}, "
                            f"{results[row['id']]['detail']}\n")
        if gone:
            rows = [row for row in rows if row not in gone]
            changed = True
            print(f"removed {len(gone)} rows from the table")
    if changed:
        write_table(comments, rows)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
