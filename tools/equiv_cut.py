#!/usr/bin/env python3
"""Cut flops out of one module into boxes: those of other clocks, or registers named one by one."""

import argparse
import gzip
import re
import sys
import zlib
from pathlib import Path

BOX = "fz_equiv_cut"
BOX_TEXT = (f"(* blackbox *)\nmodule {BOX}(clock, next, clear, preset, state);\n"
            "  input clock;\n  input next;\n  input clear;\n  input preset;\n  output state;\nendmodule\n")

TOKEN = re.compile(r"\s*(\\\S+|[A-Za-z_$][\w$]*|\d+'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\d+|[{}\[\]:,()~.#=])")
SUFFIX = re.compile(r"\$_[A-Z0-9_]+$")
RANGE = re.compile(r"^\s*(input|output|inout|wire|reg)\s+(?:signed\s+)?(?:\[(-?\d+):(-?\d+)\]\s*)?(\\\S+|[\w$]+)\s*$")
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$\\]+)\s*(#\s*\(.*\))?\s*(\\\S+|[\w$]+)\s*\((.*)\)\s*$", re.S)

# Outputs of the word cells of a reference
WORD_OUTPUTS = {"Y", "Q", "X", "CO", "RD_DATA"}
# Flops of a reference that can be cut
WORD_FLOPS = {"$dff", "$adff", "$dffe", "$adffe"}


class CutError(Exception):
    pass


def tokens(text):
    found = []
    position = 0
    text = text.rstrip()
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise CutError(f"cannot read '{text[position:position + 40]}'")
        found.append(match.group(1))
        position = match.end()
    return found


def plain(name):
    return name[1:] if name.startswith("\\") else name


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else f"\\{name} "


def constant_bits(token):
    width, _, rest = token.partition("'")
    base = rest.lstrip("sS")[0].lower()
    digits = rest.lstrip("sS")[1:].replace("_", "")
    width = int(width)
    if any(c in "xXzZ?" for c in digits):
        if base != "b":
            raise CutError(f"constant {token} is not read")
        bits = [f"1'b{c.lower()}" for c in reversed(digits)]
    else:
        value = int(digits, {"b": 2, "h": 16, "d": 10, "o": 8}[base])
        bits = [f"1'b{(value >> i) & 1}" for i in range(width)]
    return (bits + ["1'b0"] * width)[:width]


class Module:
    """One flat module, held as statements, with the bits of every net."""

    def __init__(self, text):
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        header, _, body = text.partition(";")
        if not header.strip().startswith("module"):
            raise CutError("no module header")
        self.header = header.strip() + ";"
        self.name = plain(tokens(header.strip()[len("module"):])[0])
        body = body[:body.rindex("endmodule")]
        self.statements = [statement.strip() for statement in body.split(";") if statement.strip()]
        self.ranges = {}
        self.inputs = set()
        for statement in self.statements:
            match = RANGE.match(statement)
            if match:
                kind, high, low, name = match.groups()
                name = plain(name)
                self.ranges[name] = None if high is None else (int(high), int(low))
                if kind == "input":
                    self.inputs.add(name)

    def net_bits(self, name):
        if name not in self.ranges:
            raise CutError(f"net {name} is not declared")
        bounds = self.ranges[name]
        if bounds is None:
            return [(name, None)]
        high, low = bounds
        step = 1 if high >= low else -1
        return [(name, index) for index in range(low, high + step, step)]

    def bits(self, text):
        """The bits of a connection, least significant first."""
        words = tokens(text)
        bits, position = self._expression(words, 0)
        if position != len(words):
            raise CutError(f"cannot read connection '{text}'")
        return bits

    # Walk the words by position, because the concatenations of a stage run to
    # thousands of parts
    def _expression(self, words, position):
        if position == len(words):
            return [], position
        head = words[position]
        if head == "{":
            parts = []
            position += 1
            while True:
                part, position = self._expression(words, position)
                parts.append(part)
                if position == len(words):
                    raise CutError("open concatenation")
                if words[position] == ",":
                    position += 1
                    continue
                if words[position] == "}":
                    position += 1
                    break
                raise CutError(f"cannot read '{words[position]}' in a concatenation")
            return [bit for part in reversed(parts) for bit in part], position
        if "'" in head:
            return constant_bits(head), position + 1
        if re.fullmatch(r"\d+", head):
            raise CutError(f"unsized constant {head}")
        name = plain(head)
        position += 1
        if not (position < len(words) and words[position] == "["):
            return self.net_bits(name), position
        if name not in self.ranges:
            raise CutError(f"net {name} is not declared")
        bounds = self.ranges[name]
        # Take the selected bits alone, because a wide net of a stage holds tens of thousands
        select = words[position:position + 5]
        if len(select) >= 3 and select[2] == "]":
            high = low = int(select[1])
            position += 3
        elif len(select) == 5 and select[2] == ":" and select[4] == "]":
            high, low = int(select[1]), int(select[3])
            position += 5
        else:
            raise CutError(f"cannot read the select of {name}")
        if bounds is None or not all(min(bounds) <= index <= max(bounds) for index in (high, low)):
            raise CutError(f"select out of the range of {name}")
        step = 1 if high >= low else -1
        return [(name, index) for index in range(low, high + step, step)], position


def instance(statement):
    """Type, parameters, name and pin connections of an instance, or None."""
    if re.match(r"^\s*(input|output|inout|wire|reg|assign)\b", statement):
        return None
    match = INSTANCE.match(statement)
    if not match:
        raise CutError(f"cannot read statement '{statement[:80]}'")
    kind, parameters, name, pins = match.groups()
    connections = {}
    for pin in re.finditer(r"\.\s*(\\\S+|[\w$]+)\s*\(", pins):
        depth = 1
        position = pin.end()
        while depth:
            if pins[position] == "(":
                depth += 1
            elif pins[position] == ")":
                depth -= 1
            position += 1
        connections[plain(pin.group(1))] = pins[pin.end():position - 1].strip()
    values = {}
    if parameters:
        for parameter in re.finditer(r"\.(\w+)\s*\(([^()]*)\)", parameters):
            values[parameter.group(1)] = parameter.group(2).strip()
    return plain(kind), values, plain(name), connections


def liberty_cells(paths):
    """Pin directions, pin functions and the flop of each cell of the libraries."""
    cells = {}
    for path in paths:
        opener = gzip.open if str(path).endswith(".gz") else open
        with opener(path, "rt") as handle:
            cell = None
            stack = []
            for line in handle:
                line = line.split("/*")[0]
                group = re.match(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{", line)
                if group:
                    kind, argument = group.group(1), group.group(2).strip().strip('"')
                    stack.append((kind, argument))
                    if kind == "cell":
                        cell = {"pins": {}, "functions": {}, "flop": None, "other": False}
                        cells[argument] = cell
                    elif cell is not None and kind == "ff":
                        cell["flop"] = {"vars": [name.strip() for name in argument.split(",")]}
                    elif cell is not None and kind in ("latch", "statetable", "ff_bank", "latch_bank"):
                        cell["other"] = True
                    if line.count("}") > line.count("{") - 1:
                        stack.pop()
                    continue
                attribute = re.match(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;', line)
                if attribute and stack and cell is not None:
                    key, value = attribute.group(1), attribute.group(2).strip()
                    kind, argument = stack[-1]
                    if kind in ("pin", "bus") and key == "direction":
                        cell["pins"][argument] = value
                    elif kind in ("pin", "bus") and key == "function":
                        cell["functions"][argument] = value
                    elif kind == "ff" and key in ("clocked_on", "next_state", "clear", "preset"):
                        cell["flop"][key] = value
                    elif kind == "cell" and key == "clock_gating_integrated_cell":
                        cell["other"] = True
                for _ in range(line.count("}") - line.count("{")):
                    if stack:
                        kind, _argument = stack.pop()
                        if kind == "cell":
                            cell = None
    return cells


def box_ports(paths):
    """Port directions of the black boxes in the box files."""
    ports = {}
    for path in paths:
        for match in re.finditer(r"module\s+(\\\S+|[\w$]+)\s*\(?(.*?)endmodule", path.read_text(), re.S):
            directions = {}
            for port in re.finditer(r"^\s*(input|output|inout)\s+(?:\[[^\]]*\]\s*)?(\\\S+|[\w$]+)\s*;",
                                    match.group(2), re.M):
                directions[plain(port.group(2))] = port.group(1)
            ports[plain(match.group(1))] = directions
    return ports


def read_merges(path, prefix):
    """Registers that synthesis merged into another, by name within the module."""
    merges = {}
    for line in path.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) >= 3 and fields[1] == "merged" and fields[0].startswith(prefix):
            target = SUFFIX.sub("", fields[2])
            if not target.startswith(prefix):
                raise CutError(f"{fields[0]} is merged into {target} outside {prefix}")
            merges[fields[0][len(prefix):]] = target[len(prefix):]
    return merges


def pin_term(expression, pins):
    """A Verilog term for a Liberty pin or its negation."""
    match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", expression)
    if not match or match.group(2) not in pins:
        raise CutError(f"cannot read the Liberty expression '{expression}'")
    return match.group(1) == "!", match.group(2)


class Cutter:
    def __init__(self, module, cells, boxes, golden):
        self.module = module
        self.cells = cells
        self.boxes = boxes
        self.golden = golden
        self.count = 0
        self.extra = []
        self.declared = []
        self.states = {}
        self.boxes_by_name = {}

    def is_output(self, kind, pin):
        if self.golden and kind.startswith("$"):
            return pin in WORD_OUTPUTS
        if kind in self.cells:
            return self.cells[kind]["pins"].get(pin) == "output"
        if kind in self.boxes:
            return self.boxes[kind].get(pin) == "output"
        raise CutError(f"cell {kind} is neither in the libraries nor among the boxes")

    def drivers(self):
        """The drivers of each bit: instances and assigned bits."""
        driven = {}
        for number, statement in enumerate(self.module.statements):
            if statement.startswith("assign"):
                left, _, right = statement[len("assign"):].partition("=")
                targets = self.module.bits(left)
                try:
                    sources = self.module.bits(right)
                except CutError:
                    sources = None
                if sources is not None and len(sources) == len(targets):
                    for target, source in zip(targets, sources):
                        driven[target] = ("bits", [source])
                else:
                    names = [plain(word) for word in tokens(right) if plain(word) in self.module.ranges]
                    every = [bit for name in names for bit in self.module.net_bits(name)]
                    for target in targets:
                        driven[target] = ("bits", every)
                continue
            found = instance(statement)
            if found is None:
                continue
            kind, _values, _name, connections = found
            inputs = []
            outputs = []
            for pin, text in connections.items():
                if not text:
                    continue
                (outputs if self.is_output(kind, pin) else inputs).append(self.module.bits(text))
            for bits in outputs:
                for bit in bits:
                    driven[bit] = ("cell", [bit for part in inputs for bit in part], kind)
        return driven

    def domain(self, bits, driven, clocks):
        """The clock inputs that reach these bits through any logic."""
        seen = set()
        found = set()
        todo = list(bits)
        while todo:
            bit = todo.pop()
            if bit in seen or not isinstance(bit, tuple):
                continue
            seen.add(bit)
            if bit[0] in self.module.inputs:
                if bit[0] in clocks:
                    found.add(bit[0])
                continue
            source = driven.get(bit)
            if source is None:
                continue
            if source[0] == "cell" and source[2] in self.boxes:
                raise CutError(f"a clock comes from the box {source[2]}")
            todo.extend(source[1])
        return found

    def wire(self, expression=None):
        self.count += 1
        name = f"_cut_{self.count}_"
        self.declared.append(f"wire {name}")
        if expression is not None:
            self.extra.append(f"assign {name} = {expression}")
        return name

    @staticmethod
    def text(bit):
        if isinstance(bit, str):
            return bit
        name, index = bit
        return escape(name) if index is None else f"{escape(name)}[{index}]"

    def box(self, name, clock, next_state, clear, preset, state):
        self.states[name] = state
        self.boxes_by_name[name] = (f"{BOX} {escape(name)} (.clock({clock}), .next({next_state}), .clear({clear}), "
                f".preset({preset}), .state({state}))")
        return self.boxes_by_name[name]

    def cut_word(self, kind, values, connections):
        """Boxes for each bit of a flop of a reference."""
        width = int(values.get("WIDTH", "1").split("'")[-1].lstrip("d"), 10)
        data = self.module.bits(connections["D"])
        state = self.module.bits(connections["Q"])
        clock = self.module.bits(connections["CLK"])[0]
        if len(data) != width or len(state) != width:
            raise CutError(f"a {kind} of width {width} has other widths at its pins")
        if any(isinstance(bit, str) for bit in state):
            raise CutError(f"a {kind} drives a constant")
        polarity = values.get("CLK_POLARITY", "1'h1").endswith("1")
        clock = self.text(clock) if polarity else self.wire(f"~{self.text(clock)}")
        enable = None
        if kind in ("$dffe", "$adffe"):
            enable = self.text(self.module.bits(connections["EN"])[0])
            if not values.get("EN_POLARITY", "1'h1").endswith("1"):
                enable = f"~{enable}"
        reset = None
        reset_bits = ["1'b0"] * width
        if kind in ("$adff", "$adffe"):
            reset = self.text(self.module.bits(connections["ARST"])[0])
            if not values.get("ARST_POLARITY", "1'h1").endswith("1"):
                reset = f"~{reset}"
            reset = self.wire(reset)
            reset_bits = constant_bits(values["ARST_VALUE"])
        lines = []
        names = []
        for index in range(width):
            bit = state[index]
            name = bit[0] if bit[1] is None else f"{bit[0]}[{bit[1]}]"
            names.append(name)
            next_state = self.text(data[index])
            if enable:
                next_state = self.wire(f"{enable} ? {next_state} : {self.text(bit)}")
            clear = reset if reset and reset_bits[index] == "1'b0" else "1'b0"
            preset = reset if reset and reset_bits[index] == "1'b1" else "1'b0"
            if reset and reset_bits[index] not in ("1'b0", "1'b1"):
                raise CutError(f"{name} resets to {reset_bits[index]}")
            lines.append(self.box(name, clock, next_state, clear, preset, self.text(bit)))
        return lines, names

    def split_word(self, kind, values, connections):
        """One cell for each bit of a kept flop of a reference, so that single bits can be joined."""
        width = int(values.get("WIDTH", "1").split("'")[-1].lstrip("d"), 10)
        state = self.module.bits(connections["Q"])
        pins = {pin: self.module.bits(text) for pin, text in connections.items() if text}
        lines = []
        for index in range(width):
            bit = state[index]
            if isinstance(bit, str):
                raise CutError(f"a {kind} drives a constant")
            name = bit[0] if bit[1] is None else f"{bit[0]}[{bit[1]}]"
            parameters = dict(values, WIDTH="32'd1")
            if "ARST_VALUE" in values:
                parameters["ARST_VALUE"] = constant_bits(values["ARST_VALUE"])[index].replace("'b", "'h")
            text = ", ".join(f".{key}({value})" for key, value in sorted(parameters.items()))
            ports = ", ".join(f".{pin}({self.text(bits[index] if pin in ('D', 'Q') else bits[0])})"
                              for pin, bits in sorted(pins.items()))
            self.count += 1
            line = f"\\{kind} #({text}) _cut_{self.count}_ ({ports})"
            self.states[name] = self.text(bit)
            self.boxes_by_name[name] = line
            lines.append(line)
        return lines

    def cut_cell(self, kind, name, connections):
        """A box for one flop cell of a netlist."""
        cell = self.cells[kind]
        flop = cell["flop"]
        pins = cell["pins"]
        variable, inverse = flop["vars"]
        nets = {}
        for pin, text in connections.items():
            bits = self.module.bits(text) if text else []
            if len(bits) > 1:
                raise CutError(f"pin {pin} of {name} has {len(bits)} bits")
            nets[pin] = self.text(bits[0]) if bits else None

        def term(expression):
            negate, pin = pin_term(expression, pins)
            if nets.get(pin) is None:
                raise CutError(f"pin {pin} of {name} is open")
            return f"~{nets[pin]}" if negate else nets[pin]

        negated, data_pin = pin_term(flop["next_state"], pins)
        clock = term(flop["clocked_on"])
        if clock.startswith("~"):
            clock = self.wire(clock)
        # The box holds the value loaded from the data pin, so a cell that
        # stores its complement swaps its clear and preset
        clear = self.wire(term(flop["clear"])) if "clear" in flop else "1'b0"
        preset = self.wire(term(flop["preset"])) if "preset" in flop else "1'b0"
        if negated:
            clear, preset = preset, clear
        state = self.wire()
        lines = [self.box(SUFFIX.sub("", name), clock, nets[data_pin], clear, preset, state)]
        for pin, function in cell["functions"].items():
            if nets.get(pin) is None or pins.get(pin) != "output":
                continue
            function = function.replace(" ", "")
            if function in (variable, f"!{inverse}"):
                inverted = negated
            elif function in (inverse, f"!{variable}"):
                inverted = not negated
            else:
                raise CutError(f"output {pin} of {kind} is '{function}'")
            self.extra.append(f"assign {nets[pin]} = {'~' if inverted else ''}{state}")
        return lines, [SUFFIX.sub("", name)]

    def run(self, keep, clocks, merges):
        driven = self.drivers()
        statements = []
        names = []
        kept = 0
        for statement in self.module.statements:
            found = instance(statement)
            if found is None:
                statements.append(statement)
                continue
            kind, values, name, connections = found
            if self.golden and kind in WORD_FLOPS:
                clock_pin = "CLK"
            elif not self.golden and kind in self.cells and self.cells[kind]["flop"]:
                clock_pin = pin_term(self.cells[kind]["flop"]["clocked_on"], self.cells[kind]["pins"])[1]
            elif (self.golden and kind.startswith("$") and ("CLK" in connections or "EN" in connections)
                  and kind not in ("$mux", "$pmux", "$bmux")) or (kind in self.cells and self.cells[kind]["other"]):
                pin = "CLK" if "CLK" in connections else next(iter(connections))
                domain = self.domain(self.module.bits(connections[pin]), driven, clocks)
                if domain - {keep}:
                    raise CutError(f"{kind} {name} on {' '.join(sorted(domain))} cannot be cut")
                statements.append(statement)
                continue
            else:
                statements.append(statement)
                continue
            domain = self.domain(self.module.bits(connections[clock_pin]), driven, clocks)
            if len(domain) > 1:
                raise CutError(f"flop {name} is clocked from {' and '.join(sorted(domain))}")
            if not domain or domain == {keep}:
                if self.golden:
                    statements.extend(self.split_word(kind, values, connections))
                else:
                    statements.append(statement)
                kept += 1
                continue
            if self.golden:
                lines, cut = self.cut_word(kind, values, connections)
            else:
                lines, cut = self.cut_cell(kind, name, connections)
            statements.extend(lines)
            names.extend(cut)
        # Join the flops that synthesis merged, as its record names them, so
        # that each flop of the candidate has one partner
        joined = []
        for name, target in sorted(merges.items()):
            if name in self.states and target in self.states:
                statements.remove(self.boxes_by_name[name])
                self.extra.append(f"assign {self.states[name]} = {self.states[target]}")
                if name in names:
                    names.remove(name)
                joined.append(f"{name} = {target}")
        # Declare the new wires ahead of their first use
        return self.declared + statements + self.extra, names, kept, joined


# Flops of the word cells of a reference or a synthesis stage, with their
# clear and preset pins
REGISTER_FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$dffsr", "$dffsre"}
# Word cells that hold state but cannot stand in a box
OTHER_STATE = {"$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe", "$dlatch", "$adlatch", "$dlatchsr", "$mem", "$mem_v2"}
STATEMENT = re.compile(r'\\\S+|/\*.*?\*/|//[^\n]*|\(\*.*?\*\)|"(?:\\.|[^"\\])*"|;', re.S)


def clean(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text).strip()


def statement_spans(text):
    """Start and end of each statement of the one module in a text, in the order of Module.statements."""
    header = None
    spans = []
    start = None
    for match in STATEMENT.finditer(text):
        if match.group() != ";":
            continue
        if header is None:
            header = match.end()
        elif clean(text[start:match.start()]):
            spans.append((start, match.start()))
        start = match.end()
    end = text.rindex("endmodule")
    if start is not None and text[start:end].strip():
        raise CutError("text after the last statement")
    return spans


def register_bits(name):
    """The net and index of a register name, such as u_sync.stage_q or u_sync.stage_q[1]."""
    match = re.fullmatch(r"(.+?)\[(\d+)\]", name)
    return (match.group(1), int(match.group(2))) if match else (name, None)


class RegisterCutter(Cutter):
    """Puts named registers into boxes, in a reference or a gate netlist.

    Everything else of the text stays as it was. A register of a reference is
    found by its output net, or by a net that an assign ties to it, and one of
    a gate netlist by the name of its flop cell.
    """

    def __init__(self, text, cells, golden):
        if len(re.findall(r"^\s*module\b", text, re.M)) != 1:
            raise CutError("the text holds other than one module")
        super().__init__(Module(text), cells, {}, golden)
        self.text_in = text
        self.spans = statement_spans(text)
        if len(self.spans) != len(self.module.statements):
            raise CutError(f"{len(self.spans)} statements found where the parser read {len(self.module.statements)}")

    def aliases(self):
        """Pairs of bits that an assign joins, each way."""
        pairs = {}
        for statement in self.module.statements:
            if not statement.startswith("assign"):
                continue
            left, _, right = statement[len("assign"):].partition("=")
            try:
                targets, sources = self.module.bits(left), self.module.bits(right)
            except CutError:
                continue
            if len(targets) != len(sources):
                continue
            for target, source in zip(targets, sources):
                if isinstance(target, tuple) and isinstance(source, tuple):
                    pairs.setdefault(target, set()).add(source)
                    pairs.setdefault(source, set()).add(target)
        return pairs

    def targets(self, registers):
        """Each bit of the module that carries a named register, with the name of that register bit."""
        found = {}
        for register in registers:
            net, index = register_bits(register)
            if net not in self.module.ranges:
                continue
            for bit in self.module.net_bits(net):
                if index is None or bit[1] == index:
                    found[bit] = net if bit[1] is None else f"{net}[{bit[1]}]"
        pairs = self.aliases()
        todo = list(found)
        while todo:
            bit = todo.pop()
            for other in pairs.get(bit, ()):
                if other not in found:
                    found[other] = found[bit]
                    todo.append(other)
        return found

    def cut_register(self, kind, values, connections, targets):
        """Boxes for the named bits of a word flop, and one flop cell for each other bit."""
        width = int(values.get("WIDTH", "1").split("'")[-1].lstrip("d"), 10)
        state = self.module.bits(connections["Q"])
        data = self.module.bits(connections["D"])
        if len(state) != width or len(data) != width:
            raise CutError(f"a {kind} of width {width} has other widths at its pins")
        clock = self.text(self.module.bits(connections["CLK"])[0])
        if not values.get("CLK_POLARITY", "1'h1").endswith("1"):
            clock = self.wire(f"~{clock}")
        enable = None
        if "EN" in connections:
            enable = self.text(self.module.bits(connections["EN"])[0])
            if not values.get("EN_POLARITY", "1'h1").endswith("1"):
                enable = f"~{enable}"
        reset = None
        if "ARST" in connections:
            reset = self.text(self.module.bits(connections["ARST"])[0])
            if not values.get("ARST_POLARITY", "1'h1").endswith("1"):
                reset = f"~{reset}"
            reset = self.wire(reset)
            reset_bits = constant_bits(values["ARST_VALUE"])
        clears = presets = None
        if "CLR" in connections:
            clears = self.module.bits(connections["CLR"])
            presets = self.module.bits(connections["SET"])

        def pin(bits, index, polarity):
            bit = self.text(bits[index])
            return bit if values.get(polarity, "1'h1").endswith("1") else self.wire(f"~{bit}")

        lines = []
        names = []
        for index in range(width):
            bit = state[index]
            if bit not in targets:
                continue
            name = targets[bit]
            names.append(name)
            next_state = self.text(data[index])
            if enable:
                next_state = self.wire(f"{enable} ? {next_state} : {self.text(bit)}")
            clear = preset = "1'b0"
            if reset:
                if reset_bits[index] not in ("1'b0", "1'b1"):
                    raise CutError(f"{name} resets to {reset_bits[index]}")
                clear, preset = (reset, "1'b0") if reset_bits[index] == "1'b0" else ("1'b0", reset)
            if clears:
                clear = pin(clears, index, "CLR_POLARITY")
                preset = pin(presets, index, "SET_POLARITY")
            state_net = self.wire()
            lines.append(self.box(name, clock, next_state, clear, preset, state_net))
            self.extra.append(f"assign {self.text(bit)} = {state_net}")
        # Keep the other bits as flops of one bit, each with the bits of its own pins
        for index in range(width):
            if state[index] in targets:
                continue
            parameters = dict(values, WIDTH="32'd1")
            if "ARST_VALUE" in values:
                parameters["ARST_VALUE"] = constant_bits(values["ARST_VALUE"])[index].replace("'b", "'h")
            ports = []
            for pin_name, text in sorted(connections.items()):
                bits = self.module.bits(text) if text else []
                wide = pin_name in ("D", "Q", "CLR", "SET") and len(bits) == width
                ports.append(f".{pin_name}({self.text(bits[index] if wide else bits[0])})" if bits else f".{pin_name}()")
            text = ", ".join(f".{key}({value})" for key, value in sorted(parameters.items()))
            self.count += 1
            lines.append(f"\\{kind} #({text}) _cut_{self.count}_ ({', '.join(ports)})")
        return lines, names

    def cut(self, registers):
        """Cut the named registers, and give the new text and the names of the cut bits."""
        targets = {} if not self.golden else self.targets(registers)
        wanted = {register_bits(register) for register in registers}
        replaced = {}
        names = []
        for number, statement in enumerate(self.module.statements):
            found = instance(statement)
            if found is None:
                continue
            kind, values, name, connections = found
            if self.golden:
                state = self.module.bits(connections["Q"]) if "Q" in connections and connections["Q"] else []
                if not any(bit in targets for bit in state):
                    continue
                if kind not in REGISTER_FLOPS:
                    raise CutError(f"{targets[next(bit for bit in state if bit in targets)]} is held by a {kind}")
                self.extra = []
                lines, cut = self.cut_register(kind, values, connections, targets)
            else:
                register = SUFFIX.sub("", name)
                net, index = register_bits(register)
                if (net, index) not in wanted and (net, None) not in wanted:
                    continue
                if kind not in self.cells or not self.cells[kind]["flop"]:
                    raise CutError(f"{register} is held by a {kind}, not a flop")
                self.extra = []
                lines, cut = self.cut_cell(kind, name, connections)
            replaced[number] = lines + self.extra
            names.extend(cut)
        for register in registers:
            net, index = register_bits(register)
            if not any(register_bits(name) == (net, index) or (index is None and register_bits(name)[0] == net)
                       for name in names):
                raise CutError(f"no flop holds {register}")
        if len(set(names)) != len(names):
            raise CutError("two flops cut under one name")
        for name in re.findall(r"\b_cut_\d+_", self.text_in):
            raise CutError(f"the net {name} is there already")

        parts = []
        position = 0
        for number, (start, end) in enumerate(self.spans):
            if number in replaced:
                parts.append(self.text_in[position:start])
                parts.append("\n" + "".join(f"  {line};\n" for line in self.declared + replaced[number]))
                self.declared = []
                position = end + 1
        parts.append(self.text_in[position:])
        return "".join(parts) + "\n" + BOX_TEXT, sorted(names)



# One net or one bit of a net, as a stage writes it
NET = re.compile(r"(\\\S+|[A-Za-z_$][\w$.]*)\s*(?:\[(\d+)\])?")
ASSIGN = re.compile(r"^\s*assign\s+(\\\S+\s|[\w$.]+(?:\s*\[\d+\])?)\s*=\s*(\\\S+\s|[\w$.]+(?:\s*\[\d+\])?)\s*;\s*$")
WORD_CELL = re.compile(r"^\s*\\(\$\w+)\s")


def net_bit(text):
    match = NET.fullmatch(text.strip())
    if not match:
        return None
    return plain(match.group(1)), None if match.group(2) is None else int(match.group(2))


def cut_stage(text, registers, known):
    """Cut the named registers out of one synthesis stage, line by line.

    A large stage is written in a short form, where a line that starts with ^
    or = repeats the line before it with other numbers, so no other line is
    touched: the flop's own line is removed and the boxes go at the end of the
    module. A register is found by the output net of its flop: its own name, a
    net that an assign ties to that name, or a net that held it in an earlier
    stage (known). Give the new text, the names of the cut bits and the output
    net of each.
    """
    targets = {}
    for register in registers:
        net, index = register_bits(register)
        targets[(net, index)] = register
    targets.update(known)
    pairs = {}
    lines = text.split("\n")
    for line in lines:
        match = ASSIGN.match(line)
        if match:
            left, right = net_bit(match.group(1)), net_bit(match.group(2))
            if left and right:
                pairs.setdefault(left, set()).add(right)
                pairs.setdefault(right, set()).add(left)
    todo = list(targets)
    while todo:
        bit = todo.pop()
        for other in pairs.get(bit, ()):
            if other not in targets:
                targets[other] = targets[bit]
                todo.append(other)

    def register_of(bit):
        if bit in targets:
            return targets[bit]
        if bit[1] is not None and (bit[0], None) in targets:
            return f"{targets[(bit[0], None)]}[{bit[1]}]"
        return None

    added = []
    removed = set()
    names = []
    outputs = {}
    count = 0

    def wire(expression):
        nonlocal count
        count += 1
        name = f"_cut_{count}_"
        added.append(f"  wire {name};")
        added.append(f"  assign {name} = {expression};")
        return name

    for number, line in enumerate(lines):
        kind = WORD_CELL.match(line)
        if not kind or ".Q(" not in line:
            continue
        found = instance(line.strip().rstrip(";"))
        if found is None:
            continue
        kind, values, _name, connections = found
        # An escaped name ends at white space, which the parser took off
        connections = {pin: f"{net} " if re.search(r"\\\S+$", net) else net for pin, net in connections.items()}
        state = net_bit(connections.get("Q", ""))
        name = register_of(state) if state else None
        if name is None:
            continue
        if kind not in REGISTER_FLOPS:
            raise CutError(f"{name} is held by a {kind}")
        if values.get("WIDTH", "32'd1") != "32'd1":
            raise CutError(f"{name} shares a flop of {values.get('WIDTH')} bits")
        if number + 1 < len(lines) and lines[number + 1][:1] in ("^", "="):
            raise CutError(f"the line after the flop of {name} repeats it in short form")

        def pin(key, polarity):
            net = connections[key]
            return net if values.get(polarity, "1'h1").endswith("1") else wire(f"~{net}")

        clock = pin("CLK", "CLK_POLARITY")
        next_state = connections["D"]
        if "EN" in connections:
            enable = pin("EN", "EN_POLARITY")
            next_state = wire(f"{enable} ? {next_state} : {connections['Q']}")
        clear = preset = "1'b0"
        if "ARST" in connections:
            reset = pin("ARST", "ARST_POLARITY")
            value = values["ARST_VALUE"].split("'")[-1].lstrip("hbd")
            if value not in ("0", "1"):
                raise CutError(f"{name} resets to {values['ARST_VALUE']}")
            clear, preset = (reset, "1'b0") if value == "0" else ("1'b0", reset)
        if "CLR" in connections:
            clear = pin("CLR", "CLR_POLARITY")
            preset = pin("SET", "SET_POLARITY")
        added.append(f"  {BOX} {escape(name)} (.clock({clock}), .next({next_state}), .clear({clear}), "
                     f".preset({preset}), .state({connections['Q']}));")
        removed.add(number)
        names.append(name)
        outputs[state] = name

    for register in registers:
        net, index = register_bits(register)
        if not any(register_bits(name) == (net, index) or (index is None and register_bits(name)[0] == net)
                   for name in names):
            raise CutError(f"no flop holds {register}")
    if len(set(names)) != len(names):
        raise CutError("two flops cut under one name")
    if re.search(r"\b_cut_\d+_", text):
        raise CutError("a net named _cut_<n>_ is there already")
    end = max(number for number, line in enumerate(lines) if line.strip() == "endmodule")
    kept = [line for number, line in enumerate(lines[:end]) if number not in removed]
    return "\n".join(kept + added + lines[end:]) + "\n" + BOX_TEXT, sorted(names), outputs

def join_equal(text, cells, golden):
    """Join flops whose clock, data, clear and preset are the same nets, until none is left.

    Such flops hold the same value from the first clear or clock edge of the
    reset on, and the proof starts from that reset.
    """
    joined = 0
    while True:
        module = Module(text)
        alias = {}
        for statement in module.statements:
            if statement.startswith("assign"):
                left, _, right = statement[len("assign"):].partition("=")
                try:
                    targets, sources = module.bits(left), module.bits(right)
                except CutError:
                    continue
                if len(targets) == len(sources):
                    alias.update(zip(targets, sources))

        def canonical(bit):
            seen = set()
            while bit in alias and bit not in seen:
                seen.add(bit)
                bit = alias[bit]
            return bit

        groups = {}
        for number, statement in enumerate(module.statements):
            found = instance(statement)
            if found is None:
                continue
            kind, values, name, connections = found
            if kind == BOX:
                outputs = {"state"}
            elif golden and kind in WORD_FLOPS and values.get("WIDTH") == "32'd1":
                outputs = {"Q"}
                name = plain(connections["Q"].split()[0]) + "".join(connections["Q"].split()[1:])
            elif not golden and kind in cells and cells[kind]["flop"]:
                outputs = {pin for pin, way in cells[kind]["pins"].items() if way == "output"}
                name = SUFFIX.sub("", name)
            else:
                continue
            key = (kind, tuple(sorted(values.items())),
                   tuple((pin, tuple(canonical(bit) for bit in module.bits(text)))
                         for pin, text in sorted(connections.items()) if pin not in outputs and text))
            groups.setdefault(key, []).append((name, number, connections, outputs))

        # Keep the flop of the first name in each group, so that both designs keep the same one
        drop = {}
        extra = []
        for members in groups.values():
            members.sort()
            _name, _number, kept, outputs = members[0]
            for _name, number, connections, _outputs in members[1:]:
                drop[number] = True
                for pin in outputs:
                    if connections.get(pin) and kept.get(pin):
                        extra.append(f"assign {connections[pin]} = {kept[pin]}")
        if not drop:
            return text, joined
        joined += len(drop)
        statements = [statement for number, statement in enumerate(module.statements) if number not in drop]
        text = write_module(module.header, statements + extra)


def write_module(header, statements):
    # An escaped name ends at white space, so one before a semicolon keeps its space
    escaped_end = re.compile(r"\\\S+$")
    body = "".join(f"  {statement}{' ;' if escaped_end.search(statement) else ';'}\n" for statement in statements)
    return f"{header}\n{body}endmodule\n"


def cut_domain(args):
    for option in ("netlist", "keep", "clocks", "output", "names"):
        if not getattr(args, option):
            print(f"cut: a cut of one clock domain needs --{option}", file=sys.stderr)
            return 1
    try:
        module = Module(args.netlist.read_text())
        cutter = Cutter(module, liberty_cells(args.liberty), box_ports(args.boxes), args.golden)
        merges = read_merges(args.merges, args.prefix) if args.merges else {}
        statements, names, kept, joined = cutter.run(args.keep, set(args.clocks), merges)
        text = write_module(module.header, statements)
        text, equal = join_equal(text, cutter.cells, args.golden)
    except (OSError, CutError, KeyError, ValueError, IndexError) as error:
        print(f"cut: {args.netlist.name}: {error}", file=sys.stderr)
        return 1
    if len(set(names)) != len(names):
        print(f"cut: {args.netlist.name}: two flops cut under one name", file=sys.stderr)
        return 1
    args.output.write_text(text)
    args.names.write_text("".join(f"{name}\n" for name in sorted(names)))
    print(f"cut: {module.name} in {args.netlist.name}: {kept} flops on {args.keep} kept, "
          f"{len(names)} flop bits of other clocks cut, {equal} flops joined to an equal one")
    for line in joined:
        print(f"cut: joined as synthesis merged them: {line}")
    return 0


def read_design(path):
    """The text of a design file, and the gzip header it came with, if any."""
    data = path.read_bytes()
    if data[:2] != b"\x1f\x8b":
        return data.decode(), None
    flags = data[3]
    position = 10
    if flags & 4:
        position += 2 + int.from_bytes(data[10:12], "little")
    for flag in (8, 16):
        if flags & flag:
            position = data.index(b"\0", position) + 1
    if flags & 2:
        position += 2
    return gzip.decompress(data).decode(), data[:position]


def write_design(path, text, header, length):
    """Write a design file as it came, plain or compressed under the same gzip header.

    A stage in short form keeps its length written out in full in the time
    field of its gzip header, and eqcheck leaves out a stage whose field does
    not match, so the field moves by the bytes that the cut added. The lines
    of the cut are written out in full.
    """
    data = text.encode()
    if header is None:
        path.write_bytes(data)
        return
    if header[3] & 2:
        header = header[:3] + bytes([header[3] & ~2]) + header[4:-2]
    full = int.from_bytes(header[4:8], "little")
    if full:
        full += len(data) - length
        if not 0 < full < 1 << 32:
            raise CutError(f"the length {full} does not fit the gzip header")
        header = header[:4] + full.to_bytes(4, "little") + header[8:]
    compressor = zlib.compressobj(6, zlib.DEFLATED, -15)
    body = compressor.compress(data) + compressor.flush()
    trailer = zlib.crc32(data).to_bytes(4, "little") + (len(data) & 0xFFFFFFFF).to_bytes(4, "little")
    path.write_bytes(header + body + trailer)


def stage_files(folder):
    """The stage files that a ladder names, in its order."""
    files = []
    for line in (folder / "ladder.txt").read_text().splitlines():
        fields = line.split("\t")
        if fields[0] == "stage":
            if len(fields) < 3:
                raise CutError(f"cannot read the ladder line '{line}'")
            files.append(folder / fields[2])
    if not files:
        raise CutError(f"{folder / 'ladder.txt'} names no stage")
    return files


def cut_registers(args):
    for option in ("reference", "candidate"):
        if not getattr(args, option):
            print(f"cut: a cut of named registers needs --{option}", file=sys.stderr)
            return 1
    cells = liberty_cells(args.liberty)
    jobs = [(args.reference, True, False), (args.candidate, False, False)]
    try:
        if args.stages:
            jobs.extend((path, True, True) for path in stage_files(args.stages))
    except (OSError, CutError) as error:
        print(f"cut: {error}", file=sys.stderr)
        return 1

    # Follow a register through the stages by its output net, because a later
    # stage may name that net alone. Numbered nets (_12_) are left behind, since
    # their numbers start again in each stage.
    known = {}
    reference_names = None
    for path, golden, stage in jobs:
        try:
            source, header = read_design(path)
            if stage:
                text, names, outputs = cut_stage(source, args.registers, known)
                known.update((bit, name) for bit, name in outputs.items() if not re.fullmatch(r"_\d+_", bit[0]))
            else:
                text, names = RegisterCutter(source, cells, golden).cut(args.registers)
        except (OSError, CutError, KeyError, ValueError, IndexError) as error:
            print(f"cut: {path.name}: {error}", file=sys.stderr)
            return 1
        if reference_names is None:
            reference_names = names
        elif names != reference_names:
            print(f"cut: {path.name} cuts {' '.join(names)}, the reference {' '.join(reference_names)}",
                  file=sys.stderr)
            return 1
        try:
            write_design(path, text, header, len(source.encode()))
        except (OSError, CutError) as error:
            print(f"cut: {path.name}: {error}", file=sys.stderr)
            return 1
        print(f"cut: {path.name}: {' '.join(names)} in a box")
    if args.names:
        args.names.write_text("".join(f"{name}\n" for name in reference_names))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, nargs="?", help="file that holds the module alone")
    parser.add_argument("--keep", help="clock whose flops stay")
    parser.add_argument("--clocks", nargs="+", help="every clock input of the module")
    parser.add_argument("--golden", action="store_true", help="the netlist is a reference of word cells")
    parser.add_argument("--liberty", nargs="*", type=Path, default=[], help="cell libraries")
    parser.add_argument("--boxes", nargs="*", type=Path, default=[], help="box files of the module's black boxes")
    parser.add_argument("--output", type=Path)
    parser.add_argument("--names", type=Path, help="file that gets the name of each cut flop")
    parser.add_argument("--merges", type=Path, help="register record of the synthesis stages (ladder.txt)")
    parser.add_argument("--prefix", default="", help="path of the module in that record, such as u_tap/")
    parser.add_argument("--registers", nargs="+",
                        help="registers to cut by hierarchical name, in --reference, --candidate and --stages, "
                             "which are rewritten in place")
    parser.add_argument("--reference", type=Path, help="reference of word cells")
    parser.add_argument("--candidate", type=Path, help="gate netlist")
    parser.add_argument("--stages", type=Path, help="folder of synthesis stages with their ladder.txt")
    args = parser.parse_args()
    return cut_registers(args) if args.registers else cut_domain(args)


if __name__ == "__main__":
    sys.exit(main())
