# Transaction-level model of the network

from dataclasses import dataclass, field

import numpy as np

import packets as pk

START_CREDITS = 4
REPAIR_FIELD_BITS = 640
REPAIR_FIELD_WORDS = 20
REPAIR_RECORDS = 16


@dataclass(frozen=True)
class Build:
    name: str
    grid: int
    fuse_words: int
    streams: int = 64

    @property
    def tiles(self):
        return self.grid * self.grid

    def index(self, tx, ty):
        return ty * self.grid + tx

    def coords(self, index):
        return index % self.grid, index // self.grid


LARGE = Build("large", 16, 1024)
SMALL = Build("small", 4, 256)
BUILDS = {"large": LARGE, "small": SMALL}


# Repair field

def repair_record(row1=None, row0=None, col1=0, col0=0):
    value = pk.place(col0, 6, 0) | pk.place(col1, 13, 7)
    if row0 is not None:
        value |= pk.place(1, 26, 26) | pk.place(row0, 25, 14)
    if row1 is not None:
        value |= pk.place(1, 39, 39) | pk.place(row1, 38, 27)
    return value


def repair_field(records):
    if len(records) != REPAIR_RECORDS:
        raise ValueError("a repair field holds sixteen records")
    value = 0
    for memory, record in enumerate(records):
        value |= record << (40 * memory)
    return value


def repair_field_words(value):
    return [(value >> (32 * index)) & 0xFFFFFFFF for index in range(REPAIR_FIELD_WORDS)]


def repair_chain_bits(value):
    # Bit 0 enters the chain first.
    return [(value >> position) & 1 for position in range(REPAIR_FIELD_BITS)]


# Node registers

NODE_ID = 0x00
NODE_CONTROL = 0x01
NODE_CAPTURE_OFFSET = 0x02
NODE_CAPTURE_TIMEOUT = 0x03
NODE_FAIL_LIMIT = 0x04
NODE_STATUS = 0x05
NODE_SCRATCH = 0x06
NODE_CAPTURE_PERIOD = 0x07
NODE_SHIFT_SLOTS = 0x08
NODE_LOST_STROBES = 0x09
NODE_FAILING_SLOTS = 0x0A
NODE_OVERFLOWS = 0x0B
NODE_CAPTURE_ERRORS = 0x0C
NODE_PATTERNS = 0x0D

NODE_WRITABLE = {NODE_CONTROL: 0x1, NODE_CAPTURE_OFFSET: 0xFFFF, NODE_CAPTURE_TIMEOUT: 0xFFFF,
                 NODE_FAIL_LIMIT: 0xFFFF, NODE_SCRATCH: 0xFFFFFFFF, NODE_CAPTURE_PERIOD: 0xF}
NODE_LISTED = [NODE_ID, NODE_CONTROL, NODE_CAPTURE_OFFSET, NODE_CAPTURE_TIMEOUT, NODE_FAIL_LIMIT,
               NODE_STATUS, NODE_SCRATCH, NODE_CAPTURE_PERIOD, NODE_SHIFT_SLOTS, NODE_LOST_STROBES, NODE_FAILING_SLOTS,
               NODE_OVERFLOWS, NODE_CAPTURE_ERRORS, NODE_PATTERNS]


@dataclass
class StreamSpec:
    number: int
    rect: pk.Rect
    records: list
    shift_count: int
    divisor: int = 4
    weight: int = 1
    capture_window: int = 64
    compare: int = 1
    fmt: int = pk.FORMAT_COMPARE
    packet_sizes: list = None
    fill: int = 0

    @property
    def record_bits(self):
        return 24 if self.fmt == pk.FORMAT_COMPARE else 8

    def open_packet(self):
        return pk.open_command(self.number, self.rect, pk.MODE_SCAN, self.fmt, self.compare,
                               self.divisor, self.weight, self.capture_window, self.shift_count)

    def close_packet(self):
        return pk.close_command(self.number, self.rect)

    def data_packets(self, rect=None):
        words = pk.pack_records(self.records, self.record_bits, self.fill)
        rect = rect or self.rect
        return [pk.make_packet(pk.CLASS_SCAN, rect.addressing(), self.number, chunk)
                for chunk in pk.split_payload(words, self.packet_sizes)]

    def scan_in(self):
        return [record & 0xFF for record in self.records]

    @property
    def patterns(self):
        return len(self.records) // self.shift_count

    @property
    def windows(self):
        return self.patterns if self.capture_window else 0


@dataclass
class TileResult:
    scan_in: list
    fails: list
    failing_slots: int
    overflows: int
    patterns: int


