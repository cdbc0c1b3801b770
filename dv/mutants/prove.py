#!/usr/bin/env python3
# Mutant equivalence proof

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants" / "proofs"
BUILD_LISTS = {"small": "rtl/fz_small.f", "large": "rtl/fz_large.f"}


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
            proved, detail = prove(rows[ident])
        except (OSError, RuntimeError, AttributeError) as error:
            proved, detail = False, str(error)
        print(f"{ident:4} {'equivalent' if proved else 'not proved'}: {detail}", flush=True)
        passed += proved
        failed += not proved
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
