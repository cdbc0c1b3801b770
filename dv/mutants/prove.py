#!/usr/bin/env python3
# Mutant equivalence proof

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants" / "proofs"
BUILD_LISTS = {"small": "rtl/fz_small.f", "large": "rtl/fz_large.f"}
RESET_MARK = "from reset"
RESET_DEPTH = 20
RESET_TIMEOUT = 900
MITER_ONLY = False
SYNC_RESET_MAP = ROOT / "dv" / "mutants" / "equiv" / "sync_reset_map.v"

# Processor time of the tools that each thread has run
USAGE = threading.local()

# Unmutated sources with the clock gate held open, and the elaborated copies of them,
# shared by every step of one run
PRISTINE = {"folder": None}
ELABORATED = {}
ELABORATED_LOCK = threading.Lock()


class Level:
    """Where and how a row is proved from reset."""

    def __init__(self, top, build="large", parameters=None, engine="pdr", qualified=None,
                 ignored=None, multiclock=False, mutate=True, expose=False, depth=RESET_DEPTH,
                 environment=None, monitors=None, assertion=None, invariants=None,
                 reduced=False, cut=None, watch=None, cone=False):
        self.top = top
        self.build = build
        self.parameters = parameters or {}
        self.engine = engine
        self.qualified = qualified or {}
        self.ignored = ignored or {}
        self.multiclock = multiclock
        self.mutate = mutate
        self.expose = expose
        self.depth = depth
        self.environment = environment or {}
        self.monitors = monitors or []
        self.assertion = assertion
        self.invariants = invariants or []
        self.reduced = reduced
        self.cut = cut or []
        self.watch = watch or []
        self.cone = cone


# Register request (fz_reg_req_t): valid in bit 49 above write, address and data
REQUEST_FIELDS = "mask:{{1'b1, {{49{{`{0}`[49]}}}}}}"

# Register response (fz_reg_rsp_t) as its requester reads it: ready in bit 33 while the
# request is valid, then error and read data while ready
WINDOW_RESPONSE = "mask:{{{1}, {{33{{{1} && `{0}`[33]}}}}}}"


# Streams of the 4-stream proof build that have left FREE, one bit per stream. The
# flattened state array holds stream 0 in its top bits.
OPENED_STREAMS = "mask:{" + ", ".join(
    f"(`state_q`[{3 * (3 - stream) + 2}:{3 * (3 - stream)}] != 3'd0)"
    for stream in reversed(range(4))) + "}"


# Streams of the same build in FREE, one bit per stream
FREE_STREAMS = "{" + ", ".join(
    f"(`state_q`[{3 * (3 - stream) + 2}:{3 * (3 - stream)}] == 3'd0)"
    for stream in reversed(range(4))) + "}"


def none_free(streams):
    """A condition that no stream of a one-hot or mask is in FREE."""
    return f"(({streams}) & {FREE_STREAMS}) == 4'd0"


# Every pick, list and pipeline entry that can move a stream's state names a stream that
# has left FREE. A stream leaves FREE only by an OPEN and never returns before a reset, so
# each of these holds in the cycle after it is set. The weight stages hold stream 0 in the
# top bits, like the state array, and a queue entry is live while its distance from the
# read pointer is below the count.
QUEUE = "u_weight.u_queue"
NO_PICK_OF_FREE = [
    none_free("`u_admit.listed_q`"),
    *(f"!`u_weight.stage_valid_q`[{stage}] || "
      + none_free(f"4'd1 << `u_weight.stage_stream_q`[{2 * (3 - stage) + 1}:{2 * (3 - stage)}]")
      for stage in range(4)),
    f"(`{QUEUE}.count_q` <= 3'd4) && "
    f"(`{QUEUE}.write_ptr_q` == `{QUEUE}.read_ptr_q` + `{QUEUE}.count_q`[1:0])",
    *(f"({{1'b0, 2'd{entry} - `{QUEUE}.read_ptr_q`}} >= `{QUEUE}.count_q`) || "
      + none_free(f"4'd1 << `{QUEUE}.storage_q[{entry}]`")
      for entry in range(4)),
    none_free("`u_decrease.pause_pick_q`"),
    none_free("`u_decrease.paused_pick_q`"),
    none_free("`u_decrease.resume_pick_q`"),
    none_free("`u_release.release_onehot_q`"),
    "!`u_timeout.scan_eligible_q` || " + none_free("`u_timeout.scan_onehot_q`")]


