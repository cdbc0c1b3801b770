#!/usr/bin/env python3
"""Run the simulation tests declared by dv/**/*.test manifests.

A manifest holds "key: value" lines:

  top:           testbench module
  files:         file list (.f), relative to the repository root
  seeds:         space-separated seeds, one run each
  args:          plusargs for every run, with {seed} replaced by the seed (optional)
  build:         small or large (small adds +define+FZ_SMALL)
  timeout:       seconds per run
  verilator:     yes or no (whether the test also runs under Verilator)
  random_state:  modules started from random two-state values (optional)
  simulator:     any, four-state for a test that needs X and Z, or default for a
                 test that runs faster in the default simulator (optional)
  prepare:       make target that writes the test's inputs (optional)

Each seed runs in build/tests/<name>_<seed>/. A run passes only when the
simulator exits with 0 and its log has a line starting with "RESULT: PASS".
The simulator command comes from FZ_SIM_CMD (set by the Makefile), or
Verilator is used with --sim verilator. With --sim auto, the tests that name a
simulator run in the FZ_SIM_CMD simulator and every other test under Verilator. Tests
listed in dv/known_failures.txt are reported as known failures and do not fail
the run.

With --coverage, the Verilator models of the parts named by --coverage-parts
are built with line and user coverage in a folder of their own, and each of
their runs writes coverage.dat in its run folder. Every run is recorded in
results.json beside the run folders.
"""

import argparse
import concurrent.futures
import heapq
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import jobserver  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
MODEL_DIR = ROOT / "dv" / "model"

REQUIRED_KEYS = {"top", "files", "seeds"}
OPTIONAL_KEYS = {"args", "build", "timeout", "verilator", "random_state", "simulator", "prepare"}
DEFAULT_TIMEOUT = 300
LOG_TAIL_LINES = 15
RESULTS = "results.json"

# Coverage parts, and the slower coverage runs' share of the manifest timeouts
PARTS = ("units", "mesh", "top_small", "top_large")
COVERAGE_TIMEOUT_FACTOR = 3
COVERAGE_MAIN = ROOT / "dv" / "coverage" / "fz_coverage_main.cpp"

# Verilator model builds
VERILATOR_BUILD_JOBS = 4
VERILATOR_BUILD_TIMEOUT = 3600
VERILATOR_SPLIT = 20000
VERILATOR_SPLIT_CFUNCS = 2000
VERILATOR_MAKE_FLAGS = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]

# Compile the unit models without optimization. Their runs take seconds, and -O0
# took 40% less processor time to compile the governor's coverage model than -O1,
# while its run took 3.5 s instead of 0.9 s. The top-level runs take minutes.
VERILATOR_UNOPTIMIZED_MAKE_FLAGS = ["OPT_FAST=-O0", "OPT_GLOBAL=-O0"]
# The unit testbenches whose runs take longest are compiled with optimization too.
VERILATOR_OPTIMIZED_TOPS = {"fz_top_tb", "tb_port_bridge", "tb_node", "tb_mbist", "tb_ra"}

# Modules that a testbench links as Verilator libraries of their own. Each library
# is Verilated and compiled once and serves every instance, which keeps the large
# build's model within the machine's memory. "owns" names the module, its
# submodules and its bound checkers, which the testbench's own build leaves out,
# and "needs" the shared files the library is built with besides. "start" sets
# the library's --x-initial where the random start is not kept. The library
# build takes no testbench file, because Verilator refuses a library with --timing
# when any file it reads holds a delay.
VERILATOR_LIBRARIES = {
    "fz_node": {
        "needs": ["rtl/fz_common.f", "dv/checkers.f"],
        "owns": ["rtl/fz_node.f", "dv/node/fz_node_checker.f"],
        "start": "fast",
    },
    "fz_tile_core": {
        "needs": ["rtl/fz_pkg.sv", "dv/tile/fz_tile_pkg.sv"],
        "owns": ["dv/tile/fz_tile_prefix_cell.sv", "dv/tile/fz_tile_mux2.sv",
                 "dv/tile/fz_tile_compressor42.sv", "dv/tile/fz_tile_compressor42_row.sv",
                 "dv/tile/fz_tile_booth_encoder.sv", "dv/tile/fz_tile_booth_select.sv",
                 "dv/tile/fz_tile_hc_adder.sv", "dv/tile/fz_tile_barrel_shifter.sv",
                 "dv/tile/fz_tile_booth_multiplier.sv", "dv/tile/fz_tile_core.sv"],
    },
}
# The cluster tile is not made a library, nor a hierarchical block, because the
# mesh checker reads each tile's retimed reset by a hierarchical name. Verilator
# 5.052 refuses any reference to a non-port signal inside such a block.
VERILATOR_LIBRARY_USERS = {
    "fz_top_tb": ["fz_node", "fz_tile_core"],
}
VERILATOR_LIBRARY_WAIVERS = "dv/verilator_libraries.vlt"

