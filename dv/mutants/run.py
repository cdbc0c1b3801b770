#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import prove  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
KNOWN_PREFIX = "mutant:"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]
BUILD_LISTS = {"small": ("rtl/fz_small.f", "fz_top"), "large": ("rtl/fz_large.f", "fz_top")}
MAX_WAIVERS = 2
EQUIVALENT = "equivalent:"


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


def find_manifest(copy, test):
    found = [path for path in (copy / "dv").rglob("*.test") if path.stem == test]
    if len(found) != 1:
        raise RuntimeError(f"{len(found)} manifests named {test}")
    return found[0]


def manifest_value(path, key):
    for line in path.read_text().splitlines():
        if line.strip().startswith(f"{key}:"):
            return line.split(":", 1)[1].strip()
    return ""


def prepare(row, seeds):
    """Copy the sources, apply the fault and keep only the catching test."""
    copy = BUILD / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)

    # Copy the committed sources, so a run names the commit it ran at
    archive = subprocess.run(["git", "archive", "--format=tar", "HEAD", "rtl", "dv"], cwd=ROOT,
                             capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(copy)], input=archive.stdout, check=True)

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

    # Keep the catching test alone, on its first seeds
    manifest = find_manifest(copy, row["test"])
    for other in (copy / "dv").rglob("*.test"):
        if other != manifest:
            other.unlink()
    kept = manifest_value(manifest, "seeds").split()[:seeds]
    text = re.sub(r"(?m)^seeds:.*$", "seeds: " + " ".join(kept), manifest.read_text())
    manifest.write_text(text)
    return copy, manifest


def assertion_labels(copy):
    labels = set()
    for path in list((copy / "rtl").rglob("*.sv")) + list((copy / "dv").rglob("*.sv")):
        labels.update(re.findall(r"(\w+)\s*:\s*assert\s+property", path.read_text()))
    return labels


def elaborate(copy, build):
    """Elaborate the mutated design with slang so a build error is never read as a kill."""
    file_list, top = BUILD_LISTS[build]
    result = subprocess.run(["slang", "--quiet", "-f", file_list, "--top", top], cwd=copy,
                            capture_output=True, text=True, stdin=subprocess.DEVNULL,
                            timeout=600)
    if result.returncode != 0:
        message = next((line for line in (result.stdout + result.stderr).splitlines()
                        if "error" in line), "slang failed")
        return message.replace(str(copy) + "/", "")
    return None


def classify(row, seeds, budget):
    start = time.monotonic()
    try:
        copy, manifest = prepare(row, seeds)
    except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
        return "unclassified", str(error), time.monotonic() - start
    if copy is None:
        return "line gone", manifest, time.monotonic() - start

    build = manifest_value(manifest, "build") or "large"
    problem = elaborate(copy, build)
    if problem:
        return "no build", problem, time.monotonic() - start

    # Run the catching test through the test runner of the copy
    log = copy / "runner.log"
    timeout = int(manifest_value(manifest, "timeout") or 300)
    wall = min(budget, timeout * seeds + 120)
    try:
        with log.open("w") as out:
            result = subprocess.run([sys.executable, "dv/run_tests.py", "-j", "1", "--no-model",
                                     row["test"]], cwd=copy, stdout=out,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=wall)
    except subprocess.TimeoutExpired:
        return "timeout", f"no result within {wall} s", time.monotonic() - start
    text = log.read_text(errors="replace")
    seconds = time.monotonic() - start
    totals = re.search(r"^(\d+) passed, (\d+) failed$", text, re.MULTILINE)
    if not totals:
        return "unclassified", "the test runner gave no totals", seconds
    passed, failed = int(totals.group(1)), int(totals.group(2))
    if failed == 0 and passed > 0 and result.returncode == 0:
        return "survived", f"{passed} runs passed", seconds

    if re.search(r"^FAIL\s+\S+: timed out after", text, re.MULTILINE):
        return "timeout", "a run hit its wall-clock limit", seconds

    # A kill needs a failed check, a failed assertion or the cycle watchdog in a run log
    labels = assertion_labels(copy)
    for sim_log in sorted((copy / "build" / "tests").glob(f"{row['test']}_*/sim.log")):
        lines = sim_log.read_text(errors="replace").splitlines()
        verdict = next((line for line in lines if line.startswith("RESULT: FAIL")), None)
        if verdict:
            return "killed", verdict, seconds
        named = [label for line in lines for label in re.findall(r"\.(\w+)\b", line)
                 if label in labels]
        if named:
            return "killed", f"assertion {named[0]} failed", seconds
    return "unclassified", "the test failed without a check, assertion or watchdog report", seconds