class Chip:
    """Tile table, node registers and tile scan state of one build."""

    def __init__(self, build, tile_types, tile_factory=None, harvested=()):
        self.build = build
        self.tile_types = list(tile_types)
        if len(self.tile_types) != build.tiles:
            raise ValueError("one tile type per tile")
        self.harvested = set(harvested)
        self.tile_factory = tile_factory
        self.tiles = [tile_factory(index, self.tile_types[index]) if tile_factory else None
                      for index in range(build.tiles)]
        self.registers = [self.reset_registers(index) for index in range(build.tiles)]

    def reset_registers(self, index):
        registers = {addr: 0 for addr in NODE_LISTED}
        registers[NODE_ID] = self.tile_types[index]
        registers[NODE_FAIL_LIMIT] = 0xFFFF
        registers[NODE_CAPTURE_PERIOD] = 1
        return registers

    def core_reset(self):
        self.registers = [self.reset_registers(index) for index in range(self.build.tiles)]

    # Membership

    def rect_valid(self, rect):
        grid = self.build.grid
        inside = all(value < grid for value in (rect.tx0, rect.ty0, rect.tx1, rect.ty1))
        return inside and rect.tx0 <= rect.tx1 and rect.ty0 <= rect.ty1

    def members(self, rect):
        result = []
        for index in range(self.build.tiles):
            tx, ty = self.build.coords(index)
            if rect.contains(tx, ty, self.tile_types[index]):
                result.append(index)
        return result

    def stream_weight(self, spec):
        active = [index for index in self.members(spec.rect) if index not in self.harvested]
        return spec.weight * len(active)

    # Node registers

    def write_register(self, index, addr, value):
        addr &= 0xFF
        if addr in NODE_WRITABLE:
            self.registers[index][addr] = value & NODE_WRITABLE[addr]
            if addr == NODE_CONTROL:
                if value & 1:
                    self.harvested.add(index)
                else:
                    self.harvested.discard(index)

    def read_register(self, index, addr):
        # Unlisted addresses read zero; the counters are set by run_stream.
        return self.registers[index].get(addr & 0xFF, 0)

    def multicast_write(self, rect, addr, data):
        for index in self.members(rect):
            for offset, value in enumerate(data):
                self.write_register(index, addr + offset, value)

    # Scan

    def run_stream(self, index, spec, fail_limit):
        tile = self.tiles[index]
        if tile is None:
            raise RuntimeError("no tile scan model")
        fails = []
        failing_slots = 0
        for slot, record in enumerate(spec.records):
            scan_in = record & 0xFF
            expected = (record >> 8) & 0xFF
            mask = (record >> 16) & 0xFF
            out = tile.shift(scan_in)
            if spec.compare and spec.fmt == pk.FORMAT_COMPARE and mask:
                known, value = out
                if (known & mask) != mask:
                    raise ValueError(f"tile {index} slot {slot}: compared bit is unknown")
                channels = (value ^ expected) & mask
                if channels:
                    pattern, cycle = divmod(slot, spec.shift_count)
                    if failing_slots < fail_limit:
                        fails.append((pattern, cycle, channels))
                    failing_slots += 1
            if (slot + 1) % spec.shift_count == 0 and spec.capture_window:
                tile.capture()
        result = TileResult(spec.scan_in(), fails, failing_slots,
                            max(0, failing_slots - fail_limit), spec.patterns)
        registers = self.registers[index]
        registers[NODE_FAILING_SLOTS] = result.failing_slots
        registers[NODE_OVERFLOWS] = result.overflows
        registers[NODE_CAPTURE_ERRORS] = 0
        registers[NODE_PATTERNS] = result.patterns
        return result


def disjoint(first, second):
    return not set(first) & set(second)


class Admission:
    """Admission order for streams opened back to back, before any finishes."""

    def __init__(self, chip, budget):
        self.chip = chip
        self.budget = budget

    def plan(self, specs):
        # Admit at open where the set and weight allow, else queue behind the streams in the way.
        admitted = []
        queued = []
        waits = {}
        for spec in specs:
            tiles = self.chip.members(spec.rect)
            weight = self.chip.stream_weight(spec)
            blockers = [other.number for other in admitted
                        if not disjoint(tiles, self.chip.members(other.rect))]
            load = sum(self.chip.stream_weight(other) for other in admitted)
            # Queued streams hold no tiles, so a younger stream that fits goes ahead.
            if not blockers and load + weight <= self.budget:
                admitted.append(spec)
                waits[spec.number] = []
            else:
                queued.append(spec)
                waits[spec.number] = blockers
        return waits


def random_bytes(rng, count):
    return [int(value) for value in rng.integers(0, 256, size=count)]


def make_rng(seed):
    return np.random.default_rng(seed)
