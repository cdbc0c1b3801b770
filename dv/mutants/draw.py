#!/usr/bin/env python3
# Mutant line draw

import argparse
import csv
import fnmatch
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "seed", "simulator",
          "waiver"]

# Units, their source files (space-separated patterns) and the test that runs them. A file
# belongs to the first unit whose pattern matches it.
UNITS = [
    ("mbist", "rtl/fz_node_mbist*.sv rtl/fz_node_ra*.sv", "mbist"),
    ("tap", "rtl/fz_tap*.sv", "tap"),
    ("compressor", "rtl/fz_compressor*.sv rtl/fz_comp_*.sv rtl/fz_lz_encoder*.sv",
     "fuse_prog_small"),
    ("fuse_prog", "rtl/fz_fuse_prog*.sv rtl/fz_fuse_word*.sv", "fuse_prog_small"),
    ("fuse_reader", "rtl/fz_fuse_reader*.sv rtl/fz_fuse_walk*.sv rtl/fz_fuse_merge*.sv "
     "rtl/fz_fuse_regs*.sv rtl/fz_lz_decoder*.sv", "fuse_reader_spares_small"),
    ("port_bridge", "rtl/fz_port_*.sv", "port_bridge_large"),
    ("regs", "rtl/fz_regs*.sv", "regs_large"),
    ("stream_ctrl", "rtl/fz_stream_*.sv", "stream_ctrl"),
    ("governor", "rtl/fz_governor*.sv", "governor_large"),
    ("resp_sink", "rtl/fz_resp_sink*.sv", "resp_sink"),
    ("repair_dist", "rtl/fz_repair_dist*.sv", "top_boot_small"),
    ("router", "rtl/fz_router*.sv", "router_random_2x2"),
    ("hub", "rtl/fz_hub*.sv", "hub_large"),
    ("node", "rtl/fz_node*.sv", "node"),
]

# Files whose lines only a more specific test reaches
FILE_TESTS = {
    "rtl/fz_router_mcast.sv": "router_mcast_rect_2x2",
    "rtl/fz_lz_encoder.sv": "lz_encoder",
    "rtl/fz_lz_decoder.sv": "lz_decoder",
}

# Operators: name, pattern of the old text, new text. The list is fixed; a line
# takes one of the operators that match it, chosen from the hash of the line.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("le_to_lt", r"<=", "<"),
    ("ge_to_gt", r"(?<![=>])>=", ">"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("add_to_sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub_to_add", r"(?<=\s)-(?=\s)", "+"),
    ("bitand_to_or", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_and", r"(?<=\s)\|(?=\s)", "&"),
    ("xor_to_or", r"(?<=\s)\^(?=\s)", "|"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("fill_zero_to_one", r"(?<![\w'])'0\b", "'1"),
    ("fill_one_to_zero", r"(?<![\w'])'1\b", "'0"),
]

# Lines that name control: branch conditions, selects and handshake or state targets
CONTROL_WORDS = {
    "valid", "ready", "state", "enable", "en", "grant", "credit", "credits", "stall", "hold",
    "busy", "done", "full", "empty", "push", "pop", "head", "tail", "req", "request", "ack",
    "admit", "pending", "active", "start", "stop", "last", "match", "hit", "fire", "take",
    "accept", "clear", "abort", "pause", "go", "write", "read", "select", "sel", "open",
    "close", "irq", "error", "timeout", "release", "strobe", "window", "advance", "drop",
}
DATA_WORDS = {
    "data", "addr", "address", "payload", "field", "bits", "wdata", "rdata", "value",
    "header", "pattern", "tag", "aux", "word", "next",
}
BRANCH = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\b|\?")
TARGET = re.compile(r"^\s*(assign\s+)?\.?([A-Za-z_][\w.]*)(\[[^=]*\])?\s*(<=|=(?!=)|\()")
LOOP = re.compile(r"^\s*for\s*\(")
RESET = re.compile(r"\bif\s*\(\s*!\s*\w*rst_n\w*\s*\)")


def control_target(name):
    words = set(re.split(r"[._]", name.lower()))
    return bool(words & CONTROL_WORDS) and not words & DATA_WORDS


DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|localparam|"
    r"parameter|typedef|import|export|module|endmodule|package|endpackage|function|"
    r"endfunction|task|endtask|interface|modport|bind|`|[A-Za-z_]\w*_[te]\s+[A-Za-z_])")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence|"
                       r"\$error|\$fatal|\$display|\$warning|\$info)\b")
