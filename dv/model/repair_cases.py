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
FUSE_READ_LATENCY = 2
PULSE_WIDTH = 3
# One byte a cycle, plus the encoder's flush of about six cycles and two of margin
ENCODE_SLACK = 8


class RepairScenario(Scenario):
    """A scenario that also models the tiles' memories, repair chains and the fuse array."""

    def __init__(self, name, build, tile_types, description, seed, max_cycles):
        super().__init__(name, build, tile_types, description, seed, max_cycles)
        self.memories = {index: mbist.TileMemories() for index in range(build.tiles)}
        self.chains = {index: 0 for index in range(build.tiles)}
        self.image = [0] * build.fuse_words
        self.next_free = 0
        self.control_enable = {}
        self.pulse_width = 0

    # Boot

    def boot_fields(self, fields, measure_limit=None, reset_flags=0, apb_addr=0, apb_value=0,
                    reset_step=None):
        """Core reset and repair boot that loads the given fields (absent tiles get zeros)."""
        for index in range(self.build.tiles):
            value = fields.get(index, 0)
            self.out.expect_repair(index, nw.repair_field_words(value))
            self.chains[index] = value
        if reset_step is not None:
            reset_step()
        elif measure_limit is None:
            self.out.core_reset(8, reset_flags, apb_addr, apb_value)
        else:
            self.out.boot_measure(8, measure_limit, 4 * BOOT_LIMIT)
        self.chip.core_reset()
        for tile in self.chip.tiles:
            tile.reset()
        self.fail_limit = [0xFFFF] * self.build.tiles
        self.capture_offset = [0] * self.build.tiles

    def load_image(self, words, first=0):
        self.image[first:first + len(words)] = list(words)
        self.out.fuse_load(first, words)

    # Memories

    def configure_memories(self, index, layout):
        """layout: {memory: (geometry, faults)}. Writes the SRAM model and the node registers."""
        tile = self.memories[index]
        for memory, (geometry, faults) in sorted(layout.items()):
            tile.configure(memory, geometry, faults)
            self.out.sram_config(index, memory, geometry)
            for fault in faults:
                self.out.sram_fault(index, memory, fault)
        self.write_geometry(index)

    def write_geometry(self, index):
        """Geometry registers of one node; a core reset sets them back to one row of one bit."""
        geometry_words = [0] * mbist.MEMORIES
        for memory, geometry in self.memories[index].geometries.items():
            geometry_words[memory] = geometry.register()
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
            runs[index] = self.runs_for(index, program)
            longest = max(longest, self.run_cycles(index, program))
            self.out.expect_readback(index, READBACK_SHIFTS)
        self.out.expect_egress(pk.stream_event(number, pk.EVENT_ADMITTED))
        self.out.expect_egress(pk.stream_event(number, pk.EVENT_DONE))
        self.out.packet(pk.open_command(number, rect, mode=pk.MODE_MBIST, weight=weight,
                                        capture_window=0, shift_count=0), cf.PKT_OPEN)
        self.out.packet(pk.close_command(number, rect))
        self.out.wait_drain(2 * longest + 6000)
        self.check_mbist_window(number, runs, weight)
        return runs

    def runs_for(self, index, program):
        """The model's run of one tile; its signature becomes the node's signature registers."""
        run = ra.run_tile(self.memories[index], program, self.control_enable[index],
                          self.chains[index])
        for offset, word in enumerate(run.signature_words()):
            self.chip.registers[index][mbist.REG_SIGNATURE + offset] = word
        return run

    def run_cycles(self, index, program):
        """Cycles of one tile's run: the read-back and each enabled memory's test."""
        cycles = READBACK_SHIFTS
        for memory, geometry in self.memories[index].geometries.items():
            if self.control_enable[index] >> memory & 1:
                cycles += mbist.march_cycles(program, geometry) + MEMORY_OVERHEAD
        return cycles

    def check_mbist_window(self, number, runs, weight):
        """Done counts, summed in the stream window."""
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

    def set_enables(self, enables):
        self.control_enable = dict(enables)

    def read_signature(self, index):
        for offset, count in SIGNATURE_READS:
            self.read_node(index, mbist.REG_SIGNATURE + offset, count)

    def add_fault(self, index, memory, fault):
        model = self.memories[index].memories[memory]
        model.faults.append(fault)
        model.apply(model.record)
        self.out.sram_fault(index, memory, fault)

    # Programming

    def fuse_timing(self, pulse_width):
        self.out.fuse_timing(FUSE_READ_LATENCY, pulse_width)
        self.out.apb_write(rg.FUSE_PULSE_WIDTH, pulse_width)
        self.pulse_width = pulse_width

    def signature_fields(self):
        fields = {}
        for index in range(self.build.tiles):
            words = [self.chip.read_register(index, mbist.REG_SIGNATURE + w) for w in range(20)]
            value = sum(word << (32 * w) for w, word in enumerate(words))
            if value:
                fields[index] = value
        return fields

    def start_program(self):
        self.out.apb_write(rg.PROG_CONTROL, rg.PROG_START)

    def wait_program(self, status, timeout=400000, mask=rg.PROG_STATUS_MASK):
        self.out.apb_poll(rg.PROG_STATUS, rg.PROG_DONE, rg.PROG_DONE, timeout)
        self.out.apb_read(rg.PROG_STATUS, status, mask)

    def dry_run(self):
        """Encode the signatures without programming and check the encoder's bytes per cycle."""
        fields = self.signature_fields()
        words = fuse.session_words(fields, self.build.tiles)
        mask = fuse.session_bytes(fields)[0]
        _, token_bits = fuse.lz.encode(fuse.session_bytes(fields)[1])
        self.out.apb_write(rg.PROG_CONTROL, rg.PROG_START | rg.PROG_DRY_RUN)
        self.out.apb_poll(rg.PROG_STATUS, rg.PROG_DONE, rg.PROG_DONE, 400000)
        self.out.apb_read(rg.PROG_STATUS, rg.PROG_DONE | rg.PROG_STATUS_DRY_RUN,
                          rg.PROG_STATUS_MASK & ~rg.PROG_BLOCKED)
        self.out.apb_read(rg.PROG_SESSION_WORDS, len(words))
        self.out.apb_read(rg.PROG_TOKEN_BITS, min(token_bits, 0xFFFF))
        self.out.apb_read(rg.PROG_SESSION_TILES, bin(mask).count("1"))
        self.out.check_rate(rg.PROG_ENCODE_BYTES, rg.PROG_ENCODE_CYCLES,
                            fuse.FIELD_BYTES * bin(mask).count("1"), ENCODE_SLACK)

    def program_session(self, weak_bits=0, during=None):
        """Compress and program the signatures; checks the array against the model's words."""
        fields = self.signature_fields()
        words = fuse.session_words(fields, self.build.tiles)
        start = self.next_free
        assert words and start + len(words) <= self.build.fuse_words
        mask = fuse.session_bytes(fields)[0]
        _, token_bits = fuse.lz.encode(fuse.session_bytes(fields)[1])
        self.start_program()
        if during is not None:
            during()
        self.wait_program(rg.PROG_DONE | rg.PROG_COMMITTED)
        self.out.apb_read(rg.PROG_SESSION_WORDS, len(words))
        self.out.apb_read(rg.PROG_TOKEN_BITS, min(token_bits, 0xFFFF))
        self.out.apb_read(rg.PROG_SESSION_TILES, bin(mask).count("1"))
        self.out.apb_read(rg.PROG_ENCODE_BYTES, fuse.FIELD_BYTES * bin(mask).count("1"))
        self.out.apb_read(rg.PROG_NEXT_FREE, start + len(words))
        self.out.apb_read(rg.PROG_RETRIES, weak_bits)
        self.out.fuse_compare(start, words)
        self.image[start:start + len(words)] = words
        self.next_free = start + len(words)
        return words, start

    def boot_image(self, measure_limit=None, reset_flags=0, apb_addr=0, apb_value=0,
                   reset_step=None):
        merged, flags, walk = fuse.boot(self.image, self.build.tiles)
        self.boot_fields(merged, measure_limit, reset_flags, apb_addr, apb_value, reset_step)
        self.next_free = walk["next_free"]
        return merged, flags, walk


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