# Builds that take longest, by the processor time of their last CI runs, go ahead of
# every run and of the other builds, in this order. Each is keyed by its testbench,
# build and whether it has coverage.
LONGEST_BUILDS = [
    ("fz_top_tb", "large", False),
    ("fz_top_tb", "large", True),
    ("tb_mesh", "large", True),
    ("tb_mesh", "large", False),
    ("tb_node", "small", True),
    ("tb_node", "small", False),
]

# The large models need about 6 GB to Verilate, so their builds are held back while
# the machine has less than this free, for 30 minutes at most, and other work goes
# ahead of them meanwhile
LARGE_BUILD_MEMORY_GB = 8
LARGE_BUILD_HOLD_SECONDS = 1800
LARGE_BUILDS = {("fz_top_tb", "large"), ("tb_mesh", "large")}


class ManifestError(Exception):
    pass


def set_build_folder(path):
    global BUILD
    BUILD = path


def parse_manifest(path):
    """Read one manifest into a dict, refusing unknown or missing keys."""
    fields = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        if ":" not in stripped:
            raise ManifestError(f"{path.name}:{number}: no 'key: value' in {stripped!r}")
        key, value = stripped.split(":", 1)
        key = key.strip()
        if key not in REQUIRED_KEYS | OPTIONAL_KEYS:
            raise ManifestError(f"{path.name}:{number}: unknown key {key!r}")
        fields[key] = value.strip()
    missing = REQUIRED_KEYS - fields.keys()
    if missing:
        raise ManifestError(f"{path.name}: missing {', '.join(sorted(missing))}")
    fields["seeds"] = fields["seeds"].split()
    if not fields["seeds"]:
        raise ManifestError(f"{path.name}: no seeds")
    for seed in fields["seeds"]:
        if not seed.isdigit():
            raise ManifestError(f"{path.name}: seed {seed!r} is not a number")
    fields["build"] = fields.get("build", "large")
    if fields["build"] not in ("small", "large"):
        raise ManifestError(f"{path.name}: build must be small or large")
    try:
        fields["timeout"] = int(fields.get("timeout", DEFAULT_TIMEOUT))
    except ValueError as error:
        raise ManifestError(f"{path.name}: bad timeout") from error
    fields["verilator"] = fields.get("verilator", "yes")
    if fields["verilator"] not in ("yes", "no"):
        raise ManifestError(f"{path.name}: verilator must be yes or no")
    fields["random_state"] = fields.get("random_state", "").split()
    fields["args"] = shlex.split(fields.get("args", ""))
    fields["simulator"] = fields.get("simulator", "any")
    if fields["simulator"] not in ("any", "four-state", "default"):
        raise ManifestError(f"{path.name}: simulator must be any, four-state or default")
    fields["prepare"] = fields.get("prepare", "")
    return fields


def part_of(name, manifest):
    """Coverage part of a manifest."""
    if manifest["top"] == "fz_top_tb":
        return f"top_{manifest['build']}"
    if name.startswith("mesh_"):
        return "mesh"
    return "units"


def processor_seconds(usage):
    return usage.ru_utime + usage.ru_stime


def flatten_file_list(path, seen=None):
    """Expand a .f list and its nested lists into lines with absolute paths."""
    seen = set() if seen is None else seen
    if path in seen:
        raise ManifestError(f"file list {path} includes itself")
    seen.add(path)
    if not path.is_file():
        raise ManifestError(f"missing file list {path.relative_to(ROOT)}")
    lines = []
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line or line.startswith("#"):
            continue
        words = shlex.split(line)
        index = 0
        while index < len(words):
            word = words[index]
            if word in ("-f", "-F") and index + 1 < len(words):
                lines += flatten_file_list(ROOT / words[index + 1], seen)
                index += 2
                continue
            if word.startswith("+incdir+"):
                dirs = [str(ROOT / d) for d in word[len("+incdir+"):].split("+") if d]
                lines.append("+incdir+" + "+".join(dirs))
            elif word.startswith("+") or word.startswith("-"):
                lines.append(word)
            else:
                source = ROOT / word
                if not source.is_file():
                    raise ManifestError(f"missing source {word}")
                lines.append(str(source))
            index += 1
    seen.discard(path)
    return lines


