# Case file writer

# A case file is a flat list of 32-bit words for $readmemh. After the magic word
# each step is a word {op[31:24], count[23:0]} followed by count argument words.
# The testbench runs the steps in order. Expectation steps load a scoreboard at
# once, and stimulus steps take simulated time.

MAGIC = 0x465A4331

OP_END = 0x00
OP_BUILD = 0x01
OP_TILE_TYPES = 0x02
OP_EXP_EGRESS = 0x03
OP_EXP_CREDITS = 0x04
OP_EXP_SEQUENCE = 0x05
OP_EXP_TILE_SCAN = 0x06
OP_EXP_REPAIR = 0x07
OP_EXP_CAPTURE = 0x08
OP_EXP_ORDER = 0x09
OP_EXP_CAPTURE_ORDER = 0x0A
OP_CHECK_LOST = 0x0B
OP_NOTE = 0x0C
OP_CHECK_DONE_AFTER = 0x0D
OP_CHECK_LOAD_AFTER = 0x0E
OP_EXP_TILE_MODE = 0x18
OP_CHECK_UTILIZATION = 0x19
OP_EXP_TAP_CAPTURE = 0x1C
OP_EXP_EVENT_PATTERN = 0x1D
OP_CHECK_STROBES = 0x1E

OP_PACKET = 0x20
OP_IDLE = 0x21
OP_APB_WRITE = 0x22
OP_APB_READ = 0x23
OP_APB_POLL = 0x24
OP_WAIT_EVENT = 0x25
OP_WAIT_DRAIN = 0x26
OP_EGRESS_READY = 0x27
OP_CORE_RESET = 0x28
OP_ABANDON = 0x29
OP_APB_READ_SAVE = 0x2A
OP_CHECK_DROPS = 0x2B
OP_APB_READ_DIFF = 0x2C
OP_REPORT_LOST = 0x2D
OP_CHECK_RATE = 0x2E
OP_APB_READ_SUM = 0x2F
OP_SRAM_CONFIG = 0x30
OP_SRAM_FAULT = 0x31
OP_EXP_READBACK = 0x32
OP_BOOT_MEASURE = 0x33
OP_FUSE_LOAD = 0x34
OP_FUSE_WEAK = 0x35
OP_FUSE_STUCK = 0x36
OP_FUSE_COMPARE = 0x37
OP_FUSE_REPORT = 0x38
OP_FUSE_CLEAR = 0x39
OP_FUSE_TIMING = 0x3A
OP_FUSE_CUT_VALUE = 0x3B
OP_RESET_IN_PULSE = 0x3C
OP_WAIT_PULSE = 0x3D
OP_WATCH_BUDGET = 0x40
OP_MEASURE_IRQ = 0x41
OP_CLOCK_MODE = 0x42
OP_WITHHOLD = 0x43
OP_INJECT_REPAIR = 0x44
OP_MEASURE_POLL = 0x45
OP_TAP_RESET = 0x48
OP_TAP_IR = 0x49
OP_TAP_SCAN = 0x4A
OP_TAP_REG = 0x4B
OP_TAP_INJECT = 0x4C
OP_TAP_INJECT_STATUS = 0x4D
OP_TAP_CORE_RESET = 0x4F

# Packet step flags
PKT_WAIT_CREDIT = 1 << 0
PKT_HELD = 1 << 1
PKT_OPEN = 1 << 2
PKT_RESET_EDGE = 1 << 3
PKT_NO_STALL = 1 << 4
PKT_NO_GAP = 1 << 5
PKT_QUEUE = 1 << 6

# Egress expectation flags
EGRESS_MAY_DROP = 1 << 0

# Reset step flags
RESET_APB_FIRST = 1 << 0
RESET_APB_WRITE = 1 << 1
RESET_MID_TRAFFIC = 1 << 2

ALL_TILES = 0xFFFF
ANY_STREAM = 0xFFFF
ANY_ADDRESS = 0xFFFFFFFF

# Tile monitor modes
TILE_CHECKED = 0
TILE_IDLE = 1
TILE_UNCHECKED = 2

# Clock controller modes of the tile model
CAPTURE_NORMAL = 0
CAPTURE_NEVER = 1
CAPTURE_LATE = 2

# TAP step modes and flags
TAP_RESET_TRST = 0
TAP_RESET_TMS = 1
TAP_RESET_IN_SHIFT = 2
TAP_RESET_FIRST_ACCESS = 1 << 8
TAP_REG_WRITE = 1 << 0
TAP_REG_NO_WAIT = 1 << 1
TAP_REG_RACE = 1 << 2
TAP_REG_RACE_FIRST = 1 << 3
TAP_REG_RACE_LAST = 1 << 4
TAP_INJECT_ROOM = 1 << 7
TAP_CORE_FALL = 0
TAP_CORE_RISE = 1
TAP_CORE_PULSE = 2