def provable(row):
    return row["waiver"].startswith(EQUIVALENT) or row["id"] in prove.RESET_LEVELS


def classify_and_prove(row, seeds, budget):
    """Classify a row, and prove a provable survivor in the same job."""
    status, detail, seconds = classify(row, seeds, budget)
    proof = None
    if status == "survived" and provable(row):
        start = time.monotonic()
        try:
            proof = prove.prove_row(row)
        except (OSError, RuntimeError, subprocess.SubprocessError) as error:
            proof = (False, f"the proof did not run: {error}")
        seconds += time.monotonic() - start
    return status, detail, seconds, proof


def main():
    global BUILD
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test")
    parser.add_argument("ids", nargs="*", help="run only these rows (default: all)")
    parser.add_argument("--seeds", type=int, default=2, help="first seeds of the test to run")
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--budget", type=int, default=1200, help="wall-clock seconds per mutant")
    parser.add_argument("--prune", action="store_true",
                        help="remove rows that do not build or whose line is gone")
    parser.add_argument("--out", default=str(BUILD),
                        help="folder of the mutated copies (default build/mutants)")
    options = parser.parse_args()
    BUILD = Path(options.out).resolve()
    prove.BUILD = BUILD / "proofs"

    if not os.environ.get("FZ_SIM_CMD", "").strip():
        print("error: FZ_SIM_CMD is not set; run through make mutants")
        print("0 passed, 1 failed")
        return 1
    if shutil.which("slang") is None:
        print("error: slang is not on PATH")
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
    waivers = [row for row in rows if row["waiver"] and not row["waiver"].startswith(EQUIVALENT)]
    revision = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                              capture_output=True, text=True).stdout.strip() or "unknown"
    print(f"{len(selected)} mutants at commit {revision}, {options.seeds} seeds each, "
          f"{options.jobs} jobs", flush=True)
    BUILD.mkdir(parents=True, exist_ok=True)

    results = {}
    proofs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(classify_and_prove, row, options.seeds, options.budget): row
                   for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, detail, seconds, proof = future.result()
            results[row["id"]] = (status, detail)
            proofs[row["id"]] = proof
            print(f"{row['id']:4} {status:12} {row['unit']:12} {row['kind']:8} {row['test']:22} "
                  f"{detail} ({seconds:.0f} s)", flush=True)
            if proof is not None:
                print(f"{row['id']:4} {'equivalent' if proof[0] else 'not proved'}: {proof[1]}",
                      flush=True)

    # Count kills, accepted survivors and failures
    passed = 0
    failed = 0
    accepted = []
    known_survivors = []
    known_killed = []
    for row in selected:
        status, detail = results[row["id"]]
        if status == "killed":
            passed += 1
            if row["id"] in known:
                known_killed.append(f"{row['id']} ({known[row['id']]})")
        elif status == "survived" and provable(row):
            # Count an equivalent survivor only when its proof passed again in this run
            proved, detail = proofs[row["id"]]
            if proved:
                accepted.append(f"{row['id']} (equivalent)")
                if row["id"] in known:
                    known_killed.append(f"{row['id']} ({known[row['id']]})")
            elif row["id"] in known:
                known_survivors.append(row["id"])
                print(f"KNOWN {row['id']}: survived (listed: {known[row['id']]})", flush=True)
            else:
                failed += 1
        elif status == "survived" and row["waiver"]:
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
        status, detail = results[row["id"]]
        if status == "killed":
            continue
        print(f"not killed: {row['id']} {status}: {row['file']}:{row['line']}: {row['new']}")
    if accepted:
        print(f"{len(accepted)} survivors waived or proved equivalent: " + ", ".join(accepted))
    for entry in known_killed:
        print(f"listed as a known survivor but killed or proved: {entry}")
    print(f"{len(known_survivors)} known survivors"
          + (": " + ", ".join(known_survivors) if known_survivors else ""))

    # Remove rows that do not build or whose line is gone, with the reason
    if options.prune:
        gone = [row for row in selected if results[row["id"]][0] in ("no build", "line gone")]
        for row in gone:
            comments.append(f"# Removed {row['id']} ({row['file']}:{row['line']}) at commit "
                            f"{revision}: {results[row['id']][0]}, "
                            f"{results[row['id']][1]}\n")
        if gone:
            write_table(comments, [row for row in rows if row not in gone])
            print(f"removed {len(gone)} rows from the table")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