def absolute_plusargs(args):
    """Point +key=value arguments that name a repository file at its absolute path."""
    result = []
    for arg in args:
        match = re.match(r"^(\+[^=]+=)(.+)$", arg)
        if match and not os.path.isabs(match.group(2)) and (ROOT / match.group(2)).exists():
            arg = match.group(1) + str(ROOT / match.group(2))
        result.append(arg)
    return result


def load_known_failures():
    """Return {(name, seed or None): reason} from dv/known_failures.txt."""
    known = {}
    if not KNOWN_FAILURES.exists():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), start=1):
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        parts = stripped.split(None, 1)
        if len(parts) < 2:
            raise ManifestError(f"known_failures.txt:{number}: no reason given")
        name, _, seed = parts[0].partition(":")
        known[(name, seed or None)] = parts[1]
    return known


def known_reason(known, name, seed):
    return known.get((name, seed)) or known.get((name, None))


class Run:
    def __init__(self, name, manifest, seed):
        self.name = name
        self.manifest = manifest
        self.seed = seed
        self.directory = BUILD / f"{name}_{seed}"
        self.status = None
        self.detail = ""
        self.seconds = 0.0
        self.processor = 0.0
        self.simulator = "default"
        self.coverage = False
        self.part = part_of(name, manifest)

    @property
    def label(self):
        return f"{self.name}:{self.seed}"

    @property
    def timeout(self):
        return self.manifest["timeout"] * (COVERAGE_TIMEOUT_FACTOR if self.coverage else 1)

    def record(self):
        return {"name": self.name, "seed": self.seed, "part": self.part,
                "simulator": self.simulator, "coverage": self.coverage,
                "status": self.status, "detail": self.detail,
                "directory": str(self.directory), "wall": round(self.seconds, 2),
                "processor": round(self.processor, 2)}


def choose_simulator(run, options):
    """Set the simulator of one run and whether it is a coverage run."""
    if options.sim == "auto":
        default = run.manifest["simulator"] != "any" or run.manifest["verilator"] == "no"
        run.simulator = "default" if default else "verilator"
    else:
        run.simulator = options.sim
    run.coverage = (options.coverage and run.simulator == "verilator"
                    and run.part in options.coverage_parts)


def write_file_list(run):
    lines = flatten_file_list(ROOT / run.manifest["files"])
    if run.manifest["build"] == "small":
        lines.insert(0, "+define+FZ_SMALL")
    run.directory.mkdir(parents=True, exist_ok=True)
    file_list = run.directory / "files.f"
    file_list.write_text("\n".join(lines) + "\n")
    return file_list


def simulator_command(run, file_list, template, random_template):
    fields = {"files": str(file_list), "top": run.manifest["top"], "seed": run.seed}
    command = shlex.split(template.format(**fields))
    for module in run.manifest["random_state"]:
        command += shlex.split(random_template.format(module=module, **fields))
    return command


def verilator_key(run):
    return (run.manifest["top"], run.manifest["files"], run.manifest["build"], run.coverage)


def verilator_folder(manifest, coverage=False):
    stem = Path(manifest["files"]).stem
    suffix = "_coverage" if coverage else ""
    return f"verilator_{manifest['top']}_{stem}_{manifest['build']}{suffix}"


def verilator_options(options, coverage):
    """Options shared by the model and library builds."""
    # Verilate on one thread under a job server, which Verilator does not take part in
    threads = 1 if options.slots.shared else options.build_jobs
    command = ["--timing", "--assert",
               # Give every file the time unit of the testbenches that declare one
               "--timescale", "1ns/1ps",
               # Keep every variable's start value random, set by +verilator+rand+reset
               "--x-initial", "unique", "--x-assign", "fast",
               "-j", str(threads),
               # Compile many small files instead of a few large groups
               "--output-groups", "0", "--output-split", str(VERILATOR_SPLIT),
               "--output-split-cfuncs", str(VERILATOR_SPLIT_CFUNCS)]
    if coverage:
        command += ["--coverage-line", "--coverage-user"]
    return command


def coverage_files(options, coverage):
    """Bound cover modules of a coverage build. A bind whose target module is not in
    the build is ignored, so every build of a model takes the whole list."""
    lines = []
    if coverage:
        for extra in options.coverage_list:
            lines += flatten_file_list(Path(extra).resolve())
    return lines