BLOCK_OPEN = re.compile(r"^\s*(`ifndef\s+SYNTHESIS|`ifdef\s+FZ_FORMAL|property\b|sequence\b)")
BLOCK_CLOSE = re.compile(r"^\s*(`endif|endproperty|endsequence)\b")


def strip_comments(lines):
    """Return the code of each line with comments blanked."""
    code = []
    in_block = False
    for text in lines:
        out = ""
        index = 0
        while index < len(text):
            if in_block:
                end = text.find("*/", index)
                if end < 0:
                    index = len(text)
                else:
                    in_block = False
                    index = end + 2
                continue
            if text.startswith("//", index):
                break
            if text.startswith("/*", index):
                in_block = True
                index += 2
                continue
            if text[index] == '"':
                end = text.find('"', index + 1)
                end = len(text) if end < 0 else end + 1
                out += " " * (end - index)
                index = end
                continue
            out += text[index]
            index += 1
        code.append(out)
    return code


def paren_depth(code, position):
    return code[:position].count("(") - code[:position].count(")")


def applications(code):
    """List (operator, start, end, new) for every operator use in one line of code."""
    found = []
    for name, pattern, new in OPERATORS:
        for match in re.finditer(pattern, code):
            # A less-or-equal outside parentheses is a nonblocking assignment
            if name == "le_to_lt" and paren_depth(code, match.start()) == 0:
                continue
            found.append((name, match.start(), match.end(), new))
    return found


