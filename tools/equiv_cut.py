#!/usr/bin/env python3
"""Cut the flops of other clocks out of one module, for a proof of one clock domain."""

import argparse
import gzip
import re
import sys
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
        bits, rest = self._expression(words)
        if rest:
            raise CutError(f"cannot read connection '{text}'")
        return bits

    def _expression(self, words):
        if not words:
            return [], words
        head = words[0]
        if head == "{":
            parts = []
            words = words[1:]
            while True:
                part, words = self._expression(words)
                parts.append(part)
                if not words:
                    raise CutError("open concatenation")
                if words[0] == ",":
                    words = words[1:]
                    continue
                if words[0] == "}":
                    words = words[1:]
                    break
                raise CutError(f"cannot read '{words[0]}' in a concatenation")
            return [bit for part in reversed(parts) for bit in part], words
        if "'" in head:
            return constant_bits(head), words[1:]
        if re.fullmatch(r"\d+", head):
            raise CutError(f"unsized constant {head}")
        name = plain(head)
        words = words[1:]
        bits = self.net_bits(name)
        if words and words[0] == "[":
            if len(words) >= 3 and words[2] == "]":
                index = int(words[1])
                bits = [bit for bit in bits if bit[1] == index]
                words = words[3:]
            elif len(words) >= 5 and words[2] == ":" and words[4] == "]":
                high, low = int(words[1]), int(words[3])
                wanted = range(min(high, low), max(high, low) + 1)
                bits = [bit for bit in bits if bit[1] in wanted]
                if high < low:
                    bits.reverse()
                words = words[5:]
            else:
                raise CutError(f"cannot read the select of {name}")
            if not bits:
                raise CutError(f"select out of the range of {name}")
        return bits, words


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="file that holds the module alone")
    parser.add_argument("--keep", required=True, help="clock whose flops stay")
    parser.add_argument("--clocks", nargs="+", required=True, help="every clock input of the module")
    parser.add_argument("--golden", action="store_true", help="the netlist is a reference of word cells")
    parser.add_argument("--liberty", nargs="*", type=Path, default=[], help="cell libraries")
    parser.add_argument("--boxes", nargs="*", type=Path, default=[], help="box files of the module's black boxes")
    parser.add_argument("--output", type=Path, required=True)
    parser.add_argument("--names", type=Path, required=True, help="file that gets the name of each cut flop")
    parser.add_argument("--merges", type=Path, help="register record of the synthesis stages (ladder.txt)")
    parser.add_argument("--prefix", default="", help="path of the module in that record, such as u_tap/")
    args = parser.parse_args()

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


if __name__ == "__main__":
    sys.exit(main())
