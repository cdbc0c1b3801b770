# MBIST, redundancy analysis and repair path cases for the top-level testbench

import casefile as cf
import fuse
import mbist
import network as nw
import packets as pk
import redundancy as ra
import registers as rg
from scenario import Scenario

READBACK_SHIFTS = nw.REPAIR_FIELD_BITS
MEMORY_OVERHEAD = 64
BOOT_LIMIT = 12000
IMAGE_LIMIT_BITS = 16384
SIGNATURE_READS = [(0, 7), (7, 7), (14, 7), (21, 1)]


class RepairScenario(Scenario):
    """A scenario that also models the tiles' memories, repair chains and the fuse array."""

    def __init__(self, name, build, tile_types, description, seed, max_cycles):
        super().__init__(name, build, tile_types, description, seed, max_cycles)
        self.memories = {index: mbist.TileMemories() for index in range(build.tiles)}
        self.chains = {index: 0 for index in range(build.tiles)}
        self.image = [0] * build.fuse_words

    # Boot

    def boot_fields(self, fields, measure_limit=None, reset_flags=0):
        """Core reset and repair boot that loads the given fields (absent tiles get zeros)."""
        for index in range(self.build.tiles):
            value = fields.get(index, 0)
            self.out.expect_repair(index, nw.repair_field_words(value))
            self.chains[index] = value
        if measure_limit is None:
            self.out.core_reset(8, reset_flags)
        else:
            self.out.boot_measure(8, measure_limit, 4 * BOOT_LIMIT)
        self.chip.core_reset()
        for tile in self.chip.tiles:
            tile.reset()
        self.fail_limit = [0xFFFF] * self.build.tiles
        self.capture_offset = [0] * self.build.tiles

    def boot_image(self, measure_limit=None):
        merged, flags, walk = fuse.boot(self.image, self.build.tiles)
        self.boot_fields(merged, measure_limit)
        return merged, flags, walk

    def load_image(self, words, first=0):
        self.image[first:first + len(words)] = list(words)
        self.out.fuse_load(first, words)

    # Memories

    def configure_memories(self, index, layout):
        """layout: {memory: (geometry, faults)}. Writes the SRAM model and the node registers."""
        tile = self.memories[index]
        geometry_words = [0] * mbist.MEMORIES
        for memory, (geometry, faults) in sorted(layout.items()):
            tile.configure(memory, geometry, faults)
            geometry_words[memory] = geometry.register()
            self.out.sram_config(index, memory, geometry)
            for fault in faults:
                self.out.sram_fault(index, memory, fault)
        for start in range(0, mbist.MEMORIES, 7):
            self.write_node(index, mbist.REG_GEOMETRY + start, geometry_words[start:start + 7])

    def write_program(self, rect, program, enables):
        """March elements by multicast write, the control word per tile with its enables."""
        words = [item.register() for item in program.elements]
        for start in range(0, len(words), 6):
            data = words[start:start + 6]
            self.out.packet(pk.multicast_write(rect, mbist.REG_MARCH + start, data))
            self.chip.multicast_write(rect, mbist.REG_MARCH + start, data)
        for index in self.chip.members(rect):
            self.write_node(index, mbist.REG_CONTROL, [program.control(enables[index])], ack=True)

    def run_mbist(self, number, rect, program, weight=1):
        """One MBIST stream over rect; returns {tile: TileRun} from the model."""
        runs = {}
        longest = 0
        for index in self.chip.members(rect):
            enable = self.control_enable[index]
            run = ra.run_tile(self.memories[index], program, enable, self.chains[index])
            runs[index] = run
            for offset, word in enumerate(run.signature_words()):
                self.chip.registers[index][mbist.REG_SIGNATURE + offset] = word
            cycles = READBACK_SHIFTS
            for memory, geometry in self.memories[index].geometries.items():
                if enable >> memory & 1:
                    cycles += mbist.march_cycles(program, geometry) + MEMORY_OVERHEAD
            longest = max(longest, cycles)
            self.out.expect_readback(index, READBACK_SHIFTS)
        self.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
        self.out.expect_egress(pk.stream_event(number, pk.EVENT_DONE))
        self.out.packet(pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=weight,
                                        capture_window=0, shift_count=0), cf.PKT_OPEN)
        self.out.packet(pk.close_command(number, rect))
        self.out.wait_drain(2 * longest + 6000)

        # Done counts, summed in the stream window
        done = [sum(run.done_words()[word] for run in runs.values()) for word in range(5)]
        word = lambda index: rg.stream_word(number, index)
        self.out.apb_read(word(rg.STREAM_STATE),
                          rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT, 0x01FF01FF)
        self.out.apb_read(word(rg.STREAM_SHIFT_SLOTS), done[0])
        self.out.apb_read(word(rg.STREAM_LOST), done[1])
        self.out.apb_read(word(rg.STREAM_FAILS), done[2])
        self.out.apb_read(word(rg.STREAM_OVERFLOWS), done[3])
        self.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), done[4])
        self.out.apb_read(word(rg.STREAM_WEIGHT), weight * len(runs))
        return runs

    def set_enables(self, enables):
        self.control_enable = dict(enables)

    def read_signature(self, index):
        for offset, count in SIGNATURE_READS:
            self.read_node(index, mbist.REG_SIGNATURE + offset, count)


