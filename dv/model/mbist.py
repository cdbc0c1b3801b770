# MBIST reference: memories with faults and repairs, march programs and fail maps

from dataclasses import dataclass, field

MEMORIES = 16
WIDTH_MAX = 72
WORDS_MAX = 4096
ELEMENTS_MAX = 16
OPS_MAX = 6
SPARE_ROWS = 2
SPARE_COLUMNS = 2
RECORD_BITS = 40

R0, R1, W0, W1 = 0, 1, 2, 3
OP_NAMES = {"r0": R0, "r1": R1, "w0": W0, "w1": W1}

SOLID, CHECKERBOARD, ROW_STRIPE, COLUMN_STRIPE = 0, 1, 2, 3
BACKGROUNDS = (SOLID, CHECKERBOARD, ROW_STRIPE, COLUMN_STRIPE)

# Node registers of the engine
REG_MARCH = 0x20
REG_CONTROL = 0x30
REG_STATUS = 0x31
REG_GEOMETRY = 0x40
REG_SIGNATURE = 0x60
SIGNATURE_WORDS = 22


@dataclass(frozen=True)
class Geometry:
    width: int
    column_bits: int
    rows: int

    def __post_init__(self):
        if not 1 <= self.width <= WIDTH_MAX or not 0 <= self.column_bits <= 3:
            raise ValueError(f"bad geometry {self}")
        if not 1 <= self.rows or self.words > WORDS_MAX:
            raise ValueError(f"bad geometry {self}")

    @property
    def columns(self):
        return 1 << self.column_bits

    @property
    def words(self):
        return self.rows << self.column_bits

    def register(self):
        return self.width | (self.column_bits << 8) | (self.rows << 12)

    def split(self, address):
        return address >> self.column_bits, address & (self.columns - 1)


@dataclass(frozen=True)
class Element:
    ops: tuple
    descending: bool = False
    fast_row: bool = False

    def register(self):
        if not 1 <= len(self.ops) <= OPS_MAX:
            raise ValueError("an element has 1 to 6 operations")
        value = int(self.descending) | (int(self.fast_row) << 1) | (len(self.ops) << 2)
        for index, op in enumerate(self.ops):
            value |= op << (5 + 2 * index)
        return value


def element(text, descending=False, fast_row=False):
    return Element(tuple(OP_NAMES[name] for name in text.split(",")), descending, fast_row)


@dataclass(frozen=True)
class Program:
    elements: tuple
    background: int = SOLID

    def control(self, enable):
        if not 1 <= len(self.elements) <= ELEMENTS_MAX:
            raise ValueError("a program has 1 to 16 elements")
        return len(self.elements) | (self.background << 5) | ((enable & 0xFFFF) << 16)

    @property
    def operations(self):
        return sum(len(item.ops) for item in self.elements)


def march_c_minus(background=SOLID, fast_row=False):
    steps = [("w0", False), ("r0,w1", False), ("r1,w0", False), ("r0,w1", True),
             ("r1,w0", True), ("r0", False)]
    return Program(tuple(element(text, down, fast_row) for text, down in steps), background)


def mats_plus(background=SOLID, fast_row=False):
    steps = [("w0", False), ("r0,w1", False), ("r1,w0", True), ("r0", False)]
    return Program(tuple(element(text, down, fast_row) for text, down in steps), background)


# Fault kinds: where a stuck-at value sits
CELL = 0          # (row, column address, bit)
ROW = 1           # every bit of a row
COLUMN = 2        # one bit (IO) of every word
SPARE_ROW = 3     # (spare row, column address, bit)
SPARE_COLUMN = 4  # (spare column, row, column address)


@dataclass(frozen=True)
class Fault:
    kind: int
    first: int
    second: int = 0
    third: int = 0
    value: int = 0

    def words(self):
        return [self.kind, self.first, self.second, self.third, self.value]


def record_parts(record):
    rows = []
    if record >> 26 & 1:
        rows.append((0, (record >> 14) & 0xFFF))
    if record >> 39 & 1:
        rows.append((1, (record >> 27) & 0xFFF))
    columns = []
    for spare, value in ((0, record & 0x7F), (1, (record >> 7) & 0x7F)):
        if value:
            columns.append((spare, value - 1))
    return rows, columns


def make_record(rows, columns):
    """Record from new rows (row 0 then row 1) and new IO indices (column 0 then column 1)."""
    record = 0
    for slot, row in enumerate(rows):
        record |= (1 << (26 + 13 * slot)) | (row << (14 + 13 * slot))
    for slot, column in enumerate(columns):
        record |= (column + 1) << (7 * slot)
    return record