def run_step(command, directory, out, deadline):
    """Run one step until the deadline and return its exit code, peak memory, wall time
    and processor time."""
    start = time.monotonic()
    process = subprocess.Popen(command, cwd=directory, stdout=out, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    expired = threading.Event()

    # Stop the step's compilers with it, which a kill of make alone leaves running
    def expire():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(max(0.0, deadline - start), expire)
    timer.start()
    try:
        # Reap the step here to read the peak memory of its largest process
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    return (None if expired.is_set() else os.waitstatus_to_exitcode(status),
            usage.ru_maxrss / 1e6, time.monotonic() - start, processor_seconds(usage))


def run_verilator(command, make_file, directory, log, label, options, optimize=True):
    """Verilate, then compile the C++ with make, and print the times and peak memory.

    The C++ compile runs after Verilator has exited, rather than under its
    --build, so that Verilator's own memory is given back before the compile.
    """
    wrapper = shlex.split(options.build_wrapper)
    deadline = time.monotonic() + options.build_timeout
    compile_command = ["make", "-C", str(make_file.parent), "-f", make_file.name]

    # Take the compile's jobs from the job server where make passed one, since a -j
    # of its own would leave it
    if not options.slots.shared:
        compile_command += ["-j", str(options.build_jobs)]
    compile_command += VERILATOR_MAKE_FLAGS if optimize else VERILATOR_UNOPTIMIZED_MAKE_FLAGS

    # Compile through ccache where it is installed. Every model compiles the same
    # Verilator runtime, and the top-level testbenches the same node library.
    if shutil.which("ccache"):
        compile_command.append("OBJCACHE=ccache")
    times = []
    processor = []
    peak = 0.0
    record = {"name": label, "wall": 0.0, "processor": 0.0, "status": "fail"}
    options.build_records.append(record)
    with open(log, "w") as out:
        for step in (command, compile_command):
            out.write("$ " + shlex.join(wrapper + step) + "\n")
            out.flush()
            code, memory, seconds, used = run_step(wrapper + step, directory, out, deadline)
            peak = max(peak, memory)
            times.append(seconds)
            processor.append(used)
            record["wall"] = round(sum(times), 2)
            record["processor"] = round(sum(processor), 2)
            if code is None:
                raise RuntimeError(f"Verilator build timed out after {options.build_timeout} s, "
                                   f"see {log.relative_to(ROOT)}")
            if code != 0:
                raise RuntimeError(f"Verilator build failed, see {log.relative_to(ROOT)}")
    record["status"] = "pass"
    print(f"BUILD {label} (wall {sum(times):.0f} s, processor {sum(processor):.0f} s; "
          f"Verilation {times[0]:.0f} s, {processor[0]:.0f} s; C++ {times[1]:.0f} s, "
          f"{processor[1]:.0f} s; peak {peak:.1f} GB)", flush=True)


def library_files(paths):
    lines = []
    for path in paths:
        if path.endswith(".f"):
            lines += flatten_file_list(ROOT / path)
        else:
            lines.append(str(ROOT / path))
    return lines


def verilator_library(module, file_list, directory, options, coverage):
    """Build one module as a library and return the test build's file list without it."""
    obj = directory / f"lib_{module}"
    model_lines = file_list.read_text().splitlines()
    owned = library_files(VERILATOR_LIBRARIES[module]["owns"])

    # Build with the model's defines and the library's own files
    defines = [line for line in model_lines if line.startswith("+")]
    library_list = directory / f"files_{module}.f"
    library_list.write_text("\n".join(
        defines + library_files(VERILATOR_LIBRARIES[module]["needs"]) + owned
        + coverage_files(options, coverage)) + "\n")
    command = ["verilator", "--cc"] + verilator_options(options, coverage)
    if "start" in VERILATOR_LIBRARIES[module]:
        command[command.index("--x-initial") + 1] = VERILATOR_LIBRARIES[module]["start"]
    command += ["--lib-create", module, "-f", str(library_list), "--top-module", module,
                "-Mdir", str(obj)]
    run_verilator(command, obj / f"V{module}.mk", directory,
                  directory / f"verilator_{module}.log", f"{directory.name} {module}", options)

    # Replace the module's own files with the library's wrapper and archive
    lines = [line for line in model_lines if line not in set(owned)]
    lines += [str(obj / f"{module}.sv"), str(obj / f"lib{module}.a")]
    model_list = directory / f"files_without_{module}.f"
    model_list.write_text("\n".join(lines) + "\n")
    return model_list


def verilator_build(manifest, file_list, directory, options, coverage):
    """Build the Verilator model of one test once for all of its seeds and cases."""
    libraries = [] if options.flat else VERILATOR_LIBRARY_USERS.get(manifest["top"], [])
    for module in libraries:
        file_list = verilator_library(module, file_list, directory, options, coverage)
    if libraries:
        file_list.write_text(str(ROOT / VERILATOR_LIBRARY_WAIVERS) + "\n" + file_list.read_text())
    obj = directory / "obj"

    # Give coverage models a main loop of their own, which writes the counts per instance
    if coverage:
        command = ["verilator", "--cc", "--exe", str(COVERAGE_MAIN),
                   "-CFLAGS", f"-DFZ_TOP=V{manifest['top']}"]
    else:
        command = ["verilator", "--main", "--exe"]
    command += verilator_options(options, coverage)
    command += ["-f", str(file_list)] + coverage_files(options, coverage)
    command += ["--top-module", manifest["top"],
                "-Mdir", str(obj), "-o", "sim"]
    run_verilator(command, obj / f"V{manifest['top']}.mk", directory,
                  directory / "verilator_build.log", directory.name, options,
                  manifest["top"] in VERILATOR_OPTIMIZED_TOPS)
    return obj / "sim"


def execute(run, options, builds):
    """Run one seed and judge it from the exit code and the RESULT line."""
    start = time.monotonic()
    if run.directory.exists():
        shutil.rmtree(run.directory)
    run.directory.mkdir(parents=True)
    log_path = run.directory / "sim.log"
    try:
        file_list = write_file_list(run)
        # Put the seed in a case file name, so that the file is found from the run folder
        args = [arg.replace("{seed}", run.seed) for arg in run.manifest["args"]]
        args = absolute_plusargs(args) + [f"+seed={run.seed}"]
        if run.simulator == "verilator":
            binary = builds[run.name].result()
            start = time.monotonic()
            command = [str(binary), f"+verilator+seed+{run.seed}",
                       "+verilator+rand+reset+2"] + args
            if run.coverage:
                command.append("+verilator+coverage+file+coverage.dat")
        else:
            command = simulator_command(run, file_list, options.sim_cmd,
                                        options.random_cmd) + args
        (run.directory / "command.txt").write_text(shlex.join(command) + "\n")
        limit = run.timeout * options.timeout_factor
        with open(log_path, "w") as out:
            code, _, _, run.processor = run_step(command, run.directory, out,
                                                 time.monotonic() + limit)
        text = log_path.read_text(errors="replace")
        has_pass = any(line.startswith("RESULT: PASS") for line in text.splitlines())
        if code is None:
            run.status = "fail"
            run.detail = f"timed out after {limit} s"
        elif code == 0 and has_pass:
            run.status = "pass"
        else:
            run.status = "fail"
            run.detail = f"exit {code}" + ("" if has_pass else ", no RESULT: PASS")
    except (ManifestError, RuntimeError, OSError, subprocess.SubprocessError) as error:
        run.status = "fail"
        run.detail = str(error)
    run.seconds = time.monotonic() - start
    return run


def log_tail(run):
    path = run.directory / "sim.log"
    if not path.exists():
        return []
    return path.read_text(errors="replace").splitlines()[-LOG_TAIL_LINES:]


def model_tests_present():
    if not MODEL_DIR.is_dir():
        return False
    return any(MODEL_DIR.rglob("test_*.py")) or any(MODEL_DIR.rglob("*_test.py"))


def run_model_tests(options):
    """Run the reference model's pytest suite and return (passed, failed, known, detail)."""
    print("model: python3 -m pytest -q dv/model", flush=True)
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "dv/model"]
    log = BUILD / "model.log"
    with open(log, "w") as out:
        code, _, seconds, used = run_step(command, ROOT, out, time.monotonic() + 1200)
    options.model_record.update(wall=round(seconds, 2), processor=round(used, 2))
    if code is None:
        return 0, 1, 0, "pytest timed out"
    output = log.read_text(errors="replace")
    summary = ""
    for line in reversed(output.splitlines()):
        if re.search(r"\d+ (passed|failed|error)", line):
            summary = line
            break
    counts = {word: int(number) for number, word in
              re.findall(r"(\d+) (passed|failed|errors?|xfailed|xpassed|skipped)", summary)}
    passed = counts.get("passed", 0)
    failed = counts.get("failed", 0) + counts.get("error", 0) + counts.get("errors", 0)
    failed += counts.get("xpassed", 0)
    known = counts.get("xfailed", 0)
    if code != 0 and failed == 0:
        failed = 1
    if not summary:
        tail = "\n".join(output.splitlines()[-LOG_TAIL_LINES:])
        return passed, max(failed, 1), known, f"no pytest summary line:\n{tail}"
    if failed:
        tail = "\n".join(output.splitlines()[-LOG_TAIL_LINES:])
        return passed, failed, known, tail
    return passed, failed, known, summary.strip("= ")