def mixed_layout(rng, memories, max_words=48):
    """Random geometries and faults for the given memories of one tile."""
    layout = {}
    for memory in memories:
        width = int(rng.integers(1, 73))
        column_bits = int(rng.integers(0, 4))
        rows = int(rng.integers(3, max(4, max_words >> column_bits) + 1))
        geometry = mbist.Geometry(width, column_bits, rows)
        faults = []
        for _ in range(int(rng.integers(0, 4))):
            kind = int(rng.choice([mbist.CELL, mbist.CELL, mbist.CELL, mbist.ROW, mbist.COLUMN,
                                   mbist.SPARE_ROW, mbist.SPARE_COLUMN]))
            value = int(rng.integers(0, 2))
            row = int(rng.integers(0, rows))
            column = int(rng.integers(0, geometry.columns))
            io = int(rng.integers(0, width))
            if kind == mbist.CELL:
                faults.append(mbist.Fault(kind, row, column, io, value))
            elif kind == mbist.ROW:
                faults.append(mbist.Fault(kind, row, value=value))
            elif kind == mbist.COLUMN:
                faults.append(mbist.Fault(kind, io, value=value))
            elif kind == mbist.SPARE_ROW:
                faults.append(mbist.Fault(kind, int(rng.integers(0, 2)), column, io, value))
            else:
                faults.append(mbist.Fault(kind, int(rng.integers(0, 2)), row, column, value))
        layout[memory] = (geometry, faults)
    return layout


def directed_layout():
    """Memories with a known outcome: must-repair row and column, overflow, no cover."""
    cell = mbist.CELL
    wide = mbist.Geometry(16, 1, 12)
    return {
        # A row failing in three columns and a column failing in three rows
        0: (wide, [mbist.Fault(cell, 2, 0, 1, 1), mbist.Fault(cell, 2, 1, 5, 0),
                   mbist.Fault(cell, 2, 0, 9, 1), mbist.Fault(cell, 4, 0, 12, 1),
                   mbist.Fault(cell, 7, 1, 12, 0), mbist.Fault(cell, 10, 0, 12, 1)]),
        # Nine rows with their own columns overflow the CAM
        1: (wide, [mbist.Fault(cell, row, row & 1, row, row & 1) for row in range(9)]),
        # Four rows with two columns each cannot be covered by two rows and two columns
        2: (wide, [mbist.Fault(cell, row, 0, 2 * position + offset, 1)
                   for position, row in enumerate((1, 3, 5, 8)) for offset in (0, 1)]),
        # A whole row and a whole column, with faults in spares left unused
        3: (mbist.Geometry(8, 2, 6), [mbist.Fault(mbist.ROW, 4, value=0),
                                      mbist.Fault(mbist.COLUMN, 6, value=1),
                                      mbist.Fault(mbist.SPARE_ROW, 1, 2, 3, 1),
                                      mbist.Fault(mbist.SPARE_COLUMN, 1, 0, 0, 1)]),
        # Clean memory of the widest word
        4: (mbist.Geometry(72, 0, 8), []),
    }


def address_order_program(background):
    """Every address order in one program: up and down, fast column and fast row."""
    items = [mbist.element("w0"),
             mbist.element("r0,w1"),
             mbist.element("r1,w0", descending=True),
             mbist.element("r0,w1", fast_row=True),
             mbist.element("r1,w0", descending=True, fast_row=True),
             mbist.element("r0")]
    return mbist.Program(tuple(items), background)


def mbist_case(build):
    case = RepairScenario(f"mbist_{build.name}", build, [0] * build.tiles,
                          "MBIST over several tiles with mixed geometries and random faults",
                          1001, 3000000)
    case.boot_fields({})
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    grid = build.grid
    rect = pk.Rect(0, 0, min(grid, 4) - 1, 1, pk.TYPE_ANY)
    members = case.chip.members(rect)

    # Directed memories on the first tile, random ones on the others
    enables = {}
    for position, index in enumerate(members):
        if position == 0:
            layout = directed_layout()
            layout.update(mixed_layout(case.rng, [9, 15]))
        else:
            memories = sorted(int(m) for m in case.rng.choice(16, size=4, replace=False))
            layout = mixed_layout(case.rng, memories)
        case.configure_memories(index, layout)
        enables[index] = sum(1 << memory for memory in layout)
    case.out.wait_drain(20000)
    case.set_enables(enables)

    # One run per background, every address order in each
    for number, background in enumerate(mbist.BACKGROUNDS):
        program = address_order_program(background)
        case.write_program(rect, program, enables)
        case.out.wait_drain(8000)
        runs = case.run_mbist(20 + number, rect, program)
        for index in members:
            case.read_signature(index)
        case.out.wait_drain(8000)

    # The last run's signatures again, unchanged by the first reads
    for index in members:
        case.read_signature(index)
    case.out.wait_drain(8000)
    first = runs[members[0]]
    assert first.analyses[0].rows == [2] and first.analyses[0].columns == [12]
    assert first.analyses[1].overflow and first.analyses[2].unrepairable
    assert not first.analyses[2].overflow
    return case


CASES = {
    "mbist": mbist_case,
}

BUILD_LIST = {
    "mbist": ["small", "large"],
}