class Memory:
    """One SRAM with its spares, stuck-at faults and the repairs applied to it.

    Contents are kept by logical address. A repaired row reads its faults from its spare
    row, and a repaired IO reads its faults from its spare column, which covers every
    logical row. Spare row 0 is taken first where one row is named twice.
    """

    def __init__(self, geometry, faults=(), record=0):
        self.geometry = geometry
        self.faults = list(faults)
        self.contents = {}
        self.apply(record)

    def apply(self, record):
        self.record = record
        rows, columns = record_parts(record)
        self.row_spare = {}
        for spare, row in rows:
            self.row_spare.setdefault(row, spare)
        self.column_spare = {}
        for spare, column in columns:
            self.column_spare.setdefault(column, spare)
        self._cache = {}

    def stuck(self, row, column):
        """(mask, value) of the stuck bits of word (row, column address)."""
        key = (row, column)
        if key not in self._cache:
            self._cache[key] = self._stuck(row, column)
        return self._cache[key]

    def _stuck(self, row, column):
        full = (1 << self.geometry.width) - 1
        spare_row = self.row_spare.get(row)
        repaired_ios = sum(1 << io for io in self.column_spare) & full

        # Collect each fault's bits; the first fault that names a bit sets it
        mask = 0
        value = 0
        for fault in self.faults:
            if fault.kind == SPARE_COLUMN:
                bits = 0
                if (fault.second, fault.third) == (row, column):
                    bits = sum(1 << io for io, spare in self.column_spare.items()
                               if spare == fault.first)
            elif fault.kind == SPARE_ROW:
                bits = 0
                if spare_row == fault.first and fault.second == column:
                    bits = (1 << fault.third) & ~repaired_ios
            elif spare_row is not None:
                bits = 0
            elif fault.kind == CELL:
                bits = (1 << fault.third) if (fault.first, fault.second) == (row, column) else 0
            elif fault.kind == ROW:
                bits = full if fault.first == row else 0
            else:
                bits = 1 << fault.first
            if fault.kind in (CELL, ROW, COLUMN):
                bits &= ~repaired_ios
            bits &= full & ~mask
            mask |= bits
            if fault.value:
                value |= bits
        return mask, value

    def write(self, address, data):
        self.contents[address] = data & ((1 << self.geometry.width) - 1)

    def read(self, address):
        row, column = self.geometry.split(address)
        mask, value = self.stuck(row, column)
        return (self.contents.get(address, 0) & ~mask) | value


def background_word(geometry, background, row, column):
    width = geometry.width
    if background == SOLID:
        return 0
    if background == CHECKERBOARD:
        return sum(((row + column + bit) & 1) << bit for bit in range(width))
    if background == ROW_STRIPE:
        return ((1 << width) - 1) if row & 1 else 0
    return sum((bit & 1) << bit for bit in range(width))


def addresses(geometry, item):
    if item.fast_row:
        order = [row * geometry.columns + column for column in range(geometry.columns)
                 for row in range(geometry.rows)]
    else:
        order = list(range(geometry.words))
    if item.descending:
        order.reverse()
    return order


def run_march(memory, program):
    """Apply the program to one memory; returns the fails as (row, failing IO bits) in order."""
    geometry = memory.geometry
    full = (1 << geometry.width) - 1
    fails = []
    for item in program.elements:
        for address in addresses(geometry, item):
            row, column = geometry.split(address)
            base = background_word(geometry, program.background, row, column)
            for op in item.ops:
                data = base if op in (R0, W0) else base ^ full
                if op in (W0, W1):
                    memory.write(address, data)
                    continue
                difference = memory.read(address) ^ data
                if difference:
                    fails.append((row, difference))
    return fails


def march_cycles(program, geometry):
    """Operations the engine issues on one memory, one per cycle."""
    return program.operations * geometry.words


@dataclass
class TileMemories:
    """The sixteen memories of one tile with the repair field its chain holds."""
    geometries: dict = field(default_factory=dict)
    memories: dict = field(default_factory=dict)

    def configure(self, index, geometry, faults=()):
        self.geometries[index] = geometry
        self.memories[index] = Memory(geometry, faults)

    def apply_field(self, repair_field):
        for index, memory in self.memories.items():
            memory.apply((repair_field >> (RECORD_BITS * index)) & ((1 << RECORD_BITS) - 1))