# Set from the cycle after the merge's first start
STARTED = ["reg started_q;",
           "always @(posedge clk or negedge rst_n)",
           "  if (!rst_n) started_q <= 1'b0;",
           "  else if (walk_merge_start) started_q <= 1'b1;"]


def ram_cut(*instances, qualified=None):
    """Options that cut RAM instances out of a step.

    Both copies read the same free data from each cut RAM, and the proof compares
    every input the RAM would act on instead, its address only while enabled and
    its write data only while writing.
    """
    watched = dict(qualified or {})
    for ram in instances:
        watched[f"{ram}.addr"] = f"`{ram}.enable`"
        watched[f"{ram}.wdata"] = f"`{ram}.enable` && `{ram}.write`"
    return {"cut": [f"{ram}.rdata" for ram in instances],
            "watch": [f"{ram}.{port}" for ram in instances
                      for port in ("enable", "write", "addr", "wdata")],
            "qualified": watched}


def exposed(top, build="small", **options):
    """A step with every flop compared, which makes the claim nearly inductive."""
    return Level(top, build=build, expose=True, **options)


# Rows proved from reset, each by one or more steps. The first step builds the
# miter at the module of the line, or at a parent that masks the fault. A field
# that the interface leaves undefined while its valid is low is compared only
# while the valid is high, and a further step then shows that its one reader
# ignores it while the valid is low. With every flop exposed, each flop is
# compared too, which brings the claim close to an inductive one; such a flop
# may be compared under a condition, which only adds a claim to prove and never
# hides a difference at the ports. OPEN_LEVELS holds the steps of rows that have
# not been proved yet. The mutant runner skips them, and this script runs them
# when you name their rows.
#
# A cone step keeps only the watched wires of a large parent as outputs, fed by its cut
# wires, to prove the glue between the modules of the other steps. M07's repair response
# returns to the mutated register file, which takes it as an ignored input under the
# condition that the response steps prove. The request comes from registers, so each
# claim in a cycle rests on the other one in earlier cycles only.
RESET_LEVELS = {
    "M39": [Level("fz_node_mbist_engine", build="small", engine="dprove", qualified={
                "engine_data_memory": "engine_data_issue",
                "engine_ra_free_rows": "engine_ra_clear",
                "engine_ra_free_cols": "engine_ra_clear"}),
            Level("fz_node_mbist_data", build="small", engine="dprove", mutate=False,
                  ignored={"engine_data_memory": "engine_data_issue"}),
            Level("fz_node_ra_cam", build="small", engine="dprove", mutate=False,
                  ignored={"engine_ra_free_rows": "engine_ra_clear",
                           "engine_ra_free_cols": "engine_ra_clear"})],
    "M21": [Level("fz_router_alloc", build="small",
                  qualified={"alloc_output_vc": "mask:" + "{" + ", ".join(
                      f"{{2{{alloc_output_valid[{port}]}}}}" for port in reversed(range(5))) + "}"}),
            Level("fz_router_output", build="small", mutate=False,
                  ignored={"alloc_output_vc": "alloc_output_valid"})],
    "M26": [exposed("fz_port_merge", qualified={"to_stream_q": "busy_q"})],
    "M30": [exposed("fz_stream_inject", reduced=True, qualified={
                "inject_buffer_row": "inject_buffer_read", "pair_q": "busy_q",
                "return_count_q": "return_q", "return_last_q": "return_q"}),
            exposed("fz_stream_buffer", reduced=True, mutate=False,
                    ignored={"inject_buffer_row": "inject_buffer_read"},
                    **ram_cut("u_even_bank", "u_odd_bank"))],
    "M32": [exposed("fz_governor", reduced=True, engine="induction", depth=1,
                    qualified={"gov_error_stream": "gov_error_valid"}),
            exposed("fz_stream_msg", reduced=True, engine="induction", depth=1, mutate=False,
                    ignored={"gov_error_stream": "gov_error_valid"})],
    "M38": [Level("fz_node_mbist_data", build="small",
                  qualified={"mbist_tile_mem_wdata": "mbist_tile_mem_read || mbist_tile_mem_write"})],
    "M42": [exposed("fz_lz_encoder", parameters={"WINDOW": 4},
                    qualified={"parse_equal_q": "parse_valid_q"})],
    "M46": [exposed("fz_fuse_merge", reduced=True,
                    **ram_cut("u_merge_ram", qualified={"next_tile_q": "next_any_q"}))],
    "M47": [Level("fz_lz_decoder", build="small",
                  assertion="dv/mutants/equiv/fz_lz_decoder_idle.sv"),
            exposed("fz_fuse_merge", reduced=True, engine="induction", depth=1,
                    monitors=STARTED, environment={
                "decoder_merge_valid": "started_q"}, invariants=[
                    "started_q || (state_q == 3'd0)", "!started_q || (ready_q == (acc_count_q <= 4'd8))"],
                    **ram_cut("u_merge_ram", qualified={
                        "merge_decoder_ready": "started_q && decoder_merge_valid",
                        "acc_count_q": "started_q", "ready_q": "started_q"})),
            exposed("fz_lz_decoder", parameters={"WINDOW": 4}, engine="induction", depth=1,
                    mutate=False, ignored={"out_ready": "out_valid"})],
    "M53": [Level("fz_node_regs", build="small",
                  qualified={"regs_resp_length": "regs_resp_request && regs_resp_read"}),
            Level("fz_node_resp", build="small", mutate=False,
                  ignored={"regs_resp_length": "regs_resp_request && regs_resp_read"})],
    "M07": [exposed("fz_regs", engine="induction", depth=1, qualified={
                "window_req_q": "mask:{50{window_busy_q}}",
                **{port: REQUEST_FIELDS.format(port)
                   for port in ("regs_repair_req", "regs_gov_req", "regs_stream_req")}},
                    ignored={"repair_regs_rsp": WINDOW_RESPONSE.format(
                        "repair_regs_rsp", "`regs_repair_req`[49]")},
                    invariants=["window_busy_q == `window_req_q`[49]",
                                "!(window_repair_q && window_tile_q) && !(window_repair_q && window_stream_q)"
                                " && !(window_tile_q && window_stream_q)"]),
            exposed("fz_governor_tiles", reduced=True, engine="induction", depth=1, mutate=False,
                    ignored={"regs_gov_req": REQUEST_FIELDS.format("regs_gov_req")}),
            exposed("fz_stream_stats", reduced=True, engine="induction", depth=1, mutate=False,
                    ignored={"regs_stream_req": REQUEST_FIELDS.format("regs_stream_req")}),
            exposed("fz_fuse_regs", reduced=True, engine="induction", depth=1, mutate=False,
                    ignored={"regs_reader_req": REQUEST_FIELDS.format("regs_reader_req")},
                    qualified={"reader_regs_rsp": WINDOW_RESPONSE.format(
                        "reader_regs_rsp", "`regs_reader_req`[49]"),
                        "rdata_q": "ready_q", "error_q": "ready_q"}),
            exposed("fz_fuse_prog", reduced=True, engine="induction", depth=1, mutate=False,
                    ignored={"regs_prog_req": REQUEST_FIELDS.format("regs_prog_req")}),
            Level("fz_ctrl", build="small", reduced=True, engine="induction", depth=1,
                  mutate=False, cone=True,
                  cut=["regs_repair_req", "regs_repair_reader", "reader_regs_rsp", "prog_regs_rsp"],
                  watch=["repair_regs_rsp", "regs_reader_req", "regs_prog_req"],
                  ignored={"regs_repair_req": REQUEST_FIELDS.format("regs_repair_req"),
                           "reader_regs_rsp": WINDOW_RESPONSE.format(
                               "reader_regs_rsp", "`regs_reader_req`[49]")},
                  qualified={"repair_regs_rsp": WINDOW_RESPONSE.format(
                      "repair_regs_rsp", "`regs_repair_req`[49]"),
                      **{port: REQUEST_FIELDS.format(port)
                         for port in ("regs_reader_req", "regs_prog_req")}})],
    "M34": [exposed("fz_governor", reduced=True, engine="induction", depth=1,
                    invariants=NO_PICK_OF_FREE, qualified={"end_injected_q": OPENED_STREAMS})],
    "M35": [exposed("fz_governor", reduced=True, engine="induction", depth=1,
                    invariants=NO_PICK_OF_FREE, qualified={"mbist_q": OPENED_STREAMS})],}