def prepare(target, options):
    """Make one prepared input and return (passed, detail)."""
    log = BUILD / f"prepare_{target}.log"
    command = ["make", "--no-print-directory", target]
    with open(log, "w") as out:
        out.write("$ " + shlex.join(command) + "\n")
        out.flush()
        code, _, seconds, used = run_step(command, ROOT, out,
                                          time.monotonic() + options.build_timeout)
    options.prepare_records.append({"name": target, "wall": round(seconds, 2),
                                     "processor": round(used, 2),
                                     "status": "pass" if code == 0 else "fail"})
    if code == 0:
        print(f"MADE  {target} (wall {seconds:.0f} s, processor {used:.0f} s)", flush=True)
        return True, ""
    state = "timed out" if code is None else f"exit {code}"
    detail = f"make {target} {state}, see {log.relative_to(ROOT)}"
    print(f"FAIL  make {target}: {state} (log: {log.relative_to(ROOT)})", flush=True)
    return False, detail


def schedule(runs, options, report, extra=None):
    """Run every prepared input, build and run on the runner's job slots.

    A model's runs are queued when its build ends, so no job waits on a build,
    and a build or run that needs a prepared input is queued when that is made.
    Prepared inputs go first, then the builds of LONGEST_BUILDS in their order.
    The other builds and runs are taken in the order of their manifests' timeouts,
    the longest first, and a build goes ahead of a run of the same timeout.
    """
    ready = []
    builds = {}
    users = {}
    held = {}
    order = 0

    def queue(priority, kind, task):
        nonlocal order
        heapq.heappush(ready, (-priority, kind, order, task))
        order += 1

    def build_task(key):
        first = users[key][0]
        directory = BUILD / verilator_folder(first.manifest, first.coverage)
        directory.mkdir(parents=True, exist_ok=True)

        def build():
            model = Run(directory.name, first.manifest, "")
            model.directory = directory
            file_list = write_file_list(model)
            return verilator_build(first.manifest, file_list, directory, options, first.coverage)

        priority = max(user.manifest["timeout"] for user in users[key])
        model = (first.manifest["top"], first.manifest["build"], first.coverage)
        if model in LONGEST_BUILDS:
            priority = sys.maxsize - 1 - LONGEST_BUILDS.index(model)
        return (priority, 1, ("build", key, build))

    # Share one model among the manifests that build the same testbench the same way
    tasks = []
    for run in runs:
        if run.simulator == "verilator":
            key = verilator_key(run)
            if key not in users:
                tasks.append(("build", key))
            users.setdefault(key, []).append(run)
        else:
            tasks.append(("run", run))
    for task in tasks:
        if task[0] == "build":
            needs = {run.manifest["prepare"] for run in users[task[1]]} - {""}
            entry = build_task(task[1])
        else:
            needs = {task[1].manifest["prepare"]} - {""}
            entry = (task[1].manifest["timeout"], 2, ("run", None, task[1]))
        for target in needs:
            held.setdefault(target, []).append(entry)
        if not needs:
            queue(*entry)
    for target in held:
        queue(sys.maxsize, 0, ("prepare", target, target))
    if extra:
        queue(0, 1, ("extra", None, extra))

    def fail_held(entry, detail):
        _, _, (kind, key, work) = entry
        for run in (users[key] if kind == "build" else [work]):
            run.status = "fail"
            run.detail = detail
            report(run)

    # Hold back a large build while memory is short
    held_back = []
    hold_start = None
    told = set()

    def memory_short(kind, key):
        if kind != "build" or (key[0], key[2]) not in LARGE_BUILDS:
            return False
        if time.monotonic() - (hold_start or time.monotonic()) > LARGE_BUILD_HOLD_SECONDS:
            return False
        return jobserver.free_memory_gb() < LARGE_BUILD_MEMORY_GB

    # Start a job whenever a slot is free, and look for a token again every half
    # second while work waits
    slots = options.slots
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots.limit) as pool:
        active = {}
        while ready or active or held_back:
            if held_back and not memory_short(*held_back[0][3][:2]):
                for entry in held_back:
                    heapq.heappush(ready, entry)
                held_back.clear()
            while ready and slots.take():
                entry = heapq.heappop(ready)
                _, _, _, (kind, key, work) = entry
                if memory_short(kind, key):
                    slots.give()
                    if hold_start is None:
                        hold_start = time.monotonic()
                    if key not in told:
                        told.add(key)
                        print(f"HOLD  {verilator_folder(users[key][0].manifest, key[3])} until "
                              f"{LARGE_BUILD_MEMORY_GB} GB of memory are free", flush=True)
                    held_back.append(entry)
                    continue
                if kind == "build":
                    active[pool.submit(work)] = (kind, key)
                elif kind == "prepare":
                    active[pool.submit(prepare, work, options)] = (kind, key)
                elif kind == "extra":
                    active[pool.submit(work)] = (kind, key)
                else:
                    active[pool.submit(execute, work, options, builds)] = (kind, key)
            if not active:
                time.sleep(10)
                continue
            timeout = 0.5 if ready and slots.shared else None
            if held_back:
                timeout = min(timeout or 10, 10)
            done, _ = concurrent.futures.wait(active, timeout=timeout,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, key = active.pop(future)
                slots.give()
                if kind == "prepare":
                    passed, detail = future.result()
                    for entry in held.pop(key):
                        if passed:
                            queue(*entry)
                        else:
                            fail_held(entry, detail)
                elif kind == "extra":
                    future.result()
                elif kind == "build":
                    # A failed build fails each of its runs with the build's error
                    for run in users[key]:
                        builds[run.name] = future
                        queue(run.manifest["timeout"], 2, ("run", key, run))
                else:
                    report(future.result())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("patterns", nargs="*", help="run only tests whose name contains one of these")
    parser.add_argument("--exact", action="store_true",
                        help="run only tests whose whole name is one of the patterns")
    parser.add_argument("--sim", choices=["default", "verilator", "auto"], default="default",
                        help="default (the FZ_SIM_CMD simulator), verilator, or auto (the tests "
                             "that name a simulator in the default one, the others under Verilator)")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="most jobs at once, which take tokens of make's job server "
                             "where make passes one")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--no-model", action="store_true", help="leave out the pytest suite")
    parser.add_argument("--build-jobs", type=int, default=VERILATOR_BUILD_JOBS,
                        help="Verilation threads and C++ compile jobs of each Verilator build, "
                             "where make passes no job server")
    parser.add_argument("--build-timeout", type=int, default=VERILATOR_BUILD_TIMEOUT,
                        help="seconds allowed for each Verilator build")
    parser.add_argument("--flat", action="store_true",
                        help="build every Verilator model whole, without module libraries")
    parser.add_argument("--out", default=str(BUILD),
                        help="folder of the run folders (default build/tests)")
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator models with line and user coverage")
    parser.add_argument("--coverage-parts", default=" ".join(PARTS),
                        help="parts whose models get coverage (default every part)")
    parser.add_argument("--coverage-list", action="append", default=[],
                        help="file list added to each coverage build, such as bound cover modules")
    parser.add_argument("--build-wrapper", default="",
                        help="command that each Verilator build runs under")
    parser.add_argument("--timeout-factor", type=int, default=1,
                        help="multiply each manifest's run timeout by this")
    options = parser.parse_args()
    if options.coverage and options.sim == "default":
        parser.error("--coverage needs --sim verilator or --sim auto")
    options.coverage_parts = options.coverage_parts.split()
    unknown = set(options.coverage_parts) - set(PARTS)
    if unknown:
        parser.error(f"unknown parts {', '.join(sorted(unknown))}, choose from {', '.join(PARTS)}")
    options.slots = jobserver.JobSlots(options.jobs)
    options.build_records = []
    options.prepare_records = []
    options.model_record = {}
    set_build_folder(Path(options.out).resolve())
    os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))

    manifests = sorted((ROOT / "dv").rglob("*.test"))
    runs = []
    failures = []
    skipped = []
    names = {}
    for path in manifests:
        name = path.stem
        if options.exact and name not in options.patterns:
            continue
        if options.patterns and not any(p in name for p in options.patterns):
            continue
        if name in names:
            failures.append((f"{name}", f"manifest name also used by {names[name]}"))
            continue
        names[name] = path.relative_to(ROOT)
        try:
            manifest = parse_manifest(path)
        except ManifestError as error:
            failures.append((name, str(error)))
            continue
        if options.sim == "verilator" and manifest["verilator"] == "no":
            skipped.append((name, "manifest says verilator: no"))
            continue
        for seed in manifest["seeds"]:
            run = Run(name, manifest, seed)
            choose_simulator(run, options)
            runs.append(run)

    if options.list:
        for run in runs:
            print(run.label)
        return 0

    try:
        known = load_known_failures()
    except ManifestError as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    simulators = {run.simulator for run in runs}
    if "default" in simulators or options.sim == "default":
        options.sim_cmd = os.environ.get("FZ_SIM_CMD", "").strip()
        options.random_cmd = os.environ.get("FZ_SIM_RANDOM_INIT", "").strip()
        if not options.sim_cmd:
            print("error: FZ_SIM_CMD is not set; run through make test or give --sim verilator")
            print("0 passed, 1 failed")
            return 1
        simulator = shlex.split(options.sim_cmd)[0]
        if shutil.which(simulator) is None:
            print(f"error: the simulator {simulator} is not on PATH")
            print("0 passed, 1 failed")
            return 1
    if ("verilator" in simulators or options.sim == "verilator") and shutil.which("verilator") is None:
        print("error: verilator is not on PATH")
        print("0 passed, 1 failed")
        return 1

    default = sum(1 for run in runs if run.simulator == "default")
    coverage = sum(1 for run in runs if run.coverage)
    print(f"{len(runs)} runs from {len(names)} manifests, {options.slots.describe()}: "
          f"{len(runs) - default} under Verilator ({coverage} with coverage), "
          f"{default} in the default simulator", flush=True)
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / RESULTS).unlink(missing_ok=True)

    passed = 0
    failed = 0
    known_failed = []
    unexpected_passes = []
    for name, detail in failures:
        print(f"FAIL  {name}: {detail}", flush=True)
        reason = known_reason(known, name, None)
        if reason:
            known_failed.append((name, reason))
        else:
            failed += 1
    for name, reason in skipped:
        print(f"SKIP  {name}: {reason}", flush=True)

    def report(run):
        nonlocal passed, failed
        reason = known_reason(known, run.name, run.seed)
        times = f"wall {run.seconds:.1f} s, processor {run.processor:.1f} s"
        if run.status == "pass":
            passed += 1
            print(f"PASS  {run.label} ({times})", flush=True)
            if reason:
                unexpected_passes.append((run.label, reason))
        elif reason:
            known_failed.append((run.label, reason))
            print(f"KNOWN {run.label}: {run.detail} (listed: {reason})", flush=True)
        else:
            failed += 1
            print(f"FAIL  {run.label}: {run.detail} ({times})", flush=True)
            for line in log_tail(run):
                print(f"      {line}")

    # Run the model suite as one more job
    model = {}
    if not options.patterns and not options.no_model and model_tests_present():
        def model_suite():
            model["result"] = run_model_tests(options)
        schedule(runs, options, report, model_suite)
    else:
        schedule(runs, options, report)

    if model:
        model_passed, model_failed, model_known, detail = model["result"]
        options.model_record.update(passed=model_passed, failed=model_failed, known=model_known)
        passed += model_passed
        failed += model_failed
        state = "FAIL " if model_failed else "PASS "
        print(f"{state} model: {model_passed} passed, {model_failed} failed, "
              f"{model_known} expected failures", flush=True)
        if model_failed:
            for line in detail.splitlines():
                print(f"      {line}")
        for index in range(model_known):
            known_failed.append((f"model xfail {index + 1}", "marked xfail in dv/model"))

    for label, reason in unexpected_passes:
        print(f"listed as a known failure but passed: {label} ({reason})")
    if skipped:
        print(f"{len(skipped)} manifests skipped: " + ", ".join(name for name, _ in skipped))
    print(f"{len(known_failed)} known failures"
          + (": " + ", ".join(label for label, _ in known_failed) if known_failed else ""))
    summarize_time(runs, options)
    write_results(runs, options, known, passed, failed)
    print(f"{passed} passed, {failed} failed")
    if failed or passed + len(known_failed) == 0:
        return 1
    return 0


