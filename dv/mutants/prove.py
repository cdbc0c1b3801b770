#!/usr/bin/env python3
# Mutant equivalence proof

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants" / "proofs"
BUILD_LISTS = {"small": "rtl/fz_small.f", "large": "rtl/fz_large.f"}
RESET_MARK = "from reset"
RESET_DEPTH = 20
RESET_TIMEOUT = 900

# Rows proved from reset, with the module the miter is built at. A fault whose
# effect is masked by a parent is proved at that parent.
RESET_LEVELS = {
    "M07": "fz_regs",
    "M15": "fz_resp_sink",
    "M17": "fz_stream_ctrl",
    "M20": "fz_governor",
    "M21": "fz_router",
    "M22": "fz_governor",
    "M26": "fz_port_merge",
    "M30": "fz_stream_inject",
}

# Clock gate held open in both copies, because the proof has one clock
OPEN_CLOCK_GATE = """module fz_clk_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);
  assign gated_clk = clk;
endmodule
"""


def read_rows():
    with TABLE.open() as handle:
        body = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))


def test_build(test):
    found = [path for path in (ROOT / "dv").rglob("*.test") if path.stem == test]
    if len(found) != 1:
        raise RuntimeError(f"{len(found)} manifests named {test}")
    match = re.search(r"(?m)^build:\s*(\w+)", found[0].read_text())
    return match.group(1) if match else "large"


def prove(row):
    """Prove the mutated module equal to the original with the Yosys equiv passes."""
    directory = BUILD / row["id"]
    directory.mkdir(parents=True, exist_ok=True)
    source = ROOT / row["file"]
    lines = source.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False, f"old text not on line {number}"
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    module = re.search(r"(?m)^module\s+(\w+)", source.read_text()).group(1)
    gate = directory / f"{module}_gate.sv"
    gate.write_text(re.sub(rf"(?m)^module\s+{module}\b", f"module {module}_gate",
                           "\n".join(lines), count=1))

    # Compare the two modules at their default parameters, state matched by name
    build = test_build(row["test"])
    defines = "-D SYNTHESIS" + (" -D FZ_SMALL" if build == "small" else "")
    script = directory / "prove.ys"
    status = directory / "status.txt"
    script.write_text(
        f"read_slang {defines} --top {module} --top {module}_gate "
        f"-f {ROOT / BUILD_LISTS[build]} {gate}\n"
        f"rename {module} gold\n"
        f"rename {module}_gate gate\n"
        "proc\n"
        "flatten gold gate\n"
        "memory\n"
        "opt_clean\n"
        "async2sync\n"
        "equiv_make gold gate equiv\n"
        "hierarchy -top equiv\n"
        "equiv_simple -seq 4\n"
        "equiv_induct -seq 4\n"
        f"tee -o {status} equiv_status -assert\n")
    log = directory / "prove.log"
    try:
        with log.open("w") as out:
            result = subprocess.run(["yosys", "-s", str(script)], cwd=ROOT, stdout=out,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=600)
    except subprocess.TimeoutExpired:
        return False, "proof timed out"
    summary = status.read_text() if status.exists() else ""
    if result.returncode == 0 and "Equivalence successfully proven" in summary:
        return True, f"{module} proved equal at its default parameters ({build} build)"
    unproven = re.search(r"(\d+) unproven", log.read_text(errors="replace"))
    reason = f"{unproven.group(1)} unproven cells" if unproven else "yosys failed"
    return False, f"{module} not proved: {reason}"


def read_design(copy, top, defines, name, directory):
    """Elaborate one copy of the sources and save it as RTLIL under the given name."""
    script = directory / f"{name}.ys"
    script.write_text(
        f"read_slang {defines} --top {top} -f {copy / BUILD_LISTS['large']} "
        f"{directory / 'fz_clk_gate_open.sv'}\n"
        f"hierarchy -top {top}\n"
        "proc\n"
        "flatten\n"
        "memory -nomap\n"
        "memory_map\n"
        "opt_dff -nodffe -nosdff\n"
        "opt_clean\n"
        f"rename {top} {name}\n"
        f"write_rtlil {directory / (name + '.il')}\n")
    with (directory / f"{name}.log").open("w") as out:
        result = subprocess.run(["yosys", "-q", "-s", str(script)], cwd=copy, stdout=out,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                timeout=RESET_TIMEOUT)
    return result.returncode == 0


