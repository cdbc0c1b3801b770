# Test scenarios built on the reference model

import casefile as cf
import network as nw
import packets as pk
import registers as rg
from tile import CHAIN_LENGTH, SCAN_CELLS, TileScan, load_slots

GENERATOR = "dv/model/gen_cases.py"
BUILD_CODES = {"large": 0, "small": 1}

BOOT_TIMEOUT = 40000
DEFAULT_FAIL_LIMIT = 16
RESET_FAIL_LIMIT = 0xFFFF
CAPTURE_TIMEOUT = 48
LOST_STROBE_LIMIT_PPM = 10000


class Scenario:
    def __init__(self, name, build, tile_types, description, seed, max_cycles):
        self.build = build
        self.chip = nw.Chip(build, tile_types, lambda index, tile_type: TileScan())
        self.out = cf.CaseWriter(name, GENERATOR, description)
        self.out.build(BUILD_CODES[build.name], build.tiles, max_cycles)
        self.out.tile_types(tile_types)
        self.rng = nw.make_rng(seed)
        self.next_sequence = 1
        self.fail_limit = [RESET_FAIL_LIMIT] * build.tiles
        self.capture_offset = [0] * build.tiles
        self.tag = 0

    def coords(self, index):
        return self.build.coords(index)

    def everything(self):
        grid = self.build.grid
        return pk.Rect(0, 0, grid - 1, grid - 1, pk.TYPE_ANY)

    # Reset and repair boot

    def boot(self, check_table=True, reset_flags=0, apb_addr=0, apb_expected=0):
        self.out.expect_repair(cf.ALL_TILES, nw.repair_field_words(0))
        self.out.core_reset(8, reset_flags, apb_addr, apb_expected)
        self.chip.core_reset()
        for tile in self.chip.tiles:
            tile.reset()
        self.fail_limit = [RESET_FAIL_LIMIT] * self.build.tiles
        self.capture_offset = [0] * self.build.tiles

    def finish_boot(self, check_table=True):
        self.out.apb_poll(rg.STATUS, rg.STATUS_REPAIR_DONE, rg.STATUS_REPAIR_DONE, BOOT_TIMEOUT)
        self.out.wait_drain(BOOT_TIMEOUT)
        if check_table:
            for index in range(self.build.tiles):
                self.out.apb_read(rg.TILE_WINDOW + 4 * index,
                                  rg.tile_entry(self.chip.tile_types[index]), rg.TILE_ENTRY_MASK)

    def budget(self, value):
        self.out.apb_write(rg.BUDGET, value)

    # Node registers

    def configure_nodes(self, rect, fail_limit=DEFAULT_FAIL_LIMIT, offset=0,
                        timeout=CAPTURE_TIMEOUT, multicast=False):
        data = [offset, timeout, fail_limit]
        if multicast:
            self.out.packet(pk.multicast_write(rect, nw.NODE_CAPTURE_OFFSET, data))
            self.chip.multicast_write(rect, nw.NODE_CAPTURE_OFFSET, data)
            for index in self.chip.members(rect):
                self.fail_limit[index] = fail_limit
                self.capture_offset[index] = offset
        else:
            for index in self.chip.members(rect):
                self.write_node(index, nw.NODE_CAPTURE_OFFSET, data)

    def write_node(self, index, addr, data, ack=False):
        tx, ty = self.coords(index)
        tag = self.next_tag()
        if ack:
            self.out.expect_egress(pk.write_ack(tx, ty, tag, addr))
        self.out.packet(pk.unicast_write(tx, ty, addr, data, tag, ack))
        for offset, value in enumerate(data):
            self.chip.write_register(index, addr + offset, value)
        if addr <= nw.NODE_CAPTURE_OFFSET < addr + len(data):
            self.capture_offset[index] = data[nw.NODE_CAPTURE_OFFSET - addr]
        if addr <= nw.NODE_FAIL_LIMIT < addr + len(data):
            self.fail_limit[index] = data[nw.NODE_FAIL_LIMIT - addr]

    def read_node(self, index, addr, count=1):
        tx, ty = self.coords(index)
        tag = self.next_tag()
        words = [self.chip.read_register(index, addr + offset) for offset in range(count)]
        self.out.expect_egress(pk.read_data(tx, ty, tag, addr, words))
        self.out.packet(pk.unicast_read(tx, ty, addr, count, tag))

    def next_tag(self):
        self.tag = (self.tag + 1) % pk.FIRST_INTERNAL_TAG
        return self.tag

    # Streams

    def make_stream(self, number, rect, patterns, shift_count=CHAIN_LENGTH, divisor=4,
                    window=96, weight=1, fails=2, fmt=pk.FORMAT_COMPARE, compare=1,
                    packet_sizes=None, record_count=None, mask_all=None):
        members = self.chip.members(rect)
        states = {}
        for index in members:
            states.setdefault(self.chip.tiles[index].key(), self.chip.tiles[index].copy())
        copies = list(states.values())
        records = []
        for _ in range(patterns):
            if shift_count == CHAIN_LENGTH:
                vector = int(self.rng.integers(0, 1 << 62)) 
                for _ in range(SCAN_CELLS // 62 + 1):
                    vector = (vector << 62) | int(self.rng.integers(0, 1 << 62))
                scan = load_slots(vector & ((1 << SCAN_CELLS) - 1))
            else:
                scan = nw.random_bytes(self.rng, shift_count)
            for value in scan:
                outs = [copy.shift(value)[1] for copy in copies]
                if fmt == pk.FORMAT_LOAD_ONLY:
                    records.append(value)
                    continue
                same = all(out == outs[0] for out in outs)
                mask = 0xFF if same else 0
                records.append(pk.compare_record(value, outs[0], mask))
            if window:
                for copy in copies:
                    copy.capture()

        # Cut to a record count that is not a whole number of patterns
        if record_count is not None:
            records = records[:record_count]
        if mask_all is not None:
            records = [record & ~(0xFF << 16) | (mask_all << 16) if fmt == pk.FORMAT_COMPARE else record
                       for record in records]

        # Flip expected bits in a few compared slots
        if fmt == pk.FORMAT_COMPARE and fails:
            candidates = [slot for slot, record in enumerate(records) if (record >> 16) & 0xFF]
            chosen = sorted(self.rng.choice(len(candidates), size=min(fails, len(candidates)),
                                            replace=False))
            for position in chosen:
                slot = candidates[position]
                flip = int(self.rng.integers(1, 256)) & (records[slot] >> 16)
                records[slot] ^= (flip or 1) << 8

        fill = int(self.rng.integers(0, 1 << 31))
        return nw.StreamSpec(number, rect, records, shift_count, divisor, weight, window,
                             compare, fmt, packet_sizes, fill)

    def expect_stream(self, spec, offsets_checked=True):
        """Load every expectation of one stream and advance the tile models."""
        sequence = self.next_sequence
        self.next_sequence += 1
        self.out.expect_sequence(sequence, spec.scan_in(), spec.divisor, spec.shift_count,
                                 spec.capture_window)
        members = self.chip.members(spec.rect)
        results = {}
        for index in members:
            self.out.expect_tile_scan(index, [sequence])
            self.out.expect_capture(index, self.capture_offset[index] if offsets_checked else 0xFFFFFFFF,
                                    spec.windows)
            results[index] = self.chip.run_stream(index, spec, self.fail_limit[index])
        self.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_ADMITTED))
        self.out.expect_egress(pk.stream_event(spec.number, pk.EVENT_DONE))
        self.out.expect_credits(spec.number, len(spec.data_packets()))
        return sequence, results

    def expect_fails(self, spec, results, flags=0):
        count = 0
        for index, result in results.items():
            tx, ty = self.coords(index)
            for pattern, cycle, channels in result.fails:
                self.out.expect_egress(pk.fail_entry(tx, ty, spec.number, pattern, cycle, channels),
                                       flags)
                count += 1
        return count

    def send_stream(self, spec, data_rect=None, credit=True, held_after=None):
        self.out.packet(spec.open_packet(), cf.PKT_OPEN)
        for position, packet in enumerate(spec.data_packets(data_rect)):
            flags = cf.PKT_WAIT_CREDIT if credit else 0
            held_stream, held_event = 0, 0
            if held_after and position >= nw.START_CREDITS:
                flags |= cf.PKT_HELD
                held_stream, held_event = held_after
            self.out.packet(packet, flags, held_stream, held_event)
        self.out.packet(spec.close_packet())

    def check_stream_stats(self, spec, results, drops_counted=False, capture_errors=0):
        """Read the stream window after the done event and compare with the model."""
        members = self.chip.members(spec.rect)
        packets = spec.data_packets()
        word = lambda index: rg.stream_word(spec.number, index)
        self.out.apb_read(word(rg.STREAM_STATE), rg.STATE_DONE | rg.STATE_CLOSED | rg.STATE_END_SENT,
                          0x01FF01FF)
        self.out.apb_read(word(rg.STREAM_PACKETS), len(packets))
        self.out.apb_read(word(rg.STREAM_FLITS), sum(len(packet.words) for packet in packets))
        self.out.apb_read_diff(word(rg.STREAM_SHIFT_SLOTS), word(rg.STREAM_LOST),
                               len(spec.records) * len(members))
        self.out.apb_read(word(rg.STREAM_FAILS), sum(result.failing_slots for result in results.values()))
        self.out.apb_read(word(rg.STREAM_OVERFLOWS), sum(result.overflows for result in results.values()))
        if drops_counted:
            self.out.check_drops(word(rg.STREAM_EGRESS_DROPS))
        else:
            self.out.apb_read(word(rg.STREAM_EGRESS_DROPS), 0)
        self.out.apb_read(word(rg.STREAM_CAPTURE_ERRORS), capture_errors)
        self.out.apb_read(word(rg.STREAM_WEIGHT), self.chip.stream_weight(spec))

    def stream_cycles(self, spec):
        return len(spec.records) * spec.divisor * 2 + spec.patterns * spec.capture_window + 4000

    def text(self):
        return self.out.text()