def summarize_time(runs, options):
    """Print the processor and wall time of the builds, runs and other jobs."""
    rows = [("prepared inputs", options.prepare_records), ("builds", options.build_records)]
    for simulator, label in (("verilator", "Verilator runs"), ("default", "default simulator runs")):
        rows.append((label, [run.record() for run in runs if run.simulator == simulator]))
    if options.model_record:
        rows.append(("model suite", [options.model_record]))
    total = 0.0
    for label, records in rows:
        if records:
            used = sum(record["processor"] for record in records)
            wall = sum(record["wall"] for record in records)
            total += used
            print(f"time: {label}: {len(records)} jobs, processor {used:.0f} s, wall {wall:.0f} s")
    for part in PARTS:
        records = [run for run in runs if run.part == part]
        if records:
            print(f"time: part {part}: runs processor {sum(r.processor for r in records):.0f} s")
    print(f"time: processor {total:.0f} s in all")


def write_results(runs, options, known, passed, failed):
    """Record every run for the coverage step."""
    results = {
        "sim": options.sim,
        "patterns": options.patterns,
        "exact": options.exact,
        "coverage": options.coverage,
        "coverage_parts": options.coverage_parts,
        "runs": [dict(run.record(), known=bool(known_reason(known, run.name, run.seed)))
                 for run in runs],
        "builds": options.build_records,
        "prepared": options.prepare_records,
        "model": options.model_record,
        "passed": passed,
        "failed": failed,
    }
    (BUILD / RESULTS).write_text(json.dumps(results, indent=1) + "\n")


if __name__ == "__main__":
    sys.exit(main())
