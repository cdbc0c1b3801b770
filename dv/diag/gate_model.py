# Tile core netlist in kyupy

import re
import sys
import pathlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from tile import CHAIN_LENGTH, CHAINS  # noqa: E402

try:
    from kyupy import techlib, verilog
    from kyupy.logic_sim import LogicSim
except ImportError as error:
    raise SystemExit(f"kyupy is not installed ({error}); run the make target that installs it")

# Yosys's one-bit cells as kyupy primitives. The register's reset is asynchronous in
# the netlist and synchronous here, which gives the same states because faults are
# forced only after reset has ended.
GATES = techlib.TechLib(r"""
$_BUF_     input(A)     output(Y) Y=BUF1(A) ;
$_NOT_     input(A)     output(Y) Y=INV1(A) ;
$_AND_     input(A,B)   output(Y) Y=AND2(A,B) ;
$_XOR_     input(A,B)   output(Y) Y=XOR2(A,B) ;
$_DFF_PP0_ input(C,D,R) output(Q) RN=INV1(R) DR=AND2(D,RN) Q=DFF(DR,C) ;
""")

CLOCK = "clk"

# Port values of the core in each kind of cycle: scan_enable, shift_strobe, capture_pulse
HOLD_SHIFTING = (1, 0, 0)
SHIFT = (1, 1, 0)
HOLD_WINDOW = (0, 0, 0)
CAPTURE = (0, 0, 1)


class Fault:
    """One stuck-at fault on a net (stem) or on one cell input (branch)."""

    def __init__(self, kind, net, cell, pin, value):
        self.kind = kind
        self.net = net
        self.cell = cell
        self.pin = pin
        self.value = value

    def key(self):
        return (self.kind, self.net, self.cell, self.pin, self.value)

    def text(self):
        return f"{self.kind} {self.net} {self.cell} {self.pin} {self.value}"

    @staticmethod
    def parse(words):
        kind, net, cell, pin, value = words
        return Fault(kind, net, cell, pin, int(value))

    def describe(self):
        site = self.net if self.kind == "stem" else f"{self.cell}.{self.pin} ({self.net})"
        return f"{site} stuck-at-{self.value}"


def verilog_name(name):
    """Escape a netlist name unless it is a plain identifier."""
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        return name
    return "\\" + name + " "