def random_record(rng, rows=4096, width=72):
    """A new repair of one memory: a row, a column, both, or two rows."""
    choice = int(rng.integers(0, 4))
    row_list = sorted(int(r) for r in rng.choice(rows, size=2, replace=False))
    column = int(rng.integers(0, width))
    if choice == 0:
        return mbist.make_record([row_list[0]], [])
    if choice == 1:
        return mbist.make_record([], [column])
    if choice == 2:
        return mbist.make_record([row_list[0]], [column])
    return mbist.make_record(row_list, [])


def random_fields(rng, tiles, count, exclude=()):
    """Repair fields with count memories repaired at random, none of them in exclude."""
    candidates = [slot for slot in range(tiles * mbist.MEMORIES) if slot not in set(exclude)]
    chosen = sorted(int(slot) for slot in rng.choice(candidates, size=count, replace=False))
    fields = {}
    for slot in chosen:
        tile, memory = divmod(slot, mbist.MEMORIES)
        fields[tile] = fields.get(tile, 0) | random_record(rng) << (mbist.RECORD_BITS * memory)
    return fields, chosen


def session_image(build, sessions):
    """Append the words of each session in turn; returns the image and each session's start."""
    image = []
    starts = []
    for words in sessions:
        starts.append(len(image))
        image += words
    assert len(image) <= build.fuse_words
    return image + [0] * (build.fuse_words - len(image)), starts