class CaseWriter:
    def __init__(self, name, generator, description):
        self.name = name
        self.generator = generator
        self.description = description
        self.words = [MAGIC]
        self.steps = 0

    def step(self, op, args=()):
        args = [int(value) & 0xFFFFFFFF for value in args]
        if len(args) >= 1 << 24:
            raise ValueError("step too long")
        self.words.append((op << 24) | len(args))
        self.words.extend(args)
        self.steps += 1

    # Setup

    def build(self, build_code, tiles, max_cycles):
        self.step(OP_BUILD, [build_code, tiles, max_cycles])

    def tile_types(self, types):
        self.step(OP_TILE_TYPES, types)

    def note(self, code):
        self.step(OP_NOTE, [code])

    # Expectations

    def expect_egress(self, packet, flags=0):
        self.step(OP_EXP_EGRESS, [flags] + list(packet.words))

    def expect_credits(self, stream, total):
        self.step(OP_EXP_CREDITS, [stream, total])

    def expect_sequence(self, sequence_id, scan_in, divisor, shift_count, capture_window):
        packed = []
        for start in range(0, len(scan_in), 4):
            word = 0
            for offset, value in enumerate(scan_in[start:start + 4]):
                word |= (value & 0xFF) << (8 * offset)
            packed.append(word)
        self.step(OP_EXP_SEQUENCE,
                  [sequence_id, len(scan_in), divisor, shift_count, capture_window] + packed)

    def expect_tile_scan(self, tile, sequence_ids):
        self.step(OP_EXP_TILE_SCAN, [tile] + list(sequence_ids))

    def expect_repair(self, tile, field_words):
        self.step(OP_EXP_REPAIR, [tile] + list(field_words))

    def expect_capture(self, tile, offset, count):
        self.step(OP_EXP_CAPTURE, [tile, offset, count])

    def expect_order(self, first_stream, first_event, second_stream, second_event):
        self.step(OP_EXP_ORDER, [first_stream, first_event, second_stream, second_event])

    def expect_capture_order(self, tiles):
        self.step(OP_EXP_CAPTURE_ORDER, tiles)

    def expect_event_pattern(self, streams):
        self.step(OP_EXP_EVENT_PATTERN, streams)

    def save_strobes(self, tile=ALL_TILES):
        self.step(OP_CHECK_STROBES, [tile, 1])

    def check_no_strobes(self, tile=ALL_TILES):
        self.step(OP_CHECK_STROBES, [tile, 0])

    def tile_mode(self, tile, mode):
        self.step(OP_EXP_TILE_MODE, [tile, mode])

    def check_utilization(self, cycle_start, acc_start, cycle_end, acc_end, budget, floor_permille):
        self.step(OP_CHECK_UTILIZATION,
                  [cycle_start, acc_start, cycle_end, acc_end, budget, floor_permille])

    def check_lost(self, sequence_id, limit_ppm):
        self.step(OP_CHECK_LOST, [sequence_id, limit_ppm])

    def check_done_after(self, tile, stream, event, after_fall, ack_due):
        self.step(OP_CHECK_DONE_AFTER, [tile, stream, event, after_fall, int(ack_due)])

    def check_load_after(self, tile):
        self.step(OP_CHECK_LOAD_AFTER, [tile])

    def clock_mode(self, tile, mode, delay=4):
        self.step(OP_CLOCK_MODE, [tile, mode, delay])

    def withhold(self, tile, on):
        self.step(OP_WITHHOLD, [tile, int(on)])

    def inject_repair(self, packet):
        self.step(OP_INJECT_REPAIR, list(packet.words))

    # Stimulus

    def packet(self, packet, flags=0, held_stream=0, held_event=0):
        self.step(OP_PACKET, [flags | (held_stream << 8) | (held_event << 16)] + list(packet.words))

    def raw_packet(self, words, flags=0):
        self.step(OP_PACKET, [flags] + list(words))

    def idle(self, cycles):
        self.step(OP_IDLE, [cycles])

    def apb_write(self, addr, data):
        self.step(OP_APB_WRITE, [addr, data])

    def apb_read(self, addr, expected, mask=0xFFFFFFFF, slverr=0):
        self.step(OP_APB_READ, [addr, expected, mask, slverr])

    def apb_read_save(self, addr, slot):
        self.step(OP_APB_READ_SAVE, [addr, slot])

    def apb_poll(self, addr, mask, value, timeout):
        self.step(OP_APB_POLL, [addr, mask, value, timeout])

    def wait_event(self, stream, event, timeout):
        self.step(OP_WAIT_EVENT, [stream, event, timeout])

    def watch_budget(self, stream, event, count, timeout):
        self.step(OP_WATCH_BUDGET, [stream, event, count, timeout])

    def measure_irq(self, addr, data, bound, timeout, cause, flits_per_entry=0, drop_addr=0):
        self.step(OP_MEASURE_IRQ, [addr, data, bound, timeout, cause, flits_per_entry, drop_addr])

    def measure_poll(self, addr, data, poll_addr, mask, value, bound, timeout, stream=ANY_STREAM,
                     event=0, floor=0):
        self.step(OP_MEASURE_POLL, [addr, data, poll_addr, mask, value, bound, timeout, stream, event,
                                    floor])

    def check_rate(self, count_addr, cycles_addr, expected, slack):
        self.step(OP_CHECK_RATE, [count_addr, cycles_addr, expected, slack])

    def wait_drain(self, timeout):
        self.step(OP_WAIT_DRAIN, [timeout])

    def egress_ready(self, high, low, random_percent=0):
        self.step(OP_EGRESS_READY, [high, low, random_percent])

    def core_reset(self, cycles, flags=0, apb_addr=0, apb_expected=0):
        self.step(OP_CORE_RESET, [cycles, flags, apb_addr, apb_expected])

    def abandon(self):
        self.step(OP_ABANDON)

    def check_drops(self, addr, slot=None):
        self.step(OP_CHECK_DROPS, [addr, 0 if slot is None else slot, int(slot is not None)])

    def apb_read_diff(self, first, second, expected):
        self.step(OP_APB_READ_DIFF, [first, second, expected])

    def apb_read_sum(self, addrs, expected):
        self.step(OP_APB_READ_SUM, [expected] + list(addrs))

    def report_lost(self, slots_addr, lost_addr, limit_ppm):
        self.step(OP_REPORT_LOST, [slots_addr, lost_addr, limit_ppm])

    def sram_config(self, tile, memory, geometry):
        self.step(OP_SRAM_CONFIG, [tile, memory, geometry.width, geometry.column_bits,
                                   geometry.rows])

    def sram_fault(self, tile, memory, fault):
        self.step(OP_SRAM_FAULT, [tile, memory] + fault.words())

    def expect_readback(self, tile, shifts):
        self.step(OP_EXP_READBACK, [tile, shifts])

    def boot_measure(self, reset_cycles, limit, timeout):
        self.step(OP_BOOT_MEASURE, [reset_cycles, limit, timeout])

    def fuse_load(self, first, words):
        self.step(OP_FUSE_LOAD, [first] + list(words))

    def fuse_weak(self, bits):
        self.step(OP_FUSE_WEAK, bits)

    def fuse_stuck(self, bits):
        self.step(OP_FUSE_STUCK, bits)

    def fuse_clear(self):
        self.step(OP_FUSE_CLEAR)

    def fuse_timing(self, read_latency, pulse_width):
        self.step(OP_FUSE_TIMING, [read_latency, pulse_width])

    def fuse_cut_value(self, value):
        self.step(OP_FUSE_CUT_VALUE, [value])

    def reset_in_pulse(self, bit_address, pulse, delay, reset_cycles, timeout):
        self.step(OP_RESET_IN_PULSE, [bit_address, pulse, delay, reset_cycles, timeout])

    def wait_pulse(self, bit_address, timeout):
        self.step(OP_WAIT_PULSE, [bit_address, timeout])

    def fuse_compare(self, first, words):
        self.step(OP_FUSE_COMPARE, [first, len(words)] + list(words))

    def fuse_report(self, limit_bits):
        self.step(OP_FUSE_REPORT, [limit_bits])

    # TAP

    def expect_tap_capture(self, value, mask=(1 << 64) - 1):
        self.step(OP_EXP_TAP_CAPTURE, [value & 0xFFFFFFFF, value >> 32, mask & 0xFFFFFFFF,
                                       mask >> 32])

    def tap_reset(self, mode, cycles=4, bits=0, apb_addr=None, apb_expected=0, packet=None):
        if apb_addr is None:
            self.step(OP_TAP_RESET, [mode, cycles, bits])
        else:
            self.step(OP_TAP_RESET, [mode | TAP_RESET_FIRST_ACCESS, cycles, bits, apb_addr,
                                     apb_expected] + list(packet.words))

    def tap_ir(self, code, expected, mask=0xF):
        self.step(OP_TAP_IR, [code, expected, mask])

    def tap_scan(self, length, value=0):
        self.step(OP_TAP_SCAN, [length, value & 0xFFFFFFFF, value >> 32])

    def tap_reg(self, flags, addr, data=0, expected=0, mask=0xFFFFFFFF, error=0, apb_data=0,
                apb_offset=0):
        self.step(OP_TAP_REG, [flags | (apb_offset << 8), addr, data, expected, mask, error,
                               apb_data])

    def tap_inject(self, packet, flags=0, pushed=0):
        self.step(OP_TAP_INJECT, [flags | (pushed << 24)] + list(packet.words))

    def tap_inject_status(self, dropped, open_bit, discarding, free, free_mask=0xFF):
        self.step(OP_TAP_INJECT_STATUS, [dropped, open_bit, discarding, free, free_mask])

    def tap_core_reset(self, mode, edge, cycles=0):
        if mode == TAP_CORE_PULSE:
            self.step(OP_TAP_CORE_RESET, [mode, edge, cycles])
        else:
            self.step(OP_TAP_CORE_RESET, [mode, edge])

    def text(self):
        self.step(OP_END)
        lines = [f"// {self.name}: {self.description}",
                 f"// Generated by {self.generator}; do not edit."]
        lines.extend(f"{word:08x}" for word in self.words)
        return "\n".join(lines) + "\n"