OPEN_LEVELS = {
    "M20": [exposed("fz_governor_weight", qualified={"row_q": "state_q != 2'd0"})],
    "M22": [Level("fz_governor", build="small", engine="dprove")],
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
    code, _ = run_tool(["yosys", "-s", str(script)], ROOT, log, 600)
    if code is None:
        return False, "proof timed out"
    summary = status.read_text() if status.exists() else ""
    if code == 0 and "Equivalence successfully proven" in summary:
        return True, f"{module} proved equal at its default parameters ({build} build)"
    unproven = re.search(r"(\d+) unproven", log.read_text(errors="replace"))
    reason = f"{unproven.group(1)} unproven cells" if unproven else "yosys failed"
    return False, f"{module} not proved: {reason}"


def read_design(copy, level, name, directory):
    """Elaborate one copy of the sources and save it as RTLIL under the given name."""
    top = level.top
    overrides = " ".join(f"-G {key}={value}" for key, value in level.parameters.items())
    reduced = "-D FZ_PROOF " if level.reduced else ""
    script = directory / f"{name}.ys"
    script.write_text(
        f"read_slang -D SYNTHESIS {reduced}{overrides} --top {top} "
        f"-f {copy / BUILD_LISTS[level.build]} {copy / 'fz_clk_gate_open.sv'}\n"
        f"hierarchy -top {top}\n"
        "proc\n"
        "flatten\n"
        + (f"delete -port {top}/o:*\n" if level.cone else "")
        + "".join(f"expose -input w:{wire}\n" for wire in level.cut)
        + "".join(f"expose w:{wire}\n" for wire in level.watch)
        + "opt_clean\n"
        "memory -nomap\n"
        "memory_map\n"
        "opt_dff -nodffe -nosdff\n"
        "opt_clean\n"
        + f"{'expose -dff' + chr(10) if level.expose else ''}"
        f"rename {top} {name}_core\n"
        f"write_rtlil {directory / (name + '.il')}\n")
    code, _ = run_tool(["yosys", "-q", "-s", str(script)], copy, directory / f"{name}.log",
                       RESET_TIMEOUT)
    if code is None:
        raise subprocess.TimeoutExpired("yosys", RESET_TIMEOUT)
    return code == 0


def elaboration_key(level):
    return (level.top, level.build, tuple(sorted(level.parameters.items())), level.reduced,
            tuple(level.cut), tuple(level.watch), level.cone, level.expose)


def read_original(level, directory):
    """Elaborate the unmutated sources of a step once per run and copy them in as gold.il.

    Steps with the same module and elaboration options share one elaboration, because
    the qualified outputs, ignored inputs and invariants only change the wrapper.
    """
    key = elaboration_key(level)
    with ELABORATED_LOCK:
        entry = ELABORATED.setdefault(key, {"lock": threading.Lock(), "netlist": None,
                                            "index": len(ELABORATED)})
    with entry["lock"]:
        if entry["netlist"] is None:
            shared = BUILD / "original" / f"{level.top}_{entry['index']}"
            if shared.exists():
                shutil.rmtree(shared)
            shared.mkdir(parents=True)
            if not read_design(pristine(), level, "gold", shared):
                shutil.copyfile(shared / "gold.log", directory / "gold.log")
                return False
            entry["netlist"] = shared / "gold.il"
    shutil.copyfile(entry["netlist"], directory / "gold.il")
    return True


def pristine():
    """Return the unmutated sources with the clock gate held open, made once per run."""
    with ELABORATED_LOCK:
        if PRISTINE["folder"] is None:
            prepare_proofs(ROOT / "rtl")
        return PRISTINE["folder"]


def prepare_proofs(rtl):
    """Copy the unmutated RTL once for every proof of this run."""
    folder = BUILD / "original" / "src"
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(rtl, folder / "rtl")
    (folder / "rtl" / "fz_clk_gate.sv").write_text("")
    (folder / "fz_clk_gate_open.sv").write_text(OPEN_CLOCK_GATE)
    PRISTINE["folder"] = folder
    ELABORATED.clear()


def read_ports(netlist, module):
    """Return [(name, direction, width)] of a module in an RTLIL file, in port order."""
    ports = []
    inside = False
    for line in netlist.read_text().splitlines():
        words = line.split()
        if words[:2] == ["module", "\\" + module]:
            inside = True
        elif inside and words[:1] == ["end"] and not line.startswith(" "):
            break
        elif inside and words[:1] == ["wire"]:
            width = int(words[words.index("width") + 1]) if "width" in words else 1
            for direction in ("input", "output"):
                if direction in words:
                    order = int(words[words.index(direction) + 1])
                    ports.append((order, words[-1].lstrip("\\"), direction, width))
    return [(name, direction, width) for _, name, direction, width in sorted(ports)]


def verilog_name(name):
    """Escape a flattened or exposed name for Verilog."""
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def expression(text, outputs, names):
    """Name ports in a valid expression: `name` for any port, plain words for simple ones.

    An output stands for the module's own value, before qualification.
    """
    def port(name):
        if name not in names:
            return name
        return verilog_name(name + "_raw") if name in outputs else verilog_name(name)
    named = []

    def hold(match):
        named.append(port(match.group(1)))
        return f"\x00{len(named) - 1}\x00"
    text = re.sub(r"`([^`]+)`", hold, text)
    text = re.sub(r"(?<![\\\w'])([A-Za-z_]\w*)\b", lambda match: port(match.group(1)), text)
    return re.sub(r"\x00(\d+)\x00", lambda match: named[int(match.group(1))], text)


def write_view(level, name, directory):
    """Wrap a copy for the miter.

    A qualified output reads zero while its valid expression is low, or is
    masked bit by bit when the expression starts with "mask:". An ignored input
    of the second copy takes a free value of its own while its valid expression
    is low, so the proof shows that the module never looks at it then.
    """
    ports = read_ports(directory / f"{name}.il", f"{name}_core")
    outputs = {port for port, direction, _ in ports if direction == "output"}
    inputs = {port for port, direction, _ in ports if direction == "input"}
    names = outputs | inputs
    missing = [port for port in level.qualified if port not in outputs] \
        + [port for port in list(level.ignored) + list(level.environment) if port not in inputs]
    if missing:
        raise RuntimeError(f"{level.top} has no port {', '.join(missing)}")
    declarations = []
    body = []
    for port, direction, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        declarations.append(f"    {direction} wire {vector}{verilog_name(port)}")
        if port in level.ignored:
            declarations.append(f"    input wire {vector}{verilog_name(port + '_other')}")
        if direction == "output":
            body.append(f"  wire {vector}{verilog_name(port + '_raw')};")

    # Connect the core, freeing the ignored inputs of the second copy
    connections = []
    for port, direction, _ in ports:
        if direction == "output":
            connections.append(f"      .{verilog_name(port)}({verilog_name(port + '_raw')})")
        elif port in level.ignored and name == "gate":
            rule = level.ignored[port]
            mine = verilog_name(port)
            other = verilog_name(port + "_other")
            if rule.startswith("mask:"):
                mask = expression(rule[len("mask:"):], outputs, names)
                width = next(size for label, _, size in ports if label == port)
                kept = verilog_name(port + "_kept")
                body.append(f"  wire [{width - 1}:0] {kept} = {mask};")
                connections.append(f"      .{mine}(({mine} & {kept}) | ({other} & ~{kept}))")
            else:
                valid = expression(rule, outputs, names)
                connections.append(f"      .{mine}(({valid}) ? {mine} : {other})")
        elif port in level.environment:
            # Both copies see the input only while the environment allows it
            allowed = expression(level.environment[port], outputs, names)
            width = next(size for label, _, size in ports if label == port)
            connections.append(f"      .{verilog_name(port)}(({allowed}) ? {verilog_name(port)} "
                               f": {width}'d0)")
        else:
            connections.append(f"      .{verilog_name(port)}({verilog_name(port)})")
    body.extend(f"  {line}" for line in level.monitors)

    # Compare each monitor flop too, so an induction step starts with them equal
    for monitor in re.findall(r"^reg (\w+);", "\n".join(level.monitors), re.MULTILINE):
        declarations.append(f"    output wire {monitor}_monitor")
        body.append(f"  assign {monitor}_monitor = {monitor};")
    body.append(f"  {name}_core core (\n" + ",\n".join(connections) + "\n  );")

    # Qualify the outputs
    for port, direction, width in ports:
        if direction != "output":
            continue
        raw = verilog_name(port + "_raw")
        rule = level.qualified.get(port)
        if rule is None:
            body.append(f"  assign {verilog_name(port)} = {raw};")
        elif rule.startswith("mask:"):
            mask = expression(rule[len("mask:"):], outputs, names)
            kept = verilog_name(port + "_kept")
            body.append(f"  wire [{width - 1}:0] {kept} = {mask};")
            body.append(f"  assign {verilog_name(port)} = {raw} & {kept};")
        else:
            valid = expression(rule, outputs, names)
            body.append(f"  assign {verilog_name(port)} = ({valid}) ? {raw} : {width}'d0;")

    # An invariant of the original is an output that the first copy computes and
    # the second holds at one, so the miter proves it and the induction may use it
    for index, invariant in enumerate(level.invariants):
        declarations.append(f"    output wire invariant_{index}")
        holds = expression(invariant, outputs, names) if name == "gold" else "1'b1"
        body.append(f"  assign invariant_{index} = {holds};")
    text = f"module {name} (\n" + ",\n".join(declarations) + "\n);\n" \
        + "\n".join(body) + "\nendmodule\n"
    (directory / f"{name}_view.v").write_text(text)


def apply_fault(row, copy):
    """Put the row's new text into the copy, following a line that moved."""
    target = copy / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        elsewhere = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(elsewhere) != 1:
            return False
        number = elsewhere[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    target.write_text("\n".join(lines))
    return True


def engine_lines(level, depth):
    clocks = "multiclock on\n" if level.multiclock else ""
    if level.engine == "pdr":
        return f"mode prove\n{clocks}", "abc pdr\n"
    return f"mode prove\n{clocks}depth {depth}\n", "smtbmc yices\n"


def prove_from_reset(row, level, depth=RESET_DEPTH, timeout=RESET_TIMEOUT):
    """Prove the original and mutated design equal from reset with a miter.

    Both copies start in their reset state and share every input, reset included,
    so a reset in mid-traffic is covered. Flops without a reset start at zero in
    both copies. The clock gate is held open in both.
    """
    top = level.top
    directory = BUILD / f"{row['id']}_{top}"
    if directory.exists():
        shutil.rmtree(directory)
    directory.mkdir(parents=True)
    start = time.monotonic()
    try:
        if not read_original(level, directory):
            return False, f"{top} did not elaborate, see gold.log"

        # Apply the fault to a copy of its own. A check of the fault's reader
        # compares the original with itself.
        if level.mutate:
            gate = directory / "gate_src"
            shutil.copytree(pristine(), gate)
            if not apply_fault(row, gate):
                return False, f"old text not on line {row['line']}"
            if not read_design(gate, level, "gate", directory):
                return False, f"{top} did not elaborate, see gate.log"
        else:
            text = (directory / "gold.il").read_text()
            (directory / "gate.il").write_text(
                re.sub(r"(?m)^module \\gold_core$", r"module \\gate_core", text))
    except subprocess.TimeoutExpired:
        return False, f"{top} elaboration timed out"

    # Start every flop at its reset value, then build the miter
    for name in ("gold", "gate"):
        write_view(level, name, directory)
    miter = directory / "miter.ys"
    miter.write_text(
        f"read_rtlil {directory / 'gold.il'}\n"
        f"read_rtlil {directory / 'gate.il'}\n"
        f"read_verilog -sv {directory / 'gold_view.v'}\n"
        f"read_verilog -sv {directory / 'gate_view.v'}\n"
        "proc\n"
        "dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE\n"
        f"techmap -map {SYNC_RESET_MAP}\n"
        "setundef -zero -init\n"
        "setundef -zero -undriven\n"
        "setundef -zero\n"
        "miter -equiv -flatten -make_assert gold gate miter\n"
        "hierarchy -top miter\n"
        f"write_rtlil {directory / 'miter.il'}\n")
    code, _ = run_tool(["yosys", "-q", "-s", str(miter)], directory, directory / "miter.log",
                       RESET_TIMEOUT)
    if code != 0:
        return False, "the miter was not built, see miter.log"

    if MITER_ONLY:
        return False, f"{top} miter built, not proved"

    # Prove every output bit equal
    remaining = max(60, timeout - int(time.monotonic() - start))
    if level.engine == "dprove":
        output = run_dprove(directory, remaining)
        # The last verdict line is the answer for the whole miter
        verdicts = re.findall(r"Networks are (.*)", output or "")
        final = verdicts[-1] if verdicts else ""
        verdict = "TIMEOUT" if output is None else \
            "FAIL" if final.upper().startswith("NOT") else \
            "PASS" if final.startswith("equivalent") else "UNKNOWN"
    else:
        output = run_sby(level, depth, directory, remaining)
        status = re.search(r"DONE \((\w+), rc=", output or "")
        verdict = "TIMEOUT" if output is None else status.group(1) if status else "ERROR"
    seconds = time.monotonic() - start
    if verdict == "TIMEOUT":
        return False, f"{top} from reset undecided: no answer within {timeout} s"
    how = {"pdr": "by property directed reachability",
           "dprove": "by sequential equivalence of the AIGER miter"}.get(
               level.engine, f"by {depth}-induction")
    settings = [f"{level.build} build"] + [f"{key} {value}" for key, value in level.parameters.items()]
    if level.reduced:
        settings.append("2 x 2 mesh and 4 streams")
    where = f"{top} ({', '.join(settings)})"
    if verdict == "PASS":
        return True, f"{where} proved equal from reset {how} in {seconds:.0f} s"
    if verdict == "FAIL":
        trace = next(directory.glob("reset/engine_*/trace*.vcd"), None)
        found = f", counterexample {trace.relative_to(directory)}" if trace else ""
        return False, f"{where} differs from reset{found}"
    return False, f"{where} from reset undecided ({verdict}) after {seconds:.0f} s"


def prove_assertion(row, level, timeout=RESET_TIMEOUT):
    """Prove the immediate assertions of a wrapper around the original module from reset.

    Such a step shows a property of a neighbour that another step takes as given,
    for example that an input stays low until a start.
    """
    wrapper = ROOT / level.assertion
    top = wrapper.stem
    directory = BUILD / f"{row['id']}_{top}"
    if directory.exists():
        shutil.rmtree(directory)
    directory.mkdir(parents=True)
    copy = pristine()
    start = time.monotonic()
    script = directory / "design.ys"
    script.write_text(
        f"read_slang -D SYNTHESIS --top {top} -f {copy / BUILD_LISTS[level.build]} "
        f"{copy / 'fz_clk_gate_open.sv'} {wrapper}\n"
        f"hierarchy -top {top}\n"
        "proc\n"
        "flatten\n"
        "memory -nomap\n"
        "memory_map\n"
        "opt_clean\n"
        "dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE\n"
        "setundef -zero -init\n"
        "setundef -zero -undriven\n"
        "setundef -zero\n"
        f"write_rtlil {directory / 'design.il'}\n")
    if run_limited(["yosys", "-q", "-s", str(script)], copy, directory / "design.log",
                   timeout) is None:
        return False, f"{top} elaboration timed out"
    if not (directory / "design.il").exists():
        return False, f"{top} did not elaborate, see design.log"
    if MITER_ONLY:
        return False, f"{top} elaborated, not proved"
    config = directory / "assert.sby"
    config.write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\nread_rtlil design.il\n"
        f"prep -top {top}\n\n[files]\n{directory / 'design.il'}\n")
    remaining = max(60, timeout - int(time.monotonic() - start))
    output = run_limited(["sby", "-f", str(config)], directory, directory / "sby.log", remaining)
    seconds = time.monotonic() - start
    if output is None:
        return False, f"{top} undecided: no answer within {timeout} s"
    status = re.search(r"DONE \((\w+), rc=", output)
    verdict = status.group(1) if status else "ERROR"
    if verdict == "PASS":
        return True, f"{top} ({level.build} build) assertions proved from reset in {seconds:.0f} s"
    return False, f"{top} ({level.build} build) assertions not proved ({verdict})"


def processor_time():
    """Return the processor seconds of the tools that this thread has run."""
    return getattr(USAGE, "seconds", 0.0)


def run_tool(command, directory, log, seconds):
    """Run a command in its own process group and return (exit code, output).

    The code is None when the command ran out of time. The processor time of the
    command and of every child it waited for is added to the thread's count.
    """
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=directory, stdout=out,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        expired = threading.Event()

        # Stop the solver too, which runs in the same process group
        def expire():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(seconds, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    USAGE.seconds = processor_time() + usage.ru_utime + usage.ru_stime
    output = Path(log).read_text(errors="replace")
    return (None if expired.is_set() else process.returncode), output


def run_limited(command, directory, log, seconds):
    """Run a command, or return None when it runs out of time."""
    code, output = run_tool(command, directory, log, seconds)
    return None if code is None else output


def run_sby(level, depth, directory, seconds):
    mode, engine = engine_lines(level, depth)
    config = directory / "reset.sby"
    config.write_text(
        "[options]\n"
        f"{mode}"
        "\n"
        "[engines]\n"
        f"{engine}"
        "\n"
        "[script]\n"
        "read_rtlil miter.il\n"
        "prep -top miter\n"
        "setundef -zero\n"
        "\n"
        "[files]\n"
        f"{directory / 'miter.il'}\n")
    return run_limited(["sby", "-f", str(config)], directory, directory / "sby.log", seconds)


def run_dprove(directory, seconds):
    """Write the miter's trigger output as AIGER and check it with ABC's dprove."""
    script = directory / "aiger.ys"
    script.write_text(
        "read_rtlil gold.il\n"
        "read_rtlil gate.il\n"
        "read_verilog -sv gold_view.v\n"
        "read_verilog -sv gate_view.v\n"
        "proc\n"
        "dffinit -ff $adff Q ARST_VALUE -ff $adffe Q ARST_VALUE\n"
        f"techmap -map {SYNC_RESET_MAP}\n"
        "setundef -zero -init\n"
        "setundef -zero -undriven\n"
        "setundef -zero\n"
        "miter -equiv -flatten gold gate trigger_miter\n"
        "hierarchy -top trigger_miter\n"
        "async2sync\n"
        "dffunmap\n"
        "techmap\n"
        "opt_clean\n"
        "aigmap\n"
        "setundef -zero -undriven\n"
        "setundef -zero\n"
        "opt_clean\n"
        "write_aiger -zinit trigger.aig\n")
    started = time.monotonic()
    if run_limited(["yosys", "-q", "-s", str(script)], directory, directory / "aiger.log",
                   seconds) is None:
        return None
    left = max(30, seconds - int(time.monotonic() - started))
    return run_limited(["yosys-abc", "-c", "read_aiger trigger.aig; dprove -v"], directory,
                       directory / "dprove.log", left)


def prove_row(row, levels=None, timeout=RESET_TIMEOUT):
    """Prove a row by every step its levels ask for."""
    levels = levels or RESET_LEVELS.get(row["id"]) or OPEN_LEVELS.get(row["id"])
    if not levels:
        return prove(row)
    details = []
    for level in levels:
        if level.assertion:
            proved, detail = prove_assertion(row, level, timeout=timeout)
        else:
            proved, detail = prove_from_reset(row, level, depth=level.depth, timeout=timeout)
        details.append(detail)
        if not proved:
            return False, "; ".join(details)
    return True, "; ".join(details)


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent to the original RTL")
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--top", help="prove from reset at this module instead")
    parser.add_argument("--build", choices=sorted(BUILD_LISTS), default="large",
                        help="build whose defines apply with --top")
    parser.add_argument("--engine", choices=["pdr", "dprove", "induction"], default="pdr",
                        help="engine used with --top")
    parser.add_argument("-G", dest="parameters", action="append", default=[],
                        help="parameter override NAME=VALUE used with --top")
    parser.add_argument("--qualify", action="append", default=[],
                        help="compare output OUT only while EXPR holds, given as OUT=EXPR")
    parser.add_argument("--ignore", action="append", default=[],
                        help="free input IN of the second copy while EXPR is low, as IN=EXPR")
    parser.add_argument("--reader", action="store_true",
                        help="compare two unchanged copies, to check a reader of the field")
    parser.add_argument("--expose", action="store_true",
                        help="compare every flop as an output too")
    parser.add_argument("--depth", type=int, default=RESET_DEPTH,
                        help="induction depth used with --top and --engine induction")
    parser.add_argument("--reduced", action="store_true",
                        help="elaborate with FZ_PROOF (2 x 2 mesh, 4 streams) with --top")
    parser.add_argument("--multiclock", action="store_true",
                        help="the module used with --top has more than one clock")
    parser.add_argument("--timeout", type=int, default=RESET_TIMEOUT,
                        help="seconds allowed for one proof from reset")
    parser.add_argument("--miter-only", action="store_true",
                        help="build the miters and stop before the solver")
    parser.add_argument("--out", help="folder of the proof files (default build/mutants/proofs)")
    options = parser.parse_args()
    global MITER_ONLY, BUILD
    MITER_ONLY = options.miter_only
    if options.out:
        BUILD = Path(options.out).resolve()
    levels = None
    if options.top:
        levels = [Level(options.top, options.build,
                        dict(item.split("=", 1) for item in options.parameters), options.engine,
                        dict(item.split("=", 1) for item in options.qualify),
                        dict(item.split("=", 1) for item in options.ignore), options.multiclock,
                        not options.reader, options.expose, options.depth,
                        reduced=options.reduced)]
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
            proved, detail = prove_row(rows[ident], levels, options.timeout)
        except (OSError, RuntimeError, AttributeError) as error:
            proved, detail = False, str(error)
        print(f"{ident:4} {'equivalent' if proved else 'not proved'}: {detail}", flush=True)
        passed += proved
        failed += not proved
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