def boot_one_case(build):
    case = RepairScenario(f"boot_one_{build.name}", build, mixed_tiles(build),
                          "repair boot from a one-session image written by the model", 1101,
                          400000)
    fields, _ = random_fields(case.rng, build.tiles, max(4, build.tiles * 16 * 3 // 100))
    words = fuse.session_words(fields, build.tiles)
    image, _ = session_image(build, [words])
    case.load_image(image)
    merged, flags, walk = case.boot_image()
    assert merged == {tile: value for tile, value in fields.items() if value} and not flags
    case.finish_boot()
    return case


def boot_two_case(build, name="boot_two", flip_last=False):
    description = ("two-session boot, the second with only the tiles it changes" if not flip_last
                   else "two-session boot whose last session has a flipped token flag")
    case = RepairScenario(f"{name}_{build.name}", build, mixed_tiles(build), description,
                          1202 + int(flip_last), 400000)
    count = max(4, build.tiles * 16 * 2 // 100)
    first, taken = random_fields(case.rng, build.tiles, count)
    second, _ = random_fields(case.rng, build.tiles, max(2, count // 2), exclude=taken)

    # Give one repaired memory a further row, so the union has three rows and is flagged
    tile, memory = divmod(taken[0], mbist.MEMORIES)
    shift = mbist.RECORD_BITS * memory
    first[tile] &= ~(((1 << mbist.RECORD_BITS) - 1) << shift)
    first[tile] |= mbist.make_record([100, 2000], [5]) << shift
    second[tile] = second.get(tile, 0) | mbist.make_record([4093], [5, 9]) << shift

    sessions = [fuse.session_words(first, build.tiles), fuse.session_words(second, build.tiles)]
    assert bin(sessions[1][1]).count("1") <= len(second)
    if flip_last:
        # Flip the flag bit of the first token of the last session; its CRC stays as it was
        mask_words = fuse.mask_words(build.tiles)
        sessions[1][1 + mask_words] ^= 1
    image, _ = session_image(build, sessions)
    case.load_image(image)
    merged, flags, walk = case.boot_image()
    if flip_last:
        assert walk["bad"] == 1 and merged == {t: v for t, v in first.items() if v}
    else:
        assert walk["bad"] == 0 and flags.get(tile, 0) >> memory & 1
    case.finish_boot()
    return case


def boot_crc_case(build):
    return boot_two_case(build, name="boot_crc", flip_last=True)


def boot_walk_case(build):
    case = RepairScenario(f"boot_walk_{build.name}", build, mixed_tiles(build),
                          "boot walk over an aborted session, then a good one, then a cut-off header",
                          1303, 400000)
    good, _ = random_fields(case.rng, build.tiles, 6)
    words = fuse.session_words(good, build.tiles)

    # An aborted session keeps its length and no commit; the walk skips it
    aborted = list(fuse.session_words(random_fields(case.rng, build.tiles, 3)[0], build.tiles))
    aborted[0] &= ~1
    aborted[-1] ^= 0x5A5A
    cut = [fuse.header(0, False)]
    image, _ = session_image(build, [aborted, words, cut])
    case.load_image(image)
    merged, flags, walk = case.boot_image()
    assert walk["skipped"] == 1 and walk["truncated"] and len(walk["sessions"]) == 1
    case.finish_boot()
    return case


def boot_reset_case(build):
    case = RepairScenario(f"boot_reset_{build.name}", build, mixed_tiles(build),
                          "core reset in mid-boot and an OPEN in the first cycle after it",
                          1404, 400000)
    fields, _ = random_fields(case.rng, build.tiles, 8)
    image, _ = session_image(build, [fuse.session_words(fields, build.tiles)])
    case.load_image(image)
    case.boot_image()
    case.out.idle(300)
    case.out.abandon()

    # The second boot loads every tile again; a stream opened at once waits for it
    rect = pk.Rect(0, 0, build.grid - 1, 0, pk.TYPE_ANY)
    spec = case.make_stream(1, rect, patterns=2, divisor=4, window=96, fails=2)
    case.boot_image()
    sequence, results = case.expect_stream(spec)
    case.expect_fails(spec, results)
    case.out.packet(spec.open_packet(), cf.PKT_OPEN | cf.PKT_RESET_EDGE)
    for packet in spec.data_packets():
        case.out.packet(packet, cf.PKT_WAIT_CREDIT)
    case.out.packet(spec.close_packet())
    case.finish_boot(check_table=False)
    case.out.wait_drain(case.stream_cycles(spec))
    case.check_stream_stats(spec, results)
    return case


def repaired_mbist_case(build):
    case = RepairScenario(f"repaired_mbist_{build.name}", build, [0] * build.tiles,
                          "MBIST on memories already repaired: a new fail takes a free spare or none is left",
                          1505, 2000000)
    geometry = mbist.Geometry(12, 1, 16)
    tile_a = build.index(1, 0)
    tile_b = build.index(2, 1)

    # Earlier repairs: both rows of memory 3, both rows and both columns of memory 5 on tile a,
    # one row of memory 0 on tile b
    earlier = {tile_a: (mbist.make_record([6, 11], []) << (40 * 3))
               | (mbist.make_record([2, 9], [0, 7]) << (40 * 5)),
               tile_b: mbist.make_record([13], []) << 0}
    image, _ = session_image(build, [fuse.session_words(earlier, build.tiles)])
    case.load_image(image)
    case.boot_image()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)

    # The repaired rows and columns still hold their faults, which the spares hide
    cell = mbist.CELL
    layout_a = {
        3: (geometry, [mbist.Fault(mbist.ROW, 6, value=1), mbist.Fault(mbist.ROW, 11, value=0),
                       mbist.Fault(cell, 4, 1, 10, 1)]),
        5: (geometry, [mbist.Fault(mbist.ROW, 2, value=1), mbist.Fault(mbist.COLUMN, 7, value=0),
                       mbist.Fault(cell, 14, 0, 3, 1)]),
        8: (geometry, [mbist.Fault(cell, 1, 0, 1, 1)]),
    }
    layout_b = {
        0: (geometry, [mbist.Fault(mbist.ROW, 13, value=1), mbist.Fault(cell, 3, 0, 2, 1),
                       mbist.Fault(cell, 5, 1, 4, 0), mbist.Fault(cell, 8, 0, 6, 1)]),
    }
    case.configure_memories(tile_a, layout_a)
    case.configure_memories(tile_b, layout_b)
    enables = {tile_a: (1 << 3) | (1 << 5) | (1 << 8), tile_b: 1}
    case.set_enables(enables)
    case.out.wait_drain(8000)
    for index in (tile_a, tile_b):
        rect = pk.Rect(*build.coords(index), *build.coords(index), pk.TYPE_ANY)
        case.write_program(rect, mbist.march_c_minus(mbist.CHECKERBOARD), enables)
    case.out.wait_drain(8000)
    rect = pk.Rect(1, 0, 2, 1, pk.TYPE_ANY)
    for index in case.chip.members(rect):
        enables.setdefault(index, 0)
    case.set_enables(enables)
    runs = case.run_mbist(30, rect, mbist.march_c_minus(mbist.CHECKERBOARD))
    for index in (tile_a, tile_b):
        case.read_signature(index)
    case.out.wait_drain(8000)

    # Memory 3 takes a column, memory 5 has no spare left, and memory 0 of tile b covers
    # three new fails with its last row and both columns
    analyses = runs[tile_a].analyses
    assert analyses[3].rows == [] and analyses[3].columns == [10]
    assert analyses[5].unrepairable and analyses[8].columns == [1]
    assert runs[tile_b].analyses[0].rows == [8] and runs[tile_b].analyses[0].columns == [2, 4]
    return case


def target_case(build, sessions_split, name):
    """Repair boot target: 3% of the memories repaired at random, in one or two sessions."""
    case = RepairScenario(f"{name}_{build.name}", build, mixed_tiles(build),
                          "repair boot target with 3% of the memories repaired at random",
                          1606 + len(sessions_split), 400000)
    total = build.tiles * mbist.MEMORIES
    taken = []
    sessions = []
    for percent in sessions_split:
        fields, chosen = random_fields(case.rng, build.tiles, round(total * percent / 100), taken)
        taken += chosen
        sessions.append(fuse.session_words(fields, build.tiles))
    image, _ = session_image(build, sessions)
    case.load_image(image)
    case.out.fuse_report(IMAGE_LIMIT_BITS)
    merged, flags, walk = case.boot_image(measure_limit=BOOT_LIMIT)
    assert not flags and len(walk["sessions"]) == len(sessions_split)
    case.finish_boot()
    return case


def target_one_case(build):
    return target_case(build, [3], "target_one")


def target_two_case(build):
    return target_case(build, [2, 1], "target_two")


def repairable_layout(rng, rows=24):
    """Memories with a few cell faults that one or two spares repair."""
    layout = {}
    for memory in sorted(int(m) for m in rng.choice(16, size=3, replace=False)):
        geometry = mbist.Geometry(int(rng.integers(8, 40)), int(rng.integers(0, 3)), rows)
        faults = []
        for _ in range(int(rng.integers(1, 3))):
            faults.append(mbist.Fault(mbist.CELL, int(rng.integers(0, rows)),
                                      int(rng.integers(0, geometry.columns)),
                                      int(rng.integers(0, geometry.width)),
                                      int(rng.integers(0, 2))))
        layout[memory] = (geometry, faults)
    return layout


def prepare_mbist(case, rect, seed_layouts=True):
    """Blank boot, memories with faults on every tile of rect, and one MBIST run."""
    case.boot_image()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    enables = {}
    for index in case.chip.members(rect):
        layout = repairable_layout(case.rng)
        case.configure_memories(index, layout)
        enables[index] = sum(1 << memory for memory in layout)
    case.set_enables(enables)
    program = mbist.march_c_minus(mbist.CHECKERBOARD)
    case.write_program(rect, program, enables)
    case.out.wait_drain(8000)
    return program


def signatures_twice(case, rect):
    for _ in range(2):
        for index in case.chip.members(rect):
            case.read_signature(index)
        case.out.wait_drain(8000)


def program_then_cut(case):
    # Program one session, then the same repairs again with long pulses, and
    # cut the second session by a core reset in mid-programming
    case.fuse_timing(PULSE_WIDTH)
    case.program_session()
    start = case.next_free
    case.fuse_timing(40)
    case.start_program()
    case.out.apb_poll(rg.PROG_STATUS, rg.PROG_BUSY, rg.PROG_BUSY, 4000)
    case.out.idle(2000)
    case.out.abandon()
    case.image[start] = fuse.MARKER << 24
    return start


def program_case(build):
    case = RepairScenario(f"program_{build.name}", build, [0] * build.tiles,
                          "two sessions programmed through the repair registers with a core reset between",
                          1707, 4000000)
    rect = pk.Rect(0, 0, 1, 1, pk.TYPE_ANY)
    program = prepare_mbist(case, rect)
    case.run_mbist(41, rect, program)
    signatures_twice(case, rect)

    # The encoder alone in a dry run, then the first session compared with the model's words
    case.dry_run()
    case.fuse_timing(PULSE_WIDTH)
    case.program_session()
    merged, _, _ = case.boot_image()
    case.finish_boot(check_table=False)

    # New faults after the boot: the second session holds only new repairs
    case.budget(0xFFFF)
    for index in case.chip.members(rect):
        case.write_geometry(index)
        for memory, geometry in case.memories[index].geometries.items():
            case.add_fault(index, memory, mbist.Fault(mbist.CELL, geometry.rows - 1, 0, 0, 1))
    case.write_program(rect, program, case.control_enable)
    case.out.wait_drain(8000)
    case.run_mbist(42, rect, program)
    assert case.signature_fields()
    signatures_twice(case, rect)
    case.fuse_timing(PULSE_WIDTH)
    case.program_session()
    merged, flags, walk = case.boot_image()
    assert len(walk["sessions"]) == 2
    case.finish_boot(check_table=False)
    return case


def prog_faults_case(build):
    case = RepairScenario(f"prog_faults_{build.name}", build, [0] * build.tiles,
                          "weak bits fixed by retries, a stuck bit that aborts, a later good session and a full array",
                          1808, 4000000)
    rect = pk.Rect(0, 0, 1, 0, pk.TYPE_ANY)
    program = prepare_mbist(case, rect)
    case.run_mbist(43, rect, program)
    signatures_twice(case, rect)
    case.fuse_timing(PULSE_WIDTH)

    # Weak bits among the ones of the session, each fixed by one more pulse
    fields = case.signature_fields()
    words = fuse.session_words(fields, build.tiles)
    ones = [32 * word + bit for word in range(len(words)) for bit in range(32)
            if words[word] >> bit & 1]
    weak = [ones[int(position)] for position in
            sorted(case.rng.choice(len(ones), size=6, replace=False))]
    case.out.fuse_weak(weak)
    case.program_session(weak_bits=len(weak))

    # A stuck bit in the second token word of the next session aborts it after that word
    start = case.next_free
    mask_count = fuse.mask_words(build.tiles)
    failing = 1 + mask_count + 1
    bit = next(b for b in range(32) if words[failing] >> b & 1)
    case.out.fuse_stuck([32 * (start + failing) + bit])
    case.start_program()
    case.wait_program(rg.PROG_DONE | rg.PROG_ABORTED | rg.prog_cause(rg.CAUSE_RETRIES))
    aborted_length = failing + 1
    case.out.apb_read(rg.PROG_SESSION_WORDS, aborted_length)
    case.out.fuse_compare(start, [fuse.header(aborted_length, False)])
    case.image[start] = fuse.header(aborted_length, False)
    case.next_free = start + aborted_length

    # The same repairs again land after the aborted session (R7)
    case.program_session()
    merged, _, walk = case.boot_image()
    assert walk["skipped"] == 1 and len(walk["sessions"]) == 2
    case.finish_boot(check_table=False)

    # Fill the array but four words with a skipped session, so the next one is cut off
    filler_start = case.next_free
    filler = [fuse.header(build.fuse_words - 4 - filler_start, False)]
    case.load_image(filler, filler_start)
    case.boot_image()
    case.finish_boot(check_table=False)
    case.budget(0xFFFF)
    for index in case.chip.members(rect):
        case.write_geometry(index)
        memory, geometry = sorted(case.memories[index].geometries.items())[0]
        case.add_fault(index, memory, mbist.Fault(mbist.CELL, 1, 0, 1, 1))
        case.add_fault(index, memory, mbist.Fault(mbist.CELL, 2, 0, 2, 0))
    case.write_program(rect, program, case.control_enable)
    case.out.wait_drain(8000)
    case.run_mbist(44, rect, program)
    signatures_twice(case, rect)
    case.fuse_timing(PULSE_WIDTH)
    assert case.signature_fields()
    assert len(fuse.session_words(case.signature_fields(), build.tiles)) > 5

    # Whether a full array shows as blocked is not specified, so that bit is not checked
    unblocked = rg.PROG_STATUS_MASK & ~rg.PROG_BLOCKED
    case.start_program()
    case.wait_program(rg.PROG_DONE | rg.PROG_ABORTED | rg.prog_cause(rg.CAUSE_FULL),
                      mask=unblocked)
    case.out.apb_read(rg.PROG_SESSION_WORDS, 4)
    case.out.apb_read(rg.PROG_NEXT_FREE, build.fuse_words)
    case.start_program()
    case.wait_program(rg.PROG_DONE | rg.PROG_REFUSED | rg.prog_cause(rg.CAUSE_FULL),
                      mask=unblocked)
    case.image[build.fuse_words - 4] = fuse.header(4, False)
    merged, _, walk = case.boot_image()
    assert walk["skipped"] == 3
    case.finish_boot(check_table=False)
    return case


def prog_reset_case(build):
    case = RepairScenario(f"prog_reset_{build.name}", build, [0] * build.tiles,
                          "core reset in mid-programming, then a boot that stops at the cut-off session",
                          1909, 4000000)
    rect = pk.Rect(0, 0, 1, 0, pk.TYPE_ANY)
    program = prepare_mbist(case, rect)
    case.run_mbist(45, rect, program)
    signatures_twice(case, rect)
    program_then_cut(case)
    merged, _, walk = case.boot_image()
    assert walk["truncated"] and len(walk["sessions"]) == 1
    case.finish_boot(check_table=False)
    case.out.apb_read(rg.PROG_STATUS, rg.PROG_BLOCKED, rg.PROG_BLOCKED)
    return case


def target_faults(rng, rows=4096, width=72):
    """Faults that make the MBIST model repair one memory with a row, a column, both or two rows."""
    choice = int(rng.integers(0, 4))
    row_list = sorted(int(r) for r in rng.choice(rows, size=2, replace=False))
    cell = mbist.Fault(mbist.CELL, row_list[1], 0, int(rng.integers(0, width)),
                       int(rng.integers(0, 2)))
    if choice == 0:
        return [mbist.Fault(mbist.ROW, row_list[0], value=1)]
    if choice == 1:
        return [cell]
    if choice == 2:
        return [mbist.Fault(mbist.ROW, row_list[0], value=0), cell]
    return [mbist.Fault(mbist.ROW, row, value=int(rng.integers(0, 2))) for row in row_list]


def target_program_case(build, sessions_split, name):
    """Repair boot target from images the compressor programmed from MBIST signatures."""
    case = RepairScenario(f"{name}_{build.name}", build, mixed_tiles(build),
                          "repair boot target from programmed images, 3% of the memories repaired",
                          2010 + len(sessions_split), 8000000)
    geometry = mbist.Geometry(72, 0, 4096)
    program = mbist.Program((mbist.element("w0"), mbist.element("r0,w1"), mbist.element("r1")))
    everything = case.everything()
    total = build.tiles * mbist.MEMORIES
    taken = []
    case.boot_image()
    case.finish_boot()
    for percent in sessions_split:
        count = round(total * percent / 100)
        candidates = [slot for slot in range(total) if slot not in set(taken)]
        chosen = sorted(int(slot) for slot in case.rng.choice(candidates, size=count, replace=False))
        taken += chosen
        case.budget(0xFFFF)
        layouts = {}
        for slot in chosen:
            tile, memory = divmod(slot, mbist.MEMORIES)
            layouts.setdefault(tile, {})[memory] = (geometry, target_faults(case.rng))
        enables = {index: 0 for index in range(build.tiles)}
        for tile, layout in layouts.items():
            case.configure_memories(tile, layout)
            enables[tile] = sum(1 << memory for memory in layout)
        case.set_enables(enables)
        case.write_program(everything, program, enables)
        case.out.wait_drain(20000)
        runs = case.run_mbist(50, everything, program)
        assert sum(bin(run.failing).count("1") for run in runs.values()) == count
        assert not any(run.unrepairable for run in runs.values())
        case.dry_run()
        case.fuse_timing(PULSE_WIDTH)
        case.program_session()
        if percent != sessions_split[-1]:
            case.boot_image()
            case.finish_boot(check_table=False)
    case.out.fuse_report(IMAGE_LIMIT_BITS)
    merged, flags, walk = case.boot_image(measure_limit=BOOT_LIMIT)
    assert not flags and len(walk["sessions"]) == len(sessions_split)
    case.finish_boot()
    return case


def target_program_one_case(build):
    return target_program_case(build, [3], "target_prog_one")


def target_program_two_case(build):
    return target_program_case(build, [2, 1], "target_prog_two")


def mixed_tiles(build):
    return [(build.coords(index)[0] + build.coords(index)[1] // 2) % 4 for index in range(build.tiles)]


CASES = {
    "mbist": mbist_case,
    "boot_one": boot_one_case,
    "boot_two": boot_two_case,
    "boot_crc": boot_crc_case,
    "boot_walk": boot_walk_case,
    "boot_reset": boot_reset_case,
    "repaired_mbist": repaired_mbist_case,
    "target_one": target_one_case,
    "target_two": target_two_case,
    "program": program_case,
    "prog_faults": prog_faults_case,
    "prog_reset": prog_reset_case,
    "target_prog_one": target_program_one_case,
    "target_prog_two": target_program_two_case,
}

BUILD_LIST = {
    "mbist": ["small", "large"],
    "boot_one": ["small", "large"],
    "boot_two": ["small", "large"],
    "boot_crc": ["small", "large"],
    "boot_walk": ["small"],
    "boot_reset": ["small"],
    "repaired_mbist": ["small", "large"],
    "target_one": ["large"],
    "target_two": ["large"],
    "program": ["small", "large"],
    "prog_faults": ["small"],
    "prog_reset": ["small"],
    "target_prog_one": ["large"],
    "target_prog_two": ["large"],
}