def committed_files():
    """Read the RTL as committed, so a draw names the commit it was made at."""
    listing = subprocess.run(["git", "ls-tree", "-r", "--name-only", "HEAD", "rtl"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split()
    return sorted(listing)


def committed_text(relative):
    return subprocess.run(["git", "show", f"HEAD:{relative}"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout


def candidate_lines(units=None):
    rows = []
    files = committed_files()
    claimed = set()
    for unit, patterns, test in UNITS:
        matched = sorted({relative for pattern in patterns.split()
                          for relative in fnmatch.filter(files, pattern)} - claimed)
        claimed.update(matched)
        if units and unit not in units:
            continue
        for relative in matched:
            if "checker" in relative or "bind" in relative:
                continue
            source = committed_text(relative).splitlines()
            code = strip_comments(source)
            in_module_header = False
            skip_depth = 0
            statement_skip = False
            for number, (text, line) in enumerate(zip(source, code), start=1):
                # Track port lists, checker-only blocks and assertions
                if re.match(r"^\s*module\b", line):
                    in_module_header = True
                if in_module_header:
                    if re.search(r"\)\s*;", line):
                        in_module_header = False
                    continue
                if BLOCK_OPEN.match(line):
                    skip_depth += 1
                    continue
                if skip_depth:
                    if BLOCK_CLOSE.match(line):
                        skip_depth -= 1
                    continue
                if statement_skip:
                    statement_skip = ";" not in line
                    continue
                if ASSERTION.search(line) or DECLARATION.match(line):
                    statement_skip = ";" not in line and line.strip() != ""
                    continue
                # Leave out loop headers and reset branches, which only break elaboration or
                # every test at once
                if not line.strip() or "\t" in text or LOOP.match(line) or RESET.search(line):
                    continue
                if not applications(line):
                    continue
                target = TARGET.match(line)
                if BRANCH.search(line) or (target and control_target(target.group(2))):
                    kind = "control"
                else:
                    kind = "data"
                rows.append({"unit": unit, "kind": kind, "file": relative, "line": number,
                             "text": text, "code": line,
                             "test": FILE_TESTS.get(relative, test)})
    return rows


def mutate(row):
    """Apply one operator to the line, picked from the hash of its place and text."""
    found = applications(row["code"])
    digest = hashlib.sha256(f"{row['file']}:{row['line']}:{row['text']}".encode()).digest()
    name, start, end, new = found[int.from_bytes(digest[:8], "big") % len(found)]
    text = row["text"][:start] + new + row["text"][end:]
    return name, text


def random_source(seed, path):
    """Write a fixed byte stream for shuf from the seed."""
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = [hashlib.sha256(f"fz-mutants-{seed}-{count}".encode()).digest()
              for count in range(1 << 15)]
    path.write_bytes(b"".join(blocks))


def shuf(keys, count, source):
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    return [key for key in result.stdout.splitlines() if key]


def first_seed(test):
    """Return the first seed of a test's committed manifest, which a new row runs on."""
    listing = subprocess.run(["git", "ls-tree", "-r", "--name-only", "HEAD", "dv"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split()
    found = [path for path in listing if pathlib.PurePath(path).name == f"{test}.test"]
    if len(found) != 1:
        raise SystemExit(f"error: {len(found)} manifests named {test}")
    seeds = re.search(r"(?m)^seeds:[ \t]*(\d+)", committed_text(found[0]))
    if not seeds:
        raise SystemExit(f"error: {found[0]} has no seeds")
    return seeds.group(1)


def read_table():
    if not TABLE.exists():
        return [], []
    comments = []
    rows = []
    with TABLE.open() as handle:
        body = []
        for line in handle:
            (comments if line.startswith("#") else body).append(line)
        rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    return comments, rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and add them to the table")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kind", choices=["both", "control", "data"], default="both",
                        help="draw half of each kind, or only one kind to replace a removed row")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--units", nargs="+", metavar="UNIT",
                        help="draw only from these units (default every unit)")
    args = parser.parse_args()

    comments, existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}
    known_units = {unit for unit, _, _ in UNITS}
    if args.units and not set(args.units) <= known_units:
        print(f"error: unknown units {sorted(set(args.units) - known_units)}")
        return 1
    candidates = [row for row in candidate_lines(args.units)
                  if (row["file"], str(row["line"])) not in taken]
    if args.list:
        for row in candidates:
            print(f"{row['kind']:8} {row['file']}:{row['line']}: {row['text'].strip()}")
        return 0

    # Draw half the lines from control logic and half from data paths
    source = ROOT / "build" / "mutants" / f"random_source_{args.seed}"
    random_source(args.seed, source)
    keyed = {f"{row['file']}:{row['line']}": row for row in candidates}
    drawn = []
    if args.kind == "both":
        shares = (("control", (args.count + 1) // 2), ("data", args.count // 2))
    else:
        shares = ((args.kind, args.count),)
    for kind, count in shares:
        keys = sorted((key for key, row in keyed.items() if row["kind"] == kind),
                      key=lambda key: (key.split(":")[0], int(key.split(":")[1])))
        if len(keys) < count:
            print(f"error: only {len(keys)} {kind} lines left for {count}")
            return 1
        picked = shuf(keys, count, source)
        drawn += [keyed[key] for key in picked]
        print(f"drew {count} {kind} lines from {len(keys)}", flush=True)

    # Name each fault and add the rows
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])
    for row in drawn:
        operator, text = mutate(row)
        if text.strip() == row["text"].strip():
            print(f"error: {row['file']}:{row['line']} is unchanged by {operator}")
            return 1
        existing.append({"id": f"M{next_id:02d}", "unit": row["unit"], "kind": row["kind"],
                         "file": row["file"], "line": str(row["line"]),
                         "old": row["text"].strip(), "new": text.strip(),
                         "test": row["test"], "seed": first_seed(row["test"]),
                         "simulator": "default", "waiver": ""})
        print(f"M{next_id:02d} {row['unit']:12} {row['kind']:8} {operator:16} "
              f"{row['file']}:{row['line']}", flush=True)
        next_id += 1

    # Write the table, keeping the notes of earlier draws
    revision = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                              capture_output=True, text=True).stdout.strip() or "unknown"
    if not comments:
        comments = [
            "# Deliberate test bugs. Each row is a fault applied by dv/mutants/run.py to a copy\n",
            "# of the RTL under build/mutants/, never to the product.\n",
            "# Generated by dv/mutants/draw.py; later draws only add rows. The waiver column is\n",
            "# filled in by hand, and dv/mutants/run.py --record-seeds writes the killing seed.\n",
        ]
    scope = f" from units {' '.join(args.units)}" if args.units else ""
    comments.append(f"# Draw with seed {args.seed}{scope} at commit {revision}: "
                    f"{len(drawn)} row{'' if len(drawn) == 1 else 's'} from M{next_id - len(drawn):02d}\n")
    with TABLE.open("w") as handle:
        handle.writelines(comments)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, escapechar="\\")
        writer.writeheader()
        writer.writerows(existing)
    print(f"table has {len(existing)} rows", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