def prove_from_reset(row, top, depth=RESET_DEPTH):
    """Prove the original and mutated design equal from reset with a k-induction miter.

    Both copies start in their reset state and share every input, reset included,
    so a reset in mid-traffic is covered. Flops without a reset start at zero in
    both copies. The clock gate is held open in both.
    """
    directory = BUILD / f"{row['id']}_reset"
    if directory.exists():
        shutil.rmtree(directory)
    directory.mkdir(parents=True)
    gold = directory / "gold_src"
    gate = directory / "gate_src"
    for copy in (gold, gate):
        shutil.copytree(ROOT / "rtl", copy / "rtl")
    (directory / "fz_clk_gate_open.sv").write_text(OPEN_CLOCK_GATE)
    for copy in (gold, gate):
        listed = copy / "rtl" / "fz_clk_gate.sv"
        listed.write_text("")

    # Apply the fault to the second copy only
    target = gate / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False, f"old text not on line {number}"
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    target.write_text("\n".join(lines))

    defines = "-D SYNTHESIS"
    try:
        for copy, name in ((gold, "gold"), (gate, "gate")):
            if not read_design(copy, top, defines, name, directory):
                return False, f"{top} did not elaborate, see {name}.log"
    except subprocess.TimeoutExpired:
        return False, f"{top} elaboration timed out"

    # Start every flop at its reset value, then build the miter
    miter = directory / "miter.ys"
    miter.write_text(
        f"read_rtlil {directory / 'gold.il'}\n"
        f"read_rtlil {directory / 'gate.il'}\n"
        "dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE\n"
        "setundef -zero -init\n"
        "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter\n"
        "hierarchy -top miter\n"
        f"write_rtlil {directory / 'miter.il'}\n")
    with (directory / "miter.log").open("w") as out:
        result = subprocess.run(["yosys", "-q", "-s", str(miter)], cwd=directory, stdout=out,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                timeout=RESET_TIMEOUT)
    if result.returncode != 0:
        return False, "the miter was not built, see miter.log"

    # Prove the outputs equal by k-induction
    config = directory / "reset.sby"
    config.write_text(
        "[options]\n"
        "mode prove\n"
        f"depth {depth}\n"
        "\n"
        "[engines]\n"
        "smtbmc yices\n"
        "\n"
        "[script]\n"
        "read_rtlil miter.il\n"
        "prep -top miter\n"
        "\n"
        "[files]\n"
        f"{directory / 'miter.il'}\n")
    try:
        result = subprocess.run(["sby", "-f", str(config)], cwd=directory, capture_output=True,
                                text=True, stdin=subprocess.DEVNULL, timeout=RESET_TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, f"{top} from reset undecided: no answer within {RESET_TIMEOUT} s"
    (directory / "sby.log").write_text(result.stdout + result.stderr)
    status = re.search(r"DONE \((\w+), rc=", result.stdout)
    verdict = status.group(1) if status else "ERROR"
    if verdict == "PASS":
        return True, f"{top} proved equal from reset by {depth}-induction"
    if verdict == "FAIL":
        trace = next(directory.glob("reset/engine_*/trace*.vcd"), None)
        where = f", counterexample {trace.relative_to(directory)}" if trace else ""
        return False, f"{top} differs from reset{where}"
    return False, f"{top} from reset undecided ({verdict})"


def prove_row(row):
    """Prove a row by the proof its level asks for."""
    if row["id"] in RESET_LEVELS:
        return prove_from_reset(row, RESET_LEVELS[row["id"]])
    return prove(row)


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent to the original RTL")
    parser.add_argument("ids", nargs="+")
    options = parser.parse_args()
    rows = {row["id"]: row for row in read_rows()}
    passed = 0
    failed = 0
    for ident in options.ids:
        if ident not in rows:
            print(f"{ident:4} unknown row")
            failed += 1
            continue
        print(f"{ident:4} proving {rows[ident]['file']}:{rows[ident]['line']}", flush=True)
        try:
            proved, detail = prove_row(rows[ident])
        except (OSError, RuntimeError, AttributeError) as error:
            proved, detail = False, str(error)
        print(f"{ident:4} {'equivalent' if proved else 'not proved'}: {detail}", flush=True)
        passed += proved
        failed += not proved
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
