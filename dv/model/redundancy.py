# Redundancy analysis reference: fail collection, must-repair and exhaustive cover

from dataclasses import dataclass, field
from itertools import combinations

import mbist

CAM_ENTRIES = 8
ENTRY_COLUMNS = 2


@dataclass
class Analysis:
    """Outcome for one memory: new repairs and whether the memory is repairable."""
    rows: list = field(default_factory=list)
    columns: list = field(default_factory=list)
    failed: bool = False
    unrepairable: bool = False
    overflow: bool = False

    @property
    def record(self):
        if self.unrepairable:
            return 0
        return mbist.make_record(self.rows, self.columns)


def bit_list(value):
    return [bit for bit in range(value.bit_length()) if value >> bit & 1]


class Collection:
    """Fail collection of one memory: the CAM, the must-repair lists and the flags."""

    def __init__(self, rows_free, columns_free):
        self.rows_free = rows_free
        self.columns_free = columns_free
        self.entries = [None] * CAM_ENTRIES
        self.must_rows = []
        self.must_columns = []
        self.unrepairable = False
        self.overflow = False

    def holder(self, row):
        for index, entry in enumerate(self.entries):
            if entry is not None and entry[0] == row:
                return index
        return None

    def add(self, row, bits):
        if self.unrepairable or row in self.must_rows:
            return
        failing = [column for column in bit_list(bits) if column not in self.must_columns]
        if not failing:
            return
        index = self.holder(row)
        before = [] if index is None else self.entries[index][1]
        union = sorted(set(before) | set(failing))

        # Too many columns for the row: repair the row
        if len(union) > self.columns_free:
            if len(self.must_rows) == self.rows_free:
                self.unrepairable = True
                return
            self.must_rows.append(row)
            if index is not None:
                self.entries[index] = None
            return

        # Keep the row in the CAM
        if index is None:
            free = [slot for slot, entry in enumerate(self.entries) if entry is None]
            if not free:
                self.overflow = True
                self.unrepairable = True
                return
            index = free[0]
        self.entries[index] = (row, union)

        # Columns now failing in more rows than spare rows left become must-repair
        promoted = []
        for column in sorted(set(failing) - set(before)):
            count = sum(1 for entry in self.entries if entry is not None and column in entry[1])
            if count > self.rows_free:
                promoted.append(column)
        if not promoted:
            return
        if len(self.must_columns) + len(promoted) > self.columns_free:
            self.unrepairable = True
            return
        self.must_columns.extend(promoted)
        for slot, entry in enumerate(self.entries):
            if entry is None:
                continue
            left = [column for column in entry[1] if column not in promoted]
            self.entries[slot] = (entry[0], left) if left else None


def collect(fails, rows_free=2, columns_free=2):
    collection = Collection(rows_free, columns_free)
    for row, bits in fails:
        collection.add(row, bits)
    return collection


def cover(entries, rows_left, columns_left):
    """Best cover of the CAM entries, by evaluating every candidate set of row entries.

    Returns (entry indices taken as rows, forced columns) or None when nothing fits.
    """
    valid = [index for index, entry in enumerate(entries) if entry is not None]
    best = None
    for size in range(0, min(2, rows_left) + 1):
        for chosen in combinations(valid, size):
            forced = sorted({column for index in valid if index not in chosen
                             for column in entries[index][1]})
            if len(forced) > columns_left:
                continue
            key = (size + len(forced), size, chosen)
            if best is None or key < best[0]:
                best = (key, list(chosen), forced)
    if best is None:
        return None
    return best[1], best[2]


def analyse(fails, used_rows=0, used_columns=0):
    """Redundancy analysis of one memory's fail list with the spares already taken."""
    result = Analysis(failed=bool(fails))
    if not fails:
        return result
    rows_free = mbist.SPARE_ROWS - used_rows
    columns_free = mbist.SPARE_COLUMNS - used_columns
    collection = collect(fails, rows_free, columns_free)
    result.overflow = collection.overflow
    if collection.unrepairable:
        result.unrepairable = True
        return result
    found = cover(collection.entries, rows_free - len(collection.must_rows),
                  columns_free - len(collection.must_columns))
    if found is None:
        result.unrepairable = True
        return result
    chosen, forced = found
    result.rows = collection.must_rows + [collection.entries[index][0] for index in chosen]
    result.columns = collection.must_columns + forced
    return result


def spares_used(record):
    rows, columns = mbist.record_parts(record)
    return len(rows), len(columns)


@dataclass
class TileRun:
    """One tile's MBIST run: fail maps, analyses, signature and done counts."""
    fails: dict
    analyses: dict
    tested: int
    failing: int
    unrepairable: int

    @property
    def repair_field(self):
        value = 0
        for memory, analysis in self.analyses.items():
            value |= analysis.record << (mbist.RECORD_BITS * memory)
        return value

    def signature_words(self):
        field_value = self.repair_field
        words = [(field_value >> (32 * index)) & 0xFFFFFFFF for index in range(20)]
        words.append(self.tested | (self.failing << 16))
        words.append(self.unrepairable)
        return words

    def done_words(self):
        return [bin(self.tested).count("1"), 0, bin(self.failing).count("1"),
                bin(self.unrepairable).count("1"), 0]


def run_tile(tile, program, enable, chain_field):
    """Run the program on the enabled memories of a tile whose chain holds chain_field."""
    tile.apply_field(chain_field)
    fails = {}
    analyses = {}
    tested = failing = unrepairable = 0
    for memory in range(mbist.MEMORIES):
        if not enable >> memory & 1:
            continue
        if memory not in tile.memories:
            raise ValueError(f"memory {memory} is enabled but has no geometry")
        tested |= 1 << memory
        record = (chain_field >> (mbist.RECORD_BITS * memory)) & ((1 << mbist.RECORD_BITS) - 1)
        used_rows, used_columns = spares_used(record)
        fails[memory] = mbist.run_march(tile.memories[memory], program)
        analyses[memory] = analyse(fails[memory], used_rows, used_columns)
        if analyses[memory].failed:
            failing |= 1 << memory
        if analyses[memory].unrepairable:
            unrepairable |= 1 << memory
    return TileRun(fails, analyses, tested, failing, unrepairable)