class GateCore:
    """The netlist as kyupy reads it, with its stuck-at fault list."""

    def __init__(self, path):
        text = pathlib.Path(path).read_text()
        self.vectors = set(re.findall(r"^\s*(?:input|output|wire)\s*\[\d+:\d+\]\s*(\w+)\s*;", text,
                                      re.MULTILINE))
        self.circuit = verilog.load(str(path), tlib=GATES)
        unknown = [node.name for node in self.circuit.nodes
                   if node.kind not in GATES.cells and node.kind not in ("__fork__", "input", "output")]
        if unknown:
            raise ValueError(f"cells that the fault model does not know: {unknown[:5]}")

        # List the fault sites before the cells are resolved into primitives
        self.sites = {}
        for line in self.circuit.lines:
            site = self.site_of(line)
            if site is not None:
                self.sites[site] = line
        self.circuit.resolve_tlib_cells(GATES)

        self.port_inputs = {node.name for node in self.circuit.io_nodes if not node.ins}
        names = [node.name for node in self.circuit.s_nodes]
        self.inputs = {name: names.index(name) for name in
                       ["rst_n", "scan_enable", "shift_strobe", "capture_pulse"]}
        self.scan_in = [names.index(f"scan_in[{chain}]") for chain in range(CHAINS)]
        self.scan_out = [names.index(f"scan_out[{chain}]") for chain in range(CHAINS)]

    def site_of(self, line):
        driver, reader = line.driver, line.reader
        if driver.kind == "__fork__" and reader.kind in GATES.cells:
            if driver.name == CLOCK:
                return None
            pin = GATES.pin_name(reader.kind, line.reader_pin)
            return ("branch", driver.name, reader.name, pin)
        if reader.kind == "__fork__" and driver.kind != "__fork__":
            if reader.name == CLOCK:
                return None
            return ("stem", reader.name, "-", "-")
        return None

    def fault_list(self):
        """Every stuck-at fault on a net or cell input, in line order, both values."""
        faults = []
        for site, line in sorted(self.sites.items(), key=lambda item: item[1].index):
            for value in (0, 1):
                faults.append(Fault(*site, value))
        return faults

    def line_of(self, fault):
        site = (fault.kind, fault.net, fault.cell, fault.pin)
        if site not in self.sites:
            raise KeyError(f"fault site not in the netlist: {fault.text()}")
        return self.sites[site].index

    def force_paths(self, fault):
        """Hierarchical names below the core instance that the testbench forces.

        A cell input is forced on the pin wire of the cell model. A port input is forced on
        every cell input that reads it, because forcing the port would also force the net
        outside the core.
        """
        if fault.kind == "branch":
            return [f"{verilog_name(fault.cell)}.{fault.pin.lower()}"]
        if fault.net in self.port_inputs:
            return [f"{verilog_name(cell)}.{pin.lower()}" for kind, net, cell, pin in self.sites
                    if kind == "branch" and net == fault.net]
        base, _, rest = fault.net.partition("[")
        if rest and base in self.vectors:
            return [f"{base}[{rest}"]
        return [verilog_name(fault.net)]

    def run(self, loads, faults):
        """Apply the scan protocol to the good core and one faulty core per fault.

        loads holds one list of CHAIN_LENGTH scan-in bytes per pattern. The result has one
        array per core (good first) of shape (patterns, CHAIN_LENGTH) with the scan_out byte
        sampled at every shift.
        """
        sims = len(faults) + 1
        width = (sims + 7) // 8
        simulator = LogicSim(self.circuit, sims=sims, m=2)
        masks = {}
        for number, fault in enumerate(faults, start=1):
            line = self.line_of(fault)
            clear, fill = masks.setdefault(line, (np.zeros(width, np.uint8), np.zeros(width, np.uint8)))
            bit = np.zeros(sims, np.uint8)
            bit[number] = 1
            packed = np.packbits(bit, bitorder="little")
            (fill if fault.value else clear)[:] |= packed

        def inject(line, values):
            mask = masks.get(line)
            if mask is not None:
                values &= ~mask[0]
                values |= mask[1]

        def port(index, value):
            simulator.s[0, index, 0, :] = 0xFF if value else 0

        def cycle(kind, scan_in=0):
            for name, value in zip(("scan_enable", "shift_strobe", "capture_pulse"), kind):
                port(self.inputs[name], value)
            for chain, index in enumerate(self.scan_in):
                port(index, (scan_in >> chain) & 1)
            simulator.s_to_c()
            simulator.c_prop(inject_cb=inject if masks else None)
            simulator.c_to_s()
            outs = np.zeros(sims, np.int64)
            for chain, index in enumerate(self.scan_out):
                bits = np.unpackbits(simulator.s[1, index, 0, :], bitorder="little")[:sims]
                outs |= bits.astype(np.int64) << chain
            simulator.s_ppo_to_ppi()
            return outs

        # Every cell holds 0 from reset when the fault appears
        simulator.s[0, :, 0, :] = 0
        port(self.inputs["rst_n"], 1)
        samples = np.zeros((sims, len(loads), CHAIN_LENGTH), np.int64)
        cycle(HOLD_SHIFTING)
        for pattern, load in enumerate(loads):
            for slot, value in enumerate(load):
                samples[:, pattern, slot] = cycle(SHIFT, value)
                cycle(HOLD_SHIFTING)
            cycle(HOLD_WINDOW)
            cycle(CAPTURE)
            cycle(HOLD_WINDOW)
        return samples
